// Local bus guardian

module stg_guardian
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  logic                            bg_clk_i,
    input  logic                            bg_rst_n_i,
    input  stg_rbus_req_t                   rbus_req_i,
    output stg_rbus_rsp_t                   rbus_rsp_o,
    input  logic                            cycle_start_i,
    input  logic          [     CycleW-1:0] cycle_i,
    input  logic          [NumChannels-1:0] txen_n_i,
    input  logic          [NumChannels-1:0] rxd_i,
    output logic          [NumChannels-1:0] bgen_n_o,
    output stg_bg_evt_t                     evt_o
);

  `include "stg_assert.svh"

  localparam int unsigned ReqW = 1 + RegWordW + 32 + 4;
  localparam int unsigned RspW = 1 + 32;
  localparam logic [RateMarkW-1:0] RateMarkLast = RateMarkW'(RateMarkClocks - 1);

  typedef enum logic [1:0] {
    BridgeIdle,
    BridgeWait,
    BridgeDone
  } bridge_e;

  // Guardian domain reset
  logic bg_rst_n;

  stg_rst_sync u_bg_rst_sync (
      .clk_i  (bg_clk_i),
      .rst_n_i(bg_rst_n_i),
      .rst_n_o(bg_rst_n)
  );

  // Register bridge resets, taken by either domain's reset so that no stale transfer survives
  // A reset synchronizer catches a pulse of any width, and a bit synchronizer behind it asserts
  // the bridge reset on a clock edge. The registers behind the bridge hold their request in
  // flops of this reset, which feed flops that only the domain reset clears, and an
  // asynchronous assertion could leave one of those half written.
  logic bridge_rst_async_n;
  logic bg_bridge_rst_async_n;
  logic bridge_rst_n;
  logic bg_bridge_rst_n;
  logic bridge_up;

  stg_rst_sync u_bridge_rst_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i && bg_rst_n_i),
      .rst_n_o(bridge_rst_async_n)
  );

  stg_sync u_sync_bridge_rst (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (bridge_rst_async_n),
      .q_o    (bridge_rst_n)
  );

  stg_rst_sync u_bg_bridge_rst_sync (
      .clk_i  (bg_clk_i),
      .rst_n_i(bg_rst_n_i && rst_n_i),
      .rst_n_o(bg_bridge_rst_async_n)
  );

  stg_sync u_sync_bg_bridge_rst (
      .clk_i  (bg_clk_i),
      .rst_n_i(bg_rst_n),
      .d_i    (bg_bridge_rst_async_n),
      .q_o    (bg_bridge_rst_n)
  );

  stg_sync u_sync_bridge_up (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (bridge_rst_n),
      .q_o    (bridge_up)
  );

  // Tell the engine side whether the guardian domain is out of reset
  // The synchronizer starts at 1 after an engine reset, so that an access in the first cycles
  // waits for the bridge instead of being refused while the guardian runs.
  logic bg_alive_q;
  logic bg_up;

  always_ff @(posedge bg_clk_i or negedge bg_rst_n) begin
    if (!bg_rst_n) begin
      bg_alive_q <= 1'b0;
    end else begin
      bg_alive_q <= 1'b1;
    end
  end

  stg_sync #(
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_sync_bg_up (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (bg_alive_q),
      .q_o    (bg_up)
  );

  // Rate marks every 1,024 nominal macroticks of the engine
  logic [RateMarkW-1:0] mark_count_q;
  logic rate_mark;

  assign rate_mark = (mark_count_q == RateMarkLast);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mark_count_q <= '0;
    end else if (rate_mark) begin
      mark_count_q <= '0;
    end else begin
      mark_count_q <= mark_count_q + 1'b1;
    end
  end

  // Carry the engine's events and enables across
  logic bg_rate_mark;
  logic bg_take;
  logic [NumChannels-1:0] bg_txen_n;

  stg_guardian_pulse u_pulse_rate (
      .src_clk_i  (clk_i),
      .src_rst_n_i(rst_n_i),
      .src_pulse_i(rate_mark),
      .dst_clk_i  (bg_clk_i),
      .dst_rst_n_i(bg_rst_n),
      .dst_pulse_o(bg_rate_mark)
  );

  stg_guardian_pulse u_pulse_cycle (
      .src_clk_i  (clk_i),
      .src_rst_n_i(rst_n_i),
      .src_pulse_i(cycle_start_i),
      .dst_clk_i  (bg_clk_i),
      .dst_rst_n_i(bg_rst_n),
      .dst_pulse_o(bg_take)
  );

  // Carry the count of the cycle that starts as data of the cycle start crossing
  // The register is loaded with the strobe and then holds for a whole cycle, so it has settled
  // long before the synchronized strobe samples it. It is kept out of reset, like the data of a
  // handshake, so that an engine reset cannot change it under a strobe in flight.
  logic [CycleW-1:0] start_cycle_q;
  logic [CycleW-1:0] bg_take_cycle_q;

  always_ff @(posedge clk_i) begin
    if (cycle_start_i) begin
      start_cycle_q <= cycle_i;
    end
  end

  always_ff @(posedge bg_clk_i or negedge bg_rst_n) begin
    if (!bg_rst_n) begin
      bg_take_cycle_q <= '0;
    end else if (bg_take) begin
      bg_take_cycle_q <= start_cycle_q;
    end
  end

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_txen
    stg_sync #(
        .Stages    (2),
        .ResetValue(1'b1)
    ) u_sync_txen (
        .clk_i  (bg_clk_i),
        .rst_n_i(bg_rst_n),
        .d_i    (txen_n_i[ch]),
        .q_o    (bg_txen_n[ch])
    );
  end

  // Register accesses through a handshake each way
  bridge_e bridge_q;
  stg_rbus_rsp_t rsp_q;
  logic req_src_valid;
  logic req_src_ready;
  logic bg_req_valid;
  logic [ReqW-1:0] bg_req_data;
  logic bg_rsp_valid;
  logic bg_rsp_ready;
  logic [RspW-1:0] bg_rsp_data;
  logic rsp_dst_valid;
  logic [RspW-1:0] rsp_dst_data;

  // Launch a request only when it is not answered SLVERR at once, or the guardian would later
  // execute an access that was refused and answer it in place of the next one
  assign req_src_valid = (bridge_q == BridgeIdle) && rbus_req_i.valid && bridge_up && bg_up;

  stg_cdc_handshake #(
      .Width(ReqW)
  ) u_req_cdc (
      .src_clk_i  (clk_i),
      .src_rst_n_i(bridge_rst_n),
      .src_valid_i(req_src_valid),
      .src_ready_o(req_src_ready),
      .src_data_i ({rbus_req_i.write, rbus_req_i.addr[9:2], rbus_req_i.wdata, rbus_req_i.wstrb}),
      .dst_clk_i  (bg_clk_i),
      .dst_rst_n_i(bg_bridge_rst_n),
      .dst_valid_o(bg_req_valid),
      .dst_data_o (bg_req_data)
  );

  stg_cdc_handshake #(
      .Width(RspW)
  ) u_rsp_cdc (
      .src_clk_i  (bg_clk_i),
      .src_rst_n_i(bg_bridge_rst_n),
      .src_valid_i(bg_rsp_valid),
      .src_ready_o(bg_rsp_ready),
      .src_data_i (bg_rsp_data),
      .dst_clk_i  (clk_i),
      .dst_rst_n_i(bridge_rst_n),
      .dst_valid_o(rsp_dst_valid),
      .dst_data_o (rsp_dst_data)
  );

  // Answer SLVERR while the guardian domain is in reset, and wait while the bridge starts
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bridge_q <= BridgeIdle;
      rsp_q    <= '0;
    end else begin
      rsp_q.valid <= 1'b0;
      unique case (bridge_q)
        BridgeIdle: begin
          if (rbus_req_i.valid && !bg_up) begin
            rsp_q    <= '{valid: 1'b1, err: 1'b1, rdata: '0};
            bridge_q <= BridgeDone;
          end else if (req_src_valid && req_src_ready) begin
            bridge_q <= BridgeWait;
          end
        end
        BridgeWait: begin
          if (rsp_dst_valid) begin
            rsp_q    <= '{valid: 1'b1, err: rsp_dst_data[RspW-1], rdata: rsp_dst_data[31:0]};
            bridge_q <= BridgeDone;
          end else if (!bg_up || !bridge_up) begin
            rsp_q    <= '{valid: 1'b1, err: 1'b1, rdata: '0};
            bridge_q <= BridgeDone;
          end
        end
        BridgeDone: bridge_q <= BridgeIdle;
        default: bridge_q <= BridgeIdle;
      endcase
    end
  end

  assign rbus_rsp_o = rsp_q;

  // Registers and slot table
  stg_gd_cfg_t cfg;
  stg_gd_derived_t derived;
  logic armed;
  logic arm;
  logic [NumChannels-1:0] clear_stuck;
  logic [NumChannels-1:0] clear_babble;
  logic table_a_en;
  logic table_a_we;
  logic [TableRamAddrW-1:0] table_a_addr;
  logic [31:0] table_a_wdata;
  logic [31:0] table_a_rdata;
  logic table_b_en;
  logic [TableRamAddrW-1:0] table_b_addr;
  logic [31:0] table_b_rdata;
  stg_bg_state_e state;
  logic [NumChannels-1:0] stuck;
  logic [NumChannels-1:0] babble;
  logic [NumChannels-1:0] stuck_set;
  logic [NumChannels-1:0] babble_set;
  logic startup_open;
  logic rate_known;
  logic [15:0] violations;
  logic violation;
  logic [TickW-1:0] measured;
  logic [TickW-1:0] rate;

  stg_guardian_regs u_regs (
      .clk_i         (bg_clk_i),
      .rst_n_i       (bg_rst_n),
      .bridge_rst_n_i(bg_bridge_rst_n),
      .req_valid_i   (bg_req_valid),
      .req_data_i    (bg_req_data),
      .rsp_valid_o   (bg_rsp_valid),
      .rsp_ready_i   (bg_rsp_ready),
      .rsp_data_o    (bg_rsp_data),
      .state_i       (state),
      .stuck_i       (stuck),
      .babble_i      (babble),
      .startup_open_i(startup_open),
      .rate_known_i  (rate_known),
      .violations_i  (violations),
      .measured_i    (measured),
      .rate_i        (rate),
      .cfg_o         (cfg),
      .derived_o     (derived),
      .armed_o       (armed),
      .arm_o         (arm),
      .clear_stuck_o (clear_stuck),
      .clear_babble_o(clear_babble),
      .table_en_o    (table_a_en),
      .table_we_o    (table_a_we),
      .table_addr_o  (table_a_addr),
      .table_wdata_o (table_a_wdata),
      .table_rdata_i (table_a_rdata)
  );

  stg_ram_2p #(
      .Depth(TableRamWords),
      .Width(32)
  ) u_table (
      .clk_i    (bg_clk_i),
      .a_en_i   (table_a_en),
      .a_we_i   (table_a_we),
      .a_addr_i (table_a_addr),
      .a_wdata_i(table_a_wdata),
      .a_rdata_o(table_a_rdata),
      .b_en_i   (table_b_en),
      .b_we_i   (1'b0),
      .b_addr_i (table_b_addr),
      .b_wdata_i('0),
      .b_rdata_o(table_b_rdata)
  );

  // Bus monitors
  logic [NumChannels-1:0] idle;
  logic [NumChannels-1:0] low;
  logic [NumChannels-1:0] frame_edge;
  stg_gd_header_t [NumChannels-1:0] header;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_mon
    stg_guardian_mon u_mon (
        .clk_i    (bg_clk_i),
        .rst_n_i  (bg_rst_n),
        .rate_i   (cfg.rate),
        .tss_len_i(cfg.tss_len),
        .rxd_i    (rxd_i[ch]),
        .idle_o   (idle[ch]),
        .low_o    (low[ch]),
        .edge_o   (frame_edge[ch]),
        .header_o (header[ch])
    );
  end

  // Idle timer, stuck and babbling channels
  logic restart_idle;
  logic both_idle;
  logic listen_done;
  logic listen_twice;

  stg_guardian_watch u_watch (
      .clk_i         (bg_clk_i),
      .rst_n_i       (bg_rst_n),
      .cfg_i         (cfg),
      .listen_open_i (derived.listen_open),
      .armed_i       (armed),
      .idle_i        (idle),
      .low_i         (low),
      .txen_n_i      (bg_txen_n),
      .clear_stuck_i (clear_stuck),
      .clear_babble_i(clear_babble),
      .restart_idle_i(restart_idle),
      .both_idle_o   (both_idle),
      .listen_done_o (listen_done),
      .listen_twice_o(listen_twice),
      .stuck_o       (stuck),
      .babble_o      (babble),
      .stuck_set_o   (stuck_set),
      .babble_set_o  (babble_set)
  );

  // Time base
  logic restart;
  logic measure;
  logic load;
  logic load_ch;
  logic [GdSlotW-1:0] load_slot;
  logic stop;
  logic run;
  stg_gd_edge_t [NumChannels-1:0] frame_pos;
  stg_gd_pos_t pos;
  logic [ErrW-1:0] error;
  logic overdue;
  logic [GdStampW-1:0] stamp;

  stg_guardian_time u_time (
      .clk_i        (bg_clk_i),
      .rst_n_i      (bg_rst_n),
      .cfg_i        (cfg),
      .derived_i    (derived),
      .armed_i      (armed),
      .rate_mark_i  (bg_rate_mark),
      .take_i       (bg_take),
      .restart_i    (restart),
      .measure_i    (measure),
      .load_i       (load),
      .load_ch_i    (load_ch),
      .load_slot_i  (load_slot),
      .stop_i       (stop),
      .run_i        (run),
      .edge_i       (frame_edge),
      .edge_o       (frame_pos),
      .pos_o        (pos),
      .error_o      (error),
      .overdue_o    (overdue),
      .rate_known_o (rate_known),
      .stamp_o      (stamp),
      .measured_o   (measured),
      .rate_o       (rate),
      .table_en_o   (table_b_en),
      .table_addr_o (table_b_addr),
      .table_rdata_i(table_b_rdata)
  );

  // Synchronization and cycle start check
  logic [NumChannels-1:0] bgen_n;
  logic [NumChannels-1:0] cut;

  stg_guardian_sync u_sync (
      .clk_i         (bg_clk_i),
      .rst_n_i       (bg_rst_n),
      .cfg_i         (cfg),
      .derived_i     (derived),
      .arm_i         (arm),
      .take_i        (bg_take),
      .take_cycle_i  (bg_take_cycle_q),
      .pos_i         (pos),
      .stamp_i       (stamp),
      .error_i       (error),
      .overdue_i     (overdue),
      .rate_known_i  (rate_known),
      .edge_i        (frame_pos),
      .header_i      (header),
      .txen_n_i      (bg_txen_n),
      .bgen_n_i      (bgen_n),
      .both_idle_i   (both_idle),
      .listen_done_i (listen_done),
      .listen_twice_i(listen_twice),
      .state_o       (state),
      .restart_o     (restart),
      .measure_o     (measure),
      .load_o        (load),
      .load_ch_o     (load_ch),
      .load_slot_o   (load_slot),
      .stop_o        (stop),
      .run_o         (run),
      .blocking_o    (restart_idle),
      .startup_open_o(startup_open),
      .cut_o         (cut),
      .violation_o   (violation),
      .violations_o  (violations)
  );

  // Windows and enables, closed on a babbling channel and after an own frame off the schedule
  logic [NumChannels-1:0] closed;

  assign closed = babble | cut;

  stg_guardian_window u_window (
      .clk_i         (bg_clk_i),
      .rst_n_i       (bg_rst_n),
      .state_i       (state),
      .pos_i         (pos),
      .key_slot_i    (cfg.key_slot),
      .dyn_perm_i    (cfg.dyn_perm),
      .symbol_perm_i (cfg.symbol_perm),
      .owner_open_i  (derived.owner_open),
      .shadow_open_i (derived.shadow_open),
      .window_close_i(derived.window_close),
      .dyn_end_i     (derived.dyn_end),
      .symbol_end_i  (derived.symbol_end),
      .idle_i        (idle),
      .startup_open_i(startup_open),
      .babble_i      (closed),
      .bgen_n_o      (bgen_n)
  );

  assign bgen_n_o = bgen_n;

  // Events back to the engine domain
  logic [4:0] bg_events;
  logic [4:0] events;

  assign bg_events = {violation, stuck_set, babble_set};

  for (genvar i = 0; i < 5; i++) begin : g_evt
    stg_guardian_pulse u_pulse_evt (
        .src_clk_i  (bg_clk_i),
        .src_rst_n_i(bg_rst_n),
        .src_pulse_i(bg_events[i]),
        .dst_clk_i  (clk_i),
        .dst_rst_n_i(rst_n_i),
        .dst_pulse_o(events[i])
    );
  end

  assign evt_o.violation = events[4];
  assign evt_o.stuck = events[3:2];
  assign evt_o.babble = events[1:0];

  // Bridge handshake
  `STG_ASSERT(response_once, rbus_rsp_o.valid |=> !rbus_rsp_o.valid)
  `STG_ASSERT(response_to_request, rbus_rsp_o.valid |-> rbus_req_i.valid)
  `STG_ASSERT(request_held, rbus_req_i.valid && !rbus_rsp_o.valid |=> rbus_req_i.valid)
  `STG_ASSERT(launch_only_waited, req_src_valid && req_src_ready |=> bridge_q == BridgeWait)
  // Check that the count has settled while the strobe passed the synchronizer
  `STG_ASSERT_CLK(start_cycle_stable, bg_clk_i, bg_rst_n && armed,
                  bg_take |-> $stable(start_cycle_q) && $past($stable(start_cycle_q)))
  // Check the enables in reset, evaluated also while reset is low
  `STG_ASSERT_CLK(enables_high_in_reset, bg_clk_i, 1'b1, !bg_rst_n ##1 !bg_rst_n |-> bgen_n_o == '1)

endmodule
