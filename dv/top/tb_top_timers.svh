// Timer, interrupt line and new register tests

localparam logic [15:0] RegMemberLo = 16'h0020;
localparam logic [15:0] RegMemberHi = 16'h0024;
localparam logic [15:0] RegChanErrA = 16'h002C;
localparam logic [15:0] RegChanErrB = 16'h0030;
localparam logic [15:0] RegMtsCtrl = 16'h0034;
localparam logic [15:0] RegTimeLo = 16'h0038;
localparam logic [15:0] RegTimeHi = 16'h003C;
localparam logic [15:0] RegTimer0Cfg = 16'h0210;
localparam logic [15:0] RegTimer1Cfg = 16'h0214;
localparam logic [15:0] RegRelTimerCfg = 16'h0218;
localparam logic [15:0] RegRelTimerCount = 16'h021C;
localparam logic [15:0] RegChanSlotA = 16'h0308;
localparam logic [15:0] RegChanSlotB = 16'h030C;
localparam logic [15:0] RegSyncCount = 16'h0310;
localparam logic [15:0] RegOffsetHistory = 16'h0314;
localparam logic [15:0] RegSyncIdEven0 = 16'h0320;
localparam logic [15:0] RegSyncIdOdd0 = 16'h0340;

localparam int IrqTimer0 = 9;
localparam int IrqTimer1 = 10;
localparam int IrqRelTimer = 11;
localparam logic [31:0] IrqTimers = 32'h0000_0E00;

// The action point is taken from the txen_n_o pin, which follows the macrotick start by the
// encoder register, so a rise may appear that much ahead of the start derived from it
localparam real IrqEdgeSlackNs = 25.0;

// One rise of an interrupt line and what the host read right after it
typedef struct {
  realtime at_ns;
  logic [1:0] lines;
  logic [31:0] status;
  int cycle;
  int macrotick;
} irq_event_t;

irq_event_t irq_events[MaxNodes][$];
bit irq_watch_stop;

// Read the position and the status after every rise of either line, then clear the timer
// bits. The lines are polled, and each rise is timed where it happens.
task automatic irq_watch(int n);
  irq_event_t e;
  logic [31:0] position;
  int seen[2];
  int unsigned lost_before;
  seen = irq_rises[n];
  while (!irq_watch_stop) begin
    #(10.0);
    if (irq_rises[n] == seen) continue;
    e.lines = '0;
    e.at_ns = $realtime;
    for (int line = 0; line < 2; line++) begin
      if (irq_rises[n][line] == seen[line]) continue;
      e.lines[line] = 1'b1;
      if (irq_rise_at[n][line] < e.at_ns) e.at_ns = irq_rise_at[n][line];
    end
    seen = irq_rises[n];
    lost_before = host[n].lost;
    host[n].read_ok(RegCycleStatus, position, 1'b1);
    host[n].read_ok(RegIrqStatus, e.status, 1'b1);
    if (host[n].lost != lost_before) continue;
    e.macrotick = int'(position[13:0]);
    e.cycle = int'(position[21:16]);
    irq_events[n].push_back(e);
    host[n].write_ok(RegIrqStatus, e.status & IrqTimers, 1'b1);
  end
endtask

task automatic start_irq_watch();
  irq_watch_stop = 1'b0;
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      irq_watch(node);
    join_none
  end
endtask

// Read the schedule position, unwrapping the cycle count against the previous one
task automatic read_position(int n, ref int last[2], output int position[2]);
  int cycle;
  int macrotick;
  int segment;
  host[n].cycle_position(cycle, macrotick, segment);
  position[0] = last[0] + ((cycle - last[0] % 64) + 64) % 64;
  position[1] = macrotick;
  last = position;
endtask

// Pick a timer macrotick away from the cycle end, so that the read after a firing stays in it
function automatic int timer_macrotick(int n, int avoid);
  int m;
  do m = 2 + random_below(node_cfg[n].cycle_len - 6);
  while (avoid >= 0 && m > avoid - 8 && m < avoid + 8);
  return m;
endfunction

// Timer rises at irq_o against the start of the configured macrotick
real irq_lead_min_ns = 1.0e9;
real irq_lead_max_ns = -1.0e9;
int irq_timed;

// Start of macrotick m in the cycle of a rise, from the node's own key slot frame. Its txen_n_o
// falls at the action point, D macroticks after the key slot starts.
function automatic bit macrotick_start_ns(int n, int m, realtime near_ns, output realtime at_ns);
  int ap_mt;
  real best;
  bit found;
  ap_mt = (node_cfg[n].key_slot - 1) * node_cfg[n].slot_len + node_cfg[n].action_point;
  found = 1'b0;
  best  = 1.0e18;
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    realtime tx_ns;
    longint unsigned tx_clk;
    real start_ns;
    f = wire_frames[0][i];
    if (f.is_symbol || !f.header_crc_ok || f.bytes.size() < 7) continue;
    if (int'(f.header[35:25]) != node_cfg[n].key_slot) continue;
    if (int'(f.header[11:6]) != node_cfg[n].node_id) continue;
    if (!find_tx(n, 0, f.start_ns, tx_ns, tx_clk)) continue;
    start_ns = tx_ns + real'(m - ap_mt) * 1000.0;
    if (magnitude(near_ns - start_ns) < best) begin
      best = magnitude(near_ns - start_ns);
      at_ns = start_ns;
      found = 1'b1;
    end
  end
  return found && best < real'(cycle_ns(n)) / 2.0;
endfunction

// A rise must come within the configured macrotick, after its start and before the next one
task automatic check_irq_timing(int n, string what, int macrotick, realtime rise_ns);
  realtime start_ns;
  real lead;
  if (!macrotick_start_ns(n, macrotick, rise_ns, start_ns)) begin
    error($sformatf("node %0d %s: no own frame near the rise at %0t to time it by", n, what,
                    rise_ns));
    return;
  end
  lead = rise_ns - start_ns;
  irq_timed++;
  if (lead < irq_lead_min_ns) irq_lead_min_ns = lead;
  if (lead > irq_lead_max_ns) irq_lead_max_ns = lead;
  if (lead < -IrqEdgeSlackNs || lead >= 1000.0 - IrqEdgeSlackNs)
    error($sformatf(
          "node %0d %s: irq_o rose %0.1f ns after the start of macrotick %0d, not within it", n,
          what, lead, macrotick));
endtask

// Compare the firings seen on one status bit with the model's list
task automatic check_abs_firings(int n, string what, abs_timer_t t, int status_bit, int line,
                                 int from_cycle, realtime from_ns, realtime to_ns,
                                 timer_firing_t expected[$]);
  int seen[$];
  realtime times[$];
  int required;
  int matched;
  required = 0;
  foreach (expected[i]) if (!expected[i].optional) required++;
  foreach (irq_events[n][i]) begin
    irq_event_t e;
    int cycle;
    bit listed;
    e = irq_events[n][i];
    if (e.at_ns < from_ns || e.at_ns > to_ns || !e.status[status_bit]) continue;
    cycle = from_cycle + ((e.cycle - from_cycle % 64) + 64) % 64;
    if (e.lines != 2'(1 << line))
      error($sformatf("node %0d %s: fired with irq_o %b, routed to line %0d", n, what, e.lines,
                      line));
    if (e.macrotick < t.macrotick || e.macrotick > t.macrotick + 1)
      error($sformatf(
            "node %0d %s: fired in cycle %0d, read back macrotick %0d, configured %0d", n, what,
            e.cycle, e.macrotick, t.macrotick));
    check_irq_timing(n, what, t.macrotick, e.at_ns);
    listed = 1'b0;
    foreach (expected[k]) if (expected[k].cycle == cycle) listed = 1'b1;
    if (!listed)
      error($sformatf("node %0d %s: fired in cycle %0d, which the model does not select", n, what,
                      e.cycle));
    foreach (seen[k])
    if (seen[k] == cycle)
      error($sformatf("node %0d %s: fired twice in cycle %0d", n, what, e.cycle));
    seen.push_back(cycle);
    times.push_back(e.at_ns);
  end
  matched = 0;
  foreach (expected[k]) begin
    bit found;
    found = 1'b0;
    foreach (seen[i]) if (seen[i] == expected[k].cycle) found = 1'b1;
    if (found && !expected[k].optional) matched++;
    if (!found && !expected[k].optional && t.continuous)
      error($sformatf("node %0d %s: did not fire in cycle %0d", n, what, expected[k].cycle % 64));
  end
  if (!t.continuous && seen.size() > 1)
    error($sformatf("node %0d %s: single-shot timer fired %0d times", n, what, seen.size()));
  if (!t.continuous && required > 0 && seen.size() == 0)
    error($sformatf("node %0d %s: single-shot timer never fired", n, what));

  // Spacing at irq_o between firings, a whole number of nominal cycles
  for (int i = 1; i < times.size(); i++) begin
    real want_ns;
    want_ns = real'(seen[i] - seen[i-1]) * real'(cycle_ns(n));
    if (times[i] - times[i-1] > want_ns + 1000.0 || times[i] - times[i-1] < want_ns - 1000.0)
      error($sformatf("node %0d %s: firings %0.1f ns apart at irq_o, expected %0.1f ns", n, what,
                      times[i] - times[i-1], want_ns));
  end
  $display("%t node %0d %s: macrotick %0d base %0d repetition %0d %s, fired %0d times, %0d of %0d required",
           $realtime, n, what, t.macrotick, t.cycle_base, t.repetition,
           t.continuous ? "continuous" : "single-shot", seen.size(), matched, required);
endtask

// One round of both absolute timers on one node, each routed to its own line
task automatic abs_timer_round(int n, int round);
  abs_timer_t t[2];
  timer_firing_t expected[2][$];
  int last[2];
  int on_from[2];
  int on_to[2];
  int off_from[2];
  int off_to[2];
  int cycles;
  int line[2];
  realtime from_ns;
  realtime to_ns;
  logic [31:0] value[2];

  // Route each timer to its own line, swapped every second round
  line[0] = round[1] ? 0 : 1;
  line[1] = 1 - line[0];
  host[n].write_ok(RegIrqLine, (32'(line[0]) << IrqTimer0) | (32'(line[1]) << IrqTimer1));
  host[n].write_ok(RegIrqEnable, (32'(1) << IrqTimer0) | (32'(1) << IrqTimer1));
  host[n].write_ok(RegIrqStatus, IrqTimers);

  // Choose the settings, timer 0 continuous and timer 1 single-shot in even rounds. Round 3
  // uses a repetition of 7 with a cycle base a few cycles ahead.
  last = '{0, 0};
  read_position(n, last, on_from);
  for (int k = 0; k < 2; k++) begin
    t[k].enable = 1'b1;
    t[k].continuous = (k == 0) ^ round[0];
    t[k].macrotick = timer_macrotick(n, k == 0 ? -1 : t[0].macrotick);
    t[k].cycle_base = random_below(64);
    t[k].repetition = random_below(3);
  end
  if (round == 3) begin
    t[0].repetition = 7;
    t[0].cycle_base = (on_from[0] + 3) % 64;
  end

  // Enable, run long enough for two firings of the continuous one, and disable
  read_position(n, last, on_from);
  from_ns = $realtime;
  host[n].write_ok(RegTimer0Cfg, abs_timer_word(t[0]));
  host[n].write_ok(RegTimer1Cfg, abs_timer_word(t[1]));
  read_position(n, last, on_to);
  cycles = t[0].repetition > 2 ? 8 : 2 * (1 << t[0].repetition) + 2;
  #(real'(cycles) * real'(cycle_ns(n)));
  read_position(n, last, off_from);
  host[n].read_ok(RegTimer0Cfg, value[0]);
  host[n].read_ok(RegTimer1Cfg, value[1]);
  host[n].write_ok(RegTimer0Cfg, 32'h0);
  host[n].write_ok(RegTimer1Cfg, 32'h0);
  read_position(n, last, off_to);
  #(20_000.0);
  to_ns = $realtime;

  for (int k = 0; k < 2; k++) begin
    logic [31:0] want;
    bit required;
    abs_timer_firings(t[k], node_cfg[n].cycle_len, on_from, on_to, off_from, off_to, 2,
                      expected[k]);
    check_abs_firings(n, $sformatf("round %0d timer %0d", round, k), t[k], IrqTimer0 + k,
                      line[k], on_from[0], from_ns, to_ns, expected[k]);

    // A single-shot timer that fired has cleared its own enable bit, a continuous one has not
    required = 1'b0;
    foreach (expected[k][i]) if (!expected[k][i].optional) required = 1'b1;
    want = abs_timer_word(t[k]);
    if (!t[k].continuous) want[31] = 1'b0;
    if ((required || t[k].continuous) && value[k] !== want)
      error($sformatf("node %0d round %0d: TIMER%0d_CFG %08h before the disable, expected %08h",
                      n, round, k, value[k], want));
  end
endtask

// Start the cluster and stop the host services, so the test owns every host port
task automatic start_quiet_cluster();
  setup_schedule(8, 4);
  watchdog_cycles = longint'(400) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  check_drivers = 1'b1;
  stop_services();
  start_irq_watch();
endtask

// Count the node threads of a test that have ended. The interrupt watchers run on, so a test
// waits for this count rather than for every child process.
int nodes_done;

task automatic test_timer_abs();
  int rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  start_quiet_cluster();
  nodes_done = 0;
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      begin
        for (int round = 0; round < rounds; round++) abs_timer_round(node, round);
        nodes_done++;
      end
    join_none
  end
  wait (nodes_done == nodes);
  irq_watch_stop = 1'b1;
  #(1000.0);
  $display("%t %0d timer rises at irq_o timed, %0.1f to %0.1f ns after the macrotick start",
           $realtime, irq_timed, irq_lead_min_ns, irq_lead_max_ns);
  if (irq_timed == 0) error("no timer rise at irq_o was timed");
endtask

// Rises on the routed line, spaced by the period, the first one period after the start
task automatic rel_timer_run(int n, string what, rel_timer_t t, int line, int firings);
  realtime started;
  realtime last;
  int seen;
  int first;
  logic [31:0] value;
  logic [31:0] count;
  real period_ns;
  period_ns = 1000.0 * real'(rel_timer_period(t));
  host[n].write_ok(RegIrqLine, 32'(line) << IrqRelTimer);
  host[n].write_ok(RegIrqEnable, 32'(1) << IrqRelTimer);
  host[n].write_ok(RegIrqStatus, IrqTimers);
  first = irq_events[n].size();

  // The write takes effect a clock after its handshake, one clock before the response
  host[n].write_ok(RegRelTimerCfg, rel_timer_word(t));
  started = $realtime;
  host[n].read_ok(RegRelTimerCount, count);
  if (t.count > 1 && (count > t.count || count + 1 < t.count))
    error($sformatf("node %0d %s: REL_TIMER_COUNT %0d right after a start with %0d", n, what,
                    count, t.count));
  #(period_ns * (t.continuous ? real'(firings) : 2.0) + 3000.0);
  host[n].read_ok(RegRelTimerCfg, value);
  host[n].write_ok(RegRelTimerCfg, 32'h0);
  host[n].read_ok(RegRelTimerCount, count);
  if (count != 0)
    error($sformatf("node %0d %s: REL_TIMER_COUNT %0d after the stop", n, what, count));
  if (!t.continuous && value !== (rel_timer_word(t) & 32'h7FFF_FFFF))
    error($sformatf("node %0d %s: REL_TIMER_CFG %08h after the single firing", n, what, value));
  #(3000.0);

  seen = 0;
  last = started;
  for (int i = first; i < irq_events[n].size(); i++) begin
    irq_event_t e;
    real low;
    real high;
    e = irq_events[n][i];
    if (!e.status[IrqRelTimer]) continue;
    if (e.lines != 2'(1 << line))
      error($sformatf("node %0d %s: fired with irq_o %b, routed to line %0d", n, what, e.lines,
                      line));

    // The first firing is count macroticks after the write, the start macrotick counting
    low  = seen == 0 ? period_ns - 1000.0 - 200.0 : period_ns - 1000.0;
    high = seen == 0 ? period_ns + 50.0 : period_ns + 1000.0;
    if (e.at_ns - last < low || e.at_ns - last > high)
      error($sformatf("node %0d %s: firing %0d came %0.1f ns after the %s, expected %0.1f to %0.1f",
                      n, what, seen, e.at_ns - last, seen == 0 ? "start" : "previous firing", low,
                      high));
    last = e.at_ns;
    seen++;
  end
  if (t.continuous && (seen < firings - 1 || seen > firings + 1))
    error($sformatf("node %0d %s: %0d firings, expected %0d", n, what, seen, firings));
  if (!t.continuous && seen != 1)
    error($sformatf("node %0d %s: single-shot timer fired %0d times", n, what, seen));
  $display("%t node %0d %s: count %0d %s, %0d firings on line %0d", $realtime, n, what, t.count,
           t.continuous ? "continuous" : "single-shot", seen, line);
endtask

// Move to the middle of the node's clock period, where its outputs are settled
task automatic settle(int n);
  host[n].clocks(1);
  #(6.0);
endtask

// Present a write and a read of one register so that both are accepted at one clock edge.
// Ready is sampled in the middle of the clock period, where every output of the node is settled.
task automatic same_cycle_access(int n, logic [15:0] addr, logic [31:0] value,
                                 output logic [31:0] read_value, output bit together);
  virtual stg_dv_axi_if bus;
  longint unsigned aw_at;
  longint unsigned w_at;
  longint unsigned ar_at;
  bit aw_fire;
  bit w_fire;
  bit ar_fire;
  int count;
  bus = axi_vif[n];
  @(negedge clk[n]);
  bus.req.awvalid = 1'b1;
  bus.req.awaddr = addr;
  bus.req.wvalid = 1'b1;
  bus.req.wdata = value;
  bus.req.wstrb = 4'hF;
  bus.req.arvalid = 1'b1;
  bus.req.araddr = addr;
  bus.req.bready = 1'b0;
  bus.req.rready = 1'b0;
  aw_at = 0;
  w_at = 0;
  ar_at = 0;
  count = 0;
  while ((bus.req.awvalid || bus.req.wvalid || bus.req.arvalid) && count < 1000) begin
    #0.001;
    aw_fire = bus.req.awvalid && bus.awready;
    w_fire  = bus.req.wvalid && bus.wready;
    ar_fire = bus.req.arvalid && bus.arready;
    @(posedge clk[n]);
    #0.001;
    count++;
    if (aw_fire) begin
      bus.req.awvalid = 1'b0;
      aw_at = clk_count[n];
    end
    if (w_fire) begin
      bus.req.wvalid = 1'b0;
      w_at = clk_count[n];
    end
    if (ar_fire) begin
      bus.req.arvalid = 1'b0;
      ar_at = clk_count[n];
    end
    @(negedge clk[n]);
  end

  // Take the read response, then the write response, each on a settled falling edge
  count = 0;
  while (!bus.rvalid && count++ < 1000) @(negedge clk[n]);
  read_value = bus.rdata;
  if (!bus.rvalid || bus.rresp != RespOkay)
    error($sformatf("node %0d: same-cycle read of %04h answered %0d", n, addr, bus.rresp));
  bus.req.rready = 1'b1;
  @(posedge clk[n]);
  #0.001;
  bus.req.rready = 1'b0;
  count = 0;
  @(negedge clk[n]);
  while (!bus.bvalid && count++ < 1000) @(negedge clk[n]);
  if (!bus.bvalid || bus.bresp != RespOkay)
    error($sformatf("node %0d: same-cycle write of %04h answered %0d", n, addr, bus.bresp));
  bus.req.bready = 1'b1;
  @(posedge clk[n]);
  #0.001;
  bus.req.bready = 1'b0;
  together = aw_at != 0 && aw_at == w_at && w_at == ar_at;
endtask

// Write and read each timer register in one cycle: the read returns the old value
task automatic timer_same_cycle(int n);
  logic [15:0] regs[3];
  int met;
  regs = '{RegTimer0Cfg, RegTimer1Cfg, RegRelTimerCfg};
  met = 0;
  host[n].reset_signals();
  foreach (regs[r]) begin
    for (int k = 0; k < 4; k++) begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] seen;
      logic [31:0] after;
      bit together;
      old_value = {1'b0, 1'(k), 6'b0, 24'(1000 + random_below(5000))};
      new_value = {1'b0, 1'(~k), 6'b0, 24'(1000 + random_below(5000))};
      if (r < 2) begin
        old_value = old_value & 32'h473F_3FFF;
        new_value = new_value & 32'h473F_3FFF;
      end else begin
        old_value = old_value & 32'h40FF_FFFF;
        new_value = new_value & 32'h40FF_FFFF;
      end
      host[n].write_ok(regs[r], old_value);
      same_cycle_access(n, regs[r], new_value, seen, together);
      host[n].read_ok(regs[r], after);
      if (!together) continue;
      met++;
      if (seen !== old_value)
        error($sformatf("node %0d: read of %04h with a write in the same cycle gave %08h, old %08h",
                        n, regs[r], seen, old_value));
      if (after !== new_value)
        error($sformatf("node %0d: %04h reads %08h after the same-cycle write of %08h", n, regs[r],
                        after, new_value));
    end
    host[n].write_ok(regs[r], 32'h0);
  end
  $display("%t node %0d: %0d write and read pairs of timer registers met in one cycle", $realtime,
           n, met);
  if (met == 0) error($sformatf("node %0d: no write and read of a timer register met in one cycle",
                                n));
endtask

task automatic test_timer_rel();
  rel_timer_t t;

  // Nominal macroticks before the schedule runs
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n] = make_cfg(n, 8, 2 * nodes, 4);
  end
  power_up();
  start_irq_watch();

  // The position registers read 0 while the schedule is not running
  for (int k = 0; k < 20; k++) begin
    logic [31:0] position;
    logic [31:0] time_lo;
    logic [31:0] time_hi;
    host[0].read_ok(RegCycleStatus, position);
    host[0].read_ok(RegTimeLo, time_lo);
    host[0].read_ok(RegTimeHi, time_hi);
    if (position != 0 || time_lo != 0 || time_hi != 0)
      error($sformatf("node 0 in CONFIG: CYCLE_STATUS %08h TIME_LO %08h TIME_HI %08h, expected 0",
                      position, time_lo, time_hi));
    #(real'(random_below(3000)));
  end
  t = '{enable: 1'b1, continuous: 1'b1, count: 25};
  rel_timer_run(0, "relative timer in CONFIG", t, 0, 6);
  irq_watch_stop = 1'b1;
  #(1000.0);
  rst_n = '0;
  #(1000.0);
  model = new("model");

  // Continuous, single-shot and count 0 in normal operation, on both lines
  start_quiet_cluster();
  nodes_done = 0;
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      begin
        rel_timer_t r;
        r = '{enable: 1'b1, continuous: 1'b1, count: 30 + random_below(120)};
        rel_timer_run(node, "relative timer", r, node % 2, 8);
        r = '{enable: 1'b1, continuous: 1'b1, count: 7 + random_below(20)};
        rel_timer_run(node, "relative timer", r, 1 - node % 2, 8);
        r = '{enable: 1'b1, continuous: 1'b0, count: 40 + random_below(200)};
        rel_timer_run(node, "relative timer", r, node % 2, 1);
        r = '{enable: 1'b1, continuous: 1'b0, count: 0};
        rel_timer_run(node, "relative timer", r, 1 - node % 2, 1);
        r = '{enable: 1'b1, continuous: 1'b0, count: 1};
        rel_timer_run(node, "relative timer", r, node % 2, 1);
        nodes_done++;
      end
    join_none
  end
  wait (nodes_done == nodes);
  irq_watch_stop = 1'b1;
  #(1000.0);
  for (int n = 0; n < nodes; n++) timer_same_cycle(n);
  halt_stops_timers(0);
endtask

// HALT stops the schedule: the position registers read 0, and an armed absolute timer keeps its
// register without firing
task automatic halt_stops_timers(int n);
  abs_timer_t t;
  logic [31:0] value;
  logic [31:0] status;
  int polls;
  int rises[2];
  model.normal[n] = 1'b0;
  host[n].write_ok(RegIrqEnable, 32'(1) << IrqTimer0);
  host[n].write_ok(RegIrqLine, 32'h0);
  host[n].write_ok(RegPocCmd, 32'(CmdHalt));

  // Wait for the schedule to stop at the end of its cycle
  polls = 0;
  do begin
    host[n].read_ok(RegPocStatus, value);
    polls++;
  end while (value[8] && polls < 10_000);
  if (value[8] || value[3:0] != 4'd6)
    error($sformatf("node %0d: POC_STATUS %08h after HALT, expected HALT with the schedule stopped",
                    n, value));
  $display("%t node %0d: halted, POC_STATUS %08h", $realtime, n, value);

  // Arm timer 0 for macrotick 10 of every cycle, single-shot
  t = '{enable: 1'b1, continuous: 1'b0, macrotick: 10, cycle_base: 0, repetition: 0};
  host[n].write_ok(RegIrqStatus, IrqTimers);
  host[n].write_ok(RegTimer0Cfg, abs_timer_word(t));
  rises = irq_rises[n];

  // Read the position registers over three cycle lengths
  for (int k = 0; k < 30; k++) begin
    logic [31:0] position;
    logic [31:0] time_lo;
    logic [31:0] time_hi;
    host[n].read_ok(RegCycleStatus, position);
    host[n].read_ok(RegTimeLo, time_lo);
    host[n].read_ok(RegTimeHi, time_hi);
    if (position != 0 || time_lo != 0 || time_hi != 0)
      error($sformatf("node %0d in HALT: CYCLE_STATUS %08h TIME_LO %08h TIME_HI %08h, expected 0",
                      n, position, time_lo, time_hi));
    #(real'(cycle_ns(n)) / 10.0);
  end

  host[n].read_ok(RegIrqStatus, status);
  host[n].read_ok(RegTimer0Cfg, value);
  if (status[IrqTimer0] || irq_rises[n] != rises)
    error($sformatf("node %0d: timer 0 fired in HALT, IRQ_STATUS %08h", n, status));
  if (value !== abs_timer_word(t))
    error($sformatf("node %0d: TIMER0_CFG %08h in HALT, expected %08h armed", n, value,
                    abs_timer_word(t)));
  host[n].write_ok(RegTimer0Cfg, 32'h0);
  $display("%t node %0d: position registers read 0 in HALT, timer 0 stayed armed and silent",
           $realtime, n);
endtask

// One register of the reset test: its reset value, and a write with its response and read-back
typedef struct {
  logic [15:0] addr;
  logic [31:0] reset_value;
  logic [31:0] write_value;
  logic [1:0]  write_resp;
  logic [31:0] read_back;
} reg_case_t;

// Reset the clk_i domain of node 1 once for every new register, with an access at the release
task automatic test_reset_regs();
  reg_case_t cases[$];
  logic [31:0] value;
  cases = '{
      '{RegMemberLo, 32'h0, 32'hFFFF_FFFF, RespSlverr, 32'h0},
      '{RegMemberHi, 32'h0, 32'hFFFF_FFFF, RespSlverr, 32'h0},
      '{RegWakeupStatus, 32'h0, 32'hFFFF_FFFF, RespOkay, 32'h0},
      '{RegChanErrA, 32'h0, 32'hFFFF_FFFF, RespOkay, 32'h0},
      '{RegChanErrB, 32'h0, 32'h0000_0000, RespOkay, 32'h0},
      '{RegMtsCtrl, 32'h0, 32'h0000_0003, RespOkay, 32'h0000_0004},
      '{RegTimeLo, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegTimeHi, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegTimer0Cfg, 32'h0, 32'h8302_0123, RespOkay, 32'h8302_0123},
      '{RegTimer1Cfg, 32'h0, 32'h4501_0456, RespOkay, 32'h4501_0456},
      '{RegRelTimerCfg, 32'h0, 32'h0012_3456, RespOkay, 32'h0012_3456},
      '{RegRelTimerCount, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegChanSlotA, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegChanSlotB, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegSyncCount, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegOffsetHistory, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegSyncIdEven0, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegSyncIdOdd0, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegSlotStatus, 32'h0, 32'h0000_0001, RespSlverr, 32'h0},
      '{RegSyncStatus, 32'h0, 32'h0001_0001, RespSlverr, 32'h0},
      '{RegSyncFlags, 32'h0, 32'h0000_00FF, RespSlverr, 32'h0}
  };

  // Every further word of both sync frame ID lists
  for (int word = 1; word < 8; word++) begin
    cases.push_back('{RegSyncIdEven0 + 16'(4 * word), 32'h0, 32'h0001_0001, RespSlverr, 32'h0});
    cases.push_back('{RegSyncIdOdd0 + 16'(4 * word), 32'h0, 32'h0001_0001, RespSlverr, 32'h0});
  end
  setup_schedule(8, 4);
  watchdog_cycles = longint'(400) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  stop_services();
  model.normal[1] = 1'b0;

  // Read register k and write register k + 1 in the first cycle after each release
  foreach (cases[k]) begin
    reg_case_t w;
    w = cases[(k + 1) % cases.size()];
    $display("%t reset_regs: reset node 1, read %04h and write %04h at the release", $realtime,
             cases[k].addr, w.addr);
    rst_n[1] = 1'b0;
    #(2000.0 + real'(random_below(1000)));
    access_at_release(1, cases[k].addr, RespOkay, cases[k].reset_value, w.addr, w.write_value,
                      w.write_resp, 1'b0);
    host[1].reset_signals();
    host[1].read_ok(w.addr, value);
    if (value !== w.read_back)
      error($sformatf("node 1: %04h reads %08h after the write at the release, expected %08h",
                      w.addr, value, w.read_back));
    #(real'(random_below(20_000)));
  end
endtask
