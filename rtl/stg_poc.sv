// Protocol operation control

module stg_poc
  import stg_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_n_i,
  input  stg_cfg_t       cfg_i,
  input  logic           cmd_valid_i,
  input  stg_poc_cmd_e   cmd_i,
  input  stg_tb_t        tb_i,
  input  stg_dec_evt_t   dec_evt_i [NumChannels],
  input  stg_frame_evt_t frame_evt_i,
  input  logic           corr_ok_i,
  input  logic           corr_fail_i,
  input  logic           minority_i,
  output stg_poc_ctrl_t  poc_o,
  output stg_tb_init_t   tb_init_o,
  output logic           cmd_refused_o,
  output logic           cfg_err_o,
  output logic [3:0]     fail_count_o
);

  `include "stg_assert.svh"

endmodule
