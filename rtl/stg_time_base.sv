// Time base

module stg_time_base
  import stg_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_n_i,
  input  stg_cfg_t      cfg_i,
  input  stg_poc_ctrl_t poc_i,
  input  stg_tb_init_t  init_i,
  input  stg_corr_t     corr_i,
  output stg_tb_t       tb_o
);

  `include "stg_assert.svh"

endmodule
