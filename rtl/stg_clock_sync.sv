// Clock synchronization

module stg_clock_sync
  import stg_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_n_i,
  input  stg_cfg_t       cfg_i,
  input  stg_tb_t        tb_i,
  input  stg_poc_ctrl_t  poc_i,
  input  stg_sync_evt_t  sync_evt_i,
  output stg_corr_t      corr_o,
  output logic           corr_ok_o,
  output logic           corr_fail_o,
  output stg_cs_status_t status_o
);

  `include "stg_assert.svh"

endmodule
