// Clock synchronization

module stg_clock_sync
  import stg_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_n_i,
    input  stg_cfg_t       cfg_i,
    input  stg_tb_t        tb_i,
    input  stg_poc_ctrl_t  poc_i,
    input  stg_sync_evt_t  sync_evt_i,
    input  logic           sync_started_i,
    output stg_corr_t      corr_o,
    output logic           corr_ok_o,
    output logic           corr_fail_o,
    output stg_cs_status_t status_o,
    output stg_sync_evt_t  reading_o
);

  `include "stg_assert.svh"

  localparam int unsigned ListDepth = 3;
  localparam int unsigned RateW = DevW + 2;
  localparam int unsigned SumW = RateW + 2;
  localparam int unsigned CountW = 4;
  localparam int unsigned TimerW = 4;
  // Readings are taken on the static_end clock and this many clocks after it, so frame
  // processing must deliver the last static slot's event within that window.
  localparam logic [TimerW-1:0] AcceptLast = TimerW'(7);
  // Both lists have settled this many clocks after static_end
  localparam logic [TimerW-1:0] ComputeAt = TimerW'(13);
  localparam logic [CountW-1:0] CountMax = '1;

  // Clear on startup entry and when the schedule stops
  logic running_q;
  stg_poc_state_e poc_state_q;
  logic clear;

  assign clear = (poc_i.state == POC_STARTUP && poc_state_q != POC_STARTUP) ||
      (running_q && !tb_i.running);

  // Collection window
  logic [TimerW-1:0] timer_q, timer_d;
  logic closed_q, closed_d;
  logic odd_cycle_q, odd_cycle_d;
  logic accept;
  logic compute;
  logic new_cycle;

  assign new_cycle = tb_i.cycle_start || (tb_i.running && !running_q);
  assign accept = tb_i.running && !closed_q && !new_cycle && !clear;
  assign compute = timer_q == ComputeAt;

  // Reading intake, frame events first and the own reading when free
  // The own reading follows the sync frame that media access started in the key slot, never the
  // POC state at the action point, because the frame got its sync flag when it was prepared and
  // may not start at all.
  logic own_pending_q, own_pending_d;
  logic own_start;
  logic own_due;
  logic take_event;
  logic take_own;

  assign own_start = sync_started_i && cfg_i.sync_node;
  assign own_due = own_pending_q || own_start;
  assign take_event = accept && sync_evt_i.valid;
  assign take_own = accept && own_due && !sync_evt_i.valid;

  logic reading_valid_q;
  logic reading_own_q;
  logic reading_odd_q;
  logic [StaticSlotW-1:0] reading_slot_q;
  logic signed [DevW-1:0] reading_value_q;

  // Even-cycle deviations per sync slot
  logic [MaxSyncSlots-1:0] even_valid_q;
  logic [MaxSyncSlots-1:0][StaticSlotW-1:0] even_slot_q;
  logic signed [MaxSyncSlots-1:0][DevW-1:0] even_dev_q;
  logic [CountW-1:0] even_count_q;
  logic own_even_q;
  logic signed [CorrW-1:0] even_offset_q;
  logic even_clear;

  assign even_clear = clear || (tb_i.cycle_start && !tb_i.cycle[0]);

  // Rate reading pipeline
  logic pair_valid_q;
  logic pair_own_q;
  logic [MaxSyncSlots-1:0] pair_hit_q;
  logic signed [DevW-1:0] pair_odd_q;
  logic rate_in_valid_q;
  logic signed [RateW-1:0] rate_in_q;

  logic signed [DevW-1:0] even_selected;
  logic [MaxSyncSlots-1:0] pair_hit;

  // Compare the odd reading slot with every even entry
  always_comb begin
    for (int i = 0; i < MaxSyncSlots; i++) begin
      pair_hit[i] = even_valid_q[i] && even_slot_q[i] == reading_slot_q;
    end
  end

  always_comb begin
    even_selected = '0;
    for (int i = 0; i < MaxSyncSlots; i++) begin
      even_selected |= pair_hit_q[i] ? even_dev_q[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      running_q <= 1'b0;
      poc_state_q <= POC_CONFIG;
      timer_q <= '0;
      closed_q <= 1'b0;
      odd_cycle_q <= 1'b0;
      own_pending_q <= 1'b0;
      reading_valid_q <= 1'b0;
      reading_own_q <= 1'b0;
      reading_odd_q <= 1'b0;
      reading_slot_q <= '0;
      reading_value_q <= '0;
      even_valid_q <= '0;
      even_slot_q <= '0;
      even_dev_q <= '0;
      even_count_q <= '0;
      own_even_q <= 1'b0;
      pair_valid_q <= 1'b0;
      pair_own_q <= 1'b0;
      pair_hit_q <= '0;
      pair_odd_q <= '0;
      rate_in_valid_q <= 1'b0;
      rate_in_q <= '0;
    end else begin
      running_q <= tb_i.running;
      poc_state_q <= poc_i.state;
      timer_q <= timer_d;
      closed_q <= closed_d;
      odd_cycle_q <= odd_cycle_d;
      own_pending_q <= own_pending_d;

      // Register the reading
      reading_valid_q <= take_event || take_own;
      reading_own_q <= take_own;
      reading_odd_q <= take_event ? sync_evt_i.odd : tb_i.cycle[0];
      reading_slot_q <= sync_evt_i.slot;
      reading_value_q <= take_event ? sync_evt_i.deviation : '0;

      // Store even readings
      if (even_clear) begin
        even_valid_q <= '0;
        even_count_q <= '0;
        own_even_q   <= 1'b0;
      end else if (reading_valid_q && !reading_odd_q) begin
        if (reading_own_q) begin
          own_even_q <= 1'b1;
        end else if (even_count_q < CountW'(MaxSyncSlots)) begin
          even_valid_q[even_count_q] <= 1'b1;
          even_slot_q[even_count_q] <= reading_slot_q;
          even_dev_q[even_count_q] <= reading_value_q;
          even_count_q <= even_count_q + 1'b1;
        end
      end

      // Pair odd readings with the even ones of the same slot
      pair_valid_q <= reading_valid_q && reading_odd_q && !clear &&
          (reading_own_q ? own_even_q : |pair_hit);
      pair_own_q <= reading_own_q;
      pair_hit_q <= pair_hit;
      pair_odd_q <= reading_value_q;
      rate_in_valid_q <= pair_valid_q && !clear;
      rate_in_q <= pair_own_q ? '0 :
          RateW'(pair_odd_q) - RateW'(even_selected) + RateW'(even_offset_q);
    end
  end

  // Offset and rate reading lists
  logic off_small_busy;
  logic off_large_busy;
  logic rate_small_busy;
  logic rate_large_busy;
  logic list_clear;
  logic [ListDepth-1:0] off_small_valid;
  logic [ListDepth-1:0] off_large_valid;
  logic [ListDepth-1:0] rate_small_valid;
  logic [ListDepth-1:0] rate_large_valid;
  logic signed [ListDepth-1:0][DevW-1:0] off_small;
  logic signed [ListDepth-1:0][DevW-1:0] off_large;
  logic signed [ListDepth-1:0][RateW-1:0] rate_small;
  logic signed [ListDepth-1:0][RateW-1:0] rate_large;

  assign list_clear = clear || new_cycle;

  stg_clock_sync_sort #(
      .Width      (DevW),
      .Depth      (ListDepth),
      .KeepLargest(1'b0)
  ) u_off_small (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .clear_i   (list_clear),
      .in_valid_i(reading_valid_q && !list_clear),
      .in_value_i(reading_value_q),
      .valid_o   (off_small_valid),
      .value_o   (off_small),
      .busy_o    (off_small_busy)
  );

  stg_clock_sync_sort #(
      .Width      (DevW),
      .Depth      (ListDepth),
      .KeepLargest(1'b1)
  ) u_off_large (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .clear_i   (list_clear),
      .in_valid_i(reading_valid_q && !list_clear),
      .in_value_i(reading_value_q),
      .valid_o   (off_large_valid),
      .value_o   (off_large),
      .busy_o    (off_large_busy)
  );

  stg_clock_sync_sort #(
      .Width      (RateW),
      .Depth      (ListDepth),
      .KeepLargest(1'b0)
  ) u_rate_small (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .clear_i   (list_clear),
      .in_valid_i(rate_in_valid_q && !list_clear),
      .in_value_i(rate_in_q),
      .valid_o   (rate_small_valid),
      .value_o   (rate_small),
      .busy_o    (rate_small_busy)
  );

  stg_clock_sync_sort #(
      .Width      (RateW),
      .Depth      (ListDepth),
      .KeepLargest(1'b1)
  ) u_rate_large (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .clear_i   (list_clear),
      .in_valid_i(rate_in_valid_q && !list_clear),
      .in_value_i(rate_in_q),
      .valid_o   (rate_large_valid),
      .value_o   (rate_large),
      .busy_o    (rate_large_busy)
  );

  // Reading counts
  logic [CountW-1:0] off_count_q;
  logic [CountW-1:0] rate_count_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      off_count_q  <= '0;
      rate_count_q <= '0;
    end else if (list_clear) begin
      off_count_q  <= '0;
      rate_count_q <= '0;
    end else begin
      if (reading_valid_q && off_count_q != CountMax) begin
        off_count_q <= off_count_q + 1'b1;
      end
      if (rate_in_valid_q && rate_count_q != CountMax) begin
        rate_count_q <= rate_count_q + 1'b1;
      end
    end
  end

  // Window timer from static_end to the computation
  always_comb begin
    timer_d = timer_q;
    closed_d = closed_q;
    odd_cycle_d = odd_cycle_q;
    own_pending_d = own_pending_q;
    if (timer_q != '0) begin
      timer_d = timer_q + 1'b1;
      if (timer_q == AcceptLast) begin
        closed_d = 1'b1;
      end
      if (timer_q == ComputeAt) begin
        timer_d = '0;
      end
    end
    if (tb_i.running && tb_i.static_end && !closed_q) begin
      timer_d = TimerW'(1);
      odd_cycle_d = tb_i.cycle[0];
    end
    if (take_own) begin
      own_pending_d = 1'b0;
    end else if (own_start) begin
      own_pending_d = 1'b1;
    end
    if (new_cycle) begin
      closed_d = 1'b0;
    end
    if (clear || new_cycle) begin
      timer_d = '0;
      own_pending_d = 1'b0;
    end
    if (clear) begin
      closed_d = 1'b0;
    end
  end

  // Pick the (k+1)-th smallest and largest and halve their sum toward zero
  function automatic logic [1:0] trim_count(input logic [CountW-1:0] count);
    if (count >= CountW'(7)) begin
      return 2'd2;
    end else if (count >= CountW'(4)) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  function automatic logic signed [SumW-1:0] halve_to_zero(input logic signed [SumW-1:0] sum);
    logic signed [SumW-1:0] biased;
    biased = sum < 0 ? sum + SumW'(1) : sum;
    return biased >>> 1;
  endfunction

  logic [1:0] off_trim;
  logic [1:0] rate_trim;
  logic signed [SumW-1:0] off_mid;
  logic signed [SumW-1:0] rate_mid;

  assign off_trim = trim_count(off_count_q);
  assign rate_trim = trim_count(rate_count_q);
  assign off_mid = halve_to_zero(
      SumW'($signed(off_small[off_trim])) + SumW'($signed(off_large[off_trim]))
  );
  assign rate_mid = halve_to_zero(
      SumW'($signed(rate_small[rate_trim])) + SumW'($signed(rate_large[rate_trim]))
  );

  // Midpoint stage
  logic mid_valid_q;
  logic mid_odd_q;
  logic [CountW-1:0] mid_off_count_q;
  logic [CountW-1:0] mid_rate_count_q;
  logic signed [SumW-1:0] mid_off_q;
  logic signed [SumW-1:0] mid_rate_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mid_valid_q <= 1'b0;
      mid_odd_q <= 1'b0;
      mid_off_count_q <= '0;
      mid_rate_count_q <= '0;
      mid_off_q <= '0;
      mid_rate_q <= '0;
    end else begin
      mid_valid_q <= compute && !clear;
      mid_odd_q <= odd_cycle_q;
      mid_off_count_q <= off_count_q;
      mid_rate_count_q <= rate_count_q;
      mid_off_q <= off_count_q == '0 ? '0 : off_mid;
      mid_rate_q <= rate_mid;
    end
  end

  // Limit stage
  logic signed [SumW-1:0] damp;
  logic signed [SumW-1:0] off_limit;
  logic signed [SumW-1:0] rate_limit;
  logic signed [SumW-1:0] offset_clamped;
  logic offset_over;
  logic signed [SumW-1:0] rate_sum;
  logic signed [SumW-1:0] rate_damped;
  logic signed [SumW-1:0] rate_clamped;
  logic rate_over;
  logic rate_update;
  logic signed [CorrW-1:0] rate_q;

  // Cap the rate limit so the result still fits the correction field
  assign damp = SumW'(cfg_i.rate_damp);
  assign off_limit = SumW'(cfg_i.offset_limit);
  assign rate_limit = cfg_i.rate_limit[CorrW-1] ? SumW'(2 ** (CorrW - 1) - 1) :
      SumW'(cfg_i.rate_limit);

  always_comb begin
    offset_over = 1'b1;
    if (mid_off_q > off_limit) begin
      offset_clamped = off_limit;
    end else if (mid_off_q < -off_limit) begin
      offset_clamped = -off_limit;
    end else begin
      offset_clamped = mid_off_q;
      offset_over = 1'b0;
    end
  end

  // Damp the rate toward zero, never past it
  always_comb begin
    rate_sum = SumW'(rate_q) + mid_rate_q;
    if (rate_sum > damp) begin
      rate_damped = rate_sum - damp;
    end else if (rate_sum < -damp) begin
      rate_damped = rate_sum + damp;
    end else begin
      rate_damped = '0;
    end
    rate_over = 1'b1;
    if (rate_damped > rate_limit) begin
      rate_clamped = rate_limit;
    end else if (rate_damped < -rate_limit) begin
      rate_clamped = -rate_limit;
    end else begin
      rate_clamped = rate_damped;
      rate_over = 1'b0;
    end
  end

  assign rate_update = mid_valid_q && mid_odd_q && mid_rate_count_q != '0;

  stg_cs_status_t status_q;
  stg_corr_t corr_q;
  logic corr_ok_q;
  logic corr_fail_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rate_q <= '0;
      even_offset_q <= '0;
      status_q <= '0;
      corr_q <= '0;
      corr_ok_q <= 1'b0;
      corr_fail_q <= 1'b0;
    end else begin
      corr_q.offset_valid <= 1'b0;
      corr_q.rate_valid <= 1'b0;
      corr_ok_q <= 1'b0;
      corr_fail_q <= 1'b0;
      if (clear) begin
        rate_q <= '0;
        even_offset_q <= '0;
        corr_q <= '0;
        status_q.rate <= '0;
      end else if (mid_valid_q) begin
        // Publish the corrections and flags of this cycle
        corr_q.offset_valid <= 1'b1;
        corr_q.offset <= CorrW'(offset_clamped);
        if (!mid_odd_q) begin
          even_offset_q <= CorrW'(offset_clamped);
        end
        if (rate_update) begin
          rate_q <= CorrW'(rate_clamped);
          corr_q.rate_valid <= 1'b1;
          corr_q.rate <= CorrW'(rate_clamped);
          status_q.rate <= CorrW'(rate_clamped);
        end
        status_q.readings <= mid_off_count_q;
        status_q.few_readings <= mid_off_count_q != '0 && mid_off_count_q < CountW'(4);
        status_q.missing_sync <= mid_off_count_q == '0;
        status_q.offset_clamped <= offset_over;
        status_q.rate_clamped <= rate_update && rate_over;
        status_q.offset <= CorrW'(offset_clamped);
        if (mid_off_count_q == '0 || offset_over || (rate_update && rate_over)) begin
          corr_fail_q <= 1'b1;
        end else begin
          corr_ok_q <= 1'b1;
        end
      end else if (tb_i.cycle_start && !tb_i.cycle[0]) begin
        even_offset_q <= '0;
      end
    end
  end

  assign corr_o = corr_q;
  assign corr_ok_o = corr_ok_q;
  assign corr_fail_o = corr_fail_q;
  assign status_o = status_q;

  // Show each reading as it enters the midpoint, the own reading under the key slot
  assign reading_o.valid = reading_valid_q;
  assign reading_o.slot = reading_own_q ? cfg_i.key_slot : reading_slot_q;
  assign reading_o.odd = reading_odd_q;
  assign reading_o.deviation = reading_value_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg_i,
    tb_i,
    poc_i,
    offset_clamped[SumW-1:CorrW],
    rate_clamped[SumW-1:CorrW],
    off_small_valid,
    off_large_valid,
    rate_small_valid,
    rate_large_valid,
    off_small_busy,
    off_large_busy,
    rate_small_busy,
    rate_large_busy
  };

  // Checks
  logic pipeline_busy;
  logic offset_in_limit;
  logic rate_in_limit;

  assign pipeline_busy = off_small_busy || off_large_busy || rate_small_busy || rate_large_busy ||
      reading_valid_q || pair_valid_q || rate_in_valid_q;
  assign offset_in_limit = SumW'(corr_q.offset) <= off_limit && SumW'(corr_q.offset) >= -off_limit;
  assign rate_in_limit = SumW'(corr_q.rate) <= rate_limit && SumW'(corr_q.rate) >= -rate_limit;

  logic offset_mid_bounded;
  logic rate_mid_bounded;

  assign offset_mid_bounded = off_mid >= SumW'($signed(
      off_small[off_trim]
  )) && off_mid <= SumW'($signed(
      off_large[off_trim]
  ));
  assign rate_mid_bounded = rate_mid >= SumW'($signed(
      rate_small[rate_trim]
  )) && rate_mid <= SumW'($signed(
      rate_large[rate_trim]
  ));

  `STG_ASSERT(lists_settled_at_compute, compute |-> !pipeline_busy)
  `STG_ASSERT(offset_midpoint_bounded, compute && off_count_q != '0 |-> offset_mid_bounded)
  `STG_ASSERT(rate_midpoint_bounded, compute && rate_count_q != '0 |-> rate_mid_bounded)
  `STG_ASSERT(
      midpoint_entries_valid,
      compute && off_count_q != '0 |-> off_small_valid[off_trim] && off_large_valid[off_trim])
  `STG_ASSERT(
      rate_entries_valid,
      compute && rate_count_q != '0 |-> rate_small_valid[rate_trim] && rate_large_valid[rate_trim])
  `STG_ASSERT(event_in_window, sync_evt_i.valid && tb_i.running && running_q |-> accept)
  `STG_ASSERT(offset_within_limit, corr_q.offset_valid |-> offset_in_limit)
  `STG_ASSERT(rate_within_limit, corr_q.rate_valid |-> rate_in_limit)
  `STG_ASSERT(ok_fail_exclusive, !(corr_ok_q && corr_fail_q))

endmodule
