// Guardian enables against the configured windows

module guardian_enable_check
  import stg_pkg::*;
  import stg_guardian_pkg::*;
#(
    parameter int unsigned SlotTicks = 24
) (
    input logic                   clk_i,
    input logic                   arm_i,
    input logic                   take_i,
    input logic [     CycleW-1:0] take_cycle_i,
    input logic                   rate_mark_i,
    input logic [NumChannels-1:0] txen_n_i,
    input logic [NumChannels-1:0] idle_i,
    input logic [NumChannels-1:0] low_i,
    input logic [NumChannels-1:0] edge_i,
    input stg_gd_header_t [NumChannels-1:0] header_i,
    input logic [NumChannels-1:0] clear_stuck_i,
    input logic [NumChannels-1:0] clear_babble_i,
    input logic [           31:0] table_word_i,
    input logic [    GdSlotW-1:0] key_slot_i,
    input logic [NumChannels-1:0] dyn_perm_i,
    input logic [NumChannels-1:0] symbol_perm_i
);

  // Small schedule in guardian ticks: 2 static slots with the owner window from tick 2 to 2 ticks
  // before the slot end and the shadow window from tick 4, then 2 ticks dynamic, 2 ticks symbol
  // window and 2 ticks NIT. The rate interval is cut to 4 ticks and the frame offset to 2 so that
  // every state is reached within the depth of the proof.
  localparam int unsigned Ticks = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned OwnerOpen = 2;
  localparam int unsigned ShadowOpen = 4;
  localparam int unsigned WindowClose = SlotTicks - 2;
  localparam int unsigned DynTicks = 2;
  localparam int unsigned SymbolTicks = 2;
  localparam int unsigned RestTicks = 6;
  localparam int unsigned CycleTicks = Slots * SlotTicks + RestTicks;
  localparam int unsigned Tolerance = 1;
  localparam int unsigned RateTicks = 4;
  localparam int unsigned FrameOffset = 2;
  // A monitor decodes a header at most this many ticks after the frame's first byte-start edge,
  // which keeps a frame's position inside its slot as whole frames are in real schedules
  localparam int unsigned HeaderTicks = 2;

  // Hold reset for the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Fixed configuration and permission table, chosen freely once
  logic [31:0] table_q;
  logic [GdSlotW-1:0] key_slot_q;
  logic [NumChannels-1:0] dyn_perm_q;
  logic [NumChannels-1:0] symbol_perm_q;

  always_ff @(posedge clk_i) begin
    table_q <= table_word_i;
    key_slot_q <= key_slot_i;
    dyn_perm_q <= dyn_perm_i;
    symbol_perm_q <= symbol_perm_i;
  end

  always_comb begin
    if (started_q) begin
      assume (table_word_i == table_q);
      assume (key_slot_i == key_slot_q);
      assume (dyn_perm_i == dyn_perm_q);
      assume (symbol_perm_i == symbol_perm_q);
    end
    assume (key_slot_i >= GdSlotW'(1) && key_slot_i <= GdSlotW'(Slots));
  end

  stg_gd_cfg_t cfg;
  stg_gd_derived_t derived;

  always_comb begin
    cfg = '0;
    cfg.rate = RATE_10M;
    cfg.tss_len = 4'd3;
    cfg.ticks_per_mt = 7'(Ticks);
    cfg.cycle_len = MtCycleW'(CycleTicks / Ticks);
    cfg.static_slots = GdSlotW'(Slots);
    cfg.slot_len = SlotLenW'(SlotTicks / Ticks);
    cfg.dyn_perm = dyn_perm_i;
    cfg.symbol_perm = symbol_perm_i;
    cfg.key_slot = key_slot_i;
    cfg.listen_timeout = 16'd1;
    cfg.stuck_limit = 16'd8;
    cfg.babble_limit = 16'd8;
    cfg.tolerance = 16'(Tolerance);
    derived = '0;
    derived.slot_ticks = SlotPosW'(SlotTicks);
    derived.owner_open = SlotPosW'(OwnerOpen);
    derived.window_close = SlotPosW'(WindowClose);
    derived.shadow_open = SlotPosW'(ShadowOpen);
    derived.frame_offset = SlotPosW'(FrameOffset);
    derived.rest_len = PosW'(RestTicks);
    derived.overdue_at = PosW'(RestTicks + Tolerance);
    derived.dyn_end = PosW'(DynTicks);
    derived.symbol_end = PosW'(DynTicks + SymbolTicks);
    derived.cycle_ticks = TickW'(CycleTicks);
    derived.rate_nominal = TickW'(RateTicks);
    derived.rate_bound = TickW'(1);
    derived.cycle_bound = TickW'(1);
    derived.startup_ticks = TimerW'(8);
  end

  // Headers only shortly after their edge
  logic [NumChannels-1:0][1:0] since_edge_q;

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!started_q) since_edge_q[ch] <= '1;
      else if (edge_i[ch]) since_edge_q[ch] <= '0;
      else if (since_edge_q[ch] != '1) since_edge_q[ch] <= since_edge_q[ch] + 1'b1;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (header_i[ch].valid) assume (since_edge_q[ch] < 2'(HeaderTicks));
    end
  end

  // Armed from the first accepted arm on
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!started_q) armed_q <= 1'b0;
    else if (arm_i) armed_q <= 1'b1;
  end

  // Slot table read port with one clock of latency
  logic table_en;
  logic [TableRamAddrW-1:0] table_addr;
  logic [31:0] table_rdata_q;

  always_ff @(posedge clk_i) begin
    if (table_en) table_rdata_q <= (table_addr == '0) ? table_q : '0;
  end

  // Watch, time base, synchronization and windows, with the bus monitor outputs free
  logic [NumChannels-1:0] idle;
  logic [NumChannels-1:0] low;
  logic [NumChannels-1:0] frame_edge;
  stg_gd_header_t [NumChannels-1:0] header;

  assign idle = idle_i;
  assign low = low_i;
  assign frame_edge = edge_i;
  assign header = header_i;

  logic restart_idle;
  logic both_idle;
  logic listen_done;
  logic listen_twice;
  logic [NumChannels-1:0] stuck;
  logic [NumChannels-1:0] babble;
  logic [NumChannels-1:0] stuck_set;
  logic [NumChannels-1:0] babble_set;

  stg_guardian_watch u_watch (
      .clk_i         (clk_i),
      .rst_n_i       (started_q),
      .cfg_i         (cfg),
      .armed_i       (armed_q),
      .idle_i        (idle),
      .low_i         (low),
      .txen_n_i      (txen_n_i),
      .clear_stuck_i (clear_stuck_i),
      .clear_babble_i(clear_babble_i),
      .restart_idle_i(restart_idle),
      .both_idle_o   (both_idle),
      .listen_done_o (listen_done),
      .listen_twice_o(listen_twice),
      .stuck_o       (stuck),
      .babble_o      (babble),
      .stuck_set_o   (stuck_set),
      .babble_set_o  (babble_set)
  );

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
  logic rate_known;
  logic [TickW-1:0] measured;
  logic [TickW-1:0] rate;
  logic [GdStampW-1:0] stamp;

  stg_guardian_time u_time (
      .clk_i        (clk_i),
      .rst_n_i      (started_q),
      .cfg_i        (cfg),
      .derived_i    (derived),
      .armed_i      (armed_q),
      .rate_mark_i  (rate_mark_i),
      .take_i       (take_i),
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
      .table_en_o   (table_en),
      .table_addr_o (table_addr),
      .table_rdata_i(table_rdata_q)
  );

  stg_bg_state_e state;
  logic startup_open;
  logic violation;
  logic [15:0] violations;
  logic [NumChannels-1:0] bgen_n;

  stg_guardian_sync u_sync (
      .clk_i         (clk_i),
      .rst_n_i       (started_q),
      .cfg_i         (cfg),
      .derived_i     (derived),
      .arm_i         (arm_i && !armed_q),
      .take_i        (take_i),
      .take_cycle_i  (take_cycle_i),
      .pos_i         (pos),
      .stamp_i       (stamp),
      .error_i       (error),
      .overdue_i     (overdue),
      .rate_known_i  (rate_known),
      .edge_i        (frame_pos),
      .header_i      (header),
      .txen_n_i      (txen_n_i),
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
      .violation_o   (violation),
      .violations_o  (violations)
  );

  stg_guardian_window u_window (
      .clk_i         (clk_i),
      .rst_n_i       (started_q),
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
      .babble_i      (babble),
      .bgen_n_o      (bgen_n)
  );

  // Configured window of each channel at the guardian's slot and position, from the table
  logic [NumChannels-1:0] permitted;
  logic [NumChannels-1:0] permitted_q1;
  logic [NumChannels-1:0] permitted_q2;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic [1:0] code;
      logic owner;
      logic shadow;
      logic segment;
      unique case (pos.slot)
        GdSlotW'(1): code = table_q[2*ch+:2];
        GdSlotW'(2): code = table_q[4+2*ch+:2];
        default: code = BG_SLOT_CLOSED;
      endcase
      owner = pos.running && pos.in_static && code == BG_SLOT_OWNER &&
          pos.slot_pos >= SlotPosW'(OwnerOpen) && pos.slot_pos < SlotPosW'(WindowClose);
      shadow = pos.running && pos.in_static && code == BG_SLOT_SHADOW &&
          pos.slot_pos >= SlotPosW'(ShadowOpen) && pos.slot_pos < SlotPosW'(WindowClose);
      segment = pos.running && !pos.in_static &&
          ((dyn_perm_q[ch] && pos.rest_pos < PosW'(DynTicks)) ||
           (symbol_perm_q[ch] && pos.rest_pos >= PosW'(DynTicks) &&
            pos.rest_pos < PosW'(DynTicks + SymbolTicks)));
      permitted[ch] = state == BG_UNSYNC ||
          (state == BG_SYNC && (owner || shadow || segment)) ||
          (state == BG_PROVISIONAL && owner && pos.slot == key_slot_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      permitted_q1 <= '0;
      permitted_q2 <= '0;
    end else begin
      permitted_q1 <= permitted;
      permitted_q2 <= permitted_q1;
    end
  end

  // An enable only two ticks after a configured window or the startup window in UNSYNC
  logic [NumChannels-1:0] enable_in_window;

  assign enable_in_window = bgen_n | permitted_q2;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      assert (enable_in_window[0]);
      assert (enable_in_window[1]);
    end
  end

  // Reach an enable in a static window in SYNC and in PROVISIONAL, and in the dynamic segment
  always_ff @(posedge clk_i) begin
    if (started_q) begin
      cover (!bgen_n[0] && state == BG_SYNC && pos.in_static);
      cover (!bgen_n[1] && state == BG_PROVISIONAL);
      cover (!bgen_n[0] && state == BG_SYNC && !pos.in_static);
    end
  end

endmodule
