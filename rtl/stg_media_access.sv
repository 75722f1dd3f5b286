// Media access

module stg_media_access
  import stg_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_n_i,
  input  stg_cfg_t        cfg_i,
  input  stg_tb_t         tb_i,
  input  stg_poc_ctrl_t   poc_i,
  output stg_match_req_t  match_req_o,
  input  logic            match_ready_i,
  input  stg_match_rsp_t  match_rsp_i,
  output stg_tx_release_t tx_release_o [NumChannels],
  output stg_tx_req_t     tx_req_o [NumChannels],
  output logic [1:0]      tx_go_o,
  output logic [1:0]      cas_go_o,
  output logic [1:0]      wus_go_o,
  input  logic [1:0]      enc_busy_i,
  input  logic [1:0]      enc_done_i,
  output logic [1:0]      own_tx_o,
  output logic            lock_late_o
);

  `include "stg_assert.svh"

endmodule
