// Host interface

module stg_host_if
  import stg_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_n_i,
  input  logic             s_axi_awvalid,
  output logic             s_axi_awready,
  input  logic [15:0]      s_axi_awaddr,
  input  logic [2:0]       s_axi_awprot,
  input  logic             s_axi_wvalid,
  output logic             s_axi_wready,
  input  logic [31:0]      s_axi_wdata,
  input  logic [3:0]       s_axi_wstrb,
  output logic             s_axi_bvalid,
  input  logic             s_axi_bready,
  output logic [1:0]       s_axi_bresp,
  input  logic             s_axi_arvalid,
  output logic             s_axi_arready,
  input  logic [15:0]      s_axi_araddr,
  input  logic [2:0]       s_axi_arprot,
  output logic             s_axi_rvalid,
  input  logic             s_axi_rready,
  output logic [31:0]      s_axi_rdata,
  output logic [1:0]       s_axi_rresp,
  output stg_cfg_t         cfg_o,
  output logic             cmd_valid_o,
  output stg_poc_cmd_e     cmd_o,
  input  stg_poc_ctrl_t    poc_i,
  input  logic             cmd_refused_i,
  input  logic             cfg_err_i,
  input  logic [3:0]       fail_count_i,
  input  stg_tb_t          tb_i,
  input  stg_cs_status_t   cs_status_i,
  input  logic             corr_fail_i,
  input  stg_slot_result_t slot_result_i,
  input  logic             slot_result_valid_i,
  input  logic [1:0]       dec_idle_i,
  input  logic [1:0]       enc_underrun_i,
  input  logic             lock_late_i,
  input  stg_mh_evt_t      mh_evt_i,
  output stg_rbus_req_t    rbus_req_o,
  input  stg_rbus_rsp_t    rbus_rsp_i,
  output logic [1:0]       irq_o
);

  `include "stg_assert.svh"

endmodule
