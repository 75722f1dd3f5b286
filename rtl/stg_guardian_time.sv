// Guardian time base

module stg_guardian_time
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_n_i,
    input  stg_gd_cfg_t                         cfg_i,
    input  stg_gd_derived_t                     derived_i,
    input  logic                                armed_i,
    input  logic                                rate_mark_i,
    input  logic                                take_i,
    input  logic                                restart_i,
    input  logic                                measure_i,
    input  logic                                load_i,
    input  logic                                load_ch_i,
    input  logic            [      GdSlotW-1:0] load_slot_i,
    input  logic                                stop_i,
    input  logic                                run_i,
    input  logic            [  NumChannels-1:0] edge_i,
    output stg_gd_edge_t    [  NumChannels-1:0] edge_o,
    output stg_gd_pos_t                         pos_o,
    output logic            [         ErrW-1:0] error_o,
    output logic                                overdue_o,
    output logic                                rate_known_o,
    output logic            [     GdStampW-1:0] stamp_o,
    output logic            [        TickW-1:0] measured_o,
    output logic            [        TickW-1:0] rate_o,
    output logic                                table_en_o,
    output logic            [TableRamAddrW-1:0] table_addr_o,
    input  logic            [             31:0] table_rdata_i
);

  `include "stg_assert.svh"

  // Each unit takes the fields it needs from the shared structures
  logic unused_fields;

  assign unused_fields = ^{cfg_i, derived_i};

  localparam logic [TickW-1:0] TickMax = '1;
  localparam logic [PosW-1:0] PosMax = '1;
  localparam logic [SlotPosW-1:0] SlotPosMax = '1;
  localparam logic [ErrW-1:0] ErrMax = {1'b0, {(ErrW - 1) {1'b1}}};
  localparam logic [ErrW-1:0] ErrMin = {1'b1, {(ErrW - 1) {1'b0}}};

  // Rate interval between marks
  logic [TickW-1:0] mark_count_q;
  logic mark_seen_q;
  logic rate_known_q;
  logic [TickW-1:0] rate_q;
  logic [TickW:0] rate_diff;
  logic rate_ok;
  logic rate_new;
  logic [TickW-1:0] rate_latest;

  assign rate_diff = (mark_count_q >= derived_i.rate_nominal) ?
      {1'b0, mark_count_q - derived_i.rate_nominal} : {1'b0, derived_i.rate_nominal - mark_count_q};
  assign rate_ok = mark_seen_q && (rate_diff <= {1'b0, derived_i.rate_bound});
  assign rate_new = rate_mark_i && rate_ok;
  assign rate_latest = rate_new ? mark_count_q : rate_q;

  // Cycle length between accepted starts
  logic [TickW-1:0] since_start_q;
  logic [TickW-1:0] since_take_ticks_q;
  logic [TickW-1:0] cycle_meas_q;
  logic [TickW-1:0] measured_q;
  logic [TickW:0] cycle_diff;
  logic cycle_ok;
  logic cycle_rate_q;
  logic rate_return;
  logic rate_load;

  // Measure between accepted starts of one run
  assign cycle_diff = (cycle_meas_q >= derived_i.cycle_ticks) ?
      {1'b0, cycle_meas_q - derived_i.cycle_ticks} : {1'b0, derived_i.cycle_ticks - cycle_meas_q};
  assign cycle_ok = restart_i && measure_i && (cycle_diff <= {1'b0, derived_i.cycle_bound});

  // Count at the oscillator's rate until a length is measured in the run, and again once it ends
  assign rate_return = cycle_rate_q && !run_i;
  assign rate_load = rate_return || rate_new && !cycle_rate_q;

  // Microtick DDA at the learned or measured rate, one microtick a tick until a rate is known
  logic [TickW-1:0] num_q;
  logic [TickW-1:0] den_q;
  logic [TickW+1:0] acc_q;
  logic [TickW+1:0] sum;
  logic [TickW+1:0] den_ext;
  logic [TickW+1:0] den_twice;
  logic [TickW+1:0] acc_step;
  logic [TickW-1:0] rate_ceiling;
  logic acc_over;
  logic [1:0] rate_inc;
  logic [1:0] inc;

  assign den_ext = {2'b00, den_q};
  assign den_twice = {1'b0, den_q, 1'b0};
  assign sum = acc_q + {2'b00, num_q};

  always_comb begin
    if (!rate_known_q) begin
      rate_inc = 2'd1;
    end else if (sum >= den_twice) begin
      rate_inc = 2'd2;
    end else if (sum >= den_ext) begin
      rate_inc = 2'd1;
    end else begin
      rate_inc = 2'd0;
    end
  end

  always_comb begin
    if (rate_inc == 2'd2) begin
      acc_step = sum - den_twice;
    end else if (rate_inc == 2'd1) begin
      acc_step = sum - den_ext;
    end else begin
      acc_step = sum;
    end
  end

  // Keep the phase across a new rate interval
  // Clearing the accumulator at every mark would drop up to a microtick per 1,024 macroticks. A
  // phase that no longer fits below a smaller denominator is held just under it instead.
  assign rate_ceiling = mark_count_q - 1'b1;
  assign acc_over = acc_step >= {2'b00, mark_count_q};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mark_count_q       <= '0;
      mark_seen_q        <= 1'b0;
      rate_known_q       <= 1'b0;
      rate_q             <= '0;
      since_start_q      <= '0;
      since_take_ticks_q <= '0;
      cycle_meas_q       <= '0;
      measured_q         <= '0;
      cycle_rate_q       <= 1'b0;
      num_q              <= '0;
      den_q              <= '0;
      acc_q              <= '0;
    end else begin
      // Time the rate marks
      if (rate_mark_i) begin
        mark_count_q <= TickW'(1);
        mark_seen_q  <= 1'b1;
        if (rate_ok) begin
          rate_q       <= mark_count_q;
          rate_known_q <= 1'b1;
        end
      end else if (mark_count_q != TickMax) begin
        mark_count_q <= mark_count_q + 1'b1;
      end

      // Time the cycles
      if (take_i) begin
        cycle_meas_q       <= since_start_q;
        since_take_ticks_q <= TickW'(1);
      end else if (since_take_ticks_q != TickMax) begin
        since_take_ticks_q <= since_take_ticks_q + 1'b1;
      end
      if (restart_i) begin
        since_start_q <= since_take_ticks_q + 1'b1;
      end else if (since_start_q != TickMax) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (cycle_ok) begin
        measured_q   <= cycle_meas_q;
        cycle_rate_q <= 1'b1;
        num_q        <= derived_i.cycle_ticks;
        den_q        <= cycle_meas_q;
      end else if (rate_load) begin
        cycle_rate_q <= 1'b0;
        num_q        <= derived_i.rate_nominal;
        den_q        <= rate_latest;
      end

      // Step the accumulator, cleared with every cycle start and change between rate and length
      if (restart_i || cycle_ok || !rate_known_q || rate_return) begin
        acc_q <= '0;
      end else if (rate_load && acc_over) begin
        acc_q <= {2'b00, rate_ceiling};
      end else begin
        acc_q <= acc_step;
      end
    end
  end

  // Microticks since the engine's cycle start was taken
  logic [SlotPosW-1:0] since_take_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      since_take_q <= '0;
    end else if (take_i) begin
      since_take_q <= SlotPosW'(inc);
    end else if (since_take_q < SlotPosMax - SlotPosW'(2)) begin
      since_take_q <= since_take_q + SlotPosW'(inc);
    end
  end

  // Free-running microtick count for predicted cycle starts
  logic [GdStampW-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + GdStampW'(inc);
    end
  end

  assign stamp_o = stamp_q;

  // Microticks since the first byte-start edge of each channel's last frame
  logic [NumChannels-1:0][SlotPosW-1:0] age_q;
  stg_gd_edge_t [NumChannels-1:0] edge_q;

  // Position in the schedule
  logic [CodeW-1:0] next_code_q;
  logic [CodeW-1:0] first_code_q;
  logic [CodeW-1:0] code_q;
  logic running_q;
  logic in_static_q;
  logic [GdSlotW-1:0] slot_q;
  logic [SlotPosW-1:0] slot_pos_q;
  logic [PosW-1:0] rest_pos_q;
  logic slot_start_q;
  logic [SlotPosW:0] slot_pos_next;
  logic slot_wrap;
  logic [SlotPosW-1:0] load_pos;

  assign slot_pos_next = {1'b0, slot_pos_q} + (SlotPosW + 1)'(inc);
  assign load_pos = derived_i.frame_offset + age_q[load_ch_i] + SlotPosW'(inc);

  // Compare the position with the slot end less 0, 1 and 2 microticks ahead of the increment
  // The increment comes late from the rate DDA, so it only selects among compares of the
  // registered position, instead of passing through an adder and a compare on its way to the
  // slot count. Each threshold is saturated at 0, where the slot is shorter than the step.
  logic [2:0][SlotPosW-1:0] slot_end_less_q;
  logic [2:0] slot_end_reached;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      slot_end_less_q <= '0;
    end else begin
      for (int step = 0; step < 3; step++) begin
        slot_end_less_q[step] <= (derived_i.slot_ticks > SlotPosW'(step)) ?
            derived_i.slot_ticks - SlotPosW'(step) : '0;
      end
    end
  end

  for (genvar step = 0; step < 3; step++) begin : g_slot_end
    assign slot_end_reached[step] = (slot_pos_q >= slot_end_less_q[step]);
  end

  assign slot_wrap = (inc == 2'd0) ? slot_end_reached[0] :
      (inc == 2'd1) ? slot_end_reached[1] : slot_end_reached[2];

  // Mark the last static slot whenever the slot count is set
  logic last_slot_q;
  logic [GdSlotW-1:0] slot_after;

  assign slot_after = slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      running_q    <= 1'b0;
      in_static_q  <= 1'b0;
      slot_q       <= '0;
      slot_pos_q   <= '0;
      rest_pos_q   <= '0;
      slot_start_q <= 1'b0;
      code_q       <= '0;
      last_slot_q  <= 1'b0;
    end else begin
      slot_start_q <= 1'b0;
      if (stop_i || !armed_i) begin
        running_q   <= 1'b0;
        in_static_q <= 1'b0;
        slot_q      <= '0;
        slot_pos_q  <= '0;
        rest_pos_q  <= '0;
        code_q      <= '0;
        last_slot_q <= (cfg_i.static_slots == '0);
      end else if (restart_i) begin
        // Start slot 1 as of the tick the cycle start was taken
        running_q    <= 1'b1;
        in_static_q  <= 1'b1;
        slot_q       <= GdSlotW'(1);
        last_slot_q  <= (cfg_i.static_slots <= GdSlotW'(1));
        slot_pos_q   <= since_take_q + SlotPosW'(inc);
        rest_pos_q   <= '0;
        slot_start_q <= 1'b1;
        code_q       <= first_code_q;
      end else if (load_i) begin
        // Take the position that a sync frame gives
        running_q    <= 1'b1;
        in_static_q  <= 1'b1;
        slot_q       <= load_slot_i;
        last_slot_q  <= (load_slot_i >= cfg_i.static_slots);
        slot_pos_q   <= load_pos;
        rest_pos_q   <= '0;
        slot_start_q <= 1'b1;
        code_q       <= '0;
      end else if (running_q && in_static_q) begin
        if (slot_wrap) begin
          slot_pos_q <= SlotPosW'(slot_pos_next - {1'b0, derived_i.slot_ticks});
          if (last_slot_q) begin
            in_static_q <= 1'b0;
            rest_pos_q  <= PosW'(slot_pos_next - {1'b0, derived_i.slot_ticks});
          end else begin
            slot_q       <= slot_after;
            last_slot_q  <= (slot_after >= cfg_i.static_slots);
            slot_start_q <= 1'b1;
            code_q       <= next_code_q;
          end
        end else begin
          slot_pos_q <= SlotPosW'(slot_pos_next);
        end
      end else if (running_q && rest_pos_q < PosMax - PosW'(2)) begin
        rest_pos_q <= rest_pos_q + PosW'(inc);
      end
    end
  end

  // Replay the ticks that ran before the rate was known
  // A candidate loaded before the first rate interval is carried at one microtick per tick. Once
  // the rate is learned, those ticks are stepped again through a second accumulator at the
  // learned ratio, one a tick, and each microtick it finds too many or too few is dropped from or
  // added to the running count. The replay takes as long as the time it corrects.
  logic [TickW-1:0] unmeasured_q;
  logic [TickW-1:0] replay_q;
  logic signed [TickW+2:0] replay_acc_q;
  logic signed [TickW+2:0] replay_sum;
  logic signed [TickW+2:0] replay_den;
  logic signed [1:0] slip_q;
  logic signed [1:0] slip_found;
  logic rate_learn;
  logic replay_cancel;
  logic slip_add;
  logic slip_drop;

  assign rate_learn = rate_mark_i && rate_ok && !rate_known_q;
  assign replay_cancel = load_i || restart_i || stop_i || !armed_i;
  assign replay_den = $signed({3'b000, den_q});
  assign replay_sum = replay_acc_q + $signed({3'b000, num_q}) - replay_den;

  always_comb begin
    if (replay_q == '0) begin
      slip_found = 2'sd0;
    end else if (replay_sum >= replay_den) begin
      slip_found = 2'sd1;
    end else if (replay_sum <= -replay_den) begin
      slip_found = -2'sd1;
    end else begin
      slip_found = 2'sd0;
    end
  end

  assign slip_add  = (slip_q > 2'sd0) && (rate_inc != 2'd2);
  assign slip_drop = (slip_q < 2'sd0) && (rate_inc != 2'd0);

  always_comb begin
    inc = rate_inc;
    if (slip_add) begin
      inc = rate_inc + 2'd1;
    end else if (slip_drop) begin
      inc = rate_inc - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      unmeasured_q <= '0;
      replay_q     <= '0;
      replay_acc_q <= '0;
      slip_q       <= '0;
    end else begin
      // Count the ticks carried without a rate
      if (replay_cancel && rate_known_q) begin
        unmeasured_q <= '0;
      end else if (load_i) begin
        unmeasured_q <= TickW'(age_q[load_ch_i]) + TickW'(1);
      end else if (!rate_known_q && running_q && unmeasured_q != TickMax) begin
        unmeasured_q <= unmeasured_q + 1'b1;
      end

      // Replay them at the learned ratio
      if (replay_cancel) begin
        replay_q     <= '0;
        replay_acc_q <= '0;
        slip_q       <= '0;
      end else begin
        if (rate_learn) begin
          replay_q     <= running_q ? unmeasured_q : '0;
          replay_acc_q <= '0;
        end else if (replay_q != '0) begin
          replay_q <= replay_q - 1'b1;
          if (slip_found > 2'sd0) begin
            replay_acc_q <= replay_sum - replay_den;
          end else if (slip_found < 2'sd0) begin
            replay_acc_q <= replay_sum + replay_den;
          end else begin
            replay_acc_q <= replay_sum;
          end
        end
        slip_q <= slip_q + slip_found - (slip_add ? 2'sd1 : 2'sd0) + (slip_drop ? 2'sd1 : 2'sd0);
      end
    end
  end

  // Note where each frame's edge fell
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      age_q  <= '0;
      edge_q <= '0;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (edge_i[ch]) begin
          age_q[ch]            <= SlotPosW'(inc);
          edge_q[ch].in_static <= running_q && in_static_q;
          edge_q[ch].slot      <= slot_q;
          edge_q[ch].pos       <= slot_pos_q;
        end else if (age_q[ch] < SlotPosMax - SlotPosW'(2)) begin
          age_q[ch] <= age_q[ch] + SlotPosW'(inc);
        end
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      edge_o[ch]     = edge_q[ch];
      edge_o[ch].age = age_q[ch];
    end
  end

  // Error of a cycle start against the prediction, saturated
  logic [PosW:0] error_wide;

  assign error_wide = {1'b0, rest_pos_q} - {1'b0, derived_i.rest_len};

  always_comb begin
    if (!error_wide[PosW] && error_wide > (PosW + 1)'(ErrMax)) begin
      error_o = ErrMax;
    end else if (error_wide[PosW] && error_wide < {{(PosW + 1 - ErrW) {1'b1}}, ErrMin}) begin
      error_o = ErrMin;
    end else begin
      error_o = error_wide[ErrW-1:0];
    end
  end

  assign overdue_o = running_q && !in_static_q && (rest_pos_q > derived_i.overdue_at);

  // Read the slot table one slot ahead
  logic [2:0] nibble_q;
  logic first_read_q;
  logic table_valid_q;

  assign table_en_o   = armed_i;
  assign table_addr_o = in_static_q ? {1'b0, slot_q[GdSlotW-1:3]} : '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      nibble_q      <= '0;
      first_read_q  <= 1'b0;
      next_code_q   <= '0;
      first_code_q  <= '0;
      table_valid_q <= 1'b0;
    end else begin
      nibble_q      <= in_static_q ? slot_q[2:0] : 3'd0;
      first_read_q  <= !in_static_q;
      table_valid_q <= armed_i;
      if (table_valid_q) begin
        next_code_q <= table_rdata_i[4*nibble_q+:CodeW];
      end

      // Keep the code of slot 1 for a start accepted at any position
      // The table is locked while armed, and outside the static segment the read above is the
      // one of slot 1, so this is loaded within two ticks of arming and never changes after.
      if (table_valid_q && first_read_q) begin
        first_code_q <= table_rdata_i[CodeW-1:0];
      end
    end
  end

  assign pos_o.running = running_q;
  assign pos_o.in_static = in_static_q;
  assign pos_o.slot = slot_q;
  assign pos_o.slot_pos = slot_pos_q;
  assign pos_o.rest_pos = rest_pos_q;
  assign pos_o.slot_start = slot_start_q;
  assign pos_o.code = code_q;

  assign rate_known_o = rate_known_q;
  assign measured_o = measured_q;
  assign rate_o = rate_q;

  // Time base invariants
  `STG_ASSERT(accumulator_below_denominator, !rate_known_q || acc_q < den_ext)
  `STG_ASSERT(measured_rate_in_run, cycle_rate_q |-> rate_known_q)
  `STG_ASSERT(learned_rate_after_run, !run_i |=> !cycle_rate_q)
  `STG_ASSERT(slot_in_range, running_q && in_static_q |-> slot_q != '0)
  `STG_ASSERT(one_control, $onehot0({restart_i, load_i}))
  `STG_ASSERT(slip_bounded, slip_q != -2'sd2)
  `STG_ASSERT(last_slot_marked,
              running_q && in_static_q |-> last_slot_q == (slot_q >= cfg_i.static_slots))
  `STG_ASSERT(slot_end_exact,
              armed_i && $stable(derived_i.slot_ticks) |->
              slot_wrap == (slot_pos_next >= {1'b0, derived_i.slot_ticks}))

endmodule
