// POC integration candidate

module stg_poc_candidate
  import stg_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_n_i,
    // Only some fields of the shared structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t       cfg_i,
    input  stg_tb_t        tb_i,
    input  stg_frame_evt_t frame_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           keep_i,
    input  logic           clear_i,
    output stg_tb_init_t   pair_o,
    output logic           busy_o
);

  `include "stg_assert.svh"

  localparam int unsigned SlotMtW = StaticSlotW + SlotLenW;
  localparam int unsigned SlotUtW = SlotLenW + 7;
  localparam int unsigned CycleUtW = MtCycleW + 7;
  localparam logic signed [StampW-1:0] ErrorLimit = StampW'(1 << (StampW - 2));

  // Startup frame of another node on its way through the timing stages
  typedef struct packed {
    logic              valid;
    logic [NodeW-1:0]  node_id;
    logic [SlotW-1:0]  slot_id;
    logic [CycleW-1:0] cycle;
    logic [StampW-1:0] ap_stamp;
    logic              in_static;
  } event_t;

  // Even-cycle startup frame waiting for its odd partner, with the start of its tolerance window
  // in its own cycle and in the next, which is wider by the drift allowance on both sides
  typedef struct packed {
    logic                   valid;
    logic [NodeW-1:0]       node_id;
    logic [CycleW-1:0]      cycle;
    logic [StaticSlotW-1:0] slot;
    logic [StampW-1:0]      window_same;
    logic [StampW-1:0]      window_next;
  } candidate_t;

  event_t                    offset_evt_q;
  logic       [ SlotMtW-1:0] offset_mt_q;
  event_t                    origin_evt_q;
  logic       [  StampW-1:0] origin_q;
  logic       [ SlotUtW-1:0] slot_ut_q;
  logic       [ SlotUtW-1:0] half_slot_ut_q;
  logic       [CycleUtW-1:0] cycle_ut_q;
  logic       [CycleUtW-1:0] drift_ut;
  logic       [CycleUtW-1:0] allowance_cap_ut;
  logic       [CycleUtW-1:0] allowance_ut_q;
  logic       [CycleUtW-1:0] next_width_ut_q;
  logic       [         2:0] rate_shift;
  logic       [ SlotMtW+2:0] offset_mt_x5;
  logic       [ SlotUtW-1:0] slot_x5;
  logic       [CycleUtW-1:0] cycle_x5;

  candidate_t                candidate_q;
  candidate_t                candidate_d;
  logic       [  MtCycleW:0] candidate_age_q;
  logic                      candidate_stale;
  logic                      next_cycle;
  logic                      in_order;
  logic       [  StampW-1:0] phase_error;
  logic       [  StampW-1:0] window_width;
  logic                      on_time;
  logic                      is_pair;
  logic                      is_even;
  logic                      drop;
  logic                      replace;

  // Scale macroticks to microticks as 5 x 2^k
  assign rate_shift = ut_per_mt_shift(cfg_i.rate);

  // Hold the nominal slot, half slot and cycle lengths in microticks
  assign slot_x5 = SlotUtW'(cfg_i.static_slot_len) * SlotUtW'(5);
  assign cycle_x5 = CycleUtW'(cfg_i.cycle_len) * CycleUtW'(5);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      slot_ut_q      <= '0;
      half_slot_ut_q <= '0;
      cycle_ut_q     <= '0;
    end else begin
      slot_ut_q      <= slot_x5 << rate_shift;
      half_slot_ut_q <= slot_x5 << (rate_shift - 3'd1);
      cycle_ut_q     <= cycle_x5 << rate_shift;
    end
  end

  // Widen the window of the next cycle by cycle_len / 256 on each side for the drift
  // The allowance is 3,906 ppm of the cycle, above the 3,000 ppm that two oscillators within
  // 1,500 ppm drift apart while the receiver is not yet synchronized. It stops one microtick
  // short of half a slot, so that a pair shifted by one whole slot never lies on the schedule.
  assign drift_ut = cycle_ut_q >> 8;
  assign allowance_cap_ut = CycleUtW'(half_slot_ut_q) - CycleUtW'(1);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      allowance_ut_q  <= '0;
      next_width_ut_q <= '0;
    end else begin
      allowance_ut_q  <= drift_ut < allowance_cap_ut ? drift_ut : allowance_cap_ut;
      next_width_ut_q <= CycleUtW'(slot_ut_q) + (allowance_ut_q << 1);
    end
  end

  // Take startup frames of other nodes and multiply their slot offset from slot 1
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      offset_evt_q <= '0;
      offset_mt_q  <= '0;
    end else begin
      offset_evt_q.valid <= frame_evt_i.valid && frame_evt_i.header.startup && !frame_evt_i.own;
      offset_evt_q.node_id <= frame_evt_i.header.node_id;
      offset_evt_q.slot_id <= frame_evt_i.header.slot_id;
      offset_evt_q.cycle <= frame_evt_i.header.cycle;
      offset_evt_q.ap_stamp <= frame_evt_i.ap_stamp;
      offset_evt_q.in_static <= frame_evt_i.header.slot_id != '0 &&
          frame_evt_i.header.slot_id <= SlotW'(cfg_i.static_slots);
      offset_mt_q <= SlotMtW'(StaticSlotW'(frame_evt_i.header.slot_id - SlotW'(1))) *
          SlotMtW'(cfg_i.static_slot_len);
    end
  end

  // Place the start of the sender's cycle, as its action point shows it, on the local stamp
  assign offset_mt_x5 = (SlotMtW + 3)'(offset_mt_q) * (SlotMtW + 3)'(5);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      origin_evt_q <= '0;
      origin_q     <= '0;
    end else begin
      origin_evt_q <= offset_evt_q;
      origin_q     <= offset_evt_q.ap_stamp - (StampW'(offset_mt_x5) << rate_shift);
    end
  end

  // Judge the frame against the slot and cycle count that the kept frame's schedule gives
  // The error is taken modulo the stamp width. It stays far inside half that range, because a
  // candidate lasts at most a cycle and a slot.
  assign next_cycle = origin_evt_q.cycle == candidate_q.cycle + CycleW'(1);
  assign in_order = (origin_evt_q.cycle == candidate_q.cycle &&
      origin_evt_q.slot_id >= SlotW'(candidate_q.slot)) ||
      (next_cycle && origin_evt_q.slot_id <= SlotW'(candidate_q.slot));
  assign phase_error = origin_q - (next_cycle ? candidate_q.window_next : candidate_q.window_same);
  assign window_width = next_cycle ? StampW'(next_width_ut_q) : StampW'(slot_ut_q);
  assign on_time = origin_evt_q.in_static && phase_error < window_width;

  // Complete the pair only on time, so that an odd frame one slot early cannot shift the node
  assign is_pair = candidate_q.valid && origin_evt_q.node_id == candidate_q.node_id &&
      origin_evt_q.slot_id == SlotW'(candidate_q.slot) && next_cycle && on_time;
  assign is_even = origin_evt_q.valid && !origin_evt_q.cycle[0] && origin_evt_q.in_static;
  assign drop = origin_evt_q.valid && candidate_q.valid && !is_pair && !(in_order && on_time);

  // Age the candidate in nominal macroticks, so that the frame of a leader lost before its odd
  // cycle cannot block the pair of the next leader, which also starts at cycle 0
  // The limit includes the drift allowance, so that the window of a late pair closes first.
  assign candidate_stale = candidate_q.valid &&
      candidate_age_q > (MtCycleW + 1)'(cfg_i.cycle_len) + (MtCycleW + 1)'(cfg_i.static_slot_len) +
      (MtCycleW + 1)'(cfg_i.cycle_len >> 8);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      candidate_age_q <= '0;
    end else if (candidate_d.valid && candidate_d != candidate_q) begin
      candidate_age_q <= '0;
    end else if (candidate_q.valid && tb_i.mtick && !candidate_stale) begin
      candidate_age_q <= candidate_age_q + 1'b1;
    end
  end

  // Drop a stale or contradicted candidate, and keep the first even frame of its cycle count
  assign replace = !candidate_q.valid || candidate_stale || drop ||
      candidate_q.cycle != origin_evt_q.cycle;

  always_comb begin
    candidate_d = candidate_q;
    if (candidate_stale || drop) begin
      candidate_d = '0;
    end
    if (keep_i && is_even && replace) begin
      candidate_d.valid = 1'b1;
      candidate_d.node_id = origin_evt_q.node_id;
      candidate_d.cycle = origin_evt_q.cycle;
      candidate_d.slot = StaticSlotW'(origin_evt_q.slot_id);
      candidate_d.window_same = origin_q - StampW'(half_slot_ut_q);
      candidate_d.window_next = origin_q + StampW'(cycle_ut_q) - StampW'(half_slot_ut_q) -
          StampW'(allowance_ut_q);
    end
    if (clear_i) begin
      candidate_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      candidate_q <= '0;
    end else begin
      candidate_q <= candidate_d;
    end
  end

  // Report the odd frame that completes a pair
  always_comb begin
    pair_o          = '0;
    pair_o.valid    = origin_evt_q.valid && origin_evt_q.cycle[0] && is_pair;
    pair_o.cycle    = origin_evt_q.cycle;
    pair_o.slot     = StaticSlotW'(origin_evt_q.slot_id);
    pair_o.ap_stamp = origin_evt_q.ap_stamp;
  end

  assign busy_o = offset_evt_q.valid || origin_evt_q.valid;

`ifndef STG_NO_ASSERT
  // Check the candidate and the timing stages
  logic judged;
  logic candidate_static;
  logic signed [StampW-1:0] error_signed;
  assign judged = origin_evt_q.valid && candidate_q.valid && !candidate_stale;
  assign candidate_static = candidate_q.slot != '0 && candidate_q.slot <= cfg_i.static_slots;
  assign error_signed = phase_error;
  `STG_ASSERT(CandidateEvenStatic, candidate_q.valid |-> !candidate_q.cycle[0] && candidate_static)
  `STG_ASSERT(HalfSlotExact, slot_ut_q == {half_slot_ut_q[SlotUtW-2:0], 1'b0})
  `STG_ASSERT(NextWindowWidth,
              judged |-> next_width_ut_q == CycleUtW'(slot_ut_q) + (allowance_ut_q << 1))
  `STG_ASSERT(AllowanceBelowHalfSlot, judged |-> allowance_ut_q < CycleUtW'(half_slot_ut_q))
  `STG_ASSERT(PairOnTime, pair_o.valid |-> on_time && next_cycle)
  `STG_ASSERT(
      ErrorInRange,
      judged && origin_evt_q.in_static |-> error_signed > -ErrorLimit && error_signed < ErrorLimit)
  `STG_ASSERT(PairNeverDropped, !(pair_o.valid && drop))
  `STG_ASSERT(PairOfCandidate, pair_o.valid |-> candidate_q.valid)
`endif

endmodule
