// Clock sync unit testbench

`timescale 1ns / 1ps

module tb_clock_sync;
  import stg_pkg::*;
  import cs_model_pkg::*;

  // Compressed schedule seen by the unit, in clocks
  localparam int Slots = 16;
  localparam int SlotClocks = 24;
  localparam int ApClock = 4;
  localparam int EventDelay = 2;
  localparam int NitClocks = 40;
  localparam int MaxLatency = 16;

  // Cluster timing for the closed-loop tests (10 Mbit/s, 250 MT cycles)
  localparam real UtNs = 12.5;
  localparam int CycleMt = 250;
  localparam int NominalUt = CycleMt * 80;
  localparam int SlotMt = 12;
  localparam int ApMt = 3;
  localparam int MaxNodes = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  stg_cfg_t cfg;
  stg_tb_t tb;
  stg_poc_ctrl_t poc;
  stg_sync_evt_t evt;
  stg_corr_t corr;
  logic corr_ok;
  logic corr_fail;
  stg_cs_status_t status;
  stg_sync_evt_t shown;
  logic sync_started;

  stg_clock_sync dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .cfg_i         (cfg),
      .tb_i          (tb),
      .poc_i         (poc),
      .sync_evt_i    (evt),
      .sync_started_i(sync_started),
      .corr_o        (corr),
      .corr_ok_o     (corr_ok),
      .corr_fail_o   (corr_fail),
      .status_o      (status),
      .reading_o     (shown)
  );

  // Run control
  string test_name;
  int seed;
  int cycles;
  longint max_clocks;
  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  // Watchdog and correction monitor
  longint clocks = 0;
  int since_static_end = 1000;
  bit got_offset;
  int got_offset_value;
  int offset_latency;
  bit got_rate;
  int got_rate_value;
  int rate_latency;
  int ok_strobes;
  int fail_strobes;
  int slot_clock;
  int shown_count;
  int shown_own;
  int shown_own_slot;
  int shown_own_clock;

  always @(posedge clk) begin
    clocks++;
    if (clocks > max_clocks) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1);
    end
    since_static_end = tb.static_end ? 0 : since_static_end + 1;
    if (corr.offset_valid) begin
      if (got_offset) fail("two offset corrections in one cycle");
      got_offset = 1'b1;
      got_offset_value = int'(corr.offset);
      offset_latency = since_static_end;
    end
    if (corr.rate_valid) begin
      if (got_rate) fail("two rate corrections in one cycle");
      got_rate = 1'b1;
      got_rate_value = int'(corr.rate);
      rate_latency = since_static_end;
    end
    if (corr_ok) ok_strobes++;
    if (corr_fail) fail_strobes++;

    // Count the readings shown, the own one under the key slot
    slot_clock = tb.slot_start ? 0 : slot_clock + 1;
    if (shown.valid) begin
      shown_count++;
      if (shown.slot == cfg.key_slot) begin
        shown_own++;
        shown_own_slot  = int'(tb.slot);
        shown_own_clock = slot_clock;
      end
    end
  end

  function automatic void clear_monitor();
    got_offset = 1'b0;
    got_rate = 1'b0;
    ok_strobes = 0;
    fail_strobes = 0;
    shown_count = 0;
    shown_own = 0;
    shown_own_slot = -1;
    shown_own_clock = -1;
  endfunction

  // Drive one compressed cycle: remote readings by slot, own sync frame in the key slot
  // Media access shows a started sync frame one clock after the action point. The POC's
  // tx_sync follows the own frame unless tx_sync is given (0 or 1).
  task automatic run_cycle(int cycle, int slots[$], int devs[$], bit own, int last_delay,
                           int reset_slot = 0, int tx_sync = -1);
    int dev_of_slot[int];
    foreach (slots[i]) dev_of_slot[slots[i]] = devs[i];
    clear_monitor();
    poc.tx_sync = tx_sync < 0 ? own : tx_sync[0];
    for (int s = 1; s <= Slots; s++) begin
      for (int c = 0; c < SlotClocks; c++) begin
        tb.running = 1'b1;
        tb.cycle = CycleW'(cycle);
        tb.segment = SEG_STATIC;
        tb.slot = StaticSlotW'(s);
        tb.cycle_start = s == 1 && c == 0;
        tb.slot_start = c == 0;
        tb.slot_end = s > 1 && c == 0;
        tb.action_point = c == ApClock;
        sync_started = own && s == int'(cfg.key_slot) && c == ApClock + 1;
        // Reset the unit for two clocks in the middle of this slot
        if (s == reset_slot && c == 10) rst_n = 1'b0;
        if (s == reset_slot && c == 12) rst_n = 1'b1;
        if (s > 1 && c == EventDelay && dev_of_slot.exists(s - 1)) begin
          evt.valid = 1'b1;
          evt.slot = StaticSlotW'(s - 1);
          evt.odd = cycle[0];
          evt.deviation = DevW'(dev_of_slot[s-1]);
        end else begin
          evt.valid = 1'b0;
        end
        @(negedge clk);
      end
    end
    for (int c = 0; c < NitClocks; c++) begin
      tb.segment = SEG_NIT;
      tb.slot = '0;
      tb.cycle_start = 1'b0;
      tb.slot_start = 1'b0;
      tb.action_point = 1'b0;
      sync_started = 1'b0;
      tb.slot_end = c == 0;
      tb.static_end = c == 0;
      tb.nit_start = c == 0;
      if (c == last_delay && dev_of_slot.exists(Slots)) begin
        evt.valid = 1'b1;
        evt.slot = StaticSlotW'(Slots);
        evt.odd = cycle[0];
        evt.deviation = DevW'(dev_of_slot[Slots]);
      end else begin
        evt.valid = 1'b0;
      end
      @(negedge clk);
    end
    tb.slot_end = 1'b0;
    tb.static_end = 1'b0;
    tb.nit_start = 1'b0;
    evt.valid = 1'b0;
  endtask

  // Compare the unit's corrections and flags of the last cycle with the model
  task automatic check_cycle(cs_model m, int cycle);
    string where;
    int readings;
    where = $sformatf("cycle %0d", cycle);
    readings = m.readings > 15 ? 15 : m.readings;
    if (!got_offset) fail({where, ": no offset correction"});
    else if (got_offset_value != m.offset)
      fail($sformatf("%s: offset %0d, model %0d", where, got_offset_value, m.offset));
    if (got_offset && offset_latency > MaxLatency)
      fail($sformatf("%s: offset %0d clocks after static_end", where, offset_latency));
    if (got_rate != m.rate_update)
      fail($sformatf("%s: rate strobe %0d, model %0d", where, got_rate, m.rate_update));
    if (got_rate && got_rate_value != m.rate)
      fail($sformatf("%s: rate %0d, model %0d", where, got_rate_value, m.rate));
    if (got_rate && rate_latency > MaxLatency)
      fail($sformatf("%s: rate %0d clocks after static_end", where, rate_latency));
    if (int'(corr.rate) != m.rate)
      fail($sformatf("%s: held rate %0d, model %0d", where, int'(corr.rate), m.rate));
    if (ok_strobes + fail_strobes != 1)
      fail($sformatf("%s: %0d ok and %0d fail strobes", where, ok_strobes, fail_strobes));
    else if (fail_strobes != int'(m.fail))
      fail($sformatf("%s: fail strobe %0d, model %0d", where, fail_strobes, m.fail));
    if (int'(status.readings) != readings || status.few_readings != m.few ||
        status.missing_sync != m.missing || status.offset_clamped != m.offset_clamped ||
        status.rate_clamped != (m.rate_update && m.rate_clamped) ||
        int'(status.offset) != m.offset || int'(status.rate) != m.rate)
      fail($sformatf(
           "%s: status %0d/%0b%0b%0b%0b/%0d/%0d, model %0d/%0b%0b%0b%0b/%0d/%0d",
           where,
           status.readings,
           status.few_readings,
           status.missing_sync,
           status.offset_clamped,
           status.rate_clamped,
           int'(status.offset),
           int'(status.rate),
           readings,
           m.few,
           m.missing,
           m.offset_clamped,
           m.rate_update && m.rate_clamped,
           m.offset,
           m.rate
           ));
  endtask

  // Pick n distinct remote slots, never the key slot
  function automatic void pick_slots(int n, output int slots[$]);
    int pool[$];
    slots.delete();
    for (int s = 1; s <= Slots; s++) if (s != int'(cfg.key_slot)) pool.push_back(s);
    pool.shuffle();
    for (int i = 0; i < n && i < pool.size(); i++) slots.push_back(pool[i]);
    slots.sort();
  endfunction

  task automatic stop_schedule();
    @(negedge clk);
    tb  = '0;
    evt = '0;
    repeat (4) @(negedge clk);
  endtask

  // Random reading sets against the sort-based model
  int midpoint_checks;
  int clamp_offset_seen;
  int clamp_rate_seen;
  int few_seen;
  int missing_seen;
  int trimmed_seen[3];

  task automatic test_random();
    cs_model m;
    int slots[$];
    int devs[$];
    int good[$];
    int n;
    int faulty;
    int base;
    bit own;
    int k;
    int low;
    int high;
    m = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));
    for (int c = 0; c < cycles; c++) begin
      int cyc = c % 64;
      own = $urandom_range(0, 1);
      n   = $urandom_range(0, 15) - int'(own);
      if (n < 0) n = 0;
      if ($urandom_range(0, 15) == 0) begin
        n   = 0;
        own = 1'b0;
      end
      pick_slots(n, slots);
      base = $urandom_range(0, 3) == 0 ? $signed($urandom_range(0, 3 * int'(cfg.offset_limit))) -
          3 * int'(cfg.offset_limit) / 2 : $signed($urandom_range(0, 60)) - 30;
      k = (n + int'(own)) >= 7 ? 2 : ((n + int'(own)) >= 4 ? 1 : 0);
      faulty = $urandom_range(0, k);
      devs.delete();
      good.delete();
      if (own) good.push_back(0);
      foreach (slots[i]) begin
        if (i < faulty) begin
          devs.push_back($urandom_range(0, 1) ? $urandom_range(1000, 32767) : -$signed(
                         $urandom_range(1000, 32768)));
        end else begin
          devs.push_back(base + $signed($urandom_range(0, 20)) - 10);
          good.push_back(devs[$]);
        end
      end
      devs.shuffle();
      run_cycle(cyc, slots, devs, own, $urandom_range(0, 7));
      m.step(cyc, slots, devs, own);
      check_cycle(m, c);
      if (m.offset_clamped) clamp_offset_seen++;
      if (m.rate_update && m.rate_clamped) clamp_rate_seen++;
      if (m.few) few_seen++;
      if (m.missing) missing_seen++;
      trimmed_seen[m.readings>=7?2 : (m.readings>=4?1 : 0)]++;

      // Midpoint within the range of the non-faulty readings
      if (good.size() > 0 && faulty <= k && !m.offset_clamped) begin
        sort_signed(good);
        low  = good[0];
        high = good[$];
        midpoint_checks++;
        if (got_offset_value < low || got_offset_value > high)
          fail($sformatf(
               "cycle %0d: midpoint %0d outside non-faulty range %0d..%0d",
               c,
               got_offset_value,
               low,
               high
               ));
      end
      if (c % 100 == 0)
        $display(
            "[%0t] random cycle %0d: %0d readings, offset %0d, rate %0d",
            $time,
            c,
            m.readings,
            m.offset,
            m.rate
        );
    end
    $display(
        "random: %0d midpoint range checks, %0d offset clamps, %0d rate clamps, %0d few, %0d missing, k=0/1/2 %0d/%0d/%0d",
        midpoint_checks, clamp_offset_seen, clamp_rate_seen, few_seen, missing_seen,
        trimmed_seen[0], trimmed_seen[1], trimmed_seen[2]);
    if (clamp_offset_seen == 0 || clamp_rate_seen == 0 || few_seen == 0 || missing_seen == 0 ||
        trimmed_seen[0] == 0 || trimmed_seen[1] == 0 || trimmed_seen[2] == 0 ||
        midpoint_checks < cycles / 2)
      fail("random stimulus missed a case");
  endtask

  // Closed-loop cluster: node 0 is the unit, the others are models or fixed references
  real node_ppm[MaxNodes];
  real node_start[MaxNodes];
  bit node_sync[MaxNodes];
  bit node_corrects[MaxNodes];
  int node_slot[MaxNodes];
  int node_rate[MaxNodes];
  int node_two_faced[MaxNodes];
  int node_count;
  int jitter;
  bit mirror_mode;
  real skew_ut;

  function automatic real node_period(int i);
    return UtNs / (1.0 + node_ppm[i] * 1.0e-6);
  endfunction

  // Time of the action point of a slot, with the rate correction spread over the cycle
  function automatic real action_time(int i, int slot);
    real position;
    position = real'((slot - 1) * SlotMt + ApMt) * real'(NominalUt + node_rate[i]) / real'(CycleMt);
    return node_start[i] + position * node_period(i);
  endfunction

  function automatic int deviation(int receiver, int sender);
    real dev;
    int  value;
    // Mirror mode reads cycle starts in nominal microticks, so two nodes see exactly x and -x
    if (mirror_mode) dev = (node_start[sender] - node_start[receiver]) / UtNs;
    else
      dev = (action_time(
          sender, node_slot[sender]
      ) - action_time(
          receiver, node_slot[sender]
      )) / node_period(
          receiver
      );
    value = int'(dev);
    if (node_two_faced[sender] != 0)
      value += receiver % 2 == 0 ? node_two_faced[sender] : -node_two_faced[sender];
    if (jitter > 0) value += $signed($urandom_range(0, 2 * jitter)) - jitter;
    return value;
  endfunction

  function automatic real cluster_skew(int first, int last);
    real low;
    real high;
    low  = node_start[first];
    high = node_start[first];
    for (int i = first; i <= last; i++) begin
      if (node_two_faced[i] != 0) continue;
      if (node_start[i] < low) low = node_start[i];
      if (node_start[i] > high) high = node_start[i];
    end
    return (high - low) / UtNs;
  endfunction

  // Step every node one cycle; node 0 through the unit, checked against its shadow model
  task automatic cluster_cycle(int c, cs_model models[MaxNodes]);
    int slots[$];
    int devs[$];
    int offsets[MaxNodes];
    int cyc;
    cyc = c % 64;
    for (int i = 0; i < node_count; i++) begin
      slots.delete();
      devs.delete();
      for (int s = 1; s <= Slots; s++) begin
        for (int j = 0; j < node_count; j++) begin
          if (j != i && node_sync[j] && node_slot[j] == s) begin
            slots.push_back(s);
            devs.push_back(deviation(i, j));
          end
        end
      end
      if (i == 0) begin
        run_cycle(cyc, slots, devs, node_sync[0], $urandom_range(0, 7));
        models[0].step(cyc, slots, devs, node_sync[0]);
        check_cycle(models[0], c);
        offsets[0] = got_offset_value;
        if (got_rate) node_rate[0] = got_rate_value;
      end else if (node_corrects[i]) begin
        models[i].step(cyc, slots, devs, node_sync[i]);
        offsets[i]   = models[i].offset;
        node_rate[i] = models[i].rate;
      end else begin
        offsets[i] = 0;
      end
    end
    for (int i = 0; i < node_count; i++) begin
      node_start[i] += real'(NominalUt + node_rate[i] + offsets[i]) * node_period(i);
    end
  endtask

  task automatic setup_cluster(int count);
    node_count = count;
    for (int i = 0; i < MaxNodes; i++) begin
      node_ppm[i] = 0.0;
      node_start[i] = 0.0;
      node_sync[i] = 1'b1;
      node_corrects[i] = 1'b1;
      node_slot[i] = i + 1;
      node_rate[i] = 0;
      node_two_faced[i] = 0;
    end
    node_slot[0] = int'(cfg.key_slot);
    for (int i = 1; i < MaxNodes; i++) if (node_slot[i] == node_slot[0]) node_slot[i] = Slots;
  endtask

  // Pure offset, pure drift and two-node closed loops
  task automatic test_cluster(string kind);
    cs_model models[MaxNodes];
    real dut_ppm;
    int expect_rate;
    int learned_by;
    bit learned;
    void'($value$plusargs("ppm=%f", dut_ppm));
    for (int i = 0; i < MaxNodes; i++)
      models[i] = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));
    learned = 1'b0;
    learned_by = -1;
    case (kind)
      "offset": begin
        setup_cluster(7);
        for (int i = 1; i < node_count; i++) node_corrects[i] = 1'b0;
        node_start[0] = -45.0 * UtNs;
        expect_rate   = 0;
      end
      "drift": begin
        setup_cluster(7);
        for (int i = 1; i < node_count; i++) node_corrects[i] = 1'b0;
        node_ppm[0]   = dut_ppm;
        node_start[0] = 7.0 * UtNs;
        expect_rate   = int'(real'(NominalUt) * dut_ppm * 1.0e-6);
      end
      "closed": begin
        setup_cluster(2);
        node_ppm[0]   = dut_ppm;
        node_ppm[1]   = -dut_ppm;
        node_start[1] = 9.0 * UtNs;
        expect_rate   = int'(real'(NominalUt) * dut_ppm * 1.0e-6);
      end
      default: begin
        // Six sync nodes spread across the ppm range, one of them two-faced
        setup_cluster(6);
        node_ppm[0] = dut_ppm;
        node_ppm[1] = -1500.0;
        node_ppm[2] = 1500.0;
        node_ppm[3] = -600.0;
        node_ppm[4] = 800.0;
        node_ppm[5] = 0.0;
        node_two_faced[5] = 40;
        for (int i = 1; i < node_count; i++) node_start[i] = real'(i * 3) * UtNs;
        expect_rate = 0;
      end
    endcase

    for (int c = 0; c < cycles; c++) begin
      cluster_cycle(c, models);
      skew_ut = kind == "cluster" ? cluster_skew(0, node_count - 1) : cluster_skew(0, 1);
      if (c % 10 == 0 || c < 10)
        $display(
            "[%0t] %s cycle %0d: offset %0d, rate %0d, skew %0.2f uT",
            $time,
            kind,
            c,
            got_offset_value,
            node_rate[0],
            skew_ut
        );

      // Rate learned within 3 double cycles
      if (kind == "offset" && node_rate[0] != 0)
        fail($sformatf("cycle %0d: pure offset learned rate %0d", c, node_rate[0]));
      if ((kind == "drift" || kind == "closed") && c == 5) begin
        if (node_rate[0] < expect_rate - 4 || node_rate[0] > expect_rate + 4)
          fail($sformatf("rate %0d after 3 double cycles, expected %0d", node_rate[0], expect_rate
               ));
        else
          $display(
              "rate %0d learned within 3 double cycles (expected %0d)", node_rate[0], expect_rate
          );
      end
      if ((kind == "drift" || kind == "closed") && c > 5 &&
          (node_rate[0] < expect_rate - 4 || node_rate[0] > expect_rate + 4))
        fail($sformatf(
             "cycle %0d: rate %0d left the learned value %0d", c, node_rate[0], expect_rate));
      if (c >= 8 && skew_ut > (kind == "cluster" ? 10.0 : 8.0))
        fail($sformatf("cycle %0d: skew %0.2f uT after convergence", c, skew_ut));
    end
  endtask

  // Two nodes reading x and -x: symmetric rounding keeps the common rate still
  task automatic test_symmetric();
    cs_model models[MaxNodes];
    cs_model control[2];
    int rate_sum;
    int worst_sum;
    real control_start[2];
    int control_rate[2];
    int control_drift;
    for (int i = 0; i < MaxNodes; i++)
      models[i] = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));
    setup_cluster(2);
    mirror_mode = 1'b1;
    node_ppm[0] = 100.0;
    node_ppm[1] = -100.0;
    node_start[1] = 13.0 * UtNs;
    worst_sum = 0;
    for (int c = 0; c < cycles; c++) begin
      // Swap the drift halfway so the unit reads both signs
      if (c == cycles / 2) begin
        node_ppm[0] = -100.0;
        node_ppm[1] = 100.0;
      end
      cluster_cycle(c, models);
      rate_sum = node_rate[0] + node_rate[1];
      if (rate_sum > worst_sum || -rate_sum > worst_sum)
        worst_sum = rate_sum < 0 ? -rate_sum : rate_sum;
      if (rate_sum != 0)
        fail($sformatf(
             "cycle %0d: common rate walked to %0d (rates %0d, %0d)",
             c,
             rate_sum,
             node_rate[0],
             node_rate[1]
             ));
      if (c % 40 == 0)
        $display(
            "[%0t] symmetric cycle %0d: rates %0d %0d, skew %0.2f uT",
            $time,
            c,
            node_rate[0],
            node_rate[1],
            cluster_skew(
                0, 1
            )
        );
    end
    $display("symmetric: largest common rate %0d over %0d double cycles", worst_sum, cycles / 2);

    // Show that the check would catch floor rounding: the same loop with two floor models
    control[0] = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp), 1'b1);
    control[1] = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp), 1'b1);
    control_start[0] = 0.0;
    control_start[1] = 13.0 * UtNs;
    control_rate = '{0, 0};
    for (int c = 0; c < cycles; c++) begin
      int devs[2];
      int slots[$];
      int dev_list[$];
      real period[2];
      period[0] = UtNs / (1.0 + 100.0e-6);
      period[1] = UtNs / (1.0 - 100.0e-6);
      for (int i = 0; i < 2; i++) begin
        devs[i] = int'((control_start[1-i] - control_start[i]) / UtNs);
      end
      for (int i = 0; i < 2; i++) begin
        slots = '{2 - i};
        dev_list = '{devs[i]};
        control[i].step(c % 64, slots, dev_list, 1'b1);
      end
      for (int i = 0; i < 2; i++) begin
        control_start[i] += real'(NominalUt + control_rate[i] + control[i].offset) * period[i];
        control_rate[i] = control[i].rate;
      end
    end
    control_drift = control_rate[0] + control_rate[1];
    $display("symmetric: floor-rounding control pair ends with common rate %0d", control_drift);
    if (control_drift > -4) fail("floor-rounding control did not walk, the check is too weak");
  endtask

  // Directed cases: wild readings, clamps, few and no readings
  task automatic test_directed();
    cs_model m;
    int slots[$];
    int devs[$];
    m = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));

    // One wild reading at each end, 5 readings (k = 1)
    slots = '{1, 3, 5, 7, 9};
    devs = '{-30000, 4, 6, 9, 31000};
    run_cycle(0, slots, devs, 1'b0, 7);
    m.step(0, slots, devs, 1'b0);
    check_cycle(m, 0);
    if (got_offset_value != 6) fail($sformatf("wild 5: offset %0d, expected 6", got_offset_value));

    // Two wild readings at each end, 8 readings (k = 2), own reading included
    slots = '{1, 2, 3, 5, 7, 9, 11};
    devs  = '{-32768, 5, -9000, 2, 3, 32767, 9000};
    run_cycle(1, slots, devs, 1'b1, 0);
    m.step(1, slots, devs, 1'b1);
    check_cycle(m, 1);
    if (got_offset_value != 2) fail($sformatf("wild 8: offset %0d, expected 2", got_offset_value));

    // Offset beyond the limit is clamped and fails
    slots = '{2, 4, 6, 8};
    devs  = '{900, 905, 910, 915};
    run_cycle(2, slots, devs, 1'b0, 3);
    m.step(2, slots, devs, 1'b0);
    check_cycle(m, 2);
    if (!status.offset_clamped || fail_strobes != 1 || got_offset_value != int'(cfg.offset_limit))
      fail("offset clamp not flagged as failure");

    // Rate beyond the limit is clamped and fails
    slots = '{2, 4, 6, 8};
    devs  = '{1200, 1205, 1210, 1215};
    run_cycle(3, slots, devs, 1'b0, 3);
    m.step(3, slots, devs, 1'b0);
    check_cycle(m, 3);
    if (!status.rate_clamped || fail_strobes != 1 || got_rate_value != int'(cfg.rate_limit))
      fail("rate clamp not flagged as failure");

    // Three readings only flag
    slots = '{1, 2};
    devs  = '{-3, 5};
    run_cycle(4, slots, devs, 1'b1, 1);
    m.step(4, slots, devs, 1'b1);
    check_cycle(m, 4);
    if (!status.few_readings || ok_strobes != 1) fail("few readings counted as failure");

    // No reading at all
    slots.delete();
    devs.delete();
    run_cycle(5, slots, devs, 1'b0, 1);
    m.step(5, slots, devs, 1'b0);
    check_cycle(m, 5);
    if (!status.missing_sync || fail_strobes != 1 || got_offset_value != 0)
      fail("missing sync not a failure with zero offset");
    $display("[%0t] directed cases done", $time);
  endtask

  // Own reading from the frame started in key slot 1, not from the POC state
  task automatic test_own_frame();
    cs_model m;
    int slots[$];
    int devs[$];
    bit frame[7];
    int tx_sync[7];
    string what[7];
    m = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));
    cfg.key_slot = StaticSlotW'(1);
    slots = '{2, 3, 4, 5};
    frame = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0};
    tx_sync = '{1, 1, 1, 1, 1, 1, 0};
    what[0] = "active again, slot 1 frame prepared passive";
    what[1] = "sync frame, no own even reading";
    what[2] = "sync frame";
    what[3] = "sync frame, own rate reading";
    what[4] = "active, key slot frame not started";
    what[5] = "sync frame, no own even reading";
    what[6] = "passive, no frame";
    for (int c = 0; c < 7; c++) begin
      devs.delete();
      foreach (slots[i]) devs.push_back(30 + 3 * c + 7 * i + (c % 2) * 5 * i);
      run_cycle(c, slots, devs, frame[c], 3, 0, tx_sync[c]);
      m.step(c, slots, devs, frame[c]);
      check_cycle(m, c);
      $display("[%0t] own_frame cycle %0d (%s): %0d readings shown, own %0d at slot %0d clock %0d,",
               $time, c, what[c], shown_count, shown_own, shown_own_slot, shown_own_clock,
               " offset %0d, rate strobe %0d", got_offset_value, got_rate);

      // A reading of 0 under the key slot exactly when a sync frame started, within that slot
      if (shown_count != m.readings)
        fail($sformatf("cycle %0d: %0d readings shown, model %0d", c, shown_count, m.readings));
      if (shown_own != int'(frame[c]))
        fail($sformatf(
             "cycle %0d: %0d own readings shown for %0d sync frames", c, shown_own, frame[c]));
      if (shown_own != 0 && shown_own_slot != int'(cfg.key_slot))
        fail($sformatf("cycle %0d: own reading shown in slot %0d", c, shown_own_slot));
    end
  endtask

  // Cycle 63 to 0 with a rate correction pending, then a clear
  task automatic test_wrap();
    cs_model m;
    int slots[$];
    int devs[$];
    int rate_63;
    m = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));
    slots = '{2, 4, 6, 8, 10};
    for (int c = 60; c < 68; c++) begin
      int cyc = c % 64;
      devs.delete();
      foreach (slots[i]) devs.push_back(10 + 6 * (c - 60) + i);
      run_cycle(cyc, slots, devs, 1'b1, 5);
      m.step(cyc, slots, devs, 1'b1);
      check_cycle(m, cyc);
      $display("[%0t] wrap cycle %0d: offset %0d, rate strobe %0d, rate %0d", $time, cyc,
               got_offset_value, got_rate, int'(corr.rate));
      if (cyc == 63) begin
        if (!got_rate) fail("no rate correction in cycle 63");
        rate_63 = int'(corr.rate);
      end
      if (cyc == 0 && (got_rate || int'(corr.rate) != rate_63))
        fail("cycle 0 changed the rate computed in cycle 63");
      if (cyc == 1 && !got_rate) fail("cycles 0 and 1 formed no pair");
    end

    // Running falls: everything clears, the next odd cycle finds no pair
    stop_schedule();
    m.clear();
    if (corr.rate != '0 || status.rate != '0) fail("rate not cleared when running fell");
    run_cycle(5, slots, devs, 1'b1, 2);
    m.step(5, slots, devs, 1'b1);
    check_cycle(m, 5);
    if (got_rate) fail("odd cycle right after a restart formed a pair");

    // Entering startup clears as well
    run_cycle(6, slots, devs, 1'b1, 2);
    m.step(6, slots, devs, 1'b1);
    check_cycle(m, 6);
    stop_schedule();
    poc.state = POC_STARTUP;
    @(negedge clk);
    poc.state = POC_NORMAL_ACTIVE;
    m.clear();
    run_cycle(7, slots, devs, 1'b1, 2);
    m.step(7, slots, devs, 1'b1);
    check_cycle(m, 7);
    if (got_rate) fail("pair survived startup entry");
  endtask

  // Reset in mid-cycle: the unit restarts clean and uses the rest of the cycle
  task automatic test_reset();
    cs_model m;
    int slots[$];
    int devs[$];
    int kept_slots[$];
    int kept_devs[$];
    int reset_slot;
    m = new(int'(cfg.offset_limit), int'(cfg.rate_limit), int'(cfg.rate_damp));
    slots = '{1, 3, 5, 7, 9, 11, 13};
    for (int c = 0; c < cycles; c++) begin
      devs.delete();
      foreach (slots[i]) devs.push_back(20 + 9 * c + 2 * i);
      reset_slot = c % 5 == 2 ? $urandom_range(2, 12) : 0;
      run_cycle(c % 64, slots, devs, 1'b1, 4, reset_slot);
      if (reset_slot != 0) begin
        // Only readings delivered after the reset count, the own one if its slot comes later
        m.clear();
        kept_slots.delete();
        kept_devs.delete();
        foreach (slots[i]) begin
          if (slots[i] >= reset_slot) begin
            kept_slots.push_back(slots[i]);
            kept_devs.push_back(devs[i]);
          end
        end
        m.step(c % 64, kept_slots, kept_devs, int'(cfg.key_slot) > reset_slot);
        $display("[%0t] reset in slot %0d of cycle %0d", $time, reset_slot, c);
      end else begin
        m.step(c % 64, slots, devs, 1'b1);
      end
      check_cycle(m, c);
    end
  endtask

  initial begin
    int off_limit;
    int rate_limit;
    int damp;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200;
    if (!$value$plusargs("off_limit=%d", off_limit)) off_limit = 400;
    if (!$value$plusargs("rate_limit=%d", rate_limit)) rate_limit = 200;
    if (!$value$plusargs("damp=%d", damp)) damp = 1;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 0;
    mirror_mode = 1'b0;
    max_clocks  = longint'(cycles + 40) * (Slots * SlotClocks + NitClocks + 10) + 1000;
    void'($urandom(seed));
    $display("tb_clock_sync: test %s, seed %0d, %0d cycles", test_name, seed, cycles);

    cfg = '0;
    cfg.key_slot = StaticSlotW'(6);
    cfg.sync_node = 1'b1;
    cfg.offset_limit = CorrW'(off_limit);
    cfg.rate_limit = CorrW'(rate_limit);
    cfg.rate_damp = 4'(damp);
    tb = '0;
    poc = '0;
    poc.state = POC_NORMAL_ACTIVE;
    evt = '0;
    sync_started = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (test_name)
      "random": test_random();
      "offset", "drift", "closed", "cluster": test_cluster(test_name);
      "symmetric": test_symmetric();
      "directed": test_directed();
      "wrap": test_wrap();
      "reset": test_reset();
      "own_frame": test_own_frame();
      default: fail({"unknown test ", test_name});
    endcase

    repeat (20) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
