// Channel decoder

module stg_chan_dec
  import stg_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_n_i,
  input  stg_cfg_t          cfg_i,
  input  logic              utick_i,
  input  logic [StampW-1:0] stamp_i,
  input  logic              rxd_i,
  output stg_dec_evt_t      evt_o
);

  `include "stg_assert.svh"

endmodule
