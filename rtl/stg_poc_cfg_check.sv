// POC configuration check

module stg_poc_cfg_check
  import stg_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_n_i,
    // Only some fields of the configuration are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     start_i,
    output logic     busy_o,
    output logic     done_o,
    output logic     pass_o
);

  `include "stg_assert.svh"

  localparam int unsigned ProductW = 22;
  localparam int unsigned UtW = 18;
  localparam int unsigned WideW = 32;
  localparam int unsigned MaxCycleLen = 16000;
  localparam int unsigned MinStaticSlots = 2;
  localparam int unsigned MinTssLen = 3;
  localparam int unsigned MinNitLen = 2;
  // Channel idle, 11 bits
  localparam int unsigned IdleBits = 11;
  localparam int unsigned IdleUt = 8 * IdleBits;
  // Drift of two oscillators within 1,500 ppm, as 3 / 1,000 of a time, and twice that
  localparam int unsigned DriftNum = 3;
  localparam int unsigned DriftTwiceNum = 6;

  // Fixed part of a static frame in bits: frame start, frame end and 19 bytes of 10 bits
  localparam int unsigned FrameFixedBits = 2 + 2 + 10 * (5 + 2 + 8 + 4);

  // Check rules, one flag each
  typedef struct packed {
    logic cycle_sum;
    logic slot_fits_frame;
    logic nit_covers_offset;
    logic static_slots;
    logic key_slot;
    logic tss_len;
    logic action_point;
    logic cycle_len;
    logic recovery;
    logic minislot_ap;
    logic minislot_idle;
    logic shadow_slot;
    logic shadow_delay;
    logic candidate_window;
    logic static_idle;
    logic pair_window;
  } rules_t;

  logic   [ProductW-1:0] static_sum_q;
  logic   [ProductW-1:0] dynamic_sum_q;
  logic   [ProductW-1:0] tail_sum_q;
  logic   [     UtW-1:0] slot_room_ut_q;
  logic   [     UtW-1:0] frame_ut_q;
  logic   [MtCycleW-1:0] cycle_len_q;
  logic                  slot_room_ok_q;
  logic                  nit_len_ok_q;
  rules_t                simple_q;
  rules_t                rules;
  rules_t                rules_q;
  logic   [   WideW-1:0] nit_span_q;
  logic   [   WideW-1:0] offset_span_q;
  logic   [   WideW-1:0] rate_span_q;
  logic   [   WideW-1:0] nit_span_ut;
  logic   [     UtW-1:0] window_room_ut_q;
  logic                  window_room_ok_q;
  logic   [   WideW-1:0] window_room_scaled;
  logic   [   WideW-1:0] static_drift_twice;
  logic   [     UtW-1:0] idle_room_ut_q;
  logic                  idle_room_ok_q;
  logic   [     UtW-1:0] frame_idle_ut_q;
  logic   [     UtW-1:0] pair_room_ut_q;
  logic                  pair_room_ok_q;
  logic   [   WideW-1:0] pair_room_scaled;
  logic   [   WideW-1:0] cycle_drift;
  logic   [     UtW-1:0] slot_ut;
  logic   [     UtW-1:0] window_need_ut;
  logic   [  SlotLenW:0] twice_ap;
  logic   [     UtW-1:0] frame_bits;
  logic   [     UtW-1:0] minislot_gap_ut_q;
  logic                  minislot_gap_ok_q;
  logic   [     UtW-1:0] shadow_ut_q;
  logic   [     UtW-1:0] takeover_ut_q;
  logic   [     UtW-1:0] takeover_need_ut_q;
  logic   [         6:0] minislot_room;
  logic   [         1:0] stage_q;
  logic                  pass_q;

  // Multiply a macrotick count by the microticks per macrotick, by shift and add
  function automatic logic [UtW-1:0] mt_to_ut(input logic [SlotLenW-1:0] mt, input stg_rate_e rate);
    logic [UtW-1:0] value;
    logic [UtW-1:0] result;
    value = UtW'(mt);
    unique case (rate)
      RATE_5M:  result = (value << 5) + (value << 3);
      RATE_2M5: result = (value << 4) + (value << 2);
      default:  result = (value << 6) + (value << 4);
    endcase
    return result;
  endfunction

  // Multiply a wide macrotick count by the microticks per macrotick
  function automatic logic [WideW-1:0] mt_to_ut_wide(input logic [WideW-1:0] mt,
                                                     input stg_rate_e rate);
    logic [WideW-1:0] result;
    unique case (rate)
      RATE_5M:  result = (mt << 5) + (mt << 3);
      RATE_2M5: result = (mt << 4) + (mt << 2);
      default:  result = (mt << 6) + (mt << 4);
    endcase
    return result;
  endfunction

  // Derive the frame length and the action point margin
  assign twice_ap = (SlotLenW + 1)'(cfg_i.action_point) << 1;
  assign frame_bits = UtW'(cfg_i.tss_len) + UtW'(FrameFixedBits) +
      (UtW'(cfg_i.static_payload) << 4) + (UtW'(cfg_i.static_payload) << 2);

  // Hold the precision, taken as D, and the offset limit from both sides of the slot
  assign slot_ut = mt_to_ut(cfg_i.static_slot_len, cfg_i.rate);
  assign window_need_ut = (mt_to_ut(SlotLenW'(cfg_i.action_point), cfg_i.rate) +
                           UtW'(cfg_i.offset_limit)) << 1;

  // Keep the minislot action point D from the minislot end
  assign minislot_room = 7'(cfg_i.minislot_len) - 7'(cfg_i.minislot_ap);

  // Compute products and simple range rules
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      static_sum_q   <= '0;
      dynamic_sum_q  <= '0;
      tail_sum_q     <= '0;
      slot_room_ut_q <= '0;
      frame_ut_q     <= '0;
      cycle_len_q    <= '0;
      slot_room_ok_q <= 1'b0;
      nit_len_ok_q   <= 1'b0;
      simple_q       <= '0;
      minislot_gap_ut_q  <= '0;
      minislot_gap_ok_q  <= 1'b0;
      shadow_ut_q        <= '0;
      takeover_ut_q      <= '0;
      takeover_need_ut_q <= '0;
      nit_span_q         <= '0;
      offset_span_q      <= '0;
      rate_span_q        <= '0;
      window_room_ut_q   <= '0;
      window_room_ok_q   <= 1'b0;
      idle_room_ut_q     <= '0;
      idle_room_ok_q     <= 1'b0;
      frame_idle_ut_q    <= '0;
      pair_room_ut_q     <= '0;
      pair_room_ok_q     <= 1'b0;
    end else begin
      static_sum_q <= ProductW'(cfg_i.static_slots) * ProductW'(cfg_i.static_slot_len);
      dynamic_sum_q <= ProductW'(cfg_i.minislots) * ProductW'(cfg_i.minislot_len);
      tail_sum_q <= ProductW'(cfg_i.symbol_window) + ProductW'(cfg_i.nit_len);
      slot_room_ok_q <= (SlotLenW + 1)'(cfg_i.static_slot_len) >= twice_ap;
      slot_room_ut_q <= mt_to_ut(
          SlotLenW'((SlotLenW + 1)'(cfg_i.static_slot_len) - twice_ap), cfg_i.rate
      );
      frame_ut_q <= frame_bits << 3;
      nit_len_ok_q <= cfg_i.nit_len >= 10'(MinNitLen);
      cycle_len_q <= cfg_i.cycle_len;

      // The time base shortens a NIT by at most one microtick in two, so a negative correction
      // needs twice its size in NIT microticks. A rate correction at its limit shortens every
      // macrotick, and the cycle length scales the rule to leave out the divide.
      nit_span_q <= WideW'(cfg_i.cycle_len) * WideW'(10'(cfg_i.nit_len - 10'(MinNitLen)));
      offset_span_q <= WideW'(cfg_i.cycle_len) * WideW'(cfg_i.offset_limit);
      rate_span_q <= WideW'(10'(cfg_i.nit_len - 10'(MinNitLen))) * WideW'(cfg_i.rate_limit);

      // Room of the candidate window, half a slot each side of the action point
      window_room_ok_q <= slot_ut >= window_need_ut;
      window_room_ut_q <= slot_ut - window_need_ut;

      // Frame and channel idle between the action point and the slot end
      idle_room_ok_q <= cfg_i.static_slot_len >= SlotLenW'(cfg_i.action_point);
      idle_room_ut_q <= mt_to_ut(cfg_i.static_slot_len - SlotLenW'(cfg_i.action_point),
                                 cfg_i.rate);
      frame_idle_ut_q <= (frame_bits + UtW'(IdleBits)) << 3;

      // Room of the pair window, a slot less a microtick each side of the action point
      pair_room_ok_q <= cfg_i.static_slot_len > SlotLenW'(cfg_i.action_point) &&
          mt_to_ut(cfg_i.static_slot_len - SlotLenW'(cfg_i.action_point), cfg_i.rate) >
          UtW'(cfg_i.offset_limit);
      pair_room_ut_q <= mt_to_ut(cfg_i.static_slot_len - SlotLenW'(cfg_i.action_point), cfg_i.rate) -
          UtW'(cfg_i.offset_limit) - UtW'(1);

      simple_q <= '1;
      simple_q.static_slots <= cfg_i.static_slots >= StaticSlotW'(MinStaticSlots);
      simple_q.key_slot          <= !(cfg_i.coldstart || cfg_i.sync_node) ||
          (cfg_i.key_slot != '0 && cfg_i.key_slot <= cfg_i.static_slots);
      simple_q.tss_len <= cfg_i.tss_len >= 4'(MinTssLen);
      simple_q.action_point <= cfg_i.action_point != '0;
      simple_q.cycle_len <= cfg_i.cycle_len <= MtCycleW'(MaxCycleLen);
      simple_q.recovery <= cfg_i.recovery_cycles == '0 || cfg_i.halt_limit == '0 ||
          5'(cfg_i.passive_limit) + 5'(cfg_i.recovery_cycles) < 5'(cfg_i.halt_limit);

      simple_q.minislot_ap <= cfg_i.minislots == '0 ||
          (6'(cfg_i.minislot_ap) >= cfg_i.action_point &&
           cfg_i.minislot_len >= 6'(cfg_i.minislot_ap) &&
           minislot_room >= 7'(cfg_i.action_point));

      // Dynamic frames need an idle channel two minislots on, less twice D
      minislot_gap_ok_q <= {cfg_i.minislot_len, 1'b0} >= {cfg_i.action_point, 1'b0};
      minislot_gap_ut_q <= mt_to_ut(SlotLenW'({cfg_i.minislot_len, 1'b0}) -
                                    SlotLenW'({cfg_i.action_point, 1'b0}), cfg_i.rate);

      // Shadow takeover needs room for the delay and a delay past D and both margins
      shadow_ut_q <= (frame_bits + UtW'(cfg_i.shadow_delay)) << 3;
      takeover_ut_q <= UtW'(cfg_i.shadow_delay) << 3;
      takeover_need_ut_q <= mt_to_ut(SlotLenW'(cfg_i.action_point), cfg_i.rate) +
          (UtW'(cfg_i.bg_margin) << 1);
    end
  end

  // Scale the wide terms
  assign nit_span_ut = mt_to_ut_wide(nit_span_q, cfg_i.rate);
  assign window_room_scaled = (WideW'(window_room_ut_q) << 10) -
      (WideW'(window_room_ut_q) << 4) - (WideW'(window_room_ut_q) << 3);
  assign static_drift_twice = mt_to_ut_wide(WideW'(static_sum_q), cfg_i.rate) *
      WideW'(DriftTwiceNum);
  assign pair_room_scaled = (WideW'(pair_room_ut_q) << 10) - (WideW'(pair_room_ut_q) << 4) -
      (WideW'(pair_room_ut_q) << 3);
  assign cycle_drift = mt_to_ut_wide(WideW'(cycle_len_q), cfg_i.rate) * WideW'(DriftNum);

  // Combine the rules
  always_comb begin
    rules                   = simple_q;
    rules.cycle_sum         = static_sum_q + dynamic_sum_q + tail_sum_q == ProductW'(cycle_len_q);
    rules.slot_fits_frame   = slot_room_ok_q && slot_room_ut_q >= frame_ut_q;
    rules.nit_covers_offset = nit_len_ok_q && nit_span_ut >= (offset_span_q << 1) + rate_span_q;
    rules.candidate_window  = window_room_ok_q && window_room_scaled > static_drift_twice;
    rules.static_idle       = idle_room_ok_q && idle_room_ut_q >= frame_idle_ut_q;
    rules.pair_window       = pair_room_ok_q && pair_room_scaled > cycle_drift;
    rules.minislot_idle     = cfg_i.minislots == '0 ||
        (minislot_gap_ok_q && minislot_gap_ut_q >= UtW'(IdleUt));
    rules.shadow_slot       = cfg_i.shadow_delay == '0 ||
        (slot_room_ok_q && slot_room_ut_q >= shadow_ut_q);
    rules.shadow_delay      = cfg_i.shadow_delay == '0 || takeover_ut_q >= takeover_need_ut_q;
  end

  // Sequence the check over the pipeline
  // The rules are registered on every clock, so the verdict is ready with done_o although the
  // configuration is taken only with the command.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= '0;
      rules_q <= '0;
      pass_q  <= 1'b0;
    end else begin
      stage_q <= {stage_q[0], start_i};
      rules_q <= rules;
      if (stage_q[1]) begin
        pass_q <= &rules_q;
      end
    end
  end

  assign busy_o = stage_q != '0;
  assign done_o = stage_q[1];
  assign pass_o = stage_q[1] ? &rules_q : pass_q;

  `STG_ASSERT(StartWhenIdle, start_i |-> stage_q == '0)

endmodule
