// Stanger-TTCC top level

module stg_ttcc
  import stg_pkg::*;
#(
  parameter int unsigned MsgBuffers = NumBuffers
) (
  input  logic        clk_i,
  input  logic        rst_n_i,
  input  logic        bg_clk_i,
  input  logic        bg_rst_n_i,

  // AXI4-Lite subordinate
  input  logic        s_axi_awvalid,
  output logic        s_axi_awready,
  input  logic [15:0] s_axi_awaddr,
  input  logic [2:0]  s_axi_awprot,
  input  logic        s_axi_wvalid,
  output logic        s_axi_wready,
  input  logic [31:0] s_axi_wdata,
  input  logic [3:0]  s_axi_wstrb,
  output logic        s_axi_bvalid,
  input  logic        s_axi_bready,
  output logic [1:0]  s_axi_bresp,
  input  logic        s_axi_arvalid,
  output logic        s_axi_arready,
  input  logic [15:0] s_axi_araddr,
  input  logic [2:0]  s_axi_arprot,
  output logic        s_axi_rvalid,
  input  logic        s_axi_rready,
  output logic [31:0] s_axi_rdata,
  output logic [1:0]  s_axi_rresp,

  output logic [1:0]  irq_o,

  // Line side, index 0 is channel A
  input  logic [1:0]  rxd_i,
  output logic [1:0]  txd_o,
  output logic [1:0]  txen_n_o,
  output logic [1:0]  bgen_n_o
);

  `include "stg_assert.svh"

  logic rst_n;

  stg_cfg_t         cfg;
  stg_member_slot_t [NumNodes-1:0] member_slots;
  stg_tb_t          tb;
  stg_tb_init_t     tb_init;
  stg_corr_t        corr;
  stg_cs_status_t   cs_status;
  logic             corr_ok;
  logic             corr_fail;
  stg_poc_ctrl_t    poc;
  logic             cmd_valid;
  stg_poc_cmd_e     cmd;
  logic             cmd_refused;
  logic             poc_cmd_valid;
  stg_poc_cmd_e     poc_cmd;
  logic             ready_held_q;
  logic             dyn_cfg_ready;
  logic             cfg_err;
  logic [3:0]       fail_count;
  stg_dec_evt_t     dec_evt [NumChannels];
  stg_tbuf_wr_t     tbuf_wr [NumChannels];
  stg_slot_result_t slot_result;
  logic             slot_result_valid;
  logic             slot_result_ready;
  stg_sync_evt_t    sync_evt;
  stg_frame_evt_t   frame_evt;
  stg_match_req_t   match_req;
  logic             match_ready;
  stg_match_rsp_t   match_rsp;
  stg_tx_release_t  tx_release [NumChannels];
  stg_tx_req_t      tx_req [NumChannels];
  logic [1:0]       tx_go;
  logic [1:0]       cas_go;
  logic [1:0]       wus_go;
  logic [1:0]       own_tx;
  logic             sync_started;
  logic             lock_late;
  logic [1:0]       enc_busy;
  logic [1:0]       enc_done;
  logic [1:0]       enc_fetch;
  logic [1:0]       enc_underrun;
  logic [1:0]       enc_crc_inverted;
  stg_fetch_req_t   fetch_req [NumChannels];
  stg_fetch_rsp_t   fetch_rsp [NumChannels];
  stg_rbus_req_t    rbus_req;
  stg_rbus_rsp_t    rbus_rsp;
  stg_rbus_req_t    gd_rbus_req;
  stg_rbus_rsp_t    gd_rbus_rsp;
  stg_mh_evt_t      mh_evt;
  stg_ecc_ctrl_t    ecc_ctrl;
  logic             inject_done;
  logic             init_busy;
  logic [63:0]      tx_vector;
  stg_sync_evt_t    cs_reading;
  stg_poc_evt_t     poc_evt;
  stg_mem_status_t  mem_status;
  stg_bg_evt_t      bg_evt;
  logic [1:0]       mts_pending;
  logic [1:0]       mts_sent;
  logic [1:0]       mts_rx;
  logic             minority;
  logic             mem_flag;
  logic             majority;
  logic             wus_mute;
  logic             minislot_ap;
  logic             minislot_off;
  stg_dyn_slot_t    dyn_slot [NumChannels];
  stg_dyn_evt_t     dyn_evt;

  // Release the engine reset synchronously
  stg_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_n_i(rst_n_i),
    .rst_n_o(rst_n)
  );

  // Host port and registers
  stg_host_if u_host_if (
    .clk_i              (clk_i),
    .rst_n_i            (rst_n),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_awaddr       (s_axi_awaddr),
    .s_axi_awprot       (s_axi_awprot),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_wdata        (s_axi_wdata),
    .s_axi_wstrb        (s_axi_wstrb),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_araddr       (s_axi_araddr),
    .s_axi_arprot       (s_axi_arprot),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .cfg_o              (cfg),
    .member_slots_o     (member_slots),
    .cmd_valid_o        (cmd_valid),
    .cmd_o              (cmd),
    .poc_i              (poc),
    .cmd_refused_i      (cmd_refused),
    .cfg_err_i          (cfg_err),
    .fail_count_i       (fail_count),
    .tb_i               (tb),
    .cs_status_i        (cs_status),
    .cs_reading_i       (cs_reading),
    .corr_fail_i        (corr_fail),
    .slot_result_i      (slot_result),
    .slot_result_valid_i(slot_result_valid && slot_result_ready),
    .dec_idle_i         ({dec_evt[ChB].idle, dec_evt[ChA].idle}),
    .enc_underrun_i     (enc_underrun),
    .lock_late_i        (lock_late),
    .mh_evt_i           (mh_evt),
    .init_busy_i        (init_busy),
    .inject_done_i      (inject_done),
    .ecc_ctrl_o         (ecc_ctrl),
    .poc_evt_i          (poc_evt),
    .mem_status_i       (mem_status),
    .bg_evt_i           (bg_evt),
    .mts_pending_o      (mts_pending),
    .mts_sent_i         (mts_sent),
    .mts_rx_i           (mts_rx),
    .rbus_req_o         (rbus_req),
    .rbus_rsp_i         (rbus_rsp),
    .gd_rbus_req_o      (gd_rbus_req),
    .gd_rbus_rsp_i      (gd_rbus_rsp),
    .irq_o              (irq_o)
  );

  // Hold a READY command until the media access has derived its dynamic segment values
  always_comb begin
    poc_cmd_valid = cmd_valid;
    poc_cmd       = cmd;
    if (cmd_valid && cmd == CMD_READY && !dyn_cfg_ready) begin
      poc_cmd_valid = 1'b0;
    end else if (!cmd_valid && ready_held_q && dyn_cfg_ready) begin
      poc_cmd_valid = 1'b1;
      poc_cmd       = CMD_READY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ready_held_q <= 1'b0;
    end else begin
      ready_held_q <= (ready_held_q || (cmd_valid && cmd == CMD_READY)) &&
          !(poc_cmd_valid && poc_cmd == CMD_READY);
    end
  end

  `STG_ASSERT_CLK(dyn_cfg_ready_outside_config, clk_i, rst_n,
                  poc.state != POC_CONFIG |-> dyn_cfg_ready)

  // Protocol operation control
  stg_poc u_poc (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n),
    .cfg_i       (cfg),
    .cmd_valid_i (poc_cmd_valid),
    .cmd_i       (poc_cmd),
    .tb_i        (tb),
    .dec_evt_i   (dec_evt),
    .frame_evt_i (frame_evt),
    .corr_ok_i   (corr_ok),
    .corr_fail_i (corr_fail),
    .minority_i  (minority),
    .majority_i  (majority),
    .init_busy_i (init_busy),
    .poc_o       (poc),
    .poc_evt_o   (poc_evt),
    .wus_mute_o  (wus_mute),
    .tb_init_o   (tb_init),
    .cmd_refused_o(cmd_refused),
    .cfg_err_o   (cfg_err),
    .fail_count_o(fail_count)
  );

  // Time base
  stg_time_base u_time_base (
    .clk_i (clk_i),
    .rst_n_i(rst_n),
    .cfg_i (cfg),
    .poc_i (poc),
    .init_i(tb_init),
    .corr_i(corr),
    .tb_o  (tb)
  );

  // Clock synchronization
  stg_clock_sync u_clock_sync (
    .clk_i      (clk_i),
    .rst_n_i    (rst_n),
    .cfg_i      (cfg),
    .tb_i       (tb),
    .poc_i      (poc),
    .sync_evt_i (sync_evt),
    .sync_started_i(sync_started),
    .corr_o     (corr),
    .corr_ok_o  (corr_ok),
    .corr_fail_o(corr_fail),
    .status_o   (cs_status),
    .reading_o  (cs_reading)
  );

  // Channel decoders and encoders
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    stg_chan_dec u_dec (
      .clk_i  (clk_i),
      .rst_n_i(rst_n),
      .cfg_i  (cfg),
      .utick_i(tb.utick),
      .stamp_i(tb.stamp),
      .rxd_i  (rxd_i[ch]),
      .stretch_i(tb.running && tb.segment == SEG_DYNAMIC),
      .evt_o  (dec_evt[ch])
    );

    stg_chan_enc u_enc (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n),
      .cfg_i      (cfg),
      .utick_i    (tb.utick),
      .tx_req_i   (tx_req[ch]),
      .tx_go_i    (tx_go[ch]),
      .cas_go_i   (cas_go[ch]),
      .wus_go_i   (wus_go[ch] && cfg.wakeup_channel == 1'(ch)),
      .wus_stop_i (wus_mute),
      .minislot_ap_i(minislot_ap),
      .minislot_off_i(minislot_off),
      .vector_i   (tx_vector),
      .fetch_req_o(fetch_req[ch]),
      .fetch_rsp_i(fetch_rsp[ch]),
      .txd_o      (txd_o[ch]),
      .txen_n_o   (txen_n_o[ch]),
      .busy_o     (enc_busy[ch]),
      .done_o     (enc_done[ch]),
      .underrun_o (enc_underrun[ch]),
      .crc_inverted_o(enc_crc_inverted[ch])
    );

    assign enc_fetch[ch] = fetch_req[ch].valid;
  end

  // Frame processing
  stg_frame_proc u_frame_proc (
    .clk_i              (clk_i),
    .rst_n_i            (rst_n),
    .cfg_i              (cfg),
    .tb_i               (tb),
    .poc_i              (poc),
    .dec_evt_i          (dec_evt),
    .own_tx_i           (own_tx),
    .own_crc_inverted_i (enc_crc_inverted),
    .dyn_slot_i         (dyn_slot),
    .tbuf_wr_o          (tbuf_wr),
    .slot_result_o      (slot_result),
    .slot_result_valid_o(slot_result_valid),
    .slot_result_ready_i(slot_result_ready),
    .sync_evt_o         (sync_evt),
    .frame_evt_o        (frame_evt),
    .mts_rx_o           (mts_rx)
  );

  // Media access
  stg_media_access u_media_access (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n),
    .cfg_i       (cfg),
    .tb_i        (tb),
    .poc_i       (poc),
    .dec_evt_i   (dec_evt),
    .mem_flag_i  (mem_flag),
    .match_req_o (match_req),
    .match_ready_i(match_ready),
    .match_rsp_i (match_rsp),
    .tx_release_o(tx_release),
    .tx_req_o    (tx_req),
    .tx_go_o     (tx_go),
    .cas_go_o    (cas_go),
    .wus_go_o    (wus_go),
    .minislot_ap_o(minislot_ap),
    .minislot_off_o(minislot_off),
    .enc_busy_i  (enc_busy),
    .enc_done_i  (enc_done),
    .enc_fetch_i (enc_fetch),
    .own_tx_o    (own_tx),
    .sync_started_o(sync_started),
    .lock_late_o (lock_late),
    .dyn_slot_o  (dyn_slot),
    .dyn_evt_o   (dyn_evt),
    .mts_pending_i(mts_pending),
    .mts_sent_o  (mts_sent),
    .cfg_ready_o (dyn_cfg_ready)
  );

  // Message handler
  stg_msg_handler #(
    .Buffers(MsgBuffers)
  ) u_msg_handler (
    .clk_i              (clk_i),
    .rst_n_i            (rst_n),
    .poc_i              (poc),
    .rbus_req_i         (rbus_req),
    .rbus_rsp_o         (rbus_rsp),
    .match_req_i        (match_req),
    .match_ready_o      (match_ready),
    .match_rsp_o        (match_rsp),
    .tx_release_i       (tx_release),
    .fetch_req_i        (fetch_req),
    .fetch_rsp_o        (fetch_rsp),
    .tbuf_wr_i          (tbuf_wr),
    .slot_result_i      (slot_result),
    .slot_result_valid_i(slot_result_valid),
    .slot_result_ready_o(slot_result_ready),
    .dyn_evt_i          (dyn_evt),
    .ecc_ctrl_i         (ecc_ctrl),
    .inject_done_o      (inject_done),
    .init_busy_o        (init_busy),
    .evt_o              (mh_evt)
  );

  // Membership and clique avoidance
  stg_membership u_membership (
    .clk_i      (clk_i),
    .rst_n_i    (rst_n),
    .cfg_i         (cfg),
    .member_slots_i(member_slots),
    .tb_i          (tb),
    .poc_i         (poc),
    .frame_evt_i   (frame_evt),
    .tx_vector_o(tx_vector),
    .mem_flag_o (mem_flag),
    .minority_o (minority),
    .majority_o (majority),
    .status_o   (mem_status)
  );

  // Local bus guardian on its own clock
  stg_guardian u_guardian (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n),
    .bg_clk_i     (bg_clk_i),
    .bg_rst_n_i   (bg_rst_n_i),
    .rbus_req_i   (gd_rbus_req),
    .rbus_rsp_o   (gd_rbus_rsp),
    .cycle_start_i(tb.cycle_start),
    .txen_n_i     (txen_n_o),
    .rxd_i        (rxd_i),
    .bgen_n_o     (bgen_n_o),
    .evt_o        (bg_evt)
  );

endmodule
