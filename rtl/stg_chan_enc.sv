// Channel encoder

module stg_chan_enc
  import stg_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_n_i,
  input  stg_cfg_t       cfg_i,
  input  logic           utick_i,
  input  stg_tx_req_t    tx_req_i,
  input  logic           tx_go_i,
  input  logic           cas_go_i,
  input  logic           wus_go_i,
  input  logic [63:0]    vector_i,
  output stg_fetch_req_t fetch_req_o,
  input  stg_fetch_rsp_t fetch_rsp_i,
  output logic           txd_o,
  output logic           txen_n_o,
  output logic           busy_o,
  output logic           done_o,
  output logic           underrun_o
);

  `include "stg_assert.svh"

endmodule
