// Guardian confirmed start span

module stg_guardian_span
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  stg_gd_derived_t                derived_i,
    input  logic            [        15:0] tolerance_i,
    input  logic            [    PosW-1:0] stamp_i,
    input  logic                           flush_i,
    input  logic                           add_i,
    input  logic            [ GdSlotW-1:0] add_index_i,
    input  logic            [SlotPosW-1:0] add_age_i,
    input  logic                           take_i,
    output logic                           held_o,
    output logic                           within_o
);

  `include "stg_assert.svh"

  // Each unit takes the fields it needs from the shared structures
  logic unused_fields;

  assign unused_fields = ^derived_i;

  // Test a signed stamp difference against the cycle tolerance
  function automatic logic above_tolerance(input logic [PosW-1:0] value,
                                           input logic [15:0] tolerance);
    return !value[PosW-1] && (value > PosW'(tolerance));
  endfunction

  function automatic logic below_tolerance(input logic [PosW-1:0] value,
                                           input logic [15:0] tolerance);
    return value[PosW-1] && (PosW'(0) - value > PosW'(tolerance));
  endfunction

  // Prediction of a start from the frame edge, less the position of the slot
  logic [PosW-1:0] start_offset_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      start_offset_q <= '0;
    end else begin
      start_offset_q <= PosW'(derived_i.cycle_ticks) - PosW'(derived_i.frame_offset);
    end
  end

  // Take snapshot, then the distances to both ends of the span
  logic take_q;
  logic check_q;
  logic [PosW-1:0] take_stamp_q;
  logic held_q;
  logic within_q;
  logic [PosW-1:0] to_first_q;
  logic [PosW-1:0] to_last_q;
  logic after_first;
  logic before_last;
  logic clear;

  // Candidate waiting for the multiplier
  logic wait_valid_q;
  logic [PosW-1:0] wait_edge_q;
  logic [GdSlotW-1:0] wait_index_q;
  logic lane_take;

  // Shift-add multiplier that subtracts the slot position from the prediction
  logic lane_busy_q;
  logic [PosW-1:0] lane_acc_q;
  logic [PosW-1:0] lane_mcand_q;
  logic [GdSlotW-1:0] lane_mplier_q;
  logic lane_done;

  // Finished prediction and the span
  logic predict_valid_q;
  logic [PosW-1:0] predict_q;
  logic [PosW-1:0] predict_to_first;
  logic [PosW-1:0] predict_to_last;
  logic span_valid_q;
  logic [PosW-1:0] first_q;
  logic [PosW-1:0] last_q;
  logic [PosW-1:0] past_last_q;
  logic past_fresh_q;
  logic lapse;
  logic [PosW-1:0] span_width;

  assign lane_take = wait_valid_q && !lane_busy_q;
  assign lane_done = lane_busy_q && (lane_mplier_q == '0);
  assign predict_to_first = predict_q - first_q;
  assign predict_to_last = predict_q - last_q;
  assign lapse = past_fresh_q && above_tolerance(past_last_q, tolerance_i);
  assign clear = flush_i || take_q || lapse;
  assign span_width = last_q - first_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wait_valid_q    <= 1'b0;
      wait_edge_q     <= '0;
      wait_index_q    <= '0;
      lane_busy_q     <= 1'b0;
      lane_acc_q      <= '0;
      lane_mcand_q    <= '0;
      lane_mplier_q   <= '0;
      predict_valid_q <= 1'b0;
      predict_q       <= '0;
      span_valid_q    <= 1'b0;
      first_q         <= '0;
      last_q          <= '0;
      past_last_q     <= '0;
      past_fresh_q    <= 1'b0;
    end else if (clear) begin
      wait_valid_q    <= 1'b0;
      lane_busy_q     <= 1'b0;
      predict_valid_q <= 1'b0;
      span_valid_q    <= 1'b0;
      past_fresh_q    <= 1'b0;
    end else begin
      // Note the stamp of the frame edge
      if (add_i) begin
        wait_valid_q <= 1'b1;
        wait_edge_q  <= stamp_i - PosW'(add_age_i);
        wait_index_q <= add_index_i;
      end else if (lane_take) begin
        wait_valid_q <= 1'b0;
      end

      // Subtract (slot ID - 1) x S, one bit of the slot index a tick
      if (lane_take) begin
        lane_busy_q   <= 1'b1;
        lane_acc_q    <= wait_edge_q + start_offset_q;
        lane_mcand_q  <= PosW'(derived_i.slot_ticks);
        lane_mplier_q <= wait_index_q;
      end else if (lane_done) begin
        lane_busy_q <= 1'b0;
      end else if (lane_busy_q) begin
        if (lane_mplier_q[0]) begin
          lane_acc_q <= lane_acc_q - lane_mcand_q;
        end
        lane_mcand_q  <= lane_mcand_q << 1;
        lane_mplier_q <= lane_mplier_q >> 1;
      end
      predict_valid_q <= lane_done;
      if (lane_done) begin
        predict_q <= lane_acc_q;
      end

      // Widen the span by the new prediction
      if (predict_valid_q) begin
        span_valid_q <= 1'b1;
        if (!span_valid_q || predict_to_first[PosW-1]) begin
          first_q <= predict_q;
        end
        if (!span_valid_q || (!predict_to_last[PosW-1] && predict_to_last != '0)) begin
          last_q <= predict_q;
        end
      end

      // Lapse once the latest prediction lies more than tol behind, judged on a settled span
      past_last_q  <= stamp_i - last_q;
      past_fresh_q <= span_valid_q && !predict_valid_q;
    end
  end

  // Check the take against the span held at it
  assign after_first = !below_tolerance(to_first_q, tolerance_i);
  assign before_last = !above_tolerance(to_last_q, tolerance_i);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      take_q       <= 1'b0;
      check_q      <= 1'b0;
      take_stamp_q <= '0;
      held_q       <= 1'b0;
      to_first_q   <= '0;
      to_last_q    <= '0;
      within_q     <= 1'b0;
    end else begin
      take_q  <= take_i;
      check_q <= take_q;
      if (take_i) begin
        take_stamp_q <= stamp_i;
      end
      if (take_q) begin
        held_q     <= span_valid_q;
        to_first_q <= take_stamp_q - first_q;
        to_last_q  <= take_stamp_q - last_q;
      end
      within_q <= check_q && held_q && after_first && before_last;
    end
  end

  assign held_o   = span_valid_q;
  assign within_o = within_q;

  // Span invariants
  `STG_ASSERT(no_lost_candidate, add_i && !clear |-> !wait_valid_q || lane_take)
  `STG_ASSERT(span_ordered, span_valid_q |-> !span_width[PosW-1])
  `STG_ASSERT(within_only_held, within_q |-> held_q)

endmodule
