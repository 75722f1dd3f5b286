// Guardian candidate sets

module stg_guardian_sets
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  stg_gd_derived_t                derived_i,
    input  logic            [        15:0] tolerance_i,
    input  logic            [GdStampW-1:0] stamp_i,
    input  logic                           enable_i,
    input  logic                           add_i,
    input  logic            [ GdSlotW-1:0] add_index_i,
    input  logic            [SlotPosW-1:0] add_age_i,
    input  logic            [  CycleW-1:0] add_cycle_i,
    input  logic                           take_i,
    input  logic            [  CycleW-1:0] take_cycle_i,
    output logic                           held_o,
    output logic                           within_o
);

  `include "stg_assert.svh"

  // Each unit takes the fields it needs from the shared structures
  logic unused_fields;

  assign unused_fields = ^derived_i;

  // Registered limits: the tolerance both ways, half a cycle and the start offset of slot 1
  logic [GdStampW-1:0] tolerance_q;
  logic [GdStampW-1:0] tolerance_neg_q;
  logic [GdStampW-1:0] half_cycle_q;
  logic [GdStampW-1:0] start_offset_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tolerance_q     <= '0;
      tolerance_neg_q <= '0;
      half_cycle_q    <= '0;
      start_offset_q  <= '0;
    end else begin
      tolerance_q     <= GdStampW'(tolerance_i);
      tolerance_neg_q <= GdStampW'(0) - GdStampW'(tolerance_i);
      half_cycle_q    <= GdStampW'(derived_i.cycle_ticks >> 1);
      start_offset_q  <= GdStampW'(derived_i.cycle_ticks) - GdStampW'(derived_i.frame_offset);
    end
  end

  // Test a signed stamp difference against the tolerance
  function automatic logic above_tolerance(input logic [GdStampW-1:0] value,
                                           input logic [GdStampW-1:0] limit);
    return !value[GdStampW-1] && (value > limit);
  endfunction

  function automatic logic below_tolerance(input logic [GdStampW-1:0] value,
                                           input logic [GdStampW-1:0] limit_neg);
    return value[GdStampW-1] && (value < limit_neg);
  endfunction

  // Sets, and the events that change them
  stg_gd_set_t current_q;
  stg_gd_set_t next_q;
  logic flush;
  logic busy;
  logic insert;
  logic lapse;
  logic rotate;
  logic change;

  assign flush  = !enable_i;
  assign change = insert || lapse || rotate;

  // Candidate waiting for the multiplier
  logic add;
  logic wait_valid_q;
  logic [GdStampW-1:0] wait_edge_q;
  logic [GdSlotW-1:0] wait_index_q;
  logic [CycleW-1:0] wait_count_q;
  logic lane_take;

  // Shift-add multiplier that subtracts the slot position from the prediction
  logic lane_busy_q;
  logic [GdStampW-1:0] lane_acc_q;
  logic [GdStampW-1:0] lane_mcand_q;
  logic [GdSlotW-1:0] lane_mplier_q;
  logic [CycleW-1:0] lane_count_q;
  logic lane_done;
  logic lane_give;

  // Prediction waiting to enter a set
  logic predict_valid_q;
  logic [GdStampW-1:0] predict_q;
  logic [CycleW-1:0] predict_count_q;

  assign add       = add_i && enable_i;
  assign lane_take = wait_valid_q && !lane_busy_q;
  assign lane_done = lane_busy_q && (lane_mplier_q == '0);
  assign lane_give = lane_done && !predict_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wait_valid_q    <= 1'b0;
      wait_edge_q     <= '0;
      wait_index_q    <= '0;
      wait_count_q    <= '0;
      lane_busy_q     <= 1'b0;
      lane_acc_q      <= '0;
      lane_mcand_q    <= '0;
      lane_mplier_q   <= '0;
      lane_count_q    <= '0;
      predict_valid_q <= 1'b0;
      predict_q       <= '0;
      predict_count_q <= '0;
    end else if (flush) begin
      wait_valid_q    <= 1'b0;
      lane_busy_q     <= 1'b0;
      predict_valid_q <= 1'b0;
    end else begin
      // Note the stamp of the frame edge and the count that the candidate names
      if (add) begin
        wait_valid_q <= 1'b1;
        wait_edge_q  <= stamp_i - GdStampW'(add_age_i);
        wait_index_q <= add_index_i;
        wait_count_q <= add_cycle_i + 1'b1;
      end else if (lane_take) begin
        wait_valid_q <= 1'b0;
      end

      // Subtract (slot ID - 1) x S, one bit of the slot index a tick
      if (lane_take) begin
        lane_busy_q   <= 1'b1;
        lane_acc_q    <= wait_edge_q + start_offset_q;
        lane_mcand_q  <= GdStampW'(derived_i.slot_ticks);
        lane_mplier_q <= wait_index_q;
        lane_count_q  <= wait_count_q;
      end else if (lane_give) begin
        lane_busy_q <= 1'b0;
      end else if (lane_busy_q && !lane_done) begin
        if (lane_mplier_q[0]) begin
          lane_acc_q <= lane_acc_q - lane_mcand_q;
        end
        lane_mcand_q  <= lane_mcand_q << 1;
        lane_mplier_q <= lane_mplier_q >> 1;
      end

      // Hold the prediction until it has entered a set
      if (lane_give) begin
        predict_valid_q <= 1'b1;
        predict_q       <= lane_acc_q;
        predict_count_q <= lane_count_q;
      end else if (insert) begin
        predict_valid_q <= 1'b0;
      end
    end
  end

  // Distances of the prediction to the ends of both sets
  // They are taken a tick ahead, so a prediction enters only when neither set changed since.
  logic [GdStampW-1:0] to_current_first_q;
  logic [GdStampW-1:0] to_current_last_q;
  logic [GdStampW-1:0] to_next_first_q;
  logic [GdStampW-1:0] to_next_last_q;
  logic insert_fresh_q;
  logic join_current;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      to_current_first_q <= '0;
      to_current_last_q  <= '0;
      to_next_first_q    <= '0;
      to_next_last_q     <= '0;
      insert_fresh_q     <= 1'b0;
    end else begin
      to_current_first_q <= predict_q - current_q.first;
      to_current_last_q  <= predict_q - current_q.last;
      to_next_first_q    <= predict_q - next_q.first;
      to_next_last_q     <= predict_q - next_q.last;
      insert_fresh_q     <= predict_valid_q && !change && !flush;
    end
  end

  assign join_current = !current_q.valid || to_current_first_q[GdStampW-1] ||
      (to_current_first_q < half_cycle_q);
  assign insert = predict_valid_q && insert_fresh_q && !busy && !lapse && !flush;

  // Lapse of the current set, judged on a settled set
  logic [GdStampW-1:0] past_last_q;
  logic lapse_fresh_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      past_last_q   <= '0;
      lapse_fresh_q <= 1'b0;
    end else begin
      past_last_q   <= stamp_i - current_q.last;
      lapse_fresh_q <= !change && !flush;
    end
  end

  logic lapse_due;

  assign lapse_due = above_tolerance(past_last_q, tolerance_q);
  assign lapse = lapse_fresh_q && current_q.valid && lapse_due && !busy && !flush;

  // Check a take against both sets as held at it, then move the next set up
  logic take_q;
  logic check_q;
  logic [GdStampW-1:0] take_stamp_q;
  logic [GdStampW-1:0] take_current_first_q;
  logic [GdStampW-1:0] take_current_last_q;
  logic [GdStampW-1:0] take_next_first_q;
  logic [GdStampW-1:0] take_next_last_q;
  logic current_named_q;
  logic next_named_q;
  logic current_early;
  logic current_late;
  logic next_early;
  logic next_late;
  logic current_within;
  logic next_within;
  logic within_q;

  assign busy           = take_i || take_q || check_q;
  assign rotate         = check_q && !flush;

  assign current_early  = below_tolerance(take_current_first_q, tolerance_neg_q);
  assign current_late   = above_tolerance(take_current_last_q, tolerance_q);
  assign next_early     = below_tolerance(take_next_first_q, tolerance_neg_q);
  assign next_late      = above_tolerance(take_next_last_q, tolerance_q);
  assign current_within = current_named_q && !current_early && !current_late;
  assign next_within    = next_named_q && !next_early && !next_late;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      take_q               <= 1'b0;
      check_q              <= 1'b0;
      take_stamp_q         <= '0;
      take_current_first_q <= '0;
      take_current_last_q  <= '0;
      take_next_first_q    <= '0;
      take_next_last_q     <= '0;
      current_named_q      <= 1'b0;
      next_named_q         <= 1'b0;
      within_q             <= 1'b0;
    end else begin
      take_q  <= take_i;
      check_q <= take_q;
      if (take_i) begin
        take_stamp_q <= stamp_i;
      end

      // Take the distances to both sets and whether each holds the engine's count
      if (take_q) begin
        take_current_first_q <= take_stamp_q - current_q.first;
        take_current_last_q  <= take_stamp_q - current_q.last;
        take_next_first_q    <= take_stamp_q - next_q.first;
        take_next_last_q     <= take_stamp_q - next_q.last;
        current_named_q      <= current_q.counts[take_cycle_i];
        next_named_q         <= next_q.counts[take_cycle_i];
      end
      within_q <= check_q && (current_within || next_within);
    end
  end

  // Keep the sets
  // An empty set holds all zeros, so its counts never match and a new candidate starts it afresh.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      current_q <= '0;
      next_q    <= '0;
    end else if (flush) begin
      current_q <= '0;
      next_q    <= '0;
    end else if (rotate || lapse) begin
      current_q <= next_q;
      next_q    <= '0;
    end else if (insert && join_current) begin
      current_q.valid <= 1'b1;
      current_q.counts[predict_count_q] <= 1'b1;
      if (!current_q.valid || to_current_first_q[GdStampW-1]) begin
        current_q.first <= predict_q;
      end
      if (!current_q.valid || (!to_current_last_q[GdStampW-1] && to_current_last_q != '0)) begin
        current_q.last <= predict_q;
      end
    end else if (insert) begin
      next_q.valid <= 1'b1;
      next_q.counts[predict_count_q] <= 1'b1;
      if (!next_q.valid || to_next_first_q[GdStampW-1]) begin
        next_q.first <= predict_q;
      end
      if (!next_q.valid || (!to_next_last_q[GdStampW-1] && to_next_last_q != '0)) begin
        next_q.last <= predict_q;
      end
    end
  end

  // A candidate counts as held from the tick its header is decoded
  assign held_o   = current_q.valid || wait_valid_q || lane_busy_q || predict_valid_q;
  assign within_o = within_q;

  // Set invariants
  logic [GdStampW-1:0] current_width;
  logic [GdStampW-1:0] next_width;

  assign current_width = current_q.last - current_q.first;
  assign next_width    = next_q.last - next_q.first;

  `STG_ASSERT(no_lost_candidate, add |-> !wait_valid_q || lane_take)
  `STG_ASSERT(next_after_current, next_q.valid |-> current_q.valid)
  `STG_ASSERT(empty_current_clear, !current_q.valid |-> current_q == '0)
  `STG_ASSERT(empty_next_clear, !next_q.valid |-> next_q == '0)
  `STG_ASSERT(current_ordered, current_q.valid |-> !current_width[GdStampW-1])
  `STG_ASSERT(next_ordered, next_q.valid |-> !next_width[GdStampW-1])
  `STG_ASSERT(no_take_while_checking, take_q || check_q |-> !take_i)
  `STG_ASSERT(within_only_named, within_q |-> $past(current_named_q || next_named_q))

endmodule
