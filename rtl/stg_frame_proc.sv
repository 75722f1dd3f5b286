// Frame processing

module stg_frame_proc
  import stg_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_n_i,
  input  stg_cfg_t         cfg_i,
  input  stg_tb_t          tb_i,
  input  stg_poc_ctrl_t    poc_i,
  input  stg_dec_evt_t     dec_evt_i [NumChannels],
  input  logic [1:0]       own_tx_i,
  output stg_tbuf_wr_t     tbuf_wr_o [NumChannels],
  output stg_slot_result_t slot_result_o,
  output logic             slot_result_valid_o,
  input  logic             slot_result_ready_i,
  output stg_sync_evt_t    sync_evt_o,
  output stg_frame_evt_t   frame_evt_o
);

  `include "stg_assert.svh"

endmodule
