// Clock sync midpoint and limit check

module clock_sync_mid_check
  import stg_pkg::*;
(
    input logic                          clk_i,
    input stg_cfg_t                      cfg_i,
    input logic                          running_i,
    input logic                          cycle_start_i,
    input logic                          static_end_i,
    input logic                          action_point_i,
    input logic        [StaticSlotW-1:0] slot_i,
    input logic                          sync_frame_i,
    input logic                          event_i,
    input logic        [StaticSlotW-1:0] event_slot_i,
    input logic signed [       DevW-1:0] deviation_i,
    input logic                          faulty_i
);

  localparam int unsigned CountW = 4;
  localparam int unsigned WideW = DevW + 2;
  localparam logic [CountW-1:0] MaxReadings = CountW'(MaxSyncSlots);
  // Readings may still arrive this many clocks after the static segment ends
  localparam logic [3:0] LateClocks = 4'd4;
  // Shortest NIT in clocks, well past the 15 clocks the corrections take
  localparam logic [4:0] NitClocks = 5'd20;
  // Readings are narrowed to -4 to 3, and the offset limit to 0 to 7 or to values above 32,760,
  // which keeps every order, tie and clamp of the readings in reach of the solver
  localparam int unsigned ReadingBits = 2;
  localparam int unsigned LimitBits = 3;

  // Hold reset for the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Keep the configuration and the schedule state as the protocol runs them
  stg_cfg_t cfg_q;
  logic running_q = 1'b0;
  logic [CycleW-1:0] cycle_q = '0;
  logic in_static_q = 1'b0;
  logic [3:0] late_q = '0;
  logic [4:0] nit_q = '0;
  logic new_cycle;
  logic [CycleW-1:0] cycle;

  assign new_cycle = cycle_start_i || (running_i && !running_q);
  assign cycle = cycle_start_i ? cycle_q + 1'b1 : cycle_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
    running_q <= running_i;
    cycle_q <= cycle;
    if (new_cycle) begin
      in_static_q <= 1'b1;
    end else if (static_end_i) begin
      in_static_q <= 1'b0;
    end
    if (static_end_i) begin
      late_q <= LateClocks;
      nit_q  <= NitClocks;
    end else begin
      if (late_q != '0) late_q <= late_q - 1'b1;
      if (nit_q != '0) nit_q <= nit_q - 1'b1;
    end
  end

  // Record the readings of the cycle and which of them are faulty
  logic own_frame;
  logic own_reading;
  logic take_reading;
  logic signed [DevW-1:0] reading;
  logic [CountW-1:0] count_q = '0;
  logic [CountW-1:0] faulty_q = '0;
  logic good_seen_q = 1'b0;
  logic signed [DevW-1:0] good_min_q = '0;
  logic signed [DevW-1:0] good_max_q = '0;

  assign own_frame = running_i && in_static_q && action_point_i && slot_i == cfg_i.key_slot &&
      sync_frame_i;
  assign own_reading = own_frame && cfg_i.sync_node;
  assign take_reading = own_reading || event_i;
  assign reading = own_reading ? '0 : deviation_i;

  always_ff @(posedge clk_i) begin
    if (new_cycle) begin
      count_q <= '0;
      faulty_q <= '0;
      good_seen_q <= 1'b0;
    end else if (take_reading) begin
      count_q <= count_q + 1'b1;
      if (faulty_i) begin
        faulty_q <= faulty_q + 1'b1;
      end else begin
        good_seen_q <= 1'b1;
        if (!good_seen_q || reading < good_min_q) good_min_q <= reading;
        if (!good_seen_q || reading > good_max_q) good_max_q <= reading;
      end
    end
  end

  // Legal inputs: a running schedule, readings only in the static segment and one per clock, at
  // most 15 a cycle, a NIT between the static end and the next cycle, and a fixed configuration
  always_comb begin
    if (!started_q) assume (!running_i);
    if (started_q) assume (cfg_i == cfg_q);
    if (running_q) assume (running_i);
    if (!running_i) assume (!cycle_start_i && !static_end_i && !event_i && !action_point_i);
    if (in_static_q) assume (!cycle_start_i);
    if (!in_static_q) assume (!static_end_i);
    if (nit_q != '0) assume (!cycle_start_i);
    if (new_cycle || !(in_static_q || late_q != '0)) assume (!event_i);
    if (!in_static_q || static_end_i || new_cycle) assume (!action_point_i);
    assume (!(own_frame && event_i));
    if (take_reading) assume (count_q < MaxReadings);
`ifndef CHECK_SELECTION
    assume (deviation_i[DevW-1:ReadingBits] == '0 || deviation_i[DevW-1:ReadingBits] == '1);
    assume (cfg_i.offset_limit < CorrW'(2 ** LimitBits) ||
            cfg_i.offset_limit > CorrW'(2 ** (CorrW - 1) - 2 ** LimitBits));
`endif
  end

  // Report the started sync frame a clock later, as media access does, and keep it apart from
  // the next frame reading, as slots are
  logic own_q = 1'b0;

  always_ff @(posedge clk_i) begin
    own_q <= own_frame;
  end

  always_comb begin
    if (own_q) assume (!event_i);
  end

  // Clock sync with the inputs above
  stg_tb_t tb;
  stg_poc_ctrl_t poc;
  stg_sync_evt_t sync_evt;
  stg_corr_t corr;
  logic corr_ok;
  logic corr_fail;
  stg_cs_status_t status;
  stg_sync_evt_t shown;

  always_comb begin
    tb = '0;
    tb.running = running_i;
    tb.cycle = cycle;
    tb.slot = slot_i;
    tb.cycle_start = cycle_start_i;
    tb.action_point = action_point_i;
    tb.static_end = static_end_i;
    poc = '0;
    poc.state = POC_NORMAL_ACTIVE;
    sync_evt = '0;
    sync_evt.valid = event_i;
    sync_evt.slot = event_slot_i;
    sync_evt.odd = cycle[0];
    sync_evt.deviation = deviation_i;
  end

  stg_clock_sync u_sync (
      .clk_i      (clk_i),
      .rst_n_i    (started_q),
      .cfg_i      (cfg_i),
      .tb_i       (tb),
      .poc_i      (poc),
      .sync_evt_i (sync_evt),
      .sync_started_i(own_q),
      .corr_o     (corr),
      .corr_ok_o  (corr_ok),
      .corr_fail_o(corr_fail),
      .status_o   (status),
      .reading_o  (shown)
  );

  // Clamp a value to the configured offset limit
  logic signed [WideW-1:0] limit;
  logic signed [WideW-1:0] low_bound;
  logic signed [WideW-1:0] high_bound;
  logic signed [WideW-1:0] offset;

  function automatic logic signed [WideW-1:0] clamp(input logic signed [WideW-1:0] value,
                                                    input logic signed [WideW-1:0] bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  assign limit = WideW'(cfg_i.offset_limit);
  assign low_bound = clamp(WideW'(good_min_q), limit);
  assign high_bound = clamp(WideW'(good_max_q), limit);
  assign offset = WideW'($signed(corr.offset));

  // Discard count of the protocol's table
  logic [CountW-1:0] discard;

  assign discard = (count_q >= CountW'(7)) ? CountW'(2) : (count_q >= CountW'(4)) ? CountW'(1) :
      CountW'(0);

  // Offset inside the clamped range of the good readings when at most k are faulty
  logic offset_in_good_range;
  logic offset_in_limit;
  logic rate_in_limit;
  logic signed [WideW-1:0] rate_limit;
  logic signed [WideW-1:0] rate;

  assign offset_in_good_range = !corr.offset_valid || (count_q == '0 ? offset == '0 :
      (faulty_q > discard || (low_bound <= offset && offset <= high_bound)));
  assign offset_in_limit = !corr.offset_valid || (-limit <= offset && offset <= limit);
  assign rate_limit = (cfg_i.rate_limit > CorrW'(2 ** (CorrW - 1) - 1)) ?
      WideW'(2 ** (CorrW - 1) - 1) : WideW'(cfg_i.rate_limit);
  assign rate = WideW'($signed(corr.rate));
  assign rate_in_limit = !corr.rate_valid || (-rate_limit <= rate && rate <= rate_limit);

`ifdef CHECK_SELECTION
  // With free lists, the offset is the clamped midpoint of the entries that the discard rule
  // picks for the readings of the cycle, and fewer than 4 readings are flagged
  logic signed [WideW-1:0] picked_small;
  logic signed [WideW-1:0] picked_large;
  logic signed [WideW-1:0] picked_sum;
  logic signed [WideW-1:0] biased_sum;
  logic signed [WideW-1:0] midpoint;
  logic offset_selected;
  logic few_flagged;

  assign picked_small = WideW'($signed(u_sync.u_off_small.value_o[discard]));
  assign picked_large = WideW'($signed(u_sync.u_off_large.value_o[discard]));
  assign picked_sum = picked_small + picked_large;
  assign biased_sum = picked_sum < 0 ? picked_sum + WideW'(1) : picked_sum;
  assign midpoint = biased_sum >>> 1;
  assign offset_selected = !corr.offset_valid || offset == (count_q == '0 ? '0 : clamp(
      midpoint, limit
  ));
  assign few_flagged = !corr.offset_valid ||
      status.few_readings == (count_q != '0 && count_q < CountW'(4));
`endif

  always_ff @(posedge clk_i) begin
    if (started_q) begin
`ifdef CHECK_LIMITS
      assert (offset_in_limit);
      assert (rate_in_limit);
`elsif CHECK_SELECTION
      assert (offset_selected);
      assert (few_flagged);
`else
      assert (offset_in_good_range);
`endif
    end
  end

  // Reach a correction from 7 readings with two faulty, and a clamped one
  always_ff @(posedge clk_i) begin
    if (started_q) begin
`ifdef CHECK_SELECTION
      cover (corr.offset_valid && count_q == MaxReadings);
`endif
      cover (corr.offset_valid && count_q == CountW'(7) && faulty_q == CountW'(2) &&
             good_min_q < good_max_q);
      cover (corr.offset_valid && limit != '0 && offset == -limit);
    end
  end

endmodule
