// Guardian synchronization and cycle start check

module stg_guardian_sync
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_n_i,
    input  stg_gd_cfg_t                       cfg_i,
    input  stg_gd_derived_t                   derived_i,
    input  logic                              arm_i,
    input  logic                              take_i,
    input  logic            [     CycleW-1:0] take_cycle_i,
    input  stg_gd_pos_t                       pos_i,
    input  logic            [   GdStampW-1:0] stamp_i,
    input  logic            [       ErrW-1:0] error_i,
    input  logic                              overdue_i,
    input  logic                              rate_known_i,
    input  stg_gd_edge_t    [NumChannels-1:0] edge_i,
    input  stg_gd_header_t  [NumChannels-1:0] header_i,
    input  logic            [NumChannels-1:0] txen_n_i,
    input  logic            [NumChannels-1:0] bgen_n_i,
    input  logic                              both_idle_i,
    input  logic                              listen_done_i,
    input  logic                              listen_twice_i,
    output stg_bg_state_e                     state_o,
    output logic                              restart_o,
    output logic                              measure_o,
    output logic                              load_o,
    output logic                              load_ch_o,
    output logic            [    GdSlotW-1:0] load_slot_o,
    output logic                              stop_o,
    output logic                              run_o,
    output logic                              blocking_o,
    output logic                              startup_open_o,
    output logic            [NumChannels-1:0] cut_o,
    output logic                              violation_o,
    output logic            [           15:0] violations_o
);

  `include "stg_assert.svh"

  // Each unit takes the fields it needs from the shared structures
  logic unused_fields;

  assign unused_fields = ^{cfg_i, derived_i, pos_i};

  localparam logic [GdDevW-1:0] DevMax = {1'b0, {(GdDevW - 1) {1'b1}}};
  localparam logic [GdDevW-1:0] DevMin = {1'b1, {(GdDevW - 1) {1'b0}}};

  typedef enum logic [1:0] {
    WinClosed,
    WinReady,
    WinRunning
  } startup_e;

  stg_bg_state_e state_q;
  stg_bg_state_e state_d;

  // Test a signed difference against the cycle tolerance
  function automatic logic within_tolerance(input logic signed [ErrW:0] value,
                                            input logic [15:0] tolerance);
    logic signed [ErrW:0] limit;
    limit = $signed({{(ErrW + 1 - 16) {1'b0}}, tolerance});
    return (value <= limit) && (value >= -limit);
  endfunction

  // Take the header of channel A first, and B one tick later when both come together
  stg_gd_header_t header_b_q;
  stg_gd_header_t header;
  logic header_ch;

  always_comb begin
    if (header_i[ChA].valid) begin
      header    = header_i[ChA];
      header_ch = 1'b0;
    end else if (header_b_q.valid) begin
      header    = header_b_q;
      header_ch = 1'b1;
    end else begin
      header    = header_i[ChB];
      header_ch = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      header_b_q <= '0;
    end else begin
      header_b_q <= header_i[ChB];
      header_b_q.valid <= header_i[ChA].valid && header_i[ChB].valid;
    end
  end

  // Judge a frame against the guardian's schedule
  stg_gd_edge_t edge_sel;
  logic own;
  logic synced;
  logic frame_in_static;
  logic slot_match;
  logic schedule_mismatch;
  logic [CycleW-1:0] cycle_q;
  logic [SlotPosW:0] deviation_wide;
  logic [GdDevW-1:0] deviation;

  assign edge_sel = edge_i[header_ch];
  assign own = !txen_n_i[header_ch] && !bgen_n_i[header_ch];
  assign synced = (state_q == BG_SYNC) || (state_q == BG_PROVISIONAL);
  assign frame_in_static = header.valid && synced && edge_sel.in_static;
  assign slot_match = header.slot_id == {1'b0, edge_sel.slot};
  assign schedule_mismatch = frame_in_static && (!slot_match || header.cycle != cycle_q);
  assign deviation_wide = {1'b0, edge_sel.pos} - {1'b0, derived_i.frame_offset};

  always_comb begin
    if (!deviation_wide[SlotPosW] && deviation_wide > (SlotPosW + 1)'(DevMax)) begin
      deviation = DevMax;
    end else if (deviation_wide[SlotPosW] &&
                 deviation_wide < {{(SlotPosW + 1 - GdDevW) {1'b1}}, DevMin}) begin
      deviation = DevMin;
    end else begin
      deviation = deviation_wide[GdDevW-1:0];
    end
  end

  // Deviations of the cycle
  logic [MaxDeviations-1:0][GdDevW-1:0] dev_q;
  logic [DevCountW-1:0] dev_count_q;
  logic [GdSlotW-1:0] dev_slot_q;
  logic dev_slot_valid_q;
  logic dev_write;
  logic startup_mark;

  // Cycle start decision, then a scan over the kept deviations one per tick
  logic take_new;
  logic take_q;
  logic [ErrW-1:0] take_error_q;
  logic take_static_q;
  logic take_running_q;
  logic scan_q;
  logic [DevCountW-1:0] scan_index_q;
  logic [DevCountW-1:0] agree_q;
  logic scan_agree;
  logic [DevCountW:0] agree_total;

  assign scan_agree = within_tolerance(
      $signed(
          {take_error_q[ErrW-1], take_error_q}
      ) - $signed(
          {{(ErrW + 1 - GdDevW) {dev_q[scan_index_q][GdDevW-1]}}, dev_q[scan_index_q]}
      ),
      cfg_i.tolerance
  );
  assign agree_total = {1'b0, agree_q} + (DevCountW + 1)'(scan_agree);

  assign dev_write = frame_in_static && !schedule_mismatch && header.sync && !own && !scan_q &&
      !(dev_slot_valid_q && dev_slot_q == edge_sel.slot) &&
      (dev_count_q < DevCountW'(MaxDeviations));
  assign startup_mark = frame_in_static && !schedule_mismatch && header.startup && !own;

  // Candidate from a sync frame while unsynchronized
  logic unsynced;
  logic candidate;

  assign unsynced = (state_q == BG_UNSYNC) || (state_q == BG_BLOCKED);
  assign candidate = header.valid && unsynced && header.sync && !own && header.slot_id != '0 &&
      header.slot_id <= {1'b0, cfg_i.static_slots};

  // Current and next candidate sets, kept only while a rate is known
  logic sets_held;
  logic sets_within;

  stg_guardian_sets u_sets (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .derived_i   (derived_i),
      .tolerance_i (cfg_i.tolerance),
      .stamp_i     (stamp_i),
      .enable_i    (unsynced && rate_known_i),
      .add_i       (candidate),
      .add_index_i (GdSlotW'(header.slot_id - 1'b1)),
      .add_age_i   (edge_sel.age),
      .add_cycle_i (header.cycle),
      .take_i      (take_new),
      .take_cycle_i(take_cycle_i),
      .held_o      (sets_held),
      .within_o    (sets_within)
  );

  // Startup window
  startup_e window_q;
  logic window_used_q;
  logic [TimerW-1:0] window_count_q;
  logic startup_open;

  assign startup_open = (window_q != WinClosed);

  // Decide the cycle start
  // While unsynchronized the check against the candidate sets takes two more ticks, so the
  // decision waits for it.
  logic [1:0] check_q;
  logic take_error_ok;
  logic accept_synced;
  logic accept_candidate;
  logic accept_unchecked;
  logic take_violation;
  logic scan_start;
  logic scan_last;
  logic check_start;
  logic check_last;

  assign take_error_ok = within_tolerance(
      $signed({take_error_q[ErrW-1], take_error_q}), cfg_i.tolerance
  );
  assign scan_last = scan_q && (scan_index_q + 1'b1 >= dev_count_q);
  assign check_last = check_q[1];
  assign take_new = take_i && !take_q && !scan_q && check_q == '0;

  always_comb begin
    accept_synced    = 1'b0;
    accept_candidate = 1'b0;
    accept_unchecked = 1'b0;
    take_violation   = 1'b0;
    scan_start       = 1'b0;
    check_start      = 1'b0;
    if (scan_last) begin
      if ({agree_total, 1'b0} > (DevCountW + 2)'(dev_count_q)) begin
        accept_synced = 1'b1;
      end else begin
        take_violation = 1'b1;
      end
    end else if (check_last) begin
      if (sets_within) begin
        accept_candidate = 1'b1;
      end else begin
        take_violation = 1'b1;
      end
    end else if (take_q && state_q != BG_UNARMED && !scan_q && check_q == '0) begin
      if (!rate_known_i) begin
        take_violation = 1'b1;
      end else if (synced) begin
        if (take_static_q || !take_running_q || !take_error_ok) begin
          take_violation = 1'b1;
        end else if (dev_count_q == '0) begin
          accept_synced = 1'b1;
        end else begin
          scan_start = 1'b1;
        end
      end else if (sets_held) begin
        check_start = 1'b1;
      end else if (state_q == BG_UNSYNC && startup_open) begin
        accept_unchecked = 1'b1;
      end else begin
        take_violation = 1'b1;
      end
    end
  end

  // Provisional run
  logic [2:0] prov_cycle_q;
  logic startup_seen_q;
  logic startup_prev_q;
  logic measure_valid_q;
  logic accept;
  logic overdue;
  logic stop;

  assign accept  = accept_synced || accept_candidate || accept_unchecked;
  assign overdue = overdue_i && !take_q && !scan_q && !take_i && check_q == '0;

  always_comb begin
    state_d = state_q;
    stop    = 1'b0;
    unique case (state_q)
      BG_UNARMED: begin
        if (arm_i) begin
          state_d = BG_UNSYNC;
        end
      end
      BG_UNSYNC, BG_BLOCKED: begin
        if (accept_candidate) begin
          state_d = BG_SYNC;
        end else if (accept_unchecked) begin
          state_d = BG_PROVISIONAL;
        end else if (overdue) begin
          stop = 1'b1;
        end else if (state_q == BG_BLOCKED && listen_twice_i) begin
          state_d = BG_UNSYNC;
        end
      end
      BG_PROVISIONAL: begin
        if (accept_synced && prov_cycle_q == 3'd3) begin
          if (startup_prev_q && startup_seen_q) begin
            state_d = BG_SYNC;
          end else begin
            state_d = BG_BLOCKED;
            stop    = 1'b1;
          end
        end else if (overdue) begin
          state_d = BG_BLOCKED;
          stop    = 1'b1;
        end
      end
      BG_SYNC: begin
        if (overdue) begin
          state_d = BG_UNSYNC;
          stop    = 1'b1;
        end
      end
      default: state_d = BG_UNARMED;
    endcase
  end

  assign restart_o = accept && !stop;
  assign measure_o = measure_valid_q && synced;
  assign load_o = candidate && !accept;
  assign load_ch_o = header_ch;
  assign load_slot_o = header.slot_id[GdSlotW-1:0];
  assign stop_o = stop;

  // End the run with its stop, so that the time base counts the next tick at the learned rate
  assign run_o = synced && !stop;

  // Entering BLOCKED restarts the idle timer, so only a fresh idle period unblocks
  assign blocking_o = (state_d == BG_BLOCKED) && (state_q != BG_BLOCKED);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q          <= BG_UNARMED;
      take_q           <= 1'b0;
      take_error_q     <= '0;
      take_static_q    <= 1'b0;
      take_running_q   <= 1'b0;
      check_q          <= '0;
      scan_q           <= 1'b0;
      scan_index_q     <= '0;
      agree_q          <= '0;
      dev_q            <= '0;
      dev_count_q      <= '0;
      dev_slot_q       <= '0;
      dev_slot_valid_q <= 1'b0;
      prov_cycle_q     <= '0;
      startup_seen_q   <= 1'b0;
      startup_prev_q   <= 1'b0;
      measure_valid_q  <= 1'b0;
    end else begin
      state_q <= state_d;

      // Snapshot the position at the cycle start
      take_q  <= take_new;
      if (take_new) begin
        take_error_q   <= error_i;
        take_static_q  <= pos_i.in_static;
        take_running_q <= pos_i.running;
      end

      // Wait for the check against the candidate sets
      check_q <= {check_q[0], check_start};

      // Scan the deviations
      if (scan_start) begin
        scan_q       <= 1'b1;
        scan_index_q <= '0;
        agree_q      <= '0;
      end else if (scan_q) begin
        scan_index_q <= scan_index_q + 1'b1;
        agree_q      <= agree_total[DevCountW-1:0];
        if (scan_last) begin
          scan_q <= 1'b0;
        end
      end

      // Keep the deviations and startup frames of the cycle
      if (accept || stop) begin
        dev_count_q      <= '0;
        dev_slot_valid_q <= 1'b0;
        startup_seen_q   <= 1'b0;
      end else begin
        if (dev_write) begin
          dev_q[dev_count_q] <= deviation;
          dev_count_q        <= dev_count_q + 1'b1;
          dev_slot_q         <= edge_sel.slot;
          dev_slot_valid_q   <= 1'b1;
        end
        if (startup_mark) begin
          startup_seen_q <= 1'b1;
        end
      end

      // Count the cycles of a provisional run
      if (accept_unchecked) begin
        prov_cycle_q   <= '0;
        startup_prev_q <= 1'b0;
      end else if (accept_synced && state_q == BG_PROVISIONAL) begin
        if (prov_cycle_q != 3'd3) begin
          prov_cycle_q <= prov_cycle_q + 1'b1;
        end
        if (prov_cycle_q == 3'd2) begin
          startup_prev_q <= startup_seen_q;
        end
      end

      // Measure cycles only between accepted starts of one synchronized run
      if (stop || !synced && !accept) begin
        measure_valid_q <= 1'b0;
      end else if (accept) begin
        measure_valid_q <= 1'b1;
      end
    end
  end

  // Count cycles as the cluster does
  // A checked start in UNSYNC or BLOCKED takes the engine's count, which the candidate sets have
  // confirmed. An unchecked start begins cycle 0 as a coldstart leader's engine does, and every
  // other accepted start moves to the next cycle.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cycle_q <= '0;
    end else if (accept_unchecked) begin
      cycle_q <= '0;
    end else if (accept_candidate) begin
      cycle_q <= take_cycle_i;
    end else if (accept) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Cut an own frame off the schedule for the rest of its slot
  // Blocking the channel right after the header leaves the frame without its frame CRC and end
  // sequence, so no receiver takes it as a good frame.
  logic [NumChannels-1:0] cut_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cut_q <= '0;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (schedule_mismatch && own && header_ch == 1'(ch)) begin
          cut_q[ch] <= 1'b1;
        end else if (!synced || !pos_i.in_static || pos_i.slot_start) begin
          cut_q[ch] <= 1'b0;
        end
      end
    end
  end

  assign cut_o = cut_q;

  // Open the startup window once per idle period
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      window_q       <= WinClosed;
      window_used_q  <= 1'b0;
      window_count_q <= '0;
    end else begin
      if (!both_idle_i) begin
        window_used_q <= 1'b0;
      end
      unique case (window_q)
        WinClosed: begin
          if (state_q == BG_UNSYNC && state_d == BG_UNSYNC && rate_known_i && listen_done_i &&
              !window_used_q) begin
            window_q      <= WinReady;
            window_used_q <= 1'b1;
          end
        end
        WinReady: begin
          if (state_q != BG_UNSYNC || accept) begin
            window_q <= WinClosed;
          end else if (txen_n_i != '1) begin
            window_q       <= WinRunning;
            window_count_q <= derived_i.startup_ticks;
          end else if (!both_idle_i) begin
            window_q <= WinClosed;
          end
        end
        WinRunning: begin
          if (state_q != BG_UNSYNC || accept || window_count_q <= TimerW'(1)) begin
            window_q <= WinClosed;
          end
          window_count_q <= window_count_q - 1'b1;
        end
        default: window_q <= WinClosed;
      endcase
    end
  end

  // Count violations, one a tick from the frame check and one from the cycle start check
  logic [15:0] violations_q;
  logic violation_q;
  logic [1:0] violation_add;

  assign violation_add = 2'(schedule_mismatch) + 2'(take_violation);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      violations_q <= '0;
      violation_q  <= 1'b0;
    end else begin
      violation_q <= (violation_add != '0);
      if ({1'b0, violations_q} + 17'(violation_add) > 17'hFFFF) begin
        violations_q <= '1;
      end else begin
        violations_q <= violations_q + 16'(violation_add);
      end
    end
  end

  assign state_o = state_q;
  assign startup_open_o = startup_open;
  assign violation_o = violation_q;
  assign violations_o = violations_q;

  // Decision invariants
  `STG_ASSERT(one_outcome, $onehot0({accept_synced, accept_candidate, accept_unchecked,
                                     take_violation, scan_start, check_start}))
  `STG_ASSERT(scan_only_synced, scan_q |-> synced)
  `STG_ASSERT(startup_only_unsync, startup_open |-> state_q == BG_UNSYNC)
  `STG_ASSERT(no_take_while_scanning, scan_q |-> !take_i)
  `STG_ASSERT(check_only_unsynced, check_q != '0 |-> unsynced)
  `STG_ASSERT(no_take_while_checking, take_q || check_q != '0 |-> !take_i)
  `STG_ASSERT(cut_only_synced, cut_q != '0 |-> $past(synced))

endmodule
