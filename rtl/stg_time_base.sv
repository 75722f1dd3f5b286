// Time base

module stg_time_base
  import stg_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_n_i,
    input  stg_cfg_t      cfg_i,
    input  stg_poc_ctrl_t poc_i,
    input  stg_tb_init_t  init_i,
    input  stg_corr_t     corr_i,
    output stg_tb_t       tb_o
);

  `include "stg_assert.svh"

  localparam int unsigned StepW = UtCycleW + 1;

  // Derived configuration
  logic [6:0] mt_ut;
  logic [StepW-1:0] nominal_ut;
  logic [StepW-1:0] nominal_ut_q;
  logic [MtCycleW-1:0] last_mt_q;
  logic [MtCycleW-1:0] symbol_first_q;
  logic [MtCycleW-1:0] nit_first_q;
  logic [StepW-1:0] cycle_len;

  assign mt_ut = ut_per_mt(cfg_i.rate);
  assign cycle_len = StepW'(cfg_i.cycle_len);

  always_comb begin
    unique case (cfg_i.rate)
      RATE_5M:  nominal_ut = (cycle_len << 5) + (cycle_len << 3);
      RATE_2M5: nominal_ut = (cycle_len << 4) + (cycle_len << 2);
      default:  nominal_ut = (cycle_len << 6) + (cycle_len << 4);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      nominal_ut_q <= '0;
      last_mt_q <= '0;
      symbol_first_q <= '0;
      nit_first_q <= '0;
    end else begin
      nominal_ut_q <= nominal_ut;
      last_mt_q <= cfg_i.cycle_len - 1'b1;
      symbol_first_q <= cfg_i.cycle_len - MtCycleW'(cfg_i.nit_len) - MtCycleW'(cfg_i.symbol_window);
      nit_first_q <= cfg_i.cycle_len - MtCycleW'(cfg_i.nit_len);
    end
  end

  // State
  logic [1:0] prescale_q, prescale_d;
  logic utick_q;
  logic [StampW-1:0] stamp_q, stamp_d;
  logic [6:0] nominal_count_q, nominal_count_d;
  logic tb_run_q;
  logic running_q, running_d;
  logic start_pending_q, start_pending_d;
  logic [StepW-1:0] acc_q, acc_d;
  logic [StepW-1:0] step_q, step_d;
  logic [StepW-1:0] cycle_ut_q, cycle_ut_d;
  logic signed [CorrW-1:0] rate_pending_q, rate_pending_d;
  logic [UtCycleW-1:0] ut_in_cycle_q, ut_in_cycle_d;
  logic [MtCycleW-1:0] mt_in_cycle_q, mt_in_cycle_d;
  logic [CycleW-1:0] cycle_q, cycle_d;
  stg_segment_e segment_q, segment_d;
  logic [StaticSlotW-1:0] slot_q, slot_d;
  logic [SlotLenW-1:0] mt_in_slot_q, mt_in_slot_d;
  logic [StampW-1:0] ap_stamp_q, ap_stamp_d;
  logic mtick_q, mtick_d;
  logic cycle_start_q, cycle_start_d;
  logic slot_start_q, slot_start_d;
  logic action_point_q, action_point_d;
  logic slot_end_q, slot_end_d;
  logic static_end_q, static_end_d;
  logic nit_start_q, nit_start_d;
  logic cycle_end_q, cycle_end_d;

  // Offset correction state
  logic offset_pending_q, offset_pending_d;
  logic offset_active_q, offset_active_d;
  logic offset_negative_q, offset_negative_d;
  logic [CorrW-1:0] offset_magnitude_q, offset_magnitude_d;
  logic [CorrW-1:0] offset_remaining_q, offset_remaining_d;
  logic [StepW-1:0] offset_acc_q, offset_acc_d;
  logic [StepW-1:0] offset_threshold_q, offset_threshold_d;

  logic utick;
  logic run_rise;
  logic run_fall;
  logic [StepW-1:0] offset_sum;
  logic offset_fire;
  logic [StepW-1:0] steps_left;
  logic [StepW-1:0] acc_next;
  logic mt_due;
  logic cycle_wrap;
  logic [MtCycleW-1:0] mt_next;
  stg_segment_e segment_after_static;

  // Integration
  logic init_busy;
  logic init_load;
  logic [CycleW-1:0] init_cycle;
  logic [StaticSlotW-1:0] init_slot;
  logic init_in_static;
  logic [SlotLenW-1:0] init_mt_in_slot;
  logic [MtCycleW-1:0] init_mt_in_cycle;
  logic [StepW-1:0] init_step;
  logic [StepW-1:0] init_acc;

  stg_time_base_init #(
      .StepW(StepW)
  ) u_init (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .cfg_i        (cfg_i),
      .init_i       (init_i),
      .abort_i      (run_fall),
      .utick_i      (utick),
      .stamp_i      (stamp_q),
      .stamp_next_i (stamp_d),
      .busy_o       (init_busy),
      .load_o       (init_load),
      .cycle_o      (init_cycle),
      .slot_o       (init_slot),
      .in_static_o  (init_in_static),
      .mt_in_slot_o (init_mt_in_slot),
      .mt_in_cycle_o(init_mt_in_cycle),
      .step_o       (init_step),
      .acc_o        (init_acc)
  );

  assign utick = prescale_q == '0;
  assign run_rise = poc_i.tb_run && !tb_run_q;
  assign run_fall = !poc_i.tb_run && tb_run_q;

  // Spread the offset correction over the NIT
  assign offset_sum = offset_acc_q + StepW'(offset_magnitude_q);
  assign steps_left = cycle_ut_q - step_q - 1'b1;
  assign offset_fire = offset_active_q && offset_remaining_q != '0 &&
      offset_sum >= offset_threshold_q && (!offset_negative_q || step_q + StepW'(2) <= cycle_ut_q);

  // Step the macrotick DDA, stalled or doubled by the offset correction. All step sizes are
  // added and compared in parallel so the offset decision only selects the result.
  logic [StepW-1:0] acc_single;
  logic [StepW-1:0] acc_double;
  logic single_due;
  logic double_due;

  assign acc_single = acc_q + cycle_len;
  assign acc_double = acc_q + (cycle_len << 1);
  assign single_due = acc_single >= cycle_ut_q;
  assign double_due = acc_double >= cycle_ut_q;

  always_comb begin
    if (offset_fire && !offset_negative_q) begin
      acc_next = acc_q;
      mt_due   = 1'b0;
    end else if (offset_fire) begin
      acc_next = double_due ? acc_double - cycle_ut_q : acc_double;
      mt_due   = double_due;
    end else begin
      acc_next = single_due ? acc_single - cycle_ut_q : acc_single;
      mt_due   = single_due;
    end
  end
  assign cycle_wrap = mt_due && mt_in_cycle_q == last_mt_q;
  assign mt_next = mt_in_cycle_q + 1'b1;

  always_comb begin
    if (mt_next < symbol_first_q) begin
      segment_after_static = SEG_DYNAMIC;
    end else if (mt_next < nit_first_q) begin
      segment_after_static = SEG_SYMBOL;
    end else begin
      segment_after_static = SEG_NIT;
    end
  end

  always_comb begin
    prescale_d = utick ? 2'(clocks_per_ut(cfg_i.rate) - 1'b1) : prescale_q - 1'b1;
    stamp_d = utick ? stamp_q + 1'b1 : stamp_q;
    nominal_count_d = nominal_count_q;
    running_d = running_q;
    start_pending_d = start_pending_q;
    acc_d = acc_q;
    step_d = step_q;
    cycle_ut_d = cycle_ut_q;
    rate_pending_d = rate_pending_q;
    ut_in_cycle_d = ut_in_cycle_q;
    mt_in_cycle_d = mt_in_cycle_q;
    cycle_d = cycle_q;
    segment_d = segment_q;
    slot_d = slot_q;
    mt_in_slot_d = mt_in_slot_q;
    ap_stamp_d = ap_stamp_q;
    offset_pending_d = offset_pending_q;
    offset_active_d = offset_active_q;
    offset_negative_d = offset_negative_q;
    offset_magnitude_d = offset_magnitude_q;
    offset_remaining_d = offset_remaining_q;
    offset_acc_d = offset_acc_q;
    offset_threshold_d = offset_threshold_q;
    mtick_d = 1'b0;
    cycle_start_d = 1'b0;
    slot_start_d = 1'b0;
    action_point_d = 1'b0;
    slot_end_d = 1'b0;
    static_end_d = 1'b0;
    nit_start_d = 1'b0;
    cycle_end_d = 1'b0;

    // Take corrections while running
    if (running_q && corr_i.rate_valid) begin
      rate_pending_d = corr_i.rate;
    end
    if (running_q && corr_i.offset_valid) begin
      offset_pending_d   = corr_i.offset != '0;
      offset_negative_d  = corr_i.offset < 0;
      offset_magnitude_d = corr_i.offset < 0 ? CorrW'(-corr_i.offset) : CorrW'(corr_i.offset);
    end

    // Request a coldstart cycle on the rising run request
    if (run_rise && !running_q && !init_busy && !init_i.valid) begin
      start_pending_d = 1'b1;
    end

    if (!running_q && utick) begin
      // Count nominal macroticks
      if (nominal_count_q >= mt_ut - 1'b1) begin
        nominal_count_d = '0;
        mtick_d = 1'b1;
      end else begin
        nominal_count_d = nominal_count_q + 1'b1;
      end
    end

    if (init_load) begin
      // Load the integration position
      running_d = 1'b1;
      start_pending_d = 1'b0;
      acc_d = init_acc;
      step_d = init_step;
      cycle_ut_d = nominal_ut_q;
      rate_pending_d = '0;
      ut_in_cycle_d = UtCycleW'(init_step);
      mt_in_cycle_d = init_mt_in_cycle;
      cycle_d = init_cycle;
      slot_d = init_slot;
      mt_in_slot_d = init_mt_in_slot;
      if (init_in_static) begin
        segment_d = SEG_STATIC;
      end else if (init_mt_in_cycle < symbol_first_q) begin
        segment_d = SEG_DYNAMIC;
      end else if (init_mt_in_cycle < nit_first_q) begin
        segment_d = SEG_SYMBOL;
      end else begin
        segment_d = SEG_NIT;
      end
      offset_pending_d = 1'b0;
      offset_active_d  = 1'b0;
    end else if (start_pending_q && utick) begin
      // Start cycle 0 as coldstart leader
      running_d = 1'b1;
      start_pending_d = 1'b0;
      acc_d = '0;
      step_d = '0;
      cycle_ut_d = nominal_ut_q;
      rate_pending_d = '0;
      ut_in_cycle_d = '0;
      mt_in_cycle_d = '0;
      cycle_d = '0;
      segment_d = SEG_STATIC;
      slot_d = StaticSlotW'(1);
      mt_in_slot_d = '0;
      offset_pending_d = 1'b0;
      offset_active_d = 1'b0;
      mtick_d = 1'b1;
      cycle_start_d = 1'b1;
      slot_start_d = 1'b1;
    end else if (running_q && utick) begin
      ut_in_cycle_d = ut_in_cycle_q + 1'b1;
      acc_d = acc_next;
      if (offset_fire) begin
        step_d = offset_negative_q ? step_q + StepW'(2) : step_q;
        offset_remaining_d = offset_remaining_q - 1'b1;
        offset_acc_d = offset_sum - offset_threshold_q;
      end else begin
        step_d = step_q + 1'b1;
        if (offset_active_q) begin
          offset_acc_d = offset_sum;
        end
      end

      // Start spreading a pending offset once in the NIT
      if (offset_pending_q && segment_q == SEG_NIT && !cycle_wrap) begin
        offset_pending_d = 1'b0;
        offset_active_d = 1'b1;
        offset_remaining_d = offset_magnitude_q;
        offset_acc_d = '0;
        offset_threshold_d = offset_negative_q ? steps_left - StepW'(offset_magnitude_q) :
            steps_left + StepW'(offset_magnitude_q) - 1'b1;
      end

      if (mt_due) begin
        mtick_d = 1'b1;
        mt_in_cycle_d = mt_next;
        if (cycle_wrap) begin
          // Begin the next cycle with the pending rate
          acc_d = '0;
          step_d = '0;
          ut_in_cycle_d = '0;
          cycle_ut_d = nominal_ut_q + StepW'(rate_pending_q);
          mt_in_cycle_d = '0;
          cycle_d = cycle_q + 1'b1;
          segment_d = SEG_STATIC;
          slot_d = StaticSlotW'(1);
          mt_in_slot_d = '0;
          offset_pending_d = 1'b0;
          offset_active_d = 1'b0;
          cycle_start_d = 1'b1;
          cycle_end_d = 1'b1;
          slot_start_d = 1'b1;
        end else if (segment_q == SEG_STATIC) begin
          if (mt_in_slot_q >= cfg_i.static_slot_len - 1'b1) begin
            slot_end_d   = 1'b1;
            mt_in_slot_d = '0;
            if (slot_q >= cfg_i.static_slots) begin
              static_end_d = 1'b1;
              slot_d = '0;
              segment_d = segment_after_static;
              nit_start_d = segment_after_static == SEG_NIT;
            end else begin
              slot_d = slot_q + 1'b1;
              slot_start_d = 1'b1;
            end
          end else begin
            mt_in_slot_d   = mt_in_slot_q + 1'b1;
            action_point_d = mt_in_slot_q + 1'b1 == SlotLenW'(cfg_i.action_point);
          end
        end else begin
          segment_d   = segment_after_static;
          nit_start_d = segment_after_static == SEG_NIT && segment_q != SEG_NIT;
        end
      end
      if (action_point_d) begin
        ap_stamp_d = stamp_d;
      end
    end

    // Stop the schedule when the run request falls
    if (run_fall) begin
      running_d = 1'b0;
      start_pending_d = 1'b0;
      nominal_count_d = '0;
      acc_d = '0;
      step_d = '0;
      cycle_ut_d = '0;
      rate_pending_d = '0;
      ut_in_cycle_d = '0;
      mt_in_cycle_d = '0;
      cycle_d = '0;
      segment_d = SEG_STATIC;
      slot_d = '0;
      mt_in_slot_d = '0;
      offset_pending_d = 1'b0;
      offset_active_d = 1'b0;
      cycle_start_d = 1'b0;
      slot_start_d = 1'b0;
      action_point_d = 1'b0;
      slot_end_d = 1'b0;
      static_end_d = 1'b0;
      nit_start_d = 1'b0;
      cycle_end_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prescale_q <= '0;
      utick_q <= 1'b0;
      stamp_q <= '0;
      nominal_count_q <= '0;
      tb_run_q <= 1'b0;
      running_q <= 1'b0;
      start_pending_q <= 1'b0;
      acc_q <= '0;
      step_q <= '0;
      cycle_ut_q <= '0;
      rate_pending_q <= '0;
      ut_in_cycle_q <= '0;
      mt_in_cycle_q <= '0;
      cycle_q <= '0;
      segment_q <= SEG_STATIC;
      slot_q <= '0;
      mt_in_slot_q <= '0;
      ap_stamp_q <= '0;
      mtick_q <= 1'b0;
      cycle_start_q <= 1'b0;
      slot_start_q <= 1'b0;
      action_point_q <= 1'b0;
      slot_end_q <= 1'b0;
      static_end_q <= 1'b0;
      nit_start_q <= 1'b0;
      cycle_end_q <= 1'b0;
      offset_pending_q <= 1'b0;
      offset_active_q <= 1'b0;
      offset_negative_q <= 1'b0;
      offset_magnitude_q <= '0;
      offset_remaining_q <= '0;
      offset_acc_q <= '0;
      offset_threshold_q <= '0;
    end else begin
      prescale_q <= prescale_d;
      utick_q <= utick;
      stamp_q <= stamp_d;
      nominal_count_q <= nominal_count_d;
      tb_run_q <= poc_i.tb_run;
      running_q <= running_d;
      start_pending_q <= start_pending_d;
      acc_q <= acc_d;
      step_q <= step_d;
      cycle_ut_q <= cycle_ut_d;
      rate_pending_q <= rate_pending_d;
      ut_in_cycle_q <= ut_in_cycle_d;
      mt_in_cycle_q <= mt_in_cycle_d;
      cycle_q <= cycle_d;
      segment_q <= segment_d;
      slot_q <= slot_d;
      mt_in_slot_q <= mt_in_slot_d;
      ap_stamp_q <= ap_stamp_d;
      mtick_q <= mtick_d;
      cycle_start_q <= cycle_start_d;
      slot_start_q <= slot_start_d;
      action_point_q <= action_point_d;
      slot_end_q <= slot_end_d;
      static_end_q <= static_end_d;
      nit_start_q <= nit_start_d;
      cycle_end_q <= cycle_end_d;
      offset_pending_q <= offset_pending_d;
      offset_active_q <= offset_active_d;
      offset_negative_q <= offset_negative_d;
      offset_magnitude_q <= offset_magnitude_d;
      offset_remaining_q <= offset_remaining_d;
      offset_acc_q <= offset_acc_d;
      offset_threshold_q <= offset_threshold_d;
    end
  end

  // Outputs
  always_comb begin
    tb_o = '0;
    tb_o.running = running_q;
    tb_o.utick = utick_q;
    tb_o.mtick = mtick_q;
    tb_o.stamp = stamp_q;
    tb_o.ut_in_cycle = ut_in_cycle_q;
    tb_o.mt_in_cycle = mt_in_cycle_q;
    tb_o.cycle = cycle_q;
    tb_o.segment = segment_q;
    tb_o.slot = slot_q;
    tb_o.mt_in_slot = mt_in_slot_q;
    tb_o.cycle_start = cycle_start_q;
    tb_o.slot_start = slot_start_q;
    tb_o.action_point = action_point_q;
    tb_o.ap_stamp = ap_stamp_q;
    tb_o.slot_end = slot_end_q;
    tb_o.static_end = static_end_q;
    tb_o.nit_start = nit_start_q;
    tb_o.cycle_end = cycle_end_q;
  end

  logic unused_inputs;
  assign unused_inputs = ^{poc_i, cfg_i};

  // Checks
  logic schedule_strobe;
  logic offset_starting;
  logic [StepW-1:0] offset_twice;

  assign schedule_strobe = cycle_start_q || slot_start_q || action_point_q || slot_end_q ||
      static_end_q || nit_start_q || cycle_end_q;
  assign offset_starting = running_q && utick && offset_pending_q && segment_q == SEG_NIT;
  assign offset_twice = StepW'(offset_magnitude_q) << 1;

  `STG_ASSERT(strobe_on_utick, mtick_q || schedule_strobe |-> utick_q)
  `STG_ASSERT(schedule_strobe_running, schedule_strobe |-> running_q)
  `STG_ASSERT(mt_in_cycle_range, running_q |-> mt_in_cycle_q < cfg_i.cycle_len)
  `STG_ASSERT(slot_range,
              running_q && segment_q == SEG_STATIC |-> slot_q != '0 && slot_q <= cfg_i.static_slots)
  `STG_ASSERT(slot_zero_outside_static, running_q && segment_q != SEG_STATIC |-> slot_q == '0)
  `STG_ASSERT(dda_phase_range, running_q |-> acc_q < cycle_ut_q)
  `STG_ASSERT(offset_done_by_cycle_end,
              running_q && utick && cycle_wrap && offset_active_q |-> offset_remaining_d == '0)
  `STG_ASSERT(offset_fits_nit, offset_starting && offset_negative_q |-> steps_left >= offset_twice)
  `STG_ASSERT(offset_after_static, corr_i.offset_valid && running_q |-> segment_q != SEG_STATIC)

endmodule
