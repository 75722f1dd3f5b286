// Stop commands, lone recovery and the guardian listen rule

localparam int SweepShadow = 1;

int sweep_hits[int];
int sweep_halt_hits;

// Index of the clk_i edge of a node that is running now, counted like txen_fall_clk. Call it
// right after an edge.
function automatic longint sweep_edge(int n);
  return longint'(clk_count[n]) + 1;
endfunction

// Write POC_CMD and return the edge of the later of its two handshakes
task automatic sweep_command(int n, poc_cmd_e cmd, output longint handshake);
  bit aw_done;
  bit w_done;
  bit sent;
  aw_done = 1'b0;
  w_done = 1'b0;
  sent = 1'b0;
  handshake = -1;
  fork
    begin
      host[n].write_ok(RegPocCmd, 32'(cmd));
      sent = 1'b1;
    end
  join_none
  while (!aw_done || !w_done) begin
    @(posedge clk[n]);
    if (!aw_done && axi_vif[n].awvalid && axi_vif[n].awready) begin
      aw_done = 1'b1;
      handshake = sweep_edge(n);
    end
    if (!w_done && axi_vif[n].wvalid && axi_vif[n].wready) begin
      w_done = 1'b1;
      handshake = sweep_edge(n);
    end
  end
  wait (sent);
endtask

// Count the transmit starts of a node on one channel after an edge
function automatic int sweep_falls(int n, int ch, longint after, output longint first);
  int count;
  count = 0;
  first = -1;
  foreach (txen_fall_clk[n][ch][k]) begin
    if (longint'(txen_fall_clk[n][ch][k]) <= after) continue;
    if (count == 0) first = longint'(txen_fall_clk[n][ch][k]);
    count++;
  end
  return count;
endfunction

// Return the shadow to NORMAL_ACTIVE from HALT, with its configuration and buffers kept
task automatic sweep_restart();
  bit ok;
  host[SweepShadow].poc_command(CmdConfig);
  host[SweepShadow].poc_command(CmdReady);
  host[SweepShadow].poc_command(CmdAllowColdstart);
  host[SweepShadow].poc_command(CmdRun);
  halt_commanded[SweepShadow] = 1'b0;
  host[SweepShadow].wait_poc_state(PocNormalActive, 40 * cycle_ns(0) / 1000, ok);
  if (!ok) fail_now("the shadow did not return to NORMAL_ACTIVE within 40 cycles");
endtask

// Aim one command so that the schedule stops offset clocks after the shadow's takeover microtick
// of channel A (negative: before it). By the host port rules a write takes effect one clock
// after its last handshake, and a FREEZE has then stopped the schedule. The shadow frame starts
// one clock after its takeover microtick, so it must start when the stop comes after that
// microtick and must not start when the stop comes on it or before it. A HALT takes effect only
// at the cycle end, so the frame must start and nothing may follow it.
task automatic sweep_attempt(poc_cmd_e cmd, int offset);
  node_cfg_t c;
  longint nominal;
  longint gaps[$];
  longint previous;
  longint key_fall;
  longint takeover;
  longint called;
  longint handshake;
  longint latency;
  longint stop_edge;
  longint slot_end;
  longint first[2];
  int seen;
  int landed;
  int count[2];
  poc_state_e state;
  bit running;
  bit ok;
  c = node_cfg[SweepShadow];
  nominal = longint'((ShadowSlot - c.key_slot) * c.slot_len * ut_per_mt(0) + 8 * c.shadow_delay);

  // Measure the key slot to takeover gap until two cycles agree
  seen = txen_fall_clk[SweepShadow][0].size();
  previous = -1;
  while (gaps.size() < 2 || gaps[gaps.size()-1] != gaps[gaps.size()-2]) begin
    @(posedge clk[SweepShadow]);
    while (seen < txen_fall_clk[SweepShadow][0].size()) begin
      longint fall;
      fall = longint'(txen_fall_clk[SweepShadow][0][seen]);
      seen++;
      if (previous >= 0 && fall - previous >= nominal - 16 && fall - previous <= nominal + 16)
        gaps.push_back(fall - previous);
      previous = fall;
    end
    if (gaps.size() > 8) fail_now("the takeover gap did not settle in 8 cycles");
  end

  // Take the key slot transmit start of the next cycle
  host[SweepShadow].delay_max = 0;
  key_fall = -1;
  while (key_fall < 0) begin
    @(posedge clk[SweepShadow]);
    if (seen < txen_fall_clk[SweepShadow][0].size()) begin
      key_fall = longint'(txen_fall_clk[SweepShadow][0][seen]);
      seen++;
    end
  end
  takeover = key_fall - 1 + gaps[gaps.size()-1];

  // Time the write path with a NOP, then aim the command
  called = sweep_edge(SweepShadow);
  sweep_command(SweepShadow, CmdNop, handshake);
  latency = handshake - called;
  @(posedge clk[SweepShadow]);
  if (takeover + offset - 1 - latency <= sweep_edge(SweepShadow))
    fail_now($sformatf("no time left to aim at clock %0d", takeover + offset - 1));
  while (sweep_edge(SweepShadow) < takeover + offset - 1 - latency) @(posedge clk[SweepShadow]);
  halt_commanded[SweepShadow] = 1'b1;
  sweep_command(SweepShadow, cmd, handshake);
  host[SweepShadow].delay_max = 3;
  stop_edge = handshake + 1;
  landed = int'(stop_edge - takeover);
  $display(
      "%t freeze_sweep: %s aimed at %0d, key slot start at clock %0d, takeover microtick at clock %0d, handshake at clock %0d, stop at clock %0d, %0d from the takeover microtick",
      $realtime, cmd.name(), offset, key_fall, takeover, handshake, stop_edge, landed);

  // Look at both channels up to the slot end, and for a HALT up to the next key slot
  slot_end = takeover + longint'(c.slot_len * ut_per_mt(0));
  if (cmd == CmdHalt) slot_end = key_fall + longint'(c.cycle_len * ut_per_mt(0)) + 200;
  while (sweep_edge(SweepShadow) < slot_end) @(posedge clk[SweepShadow]);
  for (int ch = 0; ch < 2; ch++) count[ch] = sweep_falls(SweepShadow, ch, key_fall + 16, first[ch]);
  for (int ch = 0; ch < 2; ch++) begin
    string name;
    name = ch ? "B" : "A";
    if (cmd == CmdFreeze && landed <= 0 && count[ch] != 0)
      error($sformatf("FREEZE stopped the schedule at clock %0d, on or before the takeover microtick %0d, and the shadow started on channel %s at clock %0d",
                      stop_edge, takeover, name, first[ch]));
    if ((cmd == CmdHalt || landed > 0) && count[ch] == 0)
      error($sformatf("%s took effect at clock %0d, and the shadow sent nothing on channel %s from its takeover microtick %0d",
                      cmd.name(), cmd == CmdHalt ? -1 : stop_edge, name, takeover));
    if ((cmd == CmdHalt || landed > 0) && count[ch] > 1)
      error($sformatf("the shadow started %0d times on channel %s after its takeover, the last from a stopped schedule",
                      count[ch], name));
    if (count[ch] > 0 && (cmd == CmdHalt || landed > 0) && first[ch] != takeover + 1)
      error($sformatf("the shadow started on channel %s at clock %0d, expected %0d", name,
                      first[ch], takeover + 1));
  end
  host[SweepShadow].poc_state(state, running);
  if (state != PocHalt || running)
    error($sformatf("%s: shadow in %s with the schedule %s, expected HALT and stopped",
                    cmd.name(), state.name(), running ? "running" : "stopped"));
  $display("%t freeze_sweep: %s %0d from the takeover, %0d starts on A, %0d on B", $realtime,
           cmd.name(), landed, count[0], count[1]);
  if (cmd == CmdHalt) sweep_halt_hits += int'(landed == offset);
  else if (landed == offset) sweep_hits[offset]++;
  sweep_restart();
endtask

// FREEZE and HALT written around a shadow's takeover microtick, with the master silent. The
// offsets come from +offsets (a list such as -2,-1,0), and +halt adds a HALT aimed on the
// microtick.
task automatic test_freeze_sweep();
  buffer_t master;
  logic [31:0] no_words[$];
  string list;
  int offsets[$];
  bit ok;
  if (rate != 0) fail_now("this test needs +rate=0, one microtick per clock");
  if (!$value$plusargs("offsets=%s", list)) list = "-2,-1,0,1,2";
  begin
    int value;
    int sign;
    bit digits;
    value = 0;
    sign = 1;
    digits = 1'b0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (!digits) fail_now($sformatf("bad +offsets list \"%s\"", list));
        offsets.push_back(sign * value);
        value = 0;
        sign = 1;
        digits = 1'b0;
      end else if (list[i] == "-") begin
        sign = -1;
      end else if (list[i] >= "0" && list[i] <= "9") begin
        value = 10 * value + int'(list[i] - "0");
        digits = 1'b1;
      end else begin
        fail_now($sformatf("bad +offsets list \"%s\"", list));
      end
    end
  end

  // Hold every oscillator exact, so that the gap measured in one cycle holds in the next
  for (int n = 0; n < nodes; n++) jitter_ps[n] = 0;
  shadow_payload = 8;
  setup_shadow(4, 40, 4);
  watchdog_cycles = longint'(40 + 16 * (offsets.size() + 1)) * longint'(node_cfg[0].cycle_len) * 80;
  shadow_start();
  stop_services();
  check_drivers = 1'b1;

  // Silence the master, so the shadow takes slot 3 over in every cycle
  void'(model.find_buffer(2, 0, master));
  master.enable = 1'b0;
  host[2].input_transfer(master, no_words, 1'b1, 1'b0, 1'b0, ok);
  if (!ok) error("node 2: disabling its buffer failed");

  sweep_halt_hits = 0;
  foreach (offsets[i]) begin
    sweep_hits[offsets[i]] = 0;
    sweep_attempt(CmdFreeze, offsets[i]);
  end
  if ($test$plusargs("halt")) sweep_attempt(CmdHalt, 0);

  // Every aim must have landed, or the sweep did not test its point
  foreach (offsets[i])
    if (sweep_hits[offsets[i]] == 0)
      error($sformatf("no FREEZE landed %0d clocks from the takeover microtick", offsets[i]));
  if ($test$plusargs("halt") && sweep_halt_hits == 0)
    error("no HALT landed on the takeover microtick");
endtask

// Lone recovery

typedef enum int {
  LoneStays,
  LonePassive,
  LoneStartup
} lone_step_e;

realtime lone_changes_at[MaxNodes][$];
poc_state_e lone_changes_state[MaxNodes][$];
bit lone_changes_running[MaxNodes][$];
bit lone_watch_stop;

// Log every change of POC state or running bit of a node, polled every microsecond
task automatic lone_watch(int n);
  poc_state_e last;
  bit last_running;
  bit first;
  first = 1'b1;
  while (!lone_watch_stop) begin
    poc_state_e state;
    bit running;
    int unsigned lost_before;
    #(1000.0);
    if (crashed[n] || !rst_n[n]) begin
      first = 1'b1;
      continue;
    end
    lost_before = host[n].lost;
    host[n].poc_state(state, running, 1'b1);
    if (host[n].lost != lost_before) begin
      first = 1'b1;
      continue;
    end
    if (first || state != last || running != last_running) begin
      lone_changes_at[n].push_back($realtime);
      lone_changes_state[n].push_back(state);
      lone_changes_running[n].push_back(running);
      $display("%t lone_recovery: node %0d %s, schedule %s", $realtime, n, state.name(),
               running ? "running" : "stopped");
    end
    first = 1'b0;
    last = state;
    last_running = running;
  end
endtask

// First logged time after from_ns at which a node shows a state with a running schedule, or a
// stopped schedule for PocStartup
function automatic realtime lone_first(int n, poc_state_e state, realtime from_ns);
  foreach (lone_changes_at[n][i]) begin
    if (lone_changes_at[n][i] <= from_ns || lone_changes_state[n][i] != state) continue;
    return lone_changes_at[n][i];
  end
  return -1.0;
endfunction

// State of a node at a time, from the log
function automatic poc_state_e lone_state_at(int n, realtime at_ns);
  poc_state_e state;
  state = PocConfig;
  foreach (lone_changes_at[n][i]) if (lone_changes_at[n][i] <= at_ns) state = lone_changes_state[n][i];
  return state;
endfunction

// Predict, from the recovery and the clique test, what the plain node does at the cycle ends
// after its coldstart partners fall silent at the start of its first normal cycle. Every cycle
// from then on is silent. The clique test can only reject the voters of the cycle before, and
// only when there were at least two of them. M never holds another node, because each
// coldstart node has a single possible voter besides itself until the plain node votes, and
// then the plain node alone votes.
function automatic void lone_predict(int recovery, bit two_voters, output int leave_end,
                                     output lone_step_e leave_to, output int startup_end);
  int active_count;
  int passive_count;
  lone_step_e state;
  state = LoneStays;
  active_count = 0;
  passive_count = 0;
  leave_end = -1;
  leave_to = LoneStays;
  startup_end = -1;
  for (int e = 1; e <= 12 && startup_end < 0; e++) begin
    if (state == LoneStays) begin
      active_count++;
      if ((recovery > 0 && active_count >= recovery) || (recovery == 0 && active_count >= 2)) begin
        leave_end = e;
        leave_to = LoneStartup;
        startup_end = e;
      end else if (e == 1 && two_voters) begin
        leave_end = e;
        leave_to = LonePassive;
        state = LonePassive;
      end
    end else begin
      passive_count++;
      if (recovery > 0 && passive_count >= recovery) startup_end = e;
    end
  end
endfunction

// A plain node left active alone: both coldstart nodes crash in the NIT in which the plain node
// enters NORMAL_ACTIVE, with +recovery=0 to 3 and passive and halt limits of 0. The coldstart
// nodes restart two cycles later. The plain node must leave NORMAL_ACTIVE at the cycle end that
// the recovery rules and the clique test give, and every node must be back in normal operation
// within the startup time after both the plain node and the restarted leader allow it.
task automatic test_lone_recovery();
  localparam int Plain = 2;
  int recovery;
  int leave_end;
  int startup_end;
  lone_step_e leave_to;
  bit two_voters;
  int voters;
  realtime active_ns;
  realtime crash_ns;
  realtime cycle;
  realtime left_ns;
  realtime startup_ns;
  realtime run_ns;
  realtime quiet_ns;
  realtime cas_ns;
  realtime bound_ns;
  realtime back_ns;
  real tolerance;
  if (!$value$plusargs("recovery=%d", recovery)) recovery = 3;
  poc_setup("ccp");
  cycle = cycle_length_ns();
  tolerance = 0.05 * cycle;
  power_up();
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      begin
        configure_node(node);
        set_poc_limits(node, 0, 0, 1, recovery);
        ready_node(node);
      end
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) run_node(n);
  lone_watch_stop = 1'b0;

  // Catch the plain node entering NORMAL_ACTIVE at its NIT, and crash the coldstart nodes there
  active_ns = -1.0;
  while (active_ns < 0.0) begin
    poc_state_e state;
    bit running;
    host[Plain].poc_state(state, running);
    if (state == PocNormalActive) active_ns = $realtime;
    else if ($realtime - reset_release > 40.0 * cycle) fail_now("the plain node was not active within 40 cycles");
    else #(200.0);
  end
  crash_ns = $realtime;
  for (int n = 0; n < Plain; n++) begin
    crash_node(n, CrashReset);
    model_live(n, 1'b0, crash_ns);
  end
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      lone_watch(node);
    join_none
  end

  // Count the voters of the cycle before, from the vectors on the wire
  voters = 0;
  for (int n = 0; n < Plain; n++) begin
    bit voted;
    voted = 1'b0;
    for (int ch = 0; ch < 2; ch++)
      foreach (wire_frames[ch][i])
        if (wire_frames[ch][i].start_ns > crash_ns - 0.95 * cycle && frame_valid(wire_frames[ch][i]) &&
            wire_frames[ch][i].header[36] && int'(wire_frames[ch][i].header[11:6]) == node_cfg[n].node_id)
          voted = 1'b1;
    voters += int'(voted);
  end
  two_voters = voters >= 2;
  lone_predict(recovery, two_voters, leave_end, leave_to, startup_end);
  $display(
      "%t lone_recovery: recovery %0d, plain node active at %0.3f us, %0d voters in its last startup cycle, expected to leave at cycle end %0d for %s, startup at cycle end %0d",
      $realtime, recovery, active_ns / 1000.0, voters, leave_end, leave_to.name(), startup_end);

  // Restart the coldstart nodes two cycles later, the leader first
  #(2.0 * cycle);
  restart_node(0, 0, 0, 1, recovery);
  run_ns = $realtime;
  #(1.0 * cycle);
  restart_node(1, 0, 0, 1, recovery);

  // Wait for the leader's CAS, then for the cluster
  cas_ns = -1.0;
  while (cas_ns < 0.0 && $realtime - run_ns < 30.0 * cycle) begin
    #(real'(poll_ns));
    foreach (txen_fall[0][0][i]) if (cas_ns < 0.0 && txen_fall[0][0][i] > run_ns) cas_ns = txen_fall[0][0][i];
  end
  if (cas_ns < 0.0) fail_now("the restarted leader sent no CAS within 30 cycles");
  #(12.0 * cycle);
  lone_watch_stop = 1'b1;
  #(3000.0);

  // The plain node leaves NORMAL_ACTIVE at the predicted cycle end
  left_ns = -1.0;
  foreach (lone_changes_at[Plain][i])
    if (left_ns < 0.0 && lone_changes_at[Plain][i] > active_ns &&
        (lone_changes_state[Plain][i] != PocNormalActive || !lone_changes_running[Plain][i]))
      left_ns = lone_changes_at[Plain][i];
  if (left_ns < 0.0) begin
    error("the plain node never left NORMAL_ACTIVE");
  end else begin
    real ends;
    ends = (left_ns - active_ns) / cycle;
    $display("lone_recovery: plain node left NORMAL_ACTIVE %0.3f cycles after it entered, for %s",
             ends, lone_state_at(Plain, left_ns).name());
    if (magnitude(left_ns - active_ns - real'(leave_end) * cycle) > tolerance)
      error($sformatf("the plain node left NORMAL_ACTIVE %0.3f cycle ends after it entered, expected at cycle end %0d",
                      ends, leave_end));
    if (leave_to == LonePassive && lone_state_at(Plain, left_ns) != PocNormalPassive)
      error($sformatf("the plain node left for %s, expected NORMAL_PASSIVE by the clique test",
                      lone_state_at(Plain, left_ns).name()));
    if (leave_to == LoneStartup && lone_state_at(Plain, left_ns) != PocStartup)
      error($sformatf("the plain node left for %s, expected STARTUP by active recovery",
                      lone_state_at(Plain, left_ns).name()));
  end

  // It restarts at the predicted cycle end, or stays passive with recovery off
  startup_ns = lone_first(Plain, PocStartup, active_ns);
  if (startup_end < 0) begin
    if (startup_ns >= 0.0)
      error($sformatf("the plain node restarted at %0.3f us with passive recovery off",
                      startup_ns / 1000.0));
    if (lone_state_at(Plain, $realtime) != PocNormalPassive)
      error($sformatf("the plain node ends in %s, expected NORMAL_PASSIVE",
                      lone_state_at(Plain, $realtime).name()));
  end else if (startup_ns < 0.0) begin
    error("the plain node never returned to STARTUP");
  end else if (magnitude(startup_ns - active_ns - real'(startup_end) * cycle) > tolerance) begin
    error($sformatf("the plain node returned to STARTUP %0.3f cycle ends after it entered NORMAL_ACTIVE, expected %0d",
                    (startup_ns - active_ns) / cycle, startup_end));
  end

  // The leader's CAS follows the listen timeout after the last activity that it heard
  quiet_ns = run_ns;
  for (int ch = 0; ch < 2; ch++)
    foreach (wire_frames[ch][i])
      if (wire_frames[ch][i].end_ns < cas_ns && wire_frames[ch][i].end_ns > quiet_ns)
        quiet_ns = wire_frames[ch][i].end_ns;
  $display("lone_recovery: leader RUN at %0.3f us, last activity before its CAS at %0.3f us, CAS at %0.3f us",
           run_ns / 1000.0, quiet_ns / 1000.0, cas_ns / 1000.0);
  if (cas_ns < quiet_ns + real'(node_cfg[0].listen_timeout - 1) * 1000.0 * 0.999 ||
      cas_ns > quiet_ns + real'(node_cfg[0].listen_timeout + 5) * 1000.0)
    error($sformatf("the leader's CAS came %0.1f MT after the last activity, the listen timeout is %0d MT",
                    (cas_ns - quiet_ns) / 1000.0, node_cfg[0].listen_timeout));

  // Every node is back within the startup time after the CAS: cycles 0 and 1 for the pair and
  // three check cycles, or a pair and three check cycles after the plain node restarts
  bound_ns = cas_ns + 48.0 * bit_ns(rate) + 5.5 * cycle;
  if (startup_ns > 0.0 && startup_ns + 6.5 * cycle > bound_ns) bound_ns = startup_ns + 6.5 * cycle;
  back_ns = -1.0;
  for (int n = 0; n < nodes; n++) begin
    realtime at;
    if (n == Plain && startup_end < 0) continue;
    at = lone_first(n, PocNormalActive, n == Plain ? left_ns : cas_ns);
    if (at < 0.0) begin
      error($sformatf("node %0d not back in NORMAL_ACTIVE", n));
      continue;
    end
    if (at > back_ns) back_ns = at;
    if (lone_state_at(n, $realtime) != PocNormalActive)
      error($sformatf("node %0d ends in %s", n, lone_state_at(n, $realtime).name()));
  end
  if (back_ns > 0.0) begin
    $display("lone_recovery: cluster back %0.2f cycles after the crash, %0.2f cycles after the CAS, bound %0.2f",
             (back_ns - crash_ns) / cycle, (back_ns - cas_ns) / cycle, (bound_ns - cas_ns) / cycle);
    if (back_ns > bound_ns)
      error($sformatf("the cluster was back %0.2f cycles after the CAS, past the bound of %0.2f",
                      (back_ns - cas_ns) / cycle, (bound_ns - cas_ns) / cycle));
  end
endtask

// Guardian listen rule at the oscillator bounds

real cas_low_ns[2];

// Window opening of the startup window after an idle time, as the listen rule gives it
function automatic int listen_edge_open(int listen_mt, int rate_bound);
  int lag;
  lag = rate == 1 ? 5 : rate == 2 ? 7 : 4;
  return listen_mt - int'((longint'(listen_mt) * longint'(rate_bound) * 1074) >> 30) - 1 - lag;
endfunction

// The leader's engine and guardian at opposite ends of 1,500 ppm (+guardian_fast swaps them),
// with the leader's listen timeout at the shortest that arming accepts and the others longer.
// A CAS-long pulse starts every listen and idle timer at once. The leader's CAS must reach the
// wire 30 bits long and its startup frame of cycle 0 whole.
task automatic test_listen_edge();
  localparam int Leader = 0;
  int rate_bound;
  int listen_mt;
  int symbols;
  int frames;
  int lengths;
  bit guardian_fast;
  realtime pulse_end;
  realtime cas_ns;
  realtime all_at;
  wire_frame_t startup;
  bit found;
  guardian_fast = $test$plusargs("guardian_fast");
  set_roles("ccsp");
  spread_oscillators(500, 40);
  clk_ppb[Leader] = guardian_fast ? -1_500_000 : 1_500_000;
  bg_ppb[Leader] = guardian_fast ? 1_500_000 : -1_500_000;

  // Keep the second coldstart node slow, so that the leader's listen ends first
  clk_ppb[1] = -500_000;
  setup_cluster(4, 250, 8, 1'b1);
  rate_bound = guardian_rate_bound();
  listen_mt = node_cfg[0].cycle_len;
  while (listen_edge_open(listen_mt, rate_bound) < node_cfg[0].cycle_len) listen_mt++;
  for (int n = 0; n < nodes; n++) node_cfg[n].listen_timeout = n == Leader ? listen_mt : listen_mt + 20;
  $display("%t listen_edge: guardian %s, leader listen timeout %0d MT, window after %0d MT idle, cycle %0d MT, rate bound %0d ppm",
           $realtime, guardian_fast ? "fast" : "slow", listen_mt,
           listen_edge_open(listen_mt, rate_bound), node_cfg[0].cycle_len, rate_bound);
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);

  // Restart every listen with a CAS-long pulse on channel A, and time the leader's next low
  // phase at its own line output
  #(20_000.0);
  stick_channel(0, $realtime, 3000.0);
  pulse_end = $realtime + 3000.0;
  cas_low_ns = '{-1.0, -1.0};
  fork
    begin
      realtime fall;
      #(3000.0);
      @(negedge node_bus[Leader][0]);
      fall = $realtime;
      @(posedge node_bus[Leader][0]);
      cas_low_ns[0] = $realtime - fall;
    end
    begin
      realtime fall;
      #(3000.0);
      @(negedge node_bus[Leader][1]);
      fall = $realtime;
      @(posedge node_bus[Leader][1]);
      cas_low_ns[1] = $realtime - fall;
    end
  join_none
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);

  // The leader's first transmission after the pulse is its CAS
  cas_ns = -1.0;
  foreach (txen_fall[Leader][0][i])
    if (cas_ns < 0.0 && txen_fall[Leader][0][i] > pulse_end) cas_ns = txen_fall[Leader][0][i];
  if (cas_ns < 0.0) fail_now("the leader sent nothing after the pulse");
  $display("%t listen_edge: leader's CAS %0.3f us after the pulse ended", $realtime,
           (cas_ns - pulse_end) / 1000.0);

  // Its line output must be low for 30 bits of its own clock, lengthened by the transceiver's
  // slower rise. A cut of one guardian tick shortens it by 12.5 ns.
  for (int ch = 0; ch < 2; ch++) begin
    real want_ns;
    want_ns = 240.0 * real'(1 << rate) * 12.5 / (1.0 + real'(clk_ppb[Leader]) * 1.0e-9) +
        real'(tx_rise_ps[Leader][ch] - tx_fall_ps[Leader][ch]) / 1000.0;
    $display("listen_edge: CAS at the leader's line output on %s, %0.3f ns low, %0.3f ns expected",
             ch ? "B" : "A", cas_low_ns[ch], want_ns);
    if (cas_low_ns[ch] < want_ns - 1.0)
      error($sformatf("the leader's CAS left its transceiver on channel %s %0.3f ns low, 30 bits are %0.3f ns",
                      ch ? "B" : "A", cas_low_ns[ch], want_ns));
  end
  symbols = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (!f.is_symbol || f.start_ns < cas_ns || f.start_ns > cas_ns + 2000.0) continue;
      symbols++;
      $display("listen_edge: CAS on the star output %s at %0.3f us, %0d bits low", ch ? "B" : "A",
               f.start_ns / 1000.0, f.low_bits);
    end
  end
  if (symbols != 2) error($sformatf("%0d CAS of the leader on the wire, expected one per channel", symbols));

  // Its startup frame of cycle 0 must be whole on both channels
  for (int ch = 0; ch < 2; ch++) begin
    found = 1'b0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (found || f.is_symbol || f.start_ns < cas_ns) continue;
      if (f.start_ns > cas_ns + 48.0 * bit_ns(rate) + real'(node_cfg[Leader].key_slot * node_cfg[0].slot_len) * 1000.0)
        break;
      found = 1'b1;
      startup = f;
    end
    if (!found) begin
      error($sformatf("no frame of the leader in its key slot of cycle 0 on channel %s", ch ? "B" : "A"));
      continue;
    end
    $display("listen_edge: first frame on %s at %0.3f us, %0d bytes, slot %0d, count %0d, startup %0b, whole %0b",
             ch ? "B" : "A", startup.start_ns / 1000.0, startup.bytes.size(), int'(startup.header[35:25]),
             int'(startup.header[24:19]), startup.header[38],
             startup.coding_ok && startup.header_crc_ok && startup.frame_crc_ok);
    if (!startup.coding_ok || !startup.header_crc_ok || !startup.frame_crc_ok)
      error($sformatf("the leader's first frame after its CAS was cut on channel %s", ch ? "B" : "A"));
    else if (!startup.header[38] || int'(startup.header[24:19]) != 0 ||
             int'(startup.header[35:25]) != node_cfg[Leader].key_slot ||
             int'(startup.header[11:6]) != node_cfg[Leader].node_id)
      error($sformatf("the first frame after the CAS on channel %s is not the leader's startup frame of cycle 0",
                      ch ? "B" : "A"));
  end
  check_drivers = 1'b1;
  #(4.0 * real'(cycle_ns(0)));
  check_guardians("normal operation", 2'b00);
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
endtask

// Random rewrites of a transmit buffer around its slot

// One to three rewrites of node 0's buffer of slot 3 per cycle, issued at random times from
// 3 us before its lock to the end of its frame. The model takes the content that the buffer
// held when the lock was granted, which it brackets from the issue and completion times of every
// rewrite, and node 1 must deliver exactly those bytes on both channels.
task automatic test_rewrite_random();
  buffer_t target;
  buffer_t rx;
  real slot_us;
  real frame_us;
  int cycles;
  int rewrites;
  int checked;
  setup_handoff(32, 4);
  void'(model.find_buffer(0, 1, target));
  void'(model.find_buffer(1, 8, rx));
  slot_us = real'(node_cfg[0].slot_len);
  frame_us = real'(frame_mt(32, 1'b0, node_cfg[0].tss_len, rate));
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 24;
  watchdog_cycles = longint'(4 * cycles + 40) * longint'(node_cfg[0].cycle_len) * 80 * 2;
  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  check_drivers = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  rewrites = 0;
  checked = 0;
  for (int k = 0; k < cycles; k++) begin
    realtime start;
    realtime period;
    realtime ap;
    realtime from_ns;
    realtime to_ns;
    realtime times[$];
    int cycle;
    int count;
    stg_dv_content c;
    logic [31:0] header[4];
    logic [31:0] data[$];
    wire_view_t seen[2];
    bit ok;

    // Predict the next action point of slot 3 from the last two frames
    if (!last_frame(0, 3, node_cfg[0].node_id, start, period, cycle))
      fail_now("no frames of node 0 in slot 3 on channel A");
    ap = start - real'(8 * (node_cfg[0].tss_len + 3) * clocks_per_ut(rate)) * 12.5;
    from_ns = ap - (slot_us + 8.0 + 3.0) * 1000.0;
    while (from_ns < $realtime + 20_000.0) begin
      ap += period;
      from_ns += period;
    end
    to_ns = ap + frame_us * 1000.0;

    // Draw the issue times, in order
    count = 1 + random_below(3);
    for (int i = 0; i < count; i++)
      times.push_back(from_ns + real'(random_below(int'((to_ns - from_ns) / 10.0))) * 10.0);
    times.sort();
    foreach (times[i]) begin
      timed_rewrite(0, target, times[i], c);
      rewrites++;
      $display("%t rewrite_random: cycle %0d rewrite %0d issued %0.2f us from the action point, done %0.2f us after issue",
               $realtime, k, c.seq, (c.issued_ns - ap) / 1000.0, (c.done_ns - c.issued_ns) / 1000.0);
    end

    // Read the frame at the receiver after its slot has ended
    if (ap + (slot_us - 8.0 + 6.0) * 1000.0 > $realtime) #(ap + (slot_us - 8.0 + 6.0) * 1000.0 - $realtime);
    host[1].output_transfer(rx.number, (rx.length + 1) / 2, header, data, ok);
    if (!ok) begin
      error("node 1: output transfer failed");
      continue;
    end
    cycle = int'(header[2][16:11]);
    for (int ch = 0; ch < 2; ch++)
    seen[ch] = wire_view(ch, rx.slot_id, cycle, $realtime, real'(cycle_ns(1)));
    if (!seen[0].found || !seen[1].found)
      error($sformatf("no frame of slot 3 cycle %0d on channel %s", cycle, seen[0].found ? "B" : "A"));
    model.check_receive(1, rx.number, cycle, header, data, seen, lookahead_ns(0, 3));
    checked++;

    // A rewrite issued after the lock was granted, at most 1.6 us after the previous slot
    // start, waits for the frame to end, so its bytes must not be delivered
    if (seen[0].found) begin
      realtime lock_latest;
      stg_dv_content versions[$];
      logic [31:0] words[$];
      lock_latest = seen[0].start_ns - real'(node_cfg[0].slot_len + node_cfg[0].action_point) * 1000.0 +
          1600.0 + 1000.0;
      versions = model.history[model.key(0, target.number)];
      foreach (versions[v]) begin
        if (versions[v].issued_ns <= lock_latest) continue;
        pack_words(versions[v].payload, words);
        if (words.size() > 0 && data.size() >= words.size() && words == data[0:words.size()-1])
          error($sformatf("cycle %0d: node 1 delivered rewrite %0d, issued %0.2f us after the latest lock",
                          cycle, versions[v].seq, (versions[v].issued_ns - lock_latest + 1000.0) / 1000.0));
      end
    end
  end
  stop_services();
  $display("rewrite_random: %0d cycles, %0d rewrites, %0d frames checked by the model", cycles,
           rewrites, model.frames_checked);
  if (model.frames_checked < cycles) error($sformatf("only %0d frames checked", model.frames_checked));
endtask
