// Message handler

module stg_msg_handler
  import stg_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_n_i,
  input  stg_poc_ctrl_t    poc_i,
  input  stg_rbus_req_t    rbus_req_i,
  output stg_rbus_rsp_t    rbus_rsp_o,
  input  stg_match_req_t   match_req_i,
  output logic             match_ready_o,
  output stg_match_rsp_t   match_rsp_o,
  input  stg_tx_release_t  tx_release_i [NumChannels],
  input  stg_fetch_req_t   fetch_req_i [NumChannels],
  output stg_fetch_rsp_t   fetch_rsp_o [NumChannels],
  input  stg_tbuf_wr_t     tbuf_wr_i [NumChannels],
  input  stg_slot_result_t slot_result_i,
  input  logic             slot_result_valid_i,
  output logic             slot_result_ready_o,
  output stg_mh_evt_t      evt_o
);

  `include "stg_assert.svh"

endmodule
