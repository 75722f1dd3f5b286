// Host interface

module stg_host_if
  import stg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_n_i,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic             [15:0] s_axi_awaddr,
    input  logic             [ 2:0] s_axi_awprot,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic             [31:0] s_axi_wdata,
    input  logic             [ 3:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic             [ 1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic             [15:0] s_axi_araddr,
    input  logic             [ 2:0] s_axi_arprot,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic             [31:0] s_axi_rdata,
    output logic             [ 1:0] s_axi_rresp,
    output stg_cfg_t                cfg_o,
    output stg_member_slot_t [NumNodes-1:0] member_slots_o,
    output logic                    cmd_valid_o,
    output stg_poc_cmd_e            cmd_o,
    input  stg_poc_ctrl_t           poc_i,
    input  logic                    cmd_refused_i,
    input  logic                    cfg_err_i,
    input  logic             [ 3:0] fail_count_i,
    input  stg_tb_t                 tb_i,
    input  stg_cs_status_t          cs_status_i,
    input  stg_sync_evt_t           cs_reading_i,
    input  logic                    corr_fail_i,
    input  stg_slot_result_t        slot_result_i,
    input  logic                    slot_result_valid_i,
    input  logic             [ 1:0] dec_idle_i,
    input  logic             [ 1:0] enc_underrun_i,
    input  logic                    lock_late_i,
    input  stg_mh_evt_t             mh_evt_i,
    input  logic                    init_busy_i,
    input  logic                    inject_done_i,
    output stg_ecc_ctrl_t           ecc_ctrl_o,
    input  stg_poc_evt_t            poc_evt_i,
    input  stg_mem_status_t         mem_status_i,
    input  stg_bg_evt_t             bg_evt_i,
    output logic             [ 1:0] mts_pending_o,
    input  logic             [ 1:0] mts_sent_i,
    input  logic             [ 1:0] mts_rx_i,
    output stg_rbus_req_t           rbus_req_o,
    input  stg_rbus_rsp_t           rbus_rsp_i,
    output stg_rbus_req_t           gd_rbus_req_o,
    input  stg_rbus_rsp_t           gd_rbus_rsp_i,
    output logic             [ 1:0] irq_o
);

  `include "stg_assert.svh"

  logic rd_capture;
  logic [15:0] rd_addr;
  logic [31:0] rd_data;
  logic rd_err;
  logic aw_capture;
  logic [15:0] aw_addr;
  logic wr_valid;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_err;

  // AXI front end and register bus
  stg_host_if_axi u_axi (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .rd_capture_o (rd_capture),
      .rd_addr_o    (rd_addr),
      .rd_data_i    (rd_data),
      .rd_err_i     (rd_err),
      .aw_capture_o (aw_capture),
      .aw_addr_o    (aw_addr),
      .wr_valid_o   (wr_valid),
      .wr_data_o    (wr_data),
      .wr_strb_o    (wr_strb),
      .wr_err_i     (wr_err),
      .rbus_req_o   (rbus_req_o),
      .rbus_rsp_i   (rbus_rsp_i),
      .gd_rbus_req_o(gd_rbus_req_o),
      .gd_rbus_rsp_i(gd_rbus_rsp_i)
  );

  // Registers, configuration and interrupts
  stg_host_if_regs u_regs (
      .clk_i              (clk_i),
      .rst_n_i            (rst_n_i),
      .rd_capture_i       (rd_capture),
      .rd_addr_i          (rd_addr),
      .rd_data_o          (rd_data),
      .rd_err_o           (rd_err),
      .aw_capture_i       (aw_capture),
      .aw_addr_i          (aw_addr),
      .wr_valid_i         (wr_valid),
      .wr_data_i          (wr_data),
      .wr_strb_i          (wr_strb),
      .wr_err_o           (wr_err),
      .cfg_o              (cfg_o),
      .member_slots_o     (member_slots_o),
      .cmd_valid_o        (cmd_valid_o),
      .cmd_o              (cmd_o),
      .poc_i              (poc_i),
      .cmd_refused_i      (cmd_refused_i),
      .cfg_err_i          (cfg_err_i),
      .fail_count_i       (fail_count_i),
      .tb_i               (tb_i),
      .cs_status_i        (cs_status_i),
      .cs_reading_i       (cs_reading_i),
      .corr_fail_i        (corr_fail_i),
      .slot_result_i      (slot_result_i),
      .slot_result_valid_i(slot_result_valid_i),
      .dec_idle_i         (dec_idle_i),
      .enc_underrun_i     (enc_underrun_i),
      .lock_late_i        (lock_late_i),
      .mh_evt_i           (mh_evt_i),
      .init_busy_i        (init_busy_i),
      .inject_done_i      (inject_done_i),
      .ecc_ctrl_o         (ecc_ctrl_o),
      .poc_evt_i          (poc_evt_i),
      .mem_status_i       (mem_status_i),
      .bg_evt_i           (bg_evt_i),
      .mts_pending_o      (mts_pending_o),
      .mts_sent_i         (mts_sent_i),
      .mts_rx_i           (mts_rx_i),
      .irq_o              (irq_o)
  );

endmodule
