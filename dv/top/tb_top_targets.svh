// Cluster targets: precision, restart, and the cluster corner cases

// Tolerances of the reading model in microticks: 1 uT of time stamp and 1 uT of action point
localparam real ReadingTolerance = 2.0;
localparam real RateReadingTolerance = 3.0;

real cluster_spread_max_ns;
int cluster_cycles_measured;

// Key slot transmit start of a node in a numbered cycle, taken at its own pins
function automatic bit key_tx(int n, int abs_cycle, output realtime at);
  longint unsigned clocks;
  return tx_time(abs_cycle, node_cfg[n].key_slot, at, clocks);
endfunction

// Real length of the cluster's macrotick in a cycle: the median of the live nodes' periods
// between their key slot transmissions, over the cycle length
function automatic real cluster_mt_ns(int abs_cycle);
  real periods[$];
  for (int n = 0; n < nodes; n++) begin
    realtime t0;
    realtime t1;
    if (faulty[n]) continue;
    if (!key_tx(n, abs_cycle - 1, t0) || !key_tx(n, abs_cycle, t1)) continue;
    periods.push_back(t1 - t0);
  end
  if (periods.size() == 0) return 0;
  periods.sort();
  return periods[periods.size()/2] / real'(node_cfg[0].cycle_len);
endfunction

// Cycle start of a node seen from the wire: its transmit start less one clock and its slot
// offset. The offset is converted with the node's own macrotick in that cycle, from its
// oscillator and the rate correction it reported at the cycle start, because the NIT offset
// corrections make the period between cycles a poor measure of the macrotick.
function automatic bit wire_cycle_start(int n, int abs_cycle, real mt_ns, output realtime at);
  realtime tx;
  cycle_sample_t s;
  real own_mt_ns;
  if (!key_tx(n, abs_cycle, tx)) return 1'b0;
  own_mt_ns = mt_ns;
  if (sample_after(n, abs_cycle - 1, s))
    own_mt_ns = ut_ns_of(n) * real'(node_cfg[n].cycle_len * ut_per_mt(rate) + s.rate) /
        real'(node_cfg[n].cycle_len);
  at = tx - clk_period_ns(n) - real'((node_cfg[n].key_slot - 1) * node_cfg[n].slot_len +
                                     node_cfg[n].action_point) * own_mt_ns;
  return 1'b1;
endfunction

// Local action point of a slot at node n, from its own key slot transmission and its rate
function automatic bit local_ap(int n, int abs_cycle, int slot, int rate_in_force,
                                output realtime at);
  realtime tx;
  real mt_ns;
  if (!key_tx(n, abs_cycle, tx)) return 1'b0;
  mt_ns = ut_ns_of(n) * real'(node_cfg[n].cycle_len * ut_per_mt(rate) + rate_in_force) /
      real'(node_cfg[n].cycle_len);
  at = tx - clk_period_ns(n) + real'((slot - node_cfg[n].key_slot) * node_cfg[n].slot_len) * mt_ns;
  return 1'b1;
endfunction

// Deviation that node n reads on the sync frame of node j, the smaller of both channels
function automatic bit cluster_deviation(int n, int j, int abs_cycle, int rate_in_force,
                                         output real deviation);
  realtime ap;
  int slot;
  bit any;
  slot = node_cfg[j].key_slot;
  if (!cycle_tx.exists(abs_cycle) || !cycle_tx[abs_cycle].exists(slot)) return 1'b0;
  if (!local_ap(n, abs_cycle, slot, rate_in_force, ap)) return 1'b0;
  any = 1'b0;
  for (int ch = 0; ch < 2; ch++) begin
    real arrival;
    real d;
    if (!cycle_tx[abs_cycle][slot].seen[ch]) continue;
    arrival = cycle_tx[abs_cycle][slot].tx_ns[ch] +
        real'(8 * (node_cfg[j].tss_len + 3)) * ut_ns_of(j) + line_delay_ns(j, n, ch);
    d = (arrival - ap) / ut_ns_of(n) - real'(8 * (node_cfg[n].tss_len + 3)) -
        real'(ch ? node_cfg[n].delay_comp_b : node_cfg[n].delay_comp_a);
    if (!any || d < deviation) deviation = d;
    any = 1'b1;
  end
  return any;
endfunction

// Schedule options of the target tests: action point, static payload and offset limit. With
// +arm_guardians the margin also covers the 1 us precision, and arming refuses a margin that
// does not fit below D.
task automatic target_schedule(int default_payload, int default_action_point, output int payload,
                               output int action_point);
  if (!$value$plusargs("payload=%d", payload)) payload = default_payload;
  if (!$value$plusargs("action_point=%d", action_point)) action_point = default_action_point;
  if (arm_guardians) guardian_precision_ticks = 80;
endtask

// Lower every node's offset correction limit where the test line asks for it
task automatic target_offset_limit();
  int limit;
  if (!$value$plusargs("offset_limit=%d", limit)) return;
  for (int n = 0; n < nodes; n++) begin
    if (limit > node_cfg[n].offset_limit)
      fail_now($sformatf("+offset_limit=%0d is above the %0d uT that the NIT allows", limit,
                         node_cfg[n].offset_limit));
    node_cfg[n].offset_limit = limit;
    model.cfg[n].offset_limit = limit;
  end
  $display("cluster: offset correction limit %0d uT", limit);
endtask

// Print the guardian margin against D x T
function automatic void report_guardian_fit();
  if (!arm_guardians) return;
  $display(
      "guardians armed: D %0d MT = %0d ticks, margin covers 5 ticks of CDC, %0d uT of offset limit, the drift of a cycle at the rate bound and %0d ticks of precision",
      node_cfg[0].action_point, node_cfg[0].action_point * 80, node_cfg[0].offset_limit,
      guardian_precision_ticks);
endfunction

// Midpoint of a set of readings by the k rule, halved toward zero
function automatic real midpoint(real values[$]);
  int k;
  real sum;
  if (values.size() == 0) return 0;
  values.sort();
  k = values.size() >= 7 ? 2 : (values.size() >= 4 ? 1 : 0);
  sum = values[k] + values[values.size()-1-k];
  return sum / 2.0;
endfunction

typedef struct {
  int compared;
  int rate_compared;
  real offset_model_max;
  real outside_max;
  real rate_outside_max;
  int clamps;
} sync_check_t;

// Check every live node's corrections in a range of cycles against its limits and the readings
task automatic check_cluster_sync(int first_abs, int last_abs, output sync_check_t r);
  r.compared = 0;
  r.rate_compared = 0;
  r.offset_model_max = 0;
  r.outside_max = 0;
  r.rate_outside_max = 0;
  r.clamps = 0;
  for (int c = first_abs; c <= last_abs; c++) begin
    for (int n = 0; n < nodes; n++) begin
      cycle_sample_t now_sample;
      cycle_sample_t before_sample;
      cycle_sample_t even_sample;
      real all_readings[$];
      real good_readings[$];
      int rate_now;
      int expected_count;
      if (faulty[n] || !cycle_number.exists(c)) continue;
      if (!sample_after(n, c, now_sample) || !sample_after(n, c - 1, before_sample)) continue;

      // Limits of every correction read from SYNC_STATUS
      if (magnitude(real'(now_sample.offset)) > real'(node_cfg[n].offset_limit))
        error($sformatf(
              "node %0d cycle %0d: offset correction %0d uT beyond its limit %0d",
              n,
              cycle_number[c],
              now_sample.offset,
              node_cfg[n].offset_limit
              ));
      if (magnitude(real'(now_sample.rate)) > real'(node_cfg[n].rate_limit))
        error($sformatf(
              "node %0d cycle %0d: rate correction %0d uT beyond its limit %0d",
              n,
              cycle_number[c],
              now_sample.rate,
              node_cfg[n].rate_limit
              ));

      // Readings of this cycle as the model sees them
      rate_now = before_sample.rate;
      expected_count = 0;
      if (node_cfg[n].sync_node) begin
        all_readings.push_back(0.0);
        good_readings.push_back(0.0);
        expected_count++;
      end
      for (int j = 0; j < nodes; j++) begin
        real d;
        if (j == n || !node_cfg[j].sync_node) continue;
        if (!cluster_deviation(n, j, c, rate_now, d)) continue;
        all_readings.push_back(d);
        expected_count++;
        if (!faulty[j]) good_readings.push_back(d);
      end
      if (int'(now_sample.flags[3:0]) != expected_count)
        error($sformatf(
              "node %0d cycle %0d: SYNC_FLAGS shows %0d readings, %0d sync frames were sent",
              n,
              cycle_number[c],
              now_sample.flags[3:0],
              expected_count
              ));
      if (now_sample.flags[4] != (expected_count >= 1 && expected_count <= 3) ||
          now_sample.flags[5] != (expected_count == 0))
        error($sformatf(
              "node %0d cycle %0d: SYNC_FLAGS %02h with %0d readings",
              n,
              cycle_number[c],
              now_sample.flags[7:0],
              expected_count
              ));
      if (good_readings.size() == 0) continue;
      r.compared++;

      // The midpoint lies within the range of the non-faulty readings
      good_readings.sort();
      if (now_sample.flags[6]) begin
        r.clamps++;
      end else begin
        real low;
        real high;
        real outside;
        low = good_readings[0] - ReadingTolerance;
        high = good_readings[good_readings.size()-1] + ReadingTolerance;
        outside = 0;
        if (real'(now_sample.offset) < low) outside = low - real'(now_sample.offset);
        if (real'(now_sample.offset) > high) outside = real'(now_sample.offset) - high;
        if (outside + ReadingTolerance > r.outside_max && outside > 0)
          r.outside_max = outside + ReadingTolerance;
        if (outside > 0)
          error($sformatf(
                "node %0d cycle %0d: offset midpoint %0d uT outside the non-faulty readings %0.1f to %0.1f",
                n,
                cycle_number[c],
                now_sample.offset,
                good_readings[0],
                good_readings[good_readings.size()-1]
                ));
        if (magnitude(real'(now_sample.offset) - midpoint(all_readings)) > r.offset_model_max)
          r.offset_model_max = magnitude(real'(now_sample.offset) - midpoint(all_readings));
      end

      // At the end of an odd cycle the rate moves by the midpoint of the pair's readings
      if (cycle_number[c] % 2 == 1 && sample_after(n, c - 1, even_sample)) begin
        real all_rate[$];
        real good_rate[$];
        cycle_sample_t even_before;
        if (!sample_after(n, c - 2, even_before)) continue;
        if (node_cfg[n].sync_node) begin
          all_rate.push_back(0.0);
          good_rate.push_back(0.0);
        end
        for (int j = 0; j < nodes; j++) begin
          real d_odd;
          real d_even;
          if (j == n || !node_cfg[j].sync_node) continue;
          if (!cluster_deviation(n, j, c, rate_now, d_odd)) continue;
          if (!cluster_deviation(n, j, c - 1, even_before.rate, d_even)) continue;
          all_rate.push_back(d_odd - d_even + real'(even_sample.offset));
          if (!faulty[j]) good_rate.push_back(d_odd - d_even + real'(even_sample.offset));
        end
        if (good_rate.size() == 0 || now_sample.flags[7] || node_cfg[n].rate_damp != 0) continue;
        good_rate.sort();
        r.rate_compared++;
        begin
          real step;
          real low;
          real high;
          step = real'(now_sample.rate - before_sample.rate);
          low  = good_rate[0] - RateReadingTolerance;
          high = good_rate[good_rate.size()-1] + RateReadingTolerance;
          if (step < low || step > high) begin
            error($sformatf(
                  "node %0d cycle %0d: rate midpoint %0.0f uT outside the non-faulty rate readings %0.1f to %0.1f",
                  n,
                  cycle_number[c],
                  step,
                  good_rate[0],
                  good_rate[good_rate.size()-1]
                  ));
            if (step < low && low - step > r.rate_outside_max) r.rate_outside_max = low - step;
            if (step > high && step - high > r.rate_outside_max) r.rate_outside_max = step - high;
          end
        end
      end
    end
  end
endtask

// Spread of the live nodes' cycle starts over a range of cycles, from the wire alone
task automatic measure_precision(int first_abs, int last_abs, output real worst_ns,
                                 output int measured);
  worst_ns = 0;
  measured = 0;
  for (int c = first_abs; c <= last_abs; c++) begin
    real mt_ns;
    realtime earliest;
    realtime latest;
    int present;
    mt_ns = cluster_mt_ns(c);
    if (mt_ns == 0) continue;
    present = 0;
    for (int n = 0; n < nodes; n++) begin
      realtime at;
      if (faulty[n]) continue;
      if (!wire_cycle_start(n, c, mt_ns, at)) begin
        error($sformatf("cycle %0d: no transmission of node %0d to measure", cycle_number[c], n));
        continue;
      end
      if (present == 0 || at < earliest) earliest = at;
      if (present == 0 || at > latest) latest = at;
      present++;
    end
    if (present < 2) continue;
    measured++;
    if (latest - earliest > worst_ns) worst_ns = latest - earliest;
    if (latest - earliest > 1000.0)
      error($sformatf(
            "cycle %0d: cycle starts of the live nodes %0.1f ns apart", cycle_number[c], latest - earliest
            ));
  end
endtask

// Number of the first cycle on the wire that starts after a time
function automatic int first_cycle_after(realtime at);
  foreach (cycle_number[c]) begin
    realtime t;
    longint unsigned clocks;
    for (int s = 1; s <= node_cfg[0].static_slots; s++) begin
      if (tx_time(c, s, t, clocks)) begin
        if (t - real'((s - 1) * node_cfg[0].slot_len) * 1000.0 > at) return c;
        break;
      end
    end
  end
  return -1;
endfunction

// Precision: eight nodes, six sync nodes, one of them two-faced, +-1,500 ppm with jitter
task automatic test_precision();
  int cycles;
  int ppm;
  int two_faced;
  int skew_ns;
  int first_abs;
  int last_abs;
  int frames;
  int lengths;
  int payload;
  int action_point;
  real worst_ns;
  realtime all_at;
  sync_check_t r;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 200;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 1500;
  if (!$value$plusargs("skew_ns=%d", skew_ns)) skew_ns = 400;
  set_roles(nodes == 8 ? string'("cccssspp") : string'("ccsp"));
  two_faced = nodes == 8 ? 5 : 2;
  spread_oscillators(ppm, 40);
  set_two_faced(two_faced, skew_ns * 1000, skew_ns * 1000 + 100_000);
  target_schedule(1, 4, payload, action_point);
  setup_cluster(payload, 250, action_point, 1'b1);
  target_offset_limit();
  report_guardian_fit();
  watchdog_cycles = longint'(cycles + 60) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;

  // Run the measured cycles from the first cycle start after all are normal, and no more
  #(real'(cycles + 1) * real'(cycle_ns(0)));
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  collect_transmissions(run_start, $realtime);
  first_abs = first_cycle_after(all_at);
  last_abs = first_abs + cycles - 1;
  if (first_abs < 0 || !cycle_number.exists(last_abs))
    fail_now($sformatf("fewer than %0d cycles on the wire after normal operation", cycles));
  measure_precision(first_abs, last_abs, worst_ns, cluster_cycles_measured);
  check_cluster_sync(first_abs, last_abs, r);
  $display(
      "precision: %0d cycles of %0d us measured, worst spread of the live cycle starts %0.1f ns (target 1000 ns), guardians %s",
      cluster_cycles_measured, node_cfg[0].cycle_len, worst_ns,
      arm_guardians ? string'("armed") : string'("unarmed"));
  $display(
      "precision: %0d node cycles checked, offset within %0.2f uT of the model midpoint, %0d clamped, %0d rate steps checked, furthest outside the non-faulty readings %0.2f uT (offset) %0.2f uT (rate)",
      r.compared, r.offset_model_max, r.clamps, r.rate_compared, r.outside_max,
      r.rate_outside_max);
  if (cluster_cycles_measured < cycles)
    error($sformatf("only %0d of %0d cycles measured", cluster_cycles_measured, cycles));
  if (worst_ns > 1000.0) error($sformatf("precision %0.1f ns misses 1 us", worst_ns));
  if (model.frames_checked < cycles * (nodes - 1))
    error($sformatf("only %0d delivered frames checked", model.frames_checked));
endtask

// Count a node's transmit starts at its pins, and wait for the next ones
task automatic wait_tx_starts(int n, int count);
  while (txen_fall[n][0].size() + txen_fall[n][1].size() < 2 * count && !crashed[n]) #(200.0);
endtask

// Crash a node at a point of its startup: 0 before its CAS, 1 after its CAS, 2 after its first
// startup frame, 3 after its startup frame of cycle 2
task automatic crash_in_startup(int n, int phase, crash_e how);
  case (phase)
    0: #(real'(node_cfg[n].listen_timeout) * 1000.0 / 2.0);
    1: begin
      wait_tx_starts(n, 1);
      #(6000.0);
    end
    2: begin
      wait_tx_starts(n, 2);
      #(real'(frame_mt(node_cfg[n].static_payload, 1'b1, 5, rate) + 2) * 1000.0);
    end
    default: begin
      wait_tx_starts(n, 4);
      #(real'(frame_mt(node_cfg[n].static_payload, 1'b1, 5, rate) + 2) * 1000.0);
    end
  endcase
  crash_node(n, how);
endtask

// Check the corrections of the live nodes over a number of cycles with few sync readings
task automatic check_few_readings(int cycles, int want_readings);
  int bad;
  int checked;
  bad = 0;
  checked = 0;

  // Clear the sticky flags of the startup, then let the cycles run
  for (int n = 0; n < nodes; n++) begin
    if (faulty[n]) continue;
    host[n].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
    samples[n].delete();
  end
  #(real'(cycles) * real'(cycle_ns(0)));
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] count;
    logic [31:0] flags;
    poc_state_e state;
    bit running;
    if (faulty[n]) continue;
    foreach (samples[n][i]) begin
      cycle_sample_t s;
      s = samples[n][i];
      if (i == 0) continue;
      checked++;
      if (int'(s.flags[3:0]) != want_readings || !s.flags[4] || s.flags[5] || s.flags[6] ||
          s.flags[7] || s.state != PocNormalActive) begin
        bad++;
        if (bad <= 10)
          error($sformatf(
                "node %0d cycle %0d: SYNC_FLAGS %02h in POC state %0d, expected %0d readings flagged as few",
                n,
                s.cycle,
                s.flags[7:0],
                s.state,
                want_readings
                ));
      end
    end
    host[n].read_ok(RegErrorCount, count);
    host[n].read_ok(RegErrorFlags, flags);
    host[n].poc_state(state, running);
    $display("node %0d: %s, POC state %0d, ERROR_COUNT %0d, ERROR_FLAGS %04h", n, role_name(n),
             state, count[3:0], flags[15:0]);
    if (count[3:0] != 0 || flags[13] || flags[3] || flags[4] || flags[5] ||
        state != PocNormalActive)
      error($sformatf(
            "node %0d: a correction with %0d readings counted as failed (ERROR_COUNT %0d, ERROR_FLAGS %04h, state %0d)",
            n,
            want_readings,
            count[3:0],
            flags[15:0],
            state
            ));
    if (!flags[2])
      error($sformatf("node %0d: ERROR_FLAGS %04h without few_readings after %0d cycles of %0d readings",
                      n, flags[15:0], cycles, want_readings));
  end
  $display("few readings: %0d node cycles with %0d sync readings checked, %0d wrong", checked,
           want_readings, bad);
  if (checked < (cycles - 2) * 2) error($sformatf("only %0d node cycles checked", checked));
  if (cycles < 3) error("too few cycles to check the readings");
endtask

// Print the startup on one channel, one line per symbol or frame
function automatic void print_startup(int ch, realtime to_ns);
  foreach (wire_frames[ch][i]) begin
    wire_frame_t f;
    f = wire_frames[ch][i];
    if (f.start_ns > to_ns) break;
    if (f.is_symbol)
      $display("startup %s: %0.3f ms symbol, %0d bits low", ch ? "B" : "A", f.start_ns / 1.0e6,
               f.low_bits);
    else if (f.bytes.size() >= 7 && f.header_crc_ok)
      $display("startup %s: %0.3f ms node %0d slot %0d cycle %0d%s%s", ch ? "B" : "A",
               f.start_ns / 1.0e6, int'(f.header[11:6]) - 1, f.header[35:25], f.header[24:19],
               f.header[38] ? string'(" startup") : string'(""),
               f.complete && f.frame_crc_ok ? string'("") : string'(" broken"));
    else
      $display("startup %s: %0.3f ms activity of %0d bytes", ch ? "B" : "A", f.start_ns / 1.0e6,
               f.bytes.size());
  end
endfunction

// Restart: four coldstart nodes, the leader crashes at a chosen point of its startup
task automatic test_restart();
  int phase;
  int how;
  int victim;
  int frames;
  int lengths;
  int continue_cycles;
  int payload;
  int action_point;
  realtime all_at;
  real took_ms;
  if (!$value$plusargs("crash_phase=%d", phase)) phase = 1;
  if (!$value$plusargs("crash_mode=%d", how)) how = 0;
  if (!$value$plusargs("continue=%d", continue_cycles)) continue_cycles = 20;
  set_roles("ccccpppp");
  spread_oscillators(1500, 40);
  target_schedule(4, 4, payload, action_point);
  setup_cluster(payload, 1000, action_point, 1'b0);
  target_offset_limit();
  report_guardian_fit();
  quick_bring_up = 1'b1;
  victim = 0;

  // The victim runs first, so it leads the startup until it crashes
  for (int n = 1; n < nodes; n++) run_delay_ns[n] = 50_000.0 + 10_000.0 * real'(n);
  watchdog_cycles = longint'(40) * longint'(node_cfg[0].cycle_len) * 80;
  fork
    start_nodes(1'b1, 1'b1);
    begin
      while (!run_issued[victim]) #(1000.0);
      crash_in_startup(victim, phase, how ? CrashClock : CrashReset);
    end
  join_any
  wait_live_normal(14.0e6, all_at);
  took_ms = (all_at - reset_release) / 1.0e6;
  print_startup(0, all_at);
  $display("restart: crash phase %0d (%s), every live node in NORMAL_ACTIVE %0.3f ms after the reset release (target 10 ms), guardians %s",
           phase, how ? string'("clocks stopped") : string'("reset held"), took_ms,
           arm_guardians ? string'("armed") : string'("unarmed"));
  if (took_ms > 10.0) error($sformatf("restart took %0.3f ms, more than 10 ms", took_ms));
  check_drivers = 1'b1;

  // Continue with exactly three live sync nodes, flagged but not failed (DR-10)
  check_few_readings(continue_cycles, 3);
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
endtask

// Two coldstart nodes that start together send their CAS at once, and the lower key slot wins
task automatic test_collision();
  int frames;
  int lengths;
  realtime all_at;
  realtime cas[2];
  int first_cycle[2];
  set_roles("ccpp");
  for (int n = 0; n < nodes; n++) clk_ppb[n] = (n % 2 ? -50_000 : 50_000);
  setup_cluster(4, 250, 4, 1'b0);
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;

  // Blind both coldstart nodes to the line around the end of their listen timeout, as a long
  // wire does. Their listen timers count macroticks of free-running phase, up to 1 us apart,
  // while either node notices the other's CAS within a few samples.
  fork
    begin
      while (!run_issued[0] || !run_issued[1]) #(1000.0);
      #(real'(node_cfg[0].listen_timeout - 5) * 1000.0);
      for (int n = 0; n < 2; n++) for (int ch = 0; ch < 2; ch++) rx_force[n][ch] = 2'd2;
      for (int wait_ns = 0; wait_ns < 20_000; wait_ns += 100) begin
        if (txen_fall[0][0].size() > 0 && txen_fall[1][0].size() > 0) break;
        #(100.0);
      end
      #(3500.0);
      for (int n = 0; n < 2; n++) for (int ch = 0; ch < 2; ch++) rx_force[n][ch] = 2'd0;
    end
  join_none
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  #(8.0 * real'(cycle_ns(0)));
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);

  // Both CAS overlap, and only the lower key slot sends in cycle 0
  for (int n = 0; n < 2; n++) begin
    if (txen_fall[n][0].size() == 0) fail_now($sformatf("node %0d never sent", n));
    cas[n] = txen_fall[n][0][0];
    first_cycle[n] = -1;
    foreach (wire_frames[0][i]) begin
      wire_frame_t f;
      f = wire_frames[0][i];
      if (f.is_symbol || !f.header_crc_ok || int'(f.header[11:6]) != node_cfg[n].node_id) continue;
      first_cycle[n] = int'(f.header[24:19]);
      break;
    end
  end
  $display("collision: CAS of nodes 0 and 1 %0.1f ns apart, first frames in cycles %0d and %0d",
           magnitude(cas[0] - cas[1]), first_cycle[0], first_cycle[1]);
  if (magnitude(cas[0] - cas[1]) > 1500.0)
    error("the two coldstart nodes did not send their CAS together, no collision was tested");
  if (first_cycle[0] != 0) error("node 0 with the lower key slot did not lead from cycle 0");
  if (first_cycle[1] < 2) error("node 1 sent in the cycles of collision resolution");
endtask

// A channel held low, from before the startup or from the middle of normal operation
task automatic test_stuck();
  int frames;
  int lengths;
  int ch;
  bit from_start;
  realtime all_at;
  realtime took;
  from_start = $test$plusargs("from_start");
  ch = from_start ? 0 : 1;
  set_roles("ccsp");
  spread_oscillators(500, 40);
  setup_cluster(4, 250, 4, 1'b1);
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;
  if (from_start) stick_channel(ch, 0, 1.0e12);
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  took = all_at - reset_release;
  $display("stuck: channel %s %s, every node normal %0.3f ms after the reset release",
           ch ? "B" : "A", from_start ? string'("low from before the startup") : string'("free"),
           took / 1.0e6);

  // Expect no CAS before the noise timeout, since the held channel has never been idle
  if (from_start) begin
    realtime first_tx;
    realtime earliest;
    first_tx = -1;
    for (int n = 0; n < nodes; n++)
      for (int c = 0; c < 2; c++)
        foreach (txen_fall[n][c][i])
          if (txen_fall[n][c][i] > reset_release && (first_tx < 0 || txen_fall[n][c][i] < first_tx))
            first_tx = txen_fall[n][c][i];
    earliest = reset_release + 0.999 * real'(node_cfg[0].noise_timeout) * 1000.0;
    $display("stuck: first transmission %0.3f ms after the reset release, noise timeout %0d MT",
             (first_tx - reset_release) / 1.0e6, node_cfg[0].noise_timeout);
    if (first_tx < 0) error("no node sent anything after the reset release");
    else if (first_tx < earliest)
      error($sformatf("a node sent at %0t, before the noise timeout ran out on the held channel",
                      first_tx));
  end
  check_drivers = 1'b1;
  if (!from_start) begin
    #(4.0 * real'(cycle_ns(0)));
    $display("%t stuck: channel %s held low for 8 cycles", $realtime, ch ? "B" : "A");
    stick_channel(ch, $realtime, 8.0 * real'(cycle_ns(0)));
    #(8.0 * real'(cycle_ns(0)));
    $display("%t stuck: channel %s released", $realtime, ch ? "B" : "A");
  end
  #(8.0 * real'(cycle_ns(0)));
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("stuck: %0d frames read while channel %s was held low", stuck_reads, ch ? "B" : "A");
  if (stuck_reads == 0) error("no slot was read while the channel was held low");
  if (model.channel_seen[1 - ch] == 0) error("no frame was delivered from the free channel");
endtask

// Six sync nodes configured, three of them crash: the corrections are flagged, never failed
task automatic test_three_sync();
  realtime all_at;
  realtime few_from;
  int frames;
  int lengths;
  int first_abs;
  int last_abs;
  int measured;
  real worst_ns;
  sync_check_t r;
  set_roles("cccssspp");
  spread_oscillators(1500, 40);
  setup_cluster(1, 250, 4, 1'b1);
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  #(4.0 * real'(cycle_ns(0)));
  crash_node(2, CrashReset);
  crash_node(4, CrashClock);
  crash_node(5, CrashReset);
  #(2.0 * real'(cycle_ns(0)));
  few_from = $realtime;
  check_few_readings(20, 3);
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);

  // Check that the flagged corrections are still applied: midpoints of the three readings
  collect_transmissions(run_start, $realtime);
  first_abs = first_cycle_after(few_from + real'(cycle_ns(0)));
  last_abs = first_abs + 16;
  if (first_abs < 0 || !cycle_number.exists(last_abs + 1))
    fail_now("fewer than 17 cycles on the wire with three live sync nodes");
  measure_precision(first_abs, last_abs, worst_ns, measured);
  check_cluster_sync(first_abs, last_abs, r);
  $display(
      "three_sync: %0d cycles with three live sync nodes, worst spread of the live cycle starts %0.1f ns, %0d node cycles checked, offset within %0.2f uT of the model midpoint, %0d clamped",
      measured, worst_ns, r.compared, r.offset_model_max, r.clamps);
  if (measured < 17) error($sformatf("only %0d cycles measured", measured));
  if (r.compared < 17 * 3) error($sformatf("only %0d node cycles compared", r.compared));
  if (r.clamps != 0) error($sformatf("%0d offset corrections clamped", r.clamps));
endtask
