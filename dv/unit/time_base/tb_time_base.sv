// Time base unit testbench

`timescale 1ns / 1ps

module tb_time_base;
  import stg_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  stg_cfg_t cfg;
  stg_poc_ctrl_t poc;
  stg_tb_init_t init;
  stg_corr_t corr;
  stg_tb_t tb;

  stg_time_base dut (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .cfg_i  (cfg),
      .poc_i  (poc),
      .init_i (init),
      .corr_i (corr),
      .tb_o   (tb)
  );

  // Configuration check, fed the layout and the correction limits of the stimulus
  stg_cfg_t check_cfg;
  logic check_start = 1'b0;
  logic check_busy;
  logic check_done;
  logic check_pass;

  stg_poc_cfg_check u_check (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .cfg_i  (check_cfg),
      .start_i(check_start),
      .busy_o (check_busy),
      .done_o (check_done),
      .pass_o (check_pass)
  );

  // Run control
  string test_name;
  int seed;
  int cycles;
  int rate_sel;
  int layout;
  int offset_max;
  int rate_max;
  bit at_bound;
  int bound_pick;
  int max_negative_offset_seen;
  longint max_clocks;
  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $display("[%0t] ERROR: %s", $time, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  // Reference values from the configuration
  int upm;
  int cpu;
  int cycle_len;
  int slot_len;
  int static_slots;
  int static_len;
  int symbol_first;
  int nit_first;
  int ap_mt;
  int nominal;

  function automatic int ceil_div(longint a, longint b);
    return int'((a + b - 1) / b);
  endfunction

  // Schedule model state, advanced by the monitor
  longint clocks = 0;
  int clocks_since_utick = 0;
  logic [StampW-1:0] last_stamp;
  bit stamp_known = 1'b0;
  bit was_running = 1'b0;
  bit synced;
  int ut_since_cycle;
  int mt_count;
  int cycle_ut;
  int cycle_offset;
  int pending_rate;
  int applied_rate;
  int unwrapped_cycle;
  int cycles_seen;
  int nominal_gap;
  int last_mtick_ut;
  int gap;
  bit offset_given;

  // Integration reference: absolute macrotick of the sender's action point and its stamp
  bit integration_check;
  longint sender_ap_mt;
  logic [StampW-1:0] sender_ap_stamp;
  int landing_checks;
  int worst_grid_error = 0;

  // Correction driver requests
  int corr_countdown = -1;
  int corr_offset;
  bit corr_rate_valid;
  int corr_rate;

  int spacing_checks;
  int position_checks;
  int max_abs_offset_seen;
  int max_abs_rate_seen;

  function automatic longint absolute_mt();
    return longint'(unwrapped_cycle) * cycle_len + longint'(tb.mt_in_cycle);
  endfunction

  // Expected fields and strobes for a macrotick position
  task automatic check_position(int m, bit boundary_strobes, bit first_cycle);
    stg_segment_e segment;
    int slot;
    int mt_in_slot;
    bit slot_start;
    bit slot_end;
    bit static_end;
    bit nit_start;
    bit action_point;
    if (m < static_len) begin
      segment = SEG_STATIC;
      slot = m / slot_len + 1;
      mt_in_slot = m % slot_len;
    end else begin
      segment = m < symbol_first ? SEG_DYNAMIC : (m < nit_first ? SEG_SYMBOL : SEG_NIT);
      slot = 0;
      mt_in_slot = 0;
    end
    slot_start = segment == SEG_STATIC && mt_in_slot == 0;
    slot_end = m > 0 && m <= static_len && m % slot_len == 0;
    static_end = m == static_len;
    nit_start = m == nit_first;
    action_point = segment == SEG_STATIC && mt_in_slot == ap_mt;
    position_checks++;
    if (int'(tb.mt_in_cycle) != m || tb.segment != segment || int'(tb.slot) != slot ||
        int'(tb.mt_in_slot) != mt_in_slot)
      fail($sformatf(
           "position mt %0d seg %0d slot %0d in-slot %0d, expected %0d %0d %0d %0d",
           tb.mt_in_cycle,
           tb.segment,
           tb.slot,
           tb.mt_in_slot,
           m,
           segment,
           slot,
           mt_in_slot
           ));
    if (boundary_strobes) begin
      if (tb.cycle_start != (m == 0) || tb.cycle_end != (m == 0 && !first_cycle) ||
          tb.slot_start != slot_start || tb.slot_end != slot_end ||
          tb.static_end != static_end || tb.nit_start != nit_start ||
          tb.action_point != action_point)
        fail($sformatf(
             "strobes at mt %0d: cs%0b ce%0b ss%0b se%0b st%0b ni%0b ap%0b",
             m,
             tb.cycle_start,
             tb.cycle_end,
             tb.slot_start,
             tb.slot_end,
             tb.static_end,
             tb.nit_start,
             tb.action_point
             ));
    end
    if (tb.action_point && tb.ap_stamp != tb.stamp) fail("ap_stamp is not the action point stamp");
  endtask

  always @(posedge clk)
    if (rst_n) begin
      clocks++;
      if (clocks > max_clocks) begin
        $display("TEST FAILED: watchdog after %0d clocks", clocks);
        $fatal(1);
      end

      // Prescaler and stamp
      if (tb.utick) begin
        if (stamp_known && tb.stamp != last_stamp + 1'b1) fail("stamp did not step by one");
        if (stamp_known && clocks_since_utick != cpu) fail("utick spacing is not the prescale");
        last_stamp = tb.stamp;
        stamp_known = 1'b1;
        clocks_since_utick = 1;
      end else begin
        if (stamp_known && tb.stamp != last_stamp) fail("stamp moved without a utick");
        clocks_since_utick++;
        if ((tb.mtick || tb.cycle_start || tb.slot_start || tb.slot_end || tb.action_point ||
           tb.static_end || tb.nit_start || tb.cycle_end) && rst_n)
          fail("strobe on a clock without utick");
      end

      // Nominal macroticks while stopped, the first gap after a stop is not checked
      if (!tb.running && was_running) nominal_gap = 1000;
      if (!tb.running && tb.utick) begin
        nominal_gap++;
        if (tb.mtick) begin
          if (nominal_gap != upm && nominal_gap < 1000)
            fail($sformatf("nominal macrotick after %0d uticks", nominal_gap));
          nominal_gap = 0;
        end
      end

      if (tb.running && !was_running) begin
        // Schedule starts: coldstart at cycle 0 or an integration landing
        ut_since_cycle = 0;
        cycle_offset = 0;
        pending_rate = 0;
        applied_rate = 0;
        cycle_ut = nominal;
        offset_given = 1'b0;
        if (tb.cycle_start) begin
          synced = 1'b1;
          mt_count = 0;
          unwrapped_cycle = 0;
          last_mtick_ut = 0;
          if (tb.cycle != '0) fail("coldstart not in cycle 0");
          check_position(0, 1'b1, 1'b1);
        end else begin
          synced = 1'b0;
          mt_count = int'(tb.mt_in_cycle);
          unwrapped_cycle = int'(tb.cycle);
          check_integration_landing();
        end
      end else if (tb.running && tb.utick) begin
        ut_since_cycle++;
        if (tb.mtick) begin
          gap = ut_since_cycle - last_mtick_ut;
          last_mtick_ut = ut_since_cycle;
          if (tb.cycle_start) begin
            // Cycle length, macrotick count and the rate taken at the boundary
            if (synced) begin
              if (ut_since_cycle != cycle_ut + cycle_offset)
                fail($sformatf(
                     "cycle %0d lasted %0d uticks, expected %0d + %0d",
                     unwrapped_cycle,
                     ut_since_cycle,
                     cycle_ut,
                     cycle_offset
                     ));
              if (mt_count + 1 != cycle_len)
                fail($sformatf("cycle had %0d macroticks", mt_count + 1));
            end
            if (int'(tb.cycle) != (unwrapped_cycle + 1) % 64) fail("cycle count did not step");
            unwrapped_cycle++;
            cycles_seen++;
            synced = 1'b1;
            ut_since_cycle = 0;
            last_mtick_ut = 0;
            mt_count = 0;
            applied_rate = pending_rate;
            cycle_ut = nominal + applied_rate;
            cycle_offset = 0;
            offset_given = 1'b0;
            if (tb.ut_in_cycle != '0) fail("ut_in_cycle not 0 at cycle start");
            check_position(0, 1'b1, 1'b0);
          end else begin
            mt_count++;
            check_position(mt_count, 1'b1, 1'b0);
            // Exact DDA placement before any offset microtick, spacing bounds everywhere
            if (synced && (mt_count <= nit_first || cycle_offset == 0)) begin
              spacing_checks++;
              if (ut_since_cycle != ceil_div(longint'(mt_count) * cycle_ut, cycle_len))
                fail($sformatf(
                     "macrotick %0d at utick %0d, expected %0d (C=%0d)",
                     mt_count,
                     ut_since_cycle,
                     ceil_div(
                         longint'(mt_count) * cycle_ut, cycle_len
                     ),
                     cycle_ut
                     ));
              if (gap < cycle_ut / cycle_len || gap > ceil_div(cycle_ut, cycle_len))
                fail($sformatf(
                     "macrotick gap %0d outside %0d..%0d",
                     gap,
                     cycle_ut / cycle_len,
                     ceil_div(
                         cycle_ut, cycle_len
                     )
                     ));
            end else if (synced) begin
              int spread;
              int magnitude;
              magnitude = cycle_offset < 0 ? -cycle_offset : cycle_offset;
              spread = ceil_div(
                longint'(magnitude) * ceil_div(
                  cycle_ut, cycle_len
                ),
                (cycle_len - nit_first - 1) * upm - magnitude
              ) + 1;
              if (gap < cycle_ut / cycle_len - spread || gap > ceil_div(
                      cycle_ut, cycle_len
                  ) + spread)
                fail($sformatf("NIT macrotick gap %0d with offset %0d not spread", gap, cycle_offset
                     ));
            end
          end
          if (synced && int'(tb.ut_in_cycle) != ut_since_cycle)
            fail($sformatf("ut_in_cycle %0d, expected %0d", tb.ut_in_cycle, ut_since_cycle));
          if (integration_check) check_sender_grid();
        end else begin
          if (tb.cycle_start || tb.slot_start || tb.slot_end || tb.action_point || tb.static_end ||
            tb.nit_start || tb.cycle_end)
            fail("schedule strobe without a macrotick");
          if (synced && int'(tb.ut_in_cycle) != ut_since_cycle)
            fail($sformatf("ut_in_cycle %0d, expected %0d", tb.ut_in_cycle, ut_since_cycle));
        end
        if (tb.static_end && corr_countdown < 0) begin
          corr_countdown = $urandom_range(1, 15);
          corr_offset = offset_max == 0 ? 0 :
              $signed($urandom_range(0, 2 * offset_max)) - offset_max;
          if ($urandom_range(0, 4) == 0) corr_offset = 0;
          corr_rate_valid = tb.cycle[0];
          corr_rate = rate_max == 0 ? 0 : $signed($urandom_range(0, 2 * rate_max)) - rate_max;
          // Drive the limits themselves in two cycles of three
          if (at_bound) begin
            bound_pick = $urandom_range(0, 2);
            unique case (bound_pick)
              0: begin
                corr_offset = -offset_max;
                corr_rate   = -rate_max;
              end
              1: begin
                corr_offset = -offset_max;
                corr_rate   = rate_max;
              end
              default: ;
            endcase
          end
        end
      end
      was_running = tb.running;
    end

  // Forget the schedule model while the unit is in reset
  always @(posedge clk)
    if (!rst_n) begin
      stamp_known = 1'b0;
      was_running = 1'b0;
      synced = 1'b0;
      nominal_gap = 1000;
      corr_countdown = -1;
      integration_check = 1'b0;
    end

  // Drive corrections a few clocks after static_end, as clock sync does
  always @(negedge clk) begin
    corr <= '0;
    if (corr_countdown == 0) begin
      corr.offset_valid <= 1'b1;
      corr.offset <= CorrW'(corr_offset);
      corr.rate_valid <= corr_rate_valid;
      corr.rate <= CorrW'(corr_rate);
      cycle_offset = corr_offset;
      if (corr_rate_valid) pending_rate = corr_rate;
      if (corr_offset > max_abs_offset_seen) max_abs_offset_seen = corr_offset;
      if (-corr_offset > max_abs_offset_seen) max_abs_offset_seen = -corr_offset;
      if (-corr_offset > max_negative_offset_seen) max_negative_offset_seen = -corr_offset;
      if (corr_rate_valid && corr_rate > max_abs_rate_seen) max_abs_rate_seen = corr_rate;
      if (corr_rate_valid && -corr_rate > max_abs_rate_seen) max_abs_rate_seen = -corr_rate;
    end
    if (corr_countdown >= 0) corr_countdown--;
  end

  // Landing after integration: position from the sender's action point at nominal rate
  task automatic check_integration_landing();
    longint elapsed;
    longint position;
    int cycle;
    elapsed = longint'(StampW'(tb.stamp - sender_ap_stamp));
    position = sender_ap_mt + elapsed / upm;
    cycle = int'(position / cycle_len);
    landing_checks++;
    if (int'(tb.mt_in_cycle) != int'(position % cycle_len) || int'(tb.cycle) != cycle % 64)
      fail($sformatf(
           "integration landed at cycle %0d mt %0d, expected cycle %0d mt %0d",
           tb.cycle,
           tb.mt_in_cycle,
           cycle % 64,
           position % cycle_len
           ));
    else
      $display(
          "[%0t] integration landed at cycle %0d mt %0d, %0d uT after the sender action point",
          $time,
          tb.cycle,
          tb.mt_in_cycle,
          elapsed
      );
    check_position(int'(tb.mt_in_cycle), 1'b0, 1'b0);
    unwrapped_cycle   = cycle;
    integration_check = 1'b1;
  endtask

  // Every macrotick after integration falls on the sender's grid (nominal rate, no corrections)
  task automatic check_sender_grid();
    longint expected;
    longint delta;
    expected = longint'(sender_ap_stamp) + (absolute_mt() - sender_ap_mt) * upm;
    delta = longint'(StampW'(tb.stamp - StampW'(expected)));
    if (delta >= (1 << (StampW - 1))) delta -= (1 << StampW);
    if (delta > worst_grid_error || -delta > worst_grid_error)
      worst_grid_error = delta < 0 ? int'(-delta) : int'(delta);
    if (delta > 1 || delta < -1)
      fail($sformatf(
           "macrotick %0d at stamp %0d, sender grid says %0d",
           absolute_mt(),
           tb.stamp,
           StampW'(expected)
           ));
  endtask

  task automatic configure();
    cfg = '0;
    cfg.rate = stg_rate_e'(rate_sel);
    cfg.action_point = 6'd3;
    unique case (layout)
      // Static, dynamic, symbol window and NIT
      0: begin
        cfg.cycle_len = 14'd250;
        cfg.static_slots = 10'd10;
        cfg.static_slot_len = 11'd20;
        cfg.minislots = 11'd10;
        cfg.minislot_len = 6'd3;
        cfg.symbol_window = 8'd5;
        cfg.nit_len = 10'd15;
      end
      // Static segment straight into the NIT
      1: begin
        cfg.cycle_len = 14'd230;
        cfg.static_slots = 10'd9;
        cfg.static_slot_len = 11'd23;
        cfg.action_point = 6'd5;
        cfg.nit_len = 10'd23;
      end
      // Longer cycle with a small NIT
      default: begin
        cfg.cycle_len = 14'd1000;
        cfg.static_slots = 10'd30;
        cfg.static_slot_len = 11'd30;
        cfg.minislots = 11'd40;
        cfg.minislot_len = 6'd2;
        cfg.symbol_window = 8'd12;
        cfg.nit_len = 10'd8;
      end
    endcase
    upm = int'(ut_per_mt(cfg.rate));
    cpu = int'(clocks_per_ut(cfg.rate));
    cycle_len = int'(cfg.cycle_len);
    slot_len = int'(cfg.static_slot_len);
    static_slots = int'(cfg.static_slots);
    static_len = static_slots * slot_len;
    symbol_first = cycle_len - int'(cfg.nit_len) - int'(cfg.symbol_window);
    nit_first = cycle_len - int'(cfg.nit_len);
    ap_mt = int'(cfg.action_point);
    nominal = cycle_len * upm;
  endtask

  // Rule results in the order of the protocol specification
  typedef bit rules_view_t[16];

  // Longest static frame in bits with the membership vector and no payload, with a 3 bit TSS
  localparam int FrameBits = 3 + 2 + 10 * (5 + 2 + 8 + 4) + 2;

  // Largest offset limit that the NIT rule admits with the rate limit of the stimulus, from the
  // protocol's configuration check: 2 x offset x cycle_len <= (nit_len - 2) x (cycle_len x
  // ut_per_mt - rate_limit)
  function automatic int offset_bound(input int nit_mt);
    return int'(longint'(nit_mt - 2) * (longint'(cycle_len) * upm - rate_max) /
                (2 * longint'(cycle_len)));
  endfunction

  // Rules 14 to 16 of the protocol's configuration check for a static slot of slot_mt
  function automatic bit slot_rules_met(input int slot_mt, input int slots, input int offset_limit);
    longint room;
    room = longint'(slot_mt) * upm - 2 * longint'(ap_mt) * upm - 2 * longint'(offset_limit);
    if (1000 * room <= 6 * longint'(slots) * slot_mt * upm) return 1'b0;
    room = longint'(slot_mt - ap_mt) * upm - offset_limit - 1;
    if (1000 * room <= 3 * longint'(cycle_len) * upm) return 1'b0;
    return (slot_mt - ap_mt) * upm >= 8 * (FrameBits + 11);
  endfunction

  // Run the configuration check with the NIT, rate and limits of this test. The layouts are time
  // base layouts whose slots are too short for a frame, so with sized set the check gets two
  // static slots that hold a frame, and minislots of 2D with the action point at D in the rest
  // of the layout's static and dynamic segments. The cycle length, the symbol window start and
  // the NIT stay those of the layout, which leaves rule 3 unchanged.
  task automatic run_check(input int offset_limit, input bit sized, output bit pass,
                           output string failed, output rules_view_t rules);
    string verdict;
    string variant;
    int slot_mt;
    int rest;
    check_cfg = cfg;
    check_cfg.tss_len = 4'd3;
    check_cfg.offset_limit = 16'(offset_limit);
    check_cfg.rate_limit = 16'(rate_max);
    if (sized) begin
      slot_mt = 2 * ap_mt + ceil_div(8 * FrameBits, upm);
      while (!slot_rules_met(slot_mt, 2, offset_limit)) slot_mt++;
      rest = symbol_first - 2 * slot_mt;
      if (rest < 0) fail("the layout has no room for two static slots that hold a frame");
      check_cfg.static_slots = StaticSlotW'(2);
      check_cfg.static_slot_len = SlotLenW'(slot_mt);
      check_cfg.minislot_len = 6'(2 * ap_mt);
      check_cfg.minislot_ap = 5'(ap_mt);
      check_cfg.minislots = 11'(rest / (2 * ap_mt));
      check_cfg.symbol_window = 8'(int'(cfg.symbol_window) + rest % (2 * ap_mt));
    end
    @(negedge clk);
    check_start = 1'b1;
    @(negedge clk);
    check_start = 1'b0;
    while (!check_done) @(negedge clk);
    @(negedge clk);
    pass = check_pass;

    // Name the failing rules by their number in the protocol specification
    rules = '{
        u_check.rules.cycle_sum,
        u_check.rules.slot_fits_frame,
        u_check.rules.nit_covers_offset,
        u_check.rules.static_slots,
        u_check.rules.key_slot,
        u_check.rules.tss_len,
        u_check.rules.action_point,
        u_check.rules.cycle_len,
        u_check.rules.minislot_ap,
        u_check.rules.minislot_idle,
        u_check.rules.shadow_slot,
        u_check.rules.shadow_delay,
        u_check.rules.recovery,
        u_check.rules.candidate_window,
        u_check.rules.static_idle,
        u_check.rules.pair_window
    };
    failed = "";
    foreach (rules[i]) if (!rules[i]) failed = {failed, $sformatf(" %0d", i + 1)};
    verdict = pass ? "passed" : {"refused by rules", failed};
    variant = "on the layout";
    if (sized) variant = "with sized slots";
    $display("[%0t] configuration check %s, offset limit %0d uT, rate limit %0d uT, NIT %0d MT: %s",
             $time, variant, offset_limit, rate_max, cfg.nit_len, verdict);
  endtask

  // Require that the configuration check admits the timing of the stimulus
  // On the layout itself only the rules on the segments, the NIT, D and the cycle length apply.
  task automatic check_stimulus_legal();
    bit pass;
    string failed;
    rules_view_t rules;
    run_check(offset_max, 1'b0, pass, failed, rules);
    if (!(rules[0] && rules[2] && rules[6] && rules[7]))
      fail({"the layout fails a time base rule among rules", failed});
    run_check(offset_max, 1'b1, pass, failed, rules);
    if (!pass) fail({"the limits of the stimulus fail rule", failed});
    if (at_bound && offset_max != offset_bound(int'(cfg.nit_len)))
      fail($sformatf("+bound with an offset limit of %0d uT, the rule 3 bound is %0d uT", offset_max,
                     offset_bound(int'(cfg.nit_len))));
  endtask

  // An offset limit past the NIT rule is refused by rule 3 alone, and the time base is not started
  task automatic test_cfg_refused();
    bit pass;
    string failed;
    rules_view_t rules;
    int bound;
    bound = offset_bound(int'(cfg.nit_len));
    $display("[%0t] rule 3 bound for a %0d MT NIT at %0d uT per MT, rate limit %0d uT: %0d uT",
             $time, cfg.nit_len, upm, rate_max, bound);
    if (offset_max <= bound) fail("the refusal test needs an offset limit past the bound");
    run_check(offset_max, 1'b1, pass, failed, rules);
    if (pass || failed != " 3") fail({"expected a refusal by rule 3 alone, got rules", failed});
    run_check(bound + 1, 1'b1, pass, failed, rules);
    if (pass || failed != " 3") fail({"expected a refusal by rule 3 alone, got rules", failed});
    run_check(bound, 1'b1, pass, failed, rules);
    if (!pass) fail({"the bound was refused by rule", failed});
    if (tb.running) fail("the schedule runs although READY would be refused");
    position_checks++;
  endtask

  task automatic wait_cycles(int count);
    int target;
    target = cycles_seen + count;
    while (cycles_seen < target) @(negedge clk);
  endtask

  // Coldstart, corrections every cycle, the 63 to 0 wrap, and a stop
  task automatic test_coldstart();
    int start_clock;
    repeat (3 * upm * cpu + 7) @(negedge clk);
    poc.tb_run  = 1'b1;
    start_clock = int'(clocks);
    while (!tb.running) @(negedge clk);
    if (int'(clocks) - start_clock > cpu + 2) fail("cycle 0 did not start at once");
    for (int c = 0; c < cycles; c += 10) begin
      wait_cycles(10);
      $display("[%0t] cycle %0d (count %0d): rate %0d, %0d position and %0d spacing checks", $time,
               cycles_seen, tb.cycle, applied_rate, position_checks, spacing_checks);
    end
    poc.tb_run = 1'b0;
    repeat (4) @(negedge clk);
    if (tb.running) fail("running did not fall with tb_run");
    repeat (5 * upm * cpu) @(negedge clk);
    if (cycles < 66) fail("run too short to cross the 63 to 0 wrap");
    if (max_abs_rate_seen == 0 && rate_max != 0) fail("no rate correction was driven");
    if (at_bound && max_negative_offset_seen != offset_max)
      fail($sformatf(
           "largest negative offset %0d, the bound is %0d", max_negative_offset_seen, offset_max));
    $display("largest offset %0d and rate %0d driven", max_abs_offset_seen, max_abs_rate_seen);
  endtask

  // Integration at many distances from the sender's action point
  task automatic test_integrate();
    int slot;
    int cycle;
    int elapsed;
    int round;
    for (round = 0; round < cycles; round++) begin
      repeat ($urandom_range(10, 200)) @(negedge clk);
      while (!tb.utick) @(negedge clk);
      unique case (round % 4)
        0: slot = $urandom_range(1, static_slots);
        1: slot = 1;
        2: slot = static_slots;
        default: slot = $urandom_range(1, static_slots);
      endcase
      cycle = $urandom_range(0, 63);
      unique case (round % 4)
        // past the cycle end from the last slot
        2: elapsed = (cycle_len - static_len + slot_len) * upm + $urandom_range(0, 5 * upm);
        // a few slots on
        3: elapsed = $urandom_range(0, 4 * slot_len * upm);
        default: elapsed = $urandom_range(0, (slot_len - ap_mt) * upm);
      endcase
      sender_ap_stamp = tb.stamp - StampW'(elapsed);
      sender_ap_mt = longint'(cycle) * cycle_len + longint'((slot - 1) * slot_len + ap_mt);
      integration_check = 1'b0;
      init.valid = 1'b1;
      init.cycle = CycleW'(cycle);
      init.slot = StaticSlotW'(slot);
      init.ap_stamp = sender_ap_stamp;
      @(negedge clk);
      init = '0;
      while (!tb.running) @(negedge clk);
      wait_cycles(2);
      if (round % 8 == 0)
        $display("[%0t] integration %0d done, %0d landings checked", $time, round, landing_checks);
      integration_check = 1'b0;
      poc.tb_run = 1'b1;
      @(negedge clk);
      poc.tb_run = 1'b0;
      repeat (4) @(negedge clk);
      if (tb.running) fail("running did not fall after the integration run");
    end
    $display("largest distance from the sender grid %0d uT", worst_grid_error);
    if (landing_checks != cycles)
      fail($sformatf("%0d of %0d integrations landed", landing_checks, cycles));
  endtask

  // Integration landing on both sides of every boundary after the static segment
  task automatic test_integrate_edges();
    int targets[$];
    bit hit[int];
    int target;
    int slot;
    int cycle;
    int elapsed;
    int lead = 0;
    int landing;
    logic [StampW-1:0] init_stamp;
    targets = '{
        static_len - 1,
        static_len,
        symbol_first - 1,
        symbol_first,
        nit_first - 1,
        nit_first,
        nit_first + 1,
        cycle_len - 1
    };
    for (int round = 0; round < cycles; round++) begin
      repeat ($urandom_range(10, 200)) @(negedge clk);
      while (!tb.utick) @(negedge clk);
      target = targets[round%targets.size()];

      // Aim mid-macrotick from one of the last two slots, less the lead seen on the last landing
      slot = static_slots - $urandom_range(0, 1);
      cycle = $urandom_range(0, 63);
      elapsed = (target - ((slot - 1) * slot_len + ap_mt)) * upm + upm / 2 - lead;
      init_stamp = tb.stamp;
      sender_ap_stamp = tb.stamp - StampW'(elapsed);
      sender_ap_mt = longint'(cycle) * cycle_len + longint'((slot - 1) * slot_len + ap_mt);
      integration_check = 1'b0;
      init.valid = 1'b1;
      init.cycle = CycleW'(cycle);
      init.slot = StaticSlotW'(slot);
      init.ap_stamp = sender_ap_stamp;
      @(negedge clk);
      init = '0;
      while (!tb.running) @(negedge clk);
      lead = int'(StampW'(tb.stamp - init_stamp));
      landing = int'(tb.mt_in_cycle);
      if (landing == target) hit[target] = 1'b1;
      wait_cycles(1);
      $display("[%0t] integration %0d aimed at mt %0d, landed at mt %0d", $time, round, target,
               landing);
      integration_check = 1'b0;
      poc.tb_run = 1'b1;
      @(negedge clk);
      poc.tb_run = 1'b0;
      repeat (4) @(negedge clk);
      if (tb.running) fail("running did not fall after the integration run");
    end
    if (landing_checks != cycles)
      fail($sformatf("%0d of %0d integrations landed", landing_checks, cycles));
    foreach (targets[i])
      if (!hit.exists(targets[i])) fail($sformatf("no integration landed at mt %0d", targets[i]));
  endtask

  // Reset in mid-cycle, with a coldstart and an integration in the first clock after it
  task automatic test_reset();
    int start_clock;
    poc.tb_run = 1'b1;
    for (int round = 0; round < cycles; round++) begin
      while (!tb.running) @(negedge clk);
      wait_cycles(2);
      repeat ($urandom_range(10, nominal * cpu)) @(negedge clk);
      #3 rst_n = 1'b0;
      repeat (3) @(negedge clk);
      if (tb.running || tb.stamp != '0 || tb.mtick) fail("outputs not reset");
      if (round % 2 == 0) begin
        // Keep tb_run high, so cycle 0 starts right after the reset
        rst_n = 1'b1;
        start_clock = int'(clocks);
        while (!tb.running) @(negedge clk);
        if (int'(clocks) - start_clock > cpu + 2) fail("no coldstart right after reset");
        $display("[%0t] reset %0d, coldstart after %0d clocks", $time, round,
                 int'(clocks) - start_clock);
      end else begin
        // Integrate on the first clock after the reset
        poc.tb_run = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        sender_ap_stamp = StampW'(0) - StampW'(700);
        sender_ap_mt = longint'(5) * cycle_len + longint'((2 - 1) * slot_len + ap_mt);
        init.valid = 1'b1;
        init.cycle = CycleW'(5);
        init.slot = StaticSlotW'(2);
        init.ap_stamp = sender_ap_stamp;
        @(negedge clk);
        init = '0;
        while (!tb.running) @(negedge clk);
        wait_cycles(2);
        integration_check = 1'b0;
        $display("[%0t] reset %0d, integration after reset checked", $time, round);
        poc.tb_run = 1'b1;
      end
    end
    if (landing_checks != cycles / 2) fail("integration after reset did not land");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "coldstart";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 70;
    if (!$value$plusargs("rate=%d", rate_sel)) rate_sel = 0;
    if (!$value$plusargs("layout=%d", layout)) layout = 0;
    if (!$value$plusargs("offset=%d", offset_max)) offset_max = 0;
    if (!$value$plusargs("rate_corr=%d", rate_max)) rate_max = 0;
    at_bound = $test$plusargs("bound");
    void'($urandom(seed));
    configure();
    max_clocks = longint'(cycles + 4) * 3 * nominal * cpu + 100000;
    $display("tb_time_base: test %s, seed %0d, rate %0d, layout %0d, %0d cycles", test_name, seed,
             rate_sel, layout, cycles);
    poc = '0;
    init = '0;
    nominal_gap = 1000;
    integration_check = 1'b0;
    cycles_seen = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (test_name != "cfg_refused") check_stimulus_legal();
    case (test_name)
      "cfg_refused": test_cfg_refused();
      "coldstart": test_coldstart();
      "integrate": test_integrate();
      "integrate_edges": test_integrate_edges();
      "reset": test_reset();
      default: fail({"unknown test ", test_name});
    endcase

    repeat (20) @(negedge clk);
    if (errors == 0 && position_checks > 0) begin
      $display("%0d position checks, %0d DDA placement checks", position_checks, spacing_checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, %0d position checks", errors, position_checks);
      $fatal(1);
    end
  end

endmodule
