// Time base schedule initialization

module stg_time_base_init
  import stg_pkg::*;
#(
    parameter int unsigned StepW = UtCycleW + 1
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  stg_cfg_t                       cfg_i,
    input  stg_tb_init_t                   init_i,
    input  logic                           abort_i,
    input  logic                           utick_i,
    input  logic         [     StampW-1:0] stamp_i,
    input  logic         [     StampW-1:0] stamp_next_i,
    output logic                           busy_o,
    output logic                           load_o,
    output logic         [     CycleW-1:0] cycle_o,
    output logic         [StaticSlotW-1:0] slot_o,
    output logic                           in_static_o,
    output logic         [   SlotLenW-1:0] mt_in_slot_o,
    output logic         [   MtCycleW-1:0] mt_in_cycle_o,
    output logic         [      StepW-1:0] step_o,
    output logic         [      StepW-1:0] acc_o
);

  `include "stg_assert.svh"

  // The position is computed for a stamp this many microticks ahead and loaded when the stamp
  // gets there, so the pipeline below must finish within that many clocks.
  localparam int unsigned LeadUt = 32;
  localparam int unsigned ElapsedW = 18;
  localparam int unsigned ScaledW = 16;
  localparam int unsigned MtCountW = 14;
  localparam int unsigned RemW = 8;
  localparam int unsigned PosW = 22;
  localparam int unsigned RecipShift = 18;

  typedef enum logic [3:0] {
    INIT_IDLE,
    INIT_SCALE,
    INIT_DIVIDE,
    INIT_SPLIT,
    INIT_CORRECT,
    INIT_NORMALIZE,
    INIT_PLACE,
    INIT_FINISH,
    INIT_CONVERT,
    INIT_WAIT
  } init_state_e;

  init_state_e state_q, state_d;
  logic [StampW-1:0] target_q, target_d;
  logic [ElapsedW-1:0] elapsed_q, elapsed_d;
  logic [CycleW-1:0] cycle_q, cycle_d;
  logic [StaticSlotW:0] slot_q, slot_d;
  logic [MtCountW-1:0] quotient_q, quotient_d;
  logic [RemW-1:0] remainder_q, remainder_d;
  logic [PosW-1:0] mt_in_slot_q, mt_in_slot_d;
  logic [PosW-1:0] position_q, position_d;
  logic [ScaledW+16-1:0] times_33_q;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] acc_q;
  logic [StepW-1:0] step;

  logic [StampW-1:0] target;
  logic [StampW-1:0] elapsed_full;
  logic [ScaledW-1:0] scaled;
  logic [ScaledW+16-1:0] product;
  logic [ElapsedW-1:0] quotient_ut;
  logic [6:0] mt_ut;
  logic [PosW-1:0] cycle_len;
  logic [PosW-1:0] slot_len;
  logic deadline;
  logic at_target_q;

  assign mt_ut = ut_per_mt(cfg_i.rate);
  assign cycle_len = PosW'(cfg_i.cycle_len);
  assign slot_len = PosW'(cfg_i.static_slot_len);
  assign target = stamp_i + StampW'(LeadUt);
  assign elapsed_full = target - init_i.ap_stamp;

  // Compare the stamp with the target a clock ahead
  // at_target_q holds whether the current stamp is one short of the current target, so the load
  // decision on the microtick is a single gate after the prescaler.
  assign deadline = utick_i && at_target_q;

  // Scale to multiples of five microticks
  always_comb begin
    unique case (cfg_i.rate)
      RATE_5M:  scaled = ScaledW'(elapsed_q >> 3);
      RATE_2M5: scaled = ScaledW'(elapsed_q >> 2);
      default:  scaled = ScaledW'(elapsed_q >> 4);
    endcase
  end

  // Divide by five through the reciprocal 0xCCCC / 2^18, low by at most one
  // The product takes two clocks, with the register after the factor 0x33, to keep the three
  // adders off one path.
  logic [ScaledW+16-1:0] times_three;
  logic [ScaledW+16-1:0] times_33;
  logic [ScaledW+16-1:0] times_3333;

  assign times_three = (ScaledW + 16)'(scaled) + ((ScaledW + 16)'(scaled) << 1);
  assign times_33 = times_three + (times_three << 4);
  assign times_3333 = times_33_q + (times_33_q << 8);
  assign product = times_3333 << 2;

  // Multiply the quotient back by the macrotick length
  always_comb begin
    unique case (cfg_i.rate)
      RATE_5M:  quotient_ut = (ElapsedW'(quotient_q) << 5) + (ElapsedW'(quotient_q) << 3);
      RATE_2M5: quotient_ut = (ElapsedW'(quotient_q) << 4) + (ElapsedW'(quotient_q) << 2);
      default:  quotient_ut = (ElapsedW'(quotient_q) << 6) + (ElapsedW'(quotient_q) << 4);
    endcase
  end

  always_comb begin
    state_d = state_q;
    target_d = target_q;
    elapsed_d = elapsed_q;
    cycle_d = cycle_q;
    slot_d = slot_q;
    quotient_d = quotient_q;
    remainder_d = remainder_q;
    mt_in_slot_d = mt_in_slot_q;
    position_d = position_q;
    load_o = 1'b0;

    unique case (state_q)
      INIT_SCALE: begin
        state_d = INIT_DIVIDE;
      end
      INIT_DIVIDE: begin
        quotient_d = MtCountW'(product >> RecipShift);
        state_d = INIT_SPLIT;
      end
      INIT_SPLIT: begin
        remainder_d = RemW'(elapsed_q - quotient_ut);
        state_d = INIT_CORRECT;
      end
      // Correct the reciprocal estimate once
      INIT_CORRECT: begin
        if (remainder_q >= RemW'(mt_ut)) begin
          quotient_d   = quotient_q + 1'b1;
          remainder_d  = remainder_q - RemW'(mt_ut);
          mt_in_slot_d = PosW'(cfg_i.action_point) + PosW'(quotient_q) + 1'b1;
        end else begin
          mt_in_slot_d = PosW'(cfg_i.action_point) + PosW'(quotient_q);
        end
        state_d = INIT_NORMALIZE;
      end
      // Step into later slots, one per clock
      INIT_NORMALIZE: begin
        if (mt_in_slot_q >= slot_len && slot_q <= (StaticSlotW + 1)'(cfg_i.static_slots)) begin
          mt_in_slot_d = mt_in_slot_q - slot_len;
          slot_d = slot_q + 1'b1;
        end else begin
          state_d = INIT_PLACE;
        end
      end
      INIT_PLACE: begin
        position_d = PosW'(slot_q - 1'b1) * slot_len;
        state_d = INIT_FINISH;
      end
      // Wrap into the next cycle when past the cycle end and place again from its first slot
      INIT_FINISH: begin
        if (position_q + mt_in_slot_q >= cycle_len) begin
          mt_in_slot_d = position_q + mt_in_slot_q - cycle_len;
          slot_d = (StaticSlotW + 1)'(1);
          cycle_d = cycle_q + 1'b1;
          state_d = INIT_NORMALIZE;
        end else begin
          position_d = position_q + mt_in_slot_q;
          state_d = INIT_CONVERT;
        end
      end
      INIT_CONVERT: begin
        state_d = INIT_WAIT;
      end
      INIT_WAIT: begin
        if (deadline) begin
          load_o  = 1'b1;
          state_d = INIT_IDLE;
        end
      end
      default: ;
    endcase

    // Start or restart on a request
    if (init_i.valid) begin
      if (elapsed_full < StampW'(1 << ElapsedW)) begin
        state_d = INIT_SCALE;
        target_d = target;
        elapsed_d = ElapsedW'(elapsed_full);
        cycle_d = init_i.cycle;
        slot_d = (StaticSlotW + 1)'(init_i.slot);
      end else begin
        state_d = INIT_IDLE;
      end
    end
    if (abort_i) begin
      state_d = INIT_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= INIT_IDLE;
      target_q <= '0;
      at_target_q <= 1'b0;
      elapsed_q <= '0;
      cycle_q <= '0;
      slot_q <= '0;
      quotient_q <= '0;
      remainder_q <= '0;
      mt_in_slot_q <= '0;
      position_q <= '0;
      times_33_q <= '0;
      step_q <= '0;
      acc_q <= '0;
    end else begin
      state_q <= state_d;
      target_q <= target_d;
      at_target_q <= stamp_next_i == target_d - 1'b1;
      elapsed_q <= elapsed_d;
      cycle_q <= cycle_d;
      slot_q <= slot_d;
      quotient_q <= quotient_d;
      remainder_q <= remainder_d;
      mt_in_slot_q <= mt_in_slot_d;
      position_q <= position_d;
      if (state_q == INIT_SCALE) begin
        times_33_q <= times_33;
      end

      // Register the load values once the position is final
      if (state_q == INIT_CONVERT) begin
        step_q <= step;
        acc_q  <= StepW'(remainder_q) * StepW'(cfg_i.cycle_len);
      end
    end
  end

  // Load values
  assign busy_o = state_q != INIT_IDLE;
  assign cycle_o = cycle_q;
  assign in_static_o = slot_q <= (StaticSlotW + 1)'(cfg_i.static_slots);
  assign slot_o = in_static_o ? StaticSlotW'(slot_q) : '0;
  assign mt_in_slot_o = in_static_o ? SlotLenW'(mt_in_slot_q) : '0;
  assign mt_in_cycle_o = MtCycleW'(position_q);

  // Convert the position to DDA steps and phase at nominal rate
  always_comb begin
    unique case (cfg_i.rate)
      RATE_5M:  step = (StepW'(position_q) << 5) + (StepW'(position_q) << 3) + StepW'(remainder_q);
      RATE_2M5: step = (StepW'(position_q) << 4) + (StepW'(position_q) << 2) + StepW'(remainder_q);
      default:  step = (StepW'(position_q) << 6) + (StepW'(position_q) << 4) + StepW'(remainder_q);
    endcase
  end
  assign step_o = step_q;
  assign acc_o  = acc_q;

  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // Checks
  `STG_ASSERT(init_elapsed_range, init_i.valid |-> elapsed_full < StampW'(1 << ElapsedW))
  `STG_ASSERT(init_deadline_met, busy_o && state_q != INIT_WAIT && !init_i.valid |-> !deadline)
  `STG_ASSERT(init_remainder_range, state_q == INIT_NORMALIZE |-> remainder_q < RemW'(mt_ut))
  `STG_ASSERT(init_slot_from_one, init_i.valid |-> init_i.slot != '0)
  `STG_ASSERT(init_single_wrap,
              state_q == INIT_FINISH |-> position_q + mt_in_slot_q < (cycle_len << 1))

endmodule
