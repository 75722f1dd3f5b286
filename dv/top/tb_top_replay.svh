// Startup replays with a faulty coldstart node

// Read skew and macrotick rounding between two nodes of one cluster, in MT
localparam int ReplaySlackMt = 3;

bit replay_stop;
bit replay_good[MaxNodes];
realtime replay_bound_ns;
int replay_samples;
int replay_pairs;
int replay_splits;
int replay_late;
realtime replay_active_from[MaxNodes][$];
realtime replay_active_to[MaxNodes][$];
poc_state_e sample_state[MaxNodes];
bit sample_valid[MaxNodes];
longint sample_position_mt[MaxNodes];
realtime sample_at[MaxNodes];

// A test that predicts a split sets replay_split_allowed, and the checks then log each split
// and each frame off an active node's schedule for the test to judge, instead of failing
typedef struct {
  realtime at_ns;
  int first;
  int second;
  longint diff_mt;
} replay_split_t;

bit replay_split_allowed;
replay_split_t replay_split_log[$];
replay_split_t replay_off_schedule_log[$];

// Wait until a time, or not at all when it has passed
task automatic wait_until(realtime at_ns);
  if (at_ns > $realtime) #(at_ns - $realtime);
endtask

function automatic string startup_name(int sub);
  case (sub)
    0: return "IDLE";
    1: return "LISTEN";
    2: return "COLDSTART_CAS";
    3: return "COLLISION_RES";
    4: return "CONSISTENCY_CHECK";
    5: return "INTEGRATION_LISTEN";
    6: return "INTEGRATION_CHECK";
    7: return "JOIN";
    8: return "INTEGRATION_CONSISTENCY";
    default: return $sformatf("sub-state %0d", sub);
  endcase
endfunction

function automatic bit in_normal(poc_state_e state);
  return state == PocNormalActive || state == PocNormalPassive;
endfunction

// Print every startup sub-state a node passes through, and record its time in NORMAL_ACTIVE
task automatic watch_startup(int n);
  logic [31:0] last;
  bit was_active;
  last = '1;
  was_active = 1'b0;
  while (!replay_stop) begin
    logic [31:0] value;
    poc_state_e state;
    int unsigned lost_before;
    #(real'(poll_ns));
    if (crashed[n] || !rst_n[n]) continue;
    lost_before = host[n].lost;
    host[n].read_ok(RegPocStatus, value, 1'b1);
    if (host[n].lost != lost_before) continue;
    state = poc_state_e'(int'(value[3:0]));
    if (state == PocNormalActive && !was_active) replay_active_from[n].push_back($realtime);
    if (state != PocNormalActive && was_active) replay_active_to[n].push_back($realtime);
    was_active = state == PocNormalActive;
    if (value[7:0] == last[7:0]) continue;
    last = value;
    if (state == PocStartup)
      $display("%t node %0d: startup %s", $realtime, n, startup_name(int'(value[7:4])));
  end
  if (was_active) replay_active_to[n].push_back($realtime);
endtask

// Read the state and position of one node into the sample arrays. The sample is valid only
// when the state did not change around the position read.
task automatic sample_position(int n);
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] where;
  int unsigned lost_before;
  lost_before = host[n].lost;
  host[n].read_ok(RegPocStatus, first, 1'b1);
  host[n].read_ok(RegCycleStatus, where, 1'b1);
  sample_at[n] = $realtime;
  host[n].read_ok(RegPocStatus, second, 1'b1);

  // Leave the sample invalid when the node's reset cut a read
  if (host[n].lost != lost_before) return;
  sample_state[n] = poc_state_e'(int'(first[3:0]));
  sample_valid[n] = first[8:0] == second[8:0] && first[8];
  sample_position_mt[n] = longint'(where[21:16]) * longint'(node_cfg[n].cycle_len) +
      longint'(where[13:0]);
endtask

// Once per cycle, every good node in normal operation must be at the same cycle count and
// macrotick, and from replay_bound_ns on every good node must be in NORMAL_ACTIVE
task automatic sample_clusters();
  longint wrap;
  wrap = 64 * longint'(node_cfg[0].cycle_len);
  while (!replay_stop) begin
    longint adjusted[MaxNodes];
    string line;
    #(real'(cycle_ns(0)));
    if (replay_stop) break;

    // Sample every good node at once
    for (int n = 0; n < nodes; n++) begin
      sample_valid[n] = 1'b0;
      sample_state[n] = PocConfig;
      sample_position_mt[n] = 0;
      sample_at[n] = $realtime;
      if (!replay_good[n]) continue;
      fork
        automatic int node = n;
        sample_position(node);
      join_none
    end
    wait fork;
    replay_samples++;

    // Bring every position to the time of the first read
    line = "";
    for (int n = 0; n < nodes; n++) begin
      if (!replay_good[n]) continue;
      adjusted[n] = sample_position_mt[n] - longint'((sample_at[n] - sample_at[0]) / 1000.0);
      if (sample_valid[n] && in_normal(sample_state[n]))
        line = {line, $sformatf(" node %0d %s cycle %0d MT %0d;", n, sample_state[n].name(),
                                sample_position_mt[n] / node_cfg[n].cycle_len,
                                sample_position_mt[n] % node_cfg[n].cycle_len)};
      else line = {line, $sformatf(" node %0d %s;", n, sample_state[n].name())};
    end
    $display("%t sample:%s", $realtime, line);

    // Compare every pair in normal operation
    for (int a = 0; a < nodes; a++) begin
      if (!replay_good[a] || !sample_valid[a] || !in_normal(sample_state[a])) continue;
      for (int b = a + 1; b < nodes; b++) begin
        longint diff;
        if (!replay_good[b] || !sample_valid[b] || !in_normal(sample_state[b])) continue;
        replay_pairs++;
        diff = ((adjusted[a] - adjusted[b]) % wrap + wrap) % wrap;
        if (diff > wrap / 2) diff -= wrap;
        if (diff > ReplaySlackMt || diff < -ReplaySlackMt) begin
          replay_splits++;
          if (replay_split_allowed) replay_split_log.push_back('{$realtime, a, b, diff});
          else error($sformatf("two clusters: node %0d is %0d MT from node %0d", a, diff, b));
        end
      end
    end

    // Check the bound on normal operation
    if ($realtime >= replay_bound_ns) begin
      for (int n = 0; n < nodes; n++) begin
        if (!replay_good[n]) continue;
        if (sample_state[n] == PocNormalActive) continue;
        replay_late++;
        error($sformatf("node %0d is in %s at %0.1f us, past the bound of %0.1f us", n,
                        sample_state[n].name(), $realtime / 1000.0, replay_bound_ns / 1000.0));
      end
    end
  end
endtask

task automatic start_replay_checks(realtime bound_ns);
  replay_stop = 1'b0;
  replay_bound_ns = bound_ns;
  replay_samples = 0;
  replay_pairs = 0;
  replay_splits = 0;
  replay_late = 0;
  replay_split_log.delete();
  replay_off_schedule_log.delete();
  for (int n = 0; n < nodes; n++) begin
    replay_good[n] = !faulty[n];
    replay_active_from[n].delete();
    replay_active_to[n].delete();
    if (!replay_good[n]) continue;
    fork
      automatic int node = n;
      watch_startup(node);
    join_none
  end
  fork
    sample_clusters();
  join_none
endtask

// Count the CAS on the wire that were not injected and that reached a good node in
// NORMAL_ACTIVE. A node counts as active only well inside its polled interval.
function automatic int cas_into_active(realtime from_ns);
  int count;
  count = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (!f.is_symbol || f.start_ns < from_ns || f.low_bits < 26 || f.low_bits > 34) continue;
      if (injected(ch, f.start_ns, f.start_ns + 4000.0)) continue;
      for (int n = 0; n < nodes; n++) begin
        if (!replay_good[n]) continue;
        foreach (replay_active_from[n][k]) begin
          realtime active_end;
          active_end = k < replay_active_to[n].size() ? replay_active_to[n][k] : $realtime;
          if (f.start_ns > replay_active_from[n][k] + real'(poll_ns) &&
              f.start_ns < active_end - real'(poll_ns)) begin
            count++;
            error($sformatf("channel %s: CAS at %0.1f us reaches node %0d in NORMAL_ACTIVE",
                            ch ? "B" : "A", f.start_ns / 1000.0, n));
          end
        end
      end
    end
  end
  return count;
endfunction

// Return whether node n was in NORMAL_ACTIVE over the whole of an interval, well inside the
// times that its poll saw
function automatic bit active_over(int n, realtime from_ns, realtime to_ns);
  foreach (replay_active_from[n][k]) begin
    realtime active_end;
    active_end = k < replay_active_to[n].size() ? replay_active_to[n][k] : $realtime;
    if (from_ns > replay_active_from[n][k] + real'(poll_ns) &&
        to_ns < active_end - real'(poll_ns))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Check every frame that a good node sent against the schedule of every other good node in
// NORMAL_ACTIVE at that time, on each channel alone, because each channel carries its own frame
// of a slot. That schedule is taken from the receiver's own last frame on the same channel,
// within one and a half cycles, so a split shows at its first frame even when it ends within
// the cycle. Returns the number of frames compared on each channel.
function automatic void check_frames_on_schedule(realtime from_ns, output int compared[2]);
  real cycle;
  real slot;
  real offset;
  cycle = real'(cycle_ns(0));
  slot = real'(node_cfg[0].slot_len) * 1000.0;
  offset = real'(node_cfg[0].action_point) * 1000.0;
  for (int ch = 0; ch < 2; ch++) begin
    compared[ch] = 0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      int sender;
      f = wire_frames[ch][i];
      if (f.start_ns < from_ns || f.is_symbol || !f.header_crc_ok) continue;
      sender = -1;
      for (int n = 0; n < nodes; n++)
        if (replay_good[n] && int'(f.header[11:6]) == node_cfg[n].node_id) sender = n;
      if (sender < 0) continue;
      for (int r = 0; r < nodes; r++) begin
        int own;
        int ahead;
        realtime own_start;
        realtime due;
        wire_frame_t g;
        if (r == sender || !replay_good[r] || !active_over(r, f.start_ns, f.end_ns)) continue;

        // Find the receiver's own last frame
        own = -1;
        for (int j = i - 1; j >= 0 && wire_frames[ch][j].start_ns > f.start_ns - 1.5 * cycle; j--) begin
          if (wire_frames[ch][j].is_symbol || !wire_frames[ch][j].header_crc_ok) continue;
          if (int'(wire_frames[ch][j].header[11:6]) != node_cfg[r].node_id) continue;
          own = j;
          break;
        end
        if (own < 0) continue;
        g = wire_frames[ch][own];

        // Place the frame's slot and cycle count in the receiver's schedule
        own_start = g.start_ns - real'(int'(g.header[35:25]) - 1) * slot - offset;
        ahead = (int'(f.header[24:19]) - int'(g.header[24:19]) + 64) % 64;
        due = own_start + real'(ahead) * cycle + real'(int'(f.header[35:25]) - 1) * slot + offset;
        compared[ch]++;
        if (ahead <= 2 && magnitude(f.start_ns - due) <= real'(ReplaySlackMt) * 1000.0) continue;
        if (replay_split_allowed) replay_off_schedule_log.push_back('{f.start_ns, sender, r, ahead});
        else
          error($sformatf(
                "node %0d: frame of slot %0d count %0d on channel %s at %0.1f us is off the schedule of node %0d in NORMAL_ACTIVE",
                sender, int'(f.header[35:25]), int'(f.header[24:19]), ch ? "B" : "A",
                f.start_ns / 1000.0, r));
      end
    end
  end
endfunction

// Stop the checks and report what they saw
task automatic end_replay_checks(string name, realtime from_ns);
  int compared;
  int cas;
  int frames[2];
  replay_stop = 1'b1;
  #(real'(3 * poll_ns));
  end_membership_test();
  compared = check_member_agreement(from_ns, $realtime, 1.0e18);
  cas = cas_into_active(from_ns);
  check_frames_on_schedule(from_ns, frames);
  for (int n = 0; n < nodes; n++)
    if (replay_good[n]) $display("%s: node %0d ends in %s", name, n, last_state[n].name());
  $display("%s: %0d samples, %0d pairs in normal operation compared, %0d splits, %0d nodes late",
           name, replay_samples, replay_pairs, replay_splits, replay_late);
  $display("%s: %0d pairs of M compared, %0d CAS into NORMAL_ACTIVE", name, compared, cas);
  $display("%s: %0d frames on channel A and %0d on channel B compared with the schedule of an active node",
           name, frames[0], frames[1]);
  if (replay_samples == 0) error("the cluster was never sampled");
  if (replay_pairs == 0) error("no two good nodes were ever compared in normal operation");
  if (frames[0] == 0) error("no frame on channel A was compared with the schedule of an active node");
  if (frames[1] == 0) error("no frame on channel B was compared with the schedule of an active node");
  require_member_registers();
endtask

// Send one frame of the faulty node at an action point, a startup frame or a plain one.
// Receivers that do not hear it have both receivers held idle around the frame.
task automatic replay_frame(int sender, bit startup, int slot, int count, realtime at_ns,
                            bit [MaxNodes-1:0] heard_by);
  header_t h;
  byte unsigned payload[$];
  string heard;
  if (at_ns - 2000.0 < $realtime)
    fail_now($sformatf("the faulty frame of slot %0d count %0d is due in the past", slot, count));
  #(at_ns - 2000.0 - $realtime);
  heard = "";
  for (int n = 0; n < nodes; n++) begin
    if (heard_by[n]) begin
      heard = {heard, $sformatf(" %0d", n)};
      continue;
    end
    rx_force[n][0] = 2'd2;
    rx_force[n][1] = 2'd2;
  end
  #(at_ns - $realtime);
  $display("%t faulty node %0d: %s frame slot %0d count %0d, heard by node%s", $realtime, sender,
           startup ? "startup" : "plain", slot, count, heard);
  h.sync = startup;
  h.startup = startup;
  h.null_frame = 1'b0;
  h.membership = 1'b0;
  h.slot_id = 11'(slot);
  h.cycle = 6'(count);
  h.length = 4;
  h.node_id = 6'(node_cfg[sender].node_id);
  payload = {};
  for (int i = 0; i < 8; i++) payload.push_back(8'(16 * count + i));
  fork
    inject_frame(0, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
    inject_frame(1, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
  join
  #(3000.0);
  for (int n = 0; n < nodes; n++) begin
    if (heard_by[n]) continue;
    rx_force[n][0] = 2'd0;
    rx_force[n][1] = 2'd0;
  end
endtask

// Drive a CAS of 30 low bits on both channels
task automatic replay_cas(int sender);
  realtime start;
  $display("%t faulty node %0d: CAS", $realtime, sender);
  start = $realtime;
  for (int ch = 0; ch < 2; ch++) begin
    inject_from[ch].push_back(start);
    inject_to[ch].push_back(start + 32.0 * bit_ns(rate));
  end
  inject = 2'b00;
  #(30.0 * bit_ns(rate));
  inject = 2'b11;
endtask

// Configure every good node, and run those whose run delay is 0. The faulty node is held in
// reset, and the testbench sends its frames.
task automatic replay_cluster(string roles, int forged, int recovery);
  set_roles(roles);
  for (int n = 0; n < nodes; n++) clk_ppb[n] = 0;
  setup_cluster(4, 300, 4, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  crash_node(forged, CrashReset);
  for (int n = 0; n < nodes; n++) begin
    if (n == forged) continue;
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
endtask

// Wait for a leader's startup frame of cycle 0 on channel A, and return the start of that cycle
task automatic replay_cycle0(int leader, output realtime cycle0_ns);
  realtime start;
  realtime frame_ns;
  frame_ns = -1;
  start = $realtime;
  while (frame_ns < 0 && $realtime - start < 20.0 * real'(cycle_ns(0))) begin
    #(real'(poll_ns));
    foreach (wire_frames[0][i]) begin
      wire_frame_t f;
      f = wire_frames[0][i];
      if (f.is_symbol || !f.header_crc_ok || !f.header[38]) continue;
      if (int'(f.header[35:25]) != node_cfg[leader].key_slot || f.header[24:19] != 0) continue;
      if (int'(f.header[11:6]) != node_cfg[leader].node_id) continue;
      frame_ns = f.start_ns;
      break;
    end
  end
  if (frame_ns < 0) fail_now($sformatf("node %0d never led a startup", leader));
  foreach (txen_fall[leader][0][i])
    if (txen_fall[leader][0][i] < frame_ns - 1000.0)
      $display("node %0d: transmit start on A at %0.3f us, before its frame of cycle 0", leader,
               txen_fall[leader][0][i] / 1000.0);
  cycle0_ns = frame_ns -
      real'((node_cfg[leader].key_slot - 1) * node_cfg[0].slot_len + node_cfg[0].action_point) *
      1000.0;
  $display("%t node %0d leads, its cycle 0 starts at %0.1f us", $realtime, leader,
           cycle0_ns / 1000.0);
endtask

// Model finding 6. Coldstart nodes 1 and 2 and plain node 3 are good, and the testbench plays
// the faulty coldstart node 0 of slot 1. Node 2 leads alone, and node 1 is run late, in the
// leader's cycle 1 after the leader's frame. In cycles 2 and 3 the faulty node sends in phase
// to nodes 2 and 3, which gives the leader the startup frames of its consistency check. It
// also runs its key slot one slot early with the leader's cycle counts 2 to 5, heard by node 1
// only. Node 1 keeps the early frame of count 2 and then sees the leader's frame of count 2 in
// slot 3, where the kept frame's schedule puts slot 4. Slot and cycle count alone do not drop
// the kept frame, so node 1 integrates one slot early and passes JOIN on the faulty frames
// with a tie of the schedule fit.
//
// Once the faulty node is silent, every good node must be in NORMAL_ACTIVE within 9 cycles: 3
// for the startup attempts under way to end (the longest check), 3 to keep an even startup
// frame of the leader, pair it and end the integration check, and the 3 check cycles of a
// plain node.
task automatic test_finding6_phase();
  localparam int Forged = 0;
  localparam int Late = 1;
  localparam int Leader = 2;
  realtime cycle0;
  realtime slot_ns;
  realtime ap_ns;
  realtime last_frame;
  replay_cluster("cccp", Forged, 0);
  $display("finding6_phase: faulty node %0d, leader node %0d, node %0d run in cycle 1", Forged,
           Leader, Late);
  for (int n = 0; n < nodes; n++) begin
    if (n == Forged || n == Late) continue;
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  member_watch_hold[Forged] = 1'b1;
  replay_cycle0(Leader, cycle0);
  slot_ns = real'(node_cfg[0].slot_len) * 1000.0;
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;
  last_frame = cycle0 + 5.0 * real'(cycle_ns(0)) - slot_ns + ap_ns;
  start_replay_checks(last_frame + 9.0 * real'(cycle_ns(0)));
  check_drivers = 1'b1;

  // Run the late node after the leader's frame of cycle 1
  #(cycle0 + real'(cycle_ns(0)) + 4.0 * slot_ns - $realtime);
  run_node(Late);

  // Faulty frames in phase for the leader and one slot early for the late node
  for (int c = 2; c <= 5; c++) begin
    realtime cycle_start;
    cycle_start = cycle0 + real'(c) * real'(cycle_ns(0));
    replay_frame(Forged, 1'b1, 1, c, cycle_start - slot_ns + ap_ns, 4'b0010);
    if (c <= 3) replay_frame(Forged, 1'b1, 1, c, cycle_start + ap_ns, 4'b1100);
  end
  $display("%t faulty node silent, every good node must be active by %0.1f us", $realtime,
           replay_bound_ns / 1000.0);
  #(replay_bound_ns + 3.0 * real'(cycle_ns(0)) - $realtime);
  end_replay_checks("finding6_phase", cycle0);
endtask

// Model finding 7. Coldstart nodes 0 and 1 and plain node 3 are good, and the testbench plays
// the faulty coldstart node 2 of slot 3. It sends a CAS and leads cycles 0 to 4 with startup
// frames. Nodes 1 and 3 integrate on its frames of cycles 0 and 1, and node 0 is run late, in
// cycle 1 after the faulty frame. Node 1 joins in cycles 2 and 3 but does not hear the faulty
// frame of cycle 3, so it fails. Node 0 keeps node 1's frames of cycles 2 and 3, joins in
// cycles 4 and 5 and fails in cycle 5, after the faulty node has fallen silent. Node 3 counts
// two senders in each of its check cycles 2 to 4: the faulty node and node 1, node 1, then
// node 0.
//
// Once the faulty node is silent, every good node must be in NORMAL_ACTIVE within 9.2 cycles:
// 3 for the startup attempts under way to end (the longest check), a listen timeout of 1.1
// cycles, the CAS, and the leader's cycles 0 to 4 up to the NIT in which a plain node ends its
// third check cycle, which is less than 5 cycles.
task automatic test_finding7_senders();
  localparam int Forged = 2;
  localparam int Late = 0;
  realtime cycle0;
  realtime slot_ns;
  realtime ap_ns;
  realtime last_frame;
  replay_cluster("cccp", Forged, 0);
  $display("finding7_senders: faulty node %0d leads, node %0d run in cycle 1", Forged, Late);
  for (int n = 0; n < nodes; n++) begin
    if (n == Forged || n == Late) continue;
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  member_watch_hold[Forged] = 1'b1;
  slot_ns = real'(node_cfg[0].slot_len) * 1000.0;
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;

  // Lead with a CAS before the listen timeout of node 1 runs out
  #(100_000.0);
  replay_cas(Forged);
  cycle0 = $realtime + 18.0 * bit_ns(rate);
  last_frame = cycle0 + 4.0 * real'(cycle_ns(0)) + 2.0 * slot_ns + ap_ns;
  start_replay_checks(last_frame + 9.2 * real'(cycle_ns(0)));
  check_drivers = 1'b1;

  // Faulty frames of cycles 0 to 4, the one of cycle 3 hidden from node 1
  for (int c = 0; c <= 4; c++) begin
    realtime at;
    at = cycle0 + real'(c) * real'(cycle_ns(0)) + 2.0 * slot_ns + ap_ns;
    replay_frame(Forged, 1'b1, 3, c, at, c == 3 ? 4'b1001 : 4'b1011);
    if (c == 1) begin
      #(2.0 * slot_ns);
      run_node(Late);
    end
  end
  $display("%t faulty node silent, every good node must be active by %0.1f us", $realtime,
           replay_bound_ns / 1000.0);
  #(replay_bound_ns + 3.0 * real'(cycle_ns(0)) - $realtime);
  end_replay_checks("finding7_senders", cycle0);
endtask

// Model finding 8. Coldstart nodes 0, 1 and 2 are good, and the testbench plays the faulty
// plain node 3 of slot 4. Node 1 leads and node 2 joins. In cycle 5, the first in which their
// frames carry vectors, the faulty node sends a plain frame that only nodes 1 and 2 receive.
// Both vote for it in cycle 6, so M(6) holds node 3 alone (two nodes never vouch for each
// other). At the cycle end of cycle 7 each of them hears the other, which voted in cycle 6, so
// it counts accepted 2 against rejected 1 and stays in NORMAL_ACTIVE. Without the voters of the
// previous cycle in the clique test both would go passive there.
//
// Node 0 is run in cycle 5 after slot 4, integrates on the pair's frames of cycles 6 and 7,
// joins in cycles 8 and 9 and must be in NORMAL_ACTIVE from the NIT of cycle 9. The bound is
// taken half a cycle after the end of cycle 9, because the check samples once per cycle.
task automatic test_finding8_passive();
  localparam int Forged = 3;
  localparam int Late = 0;
  localparam int Leader = 1;
  localparam int Recovery = 3;
  realtime cycle0;
  realtime slot_ns;
  realtime ap_ns;
  replay_cluster("cccp", Forged, Recovery);
  $display("finding8_passive: faulty plain node %0d, leader node %0d, node %0d run in cycle 5",
           Forged, Leader, Late);
  run_node(Leader);
  start_services();
  start_member_watch();
  member_watch_hold[Forged] = 1'b1;

  // Run the second coldstart node while the leader listens, so that it integrates
  #(50_000.0);
  run_node(2);
  replay_cycle0(Leader, cycle0);
  slot_ns = real'(node_cfg[0].slot_len) * 1000.0;
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;
  start_replay_checks(cycle0 + 10.5 * real'(cycle_ns(0)));

  // One plain frame of the faulty node in cycle 5, then node 0 runs
  replay_frame(Forged, 1'b0, 4, 5, cycle0 + 5.0 * real'(cycle_ns(0)) + 3.0 * slot_ns + ap_ns,
               4'b0110);
  #(cycle0 + 5.0 * real'(cycle_ns(0)) + 5.0 * slot_ns - $realtime);
  run_node(Late);
  $display("%t faulty node silent, every good node must be active by %0.1f us", $realtime,
           replay_bound_ns / 1000.0);
  #(replay_bound_ns + 3.0 * real'(cycle_ns(0)) - $realtime);
  end_replay_checks("finding8_passive", cycle0);

  // Check that the pair held the faulty node alone in M and never went passive
  for (int n = 1; n <= 2; n++) begin
    int alone;
    alone = -1;
    foreach (member_reads[n][i]) begin
      if (!member_reads[n][i].has_members) continue;
      if (member_reads[n][i].members === 64'(1) << node_cfg[Forged].node_id) begin
        alone = member_reads[n][i].cycle;
        break;
      end
    end
    $display("finding8_passive: node %0d held the faulty node alone in M of cycle %0d", n, alone);
    $display("finding8_passive: node %0d entered NORMAL_PASSIVE %0d times", n, passive_entries[n]);
    if (alone < 0 && !members_unreadable)
      error($sformatf("node %0d never held the faulty node alone in M", n));
    if (passive_entries[n] != 0)
      error($sformatf("node %0d went passive after the faulty node fell silent", n));
  end
endtask

// Model finding 11 under the fault hypothesis. Leader node 1 and node 2 form the cluster, and
// node 0 runs in cycle 5 and joins later, so in cycles 5 to 10 only nodes 1 and 2 vote. The
// faulty plain node sends one frame in cycle 6 with a vector that holds node 1 alone, and only
// node 1 receives it. Node 1 then counts two yes votes on itself and node 2 one, so M(6) is
// {node 1} at node 1 and empty at node 2, as *Stanger-TTCC protocol*, section Fault
// hypothesis, allows with two correct voters. From the second full normal cycle of node 0 on,
// three correct nodes vote, and every active node must hold the same M in every cycle. No node
// may go passive, and every good node must be active by cycle 12.
task automatic test_finding11_two_voters();
  localparam int Forged = 3;
  localparam int Late = 0;
  localparam int Leader = 1;
  localparam int Recovery = 3;
  localparam int FaultCycle = 6;
  realtime cycle0;
  realtime slot_ns;
  realtime ap_ns;
  realtime at;
  realtime agree_from;
  int frames[2];
  header_t h;
  logic [63:0] vector;
  byte unsigned payload[$];
  logic [63:0] seen_at[3];
  int compared;
  replay_cluster("cccp", Forged, Recovery);
  $display("finding11_two_voters: faulty plain node %0d, leader node %0d, node %0d run in cycle 5",
           Forged, Leader, Late);
  run_node(Leader);
  start_services();
  start_member_watch();
  member_watch_hold[Forged] = 1'b1;
  #(50_000.0);
  run_node(2);
  replay_cycle0(Leader, cycle0);
  slot_ns = real'(node_cfg[0].slot_len) * 1000.0;
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;
  start_replay_checks(cycle0 + 12.5 * real'(cycle_ns(0)));

  // Run node 0 in cycle 5
  #(cycle0 + 5.0 * real'(cycle_ns(0)) + 5.0 * slot_ns - $realtime);
  run_node(Late);

  // One frame of the faulty node in cycle 6 with the vector {node 1}, to node 1 only
  at = cycle0 + real'(FaultCycle) * real'(cycle_ns(0)) + 3.0 * slot_ns + ap_ns;
  #(at - 2000.0 - $realtime);
  for (int n = 0; n < nodes; n++) begin
    if (n == Leader) continue;
    rx_force[n][0] = 2'd2;
    rx_force[n][1] = 2'd2;
  end
  #(at - $realtime);
  h.sync = 1'b0;
  h.startup = 1'b0;
  h.null_frame = 1'b0;
  h.membership = 1'b1;
  h.slot_id = 11'd4;
  h.cycle = 6'(FaultCycle);
  h.length = 4;
  h.node_id = 6'(node_cfg[Forged].node_id);
  vector = '0;
  vector[node_cfg[Leader].node_id] = 1'b1;
  payload = {};
  for (int i = 0; i < 8; i++) payload.push_back(8'(16 * FaultCycle + i));
  $display("%t faulty node %0d: frame slot 4 count %0d with vector %h, heard by node %0d",
           $realtime, Forged, FaultCycle, vector, Leader);
  fork
    inject_vector_frame(0, h, vector, payload);
    inject_vector_frame(1, h, vector, payload);
  join
  #(3000.0);
  for (int n = 0; n < nodes; n++) begin
    rx_force[n][0] = 2'd0;
    rx_force[n][1] = 2'd0;
  end
  #(replay_bound_ns + 4.0 * real'(cycle_ns(0)) - $realtime);
  replay_stop = 1'b1;
  #(real'(3 * poll_ns));
  end_membership_test();

  // M(6) differs between nodes 1 and 2 as the rules give it
  for (int n = 0; n < 3; n++) begin
    seen_at[n] = 'x;
    foreach (member_reads[n][i])
      if (member_reads[n][i].has_members && member_reads[n][i].cycle == FaultCycle &&
          member_reads[n][i].at_ns > cycle0)
        seen_at[n] = member_reads[n][i].members;
  end
  $display("finding11_two_voters: M(%0d) is %h at node 1 and %h at node 2", FaultCycle,
           seen_at[1], seen_at[2]);
  if (!members_unreadable) begin
    if (seen_at[1] !== vector)
      error($sformatf("node 1: M(%0d) is %h, the rules give %h", FaultCycle, seen_at[1], vector));
    if (seen_at[2] !== 64'h0)
      error($sformatf("node 2: M(%0d) is %h, the rules give an empty M", FaultCycle, seen_at[2]));
  end

  // With three correct voters every active node holds the same M
  agree_from = cycle0 + 11.2 * real'(cycle_ns(0));
  compared = check_member_agreement(agree_from, $realtime, 1.0e18);
  $display("finding11_two_voters: %0d pairs of M compared from cycle 11 on", compared);
  if (!members_unreadable && compared < 6) error("too few pairs of M compared with three voters");
  for (int n = 0; n < 3; n++) begin
    $display("finding11_two_voters: node %0d entered NORMAL_PASSIVE %0d times", n,
             passive_entries[n]);
    if (passive_entries[n] != 0) error($sformatf("node %0d went passive", n));
  end
  $display("finding11_two_voters: %0d samples, %0d pairs compared, %0d splits, %0d nodes late",
           replay_samples, replay_pairs, replay_splits, replay_late);
  if (replay_pairs == 0) error("no two good nodes were ever compared in normal operation");
  check_frames_on_schedule(cycle0, frames);
  $display("finding11_two_voters: %0d frames on channel A and %0d on channel B compared with the schedule of an active node",
           frames[0], frames[1]);
  if (frames[0] == 0) error("no frame on channel A was compared with the schedule of an active node");
  if (frames[1] == 0) error("no frame on channel B was compared with the schedule of an active node");
  require_member_registers();
endtask

// Model finding 12. Coldstart nodes 1 to 3 enter NORMAL_ACTIVE together at the NIT of cycle 3,
// so cycle 4 is the first full normal cycle of each and nobody votes in it. The faulty node of
// slot 1 sends a frame with the vector {node 1} in cycle 4 to node 3 alone, and one with an
// empty vector in cycle 5 to node 1 alone, then falls silent. V(4) at node 3 then holds only the
// faulty node. Node 3 did not vote in cycle 4, so the faulty node's silence in cycle 5 must not
// count as a rejection there, and no good node may go passive. From cycle 7 on every pair of
// active nodes must hold the same M.
task automatic test_finding12_lone_voter();
  localparam int Forged = 0;
  localparam int Leader = 1;
  realtime cycle0;
  realtime slot_ns;
  realtime ap_ns;
  int compared;
  int frames[2];
  replay_cluster("cccc", Forged, 0);
  $display("finding12_lone_voter: faulty coldstart node %0d, leader node %0d", Forged, Leader);
  for (int n = 1; n < nodes; n++) begin
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  member_watch_hold[Forged] = 1'b1;
  replay_cycle0(Leader, cycle0);
  slot_ns = real'(node_cfg[0].slot_len) * 1000.0;
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;
  start_replay_checks(cycle0 + 6.0 * real'(cycle_ns(0)));

  // Faulty frames with vectors in cycles 4 and 5, each to one good node
  for (int k = 4; k <= 5; k++) begin
    header_t h;
    logic [63:0] vector;
    byte unsigned payload[$];
    realtime at;
    int heard;
    heard = k == 4 ? 3 : 1;
    at = cycle0 + real'(k) * real'(cycle_ns(0)) + ap_ns;
    #(at - 2000.0 - $realtime);
    for (int n = 0; n < nodes; n++) begin
      if (n == heard) continue;
      rx_force[n][0] = 2'd2;
      rx_force[n][1] = 2'd2;
    end
    #(at - $realtime);
    h.sync = 1'b0;
    h.startup = 1'b0;
    h.null_frame = 1'b0;
    h.membership = 1'b1;
    h.slot_id = 11'd1;
    h.cycle = 6'(k);
    h.length = 4;
    h.node_id = 6'(node_cfg[Forged].node_id);
    vector = '0;
    if (k == 4) vector[node_cfg[1].node_id] = 1'b1;
    payload = {};
    for (int i = 0; i < 8; i++) payload.push_back(8'(16 * k + i));
    $display("%t faulty node %0d: frame slot 1 count %0d with vector %h, heard by node %0d",
             $realtime, Forged, k, vector, heard);
    fork
      inject_vector_frame(0, h, vector, payload);
      inject_vector_frame(1, h, vector, payload);
    join
    #(3000.0);
    for (int n = 0; n < nodes; n++) begin
      rx_force[n][0] = 2'd0;
      rx_force[n][1] = 2'd0;
    end
  end
  #(cycle0 + 14.0 * real'(cycle_ns(0)) - $realtime);
  replay_stop = 1'b1;
  #(real'(3 * poll_ns));
  end_membership_test();
  compared = check_member_agreement(cycle0 + 7.2 * real'(cycle_ns(0)), $realtime, 1.0e18);
  $display("finding12_lone_voter: %0d pairs of M compared from cycle 7 on", compared);
  if (!members_unreadable && compared < 12) error("too few pairs of M compared");
  for (int n = 1; n < nodes; n++) begin
    $display("finding12_lone_voter: node %0d entered NORMAL_PASSIVE %0d times, ends in %s", n,
             passive_entries[n], last_state[n].name());
    if (passive_entries[n] != 0) error($sformatf("node %0d went passive", n));
  end
  $display("finding12_lone_voter: %0d samples, %0d pairs compared, %0d splits, %0d nodes late",
           replay_samples, replay_pairs, replay_splits, replay_late);
  if (replay_pairs == 0) error("no two good nodes were ever compared in normal operation");
  check_frames_on_schedule(cycle0, frames);
  $display("finding12_lone_voter: %0d frames on channel A and %0d on channel B compared with the schedule of an active node",
           frames[0], frames[1]);
  if (frames[0] == 0) error("no frame on channel A was compared with the schedule of an active node");
  if (frames[1] == 0) error("no frame on channel B was compared with the schedule of an active node");
  require_member_registers();
endtask

// Send one frame of the faulty node with a membership vector at an action point. Receivers that
// do not hear it have both receivers held idle around the frame.
task automatic replay_vector_frame(int sender, int slot, int count, realtime at_ns,
                                   logic [63:0] vector, bit [MaxNodes-1:0] heard_by);
  header_t h;
  byte unsigned payload[$];
  string heard;
  if (at_ns - 2000.0 < $realtime)
    fail_now($sformatf("the faulty frame of slot %0d count %0d is due in the past", slot, count));
  #(at_ns - 2000.0 - $realtime);
  heard = "";
  for (int n = 0; n < nodes; n++) begin
    if (heard_by[n]) begin
      heard = {heard, $sformatf(" %0d", n)};
      continue;
    end
    rx_force[n][0] = 2'd2;
    rx_force[n][1] = 2'd2;
  end
  #(at_ns - $realtime);
  h.sync = 1'b0;
  h.startup = 1'b0;
  h.null_frame = 1'b0;
  h.membership = 1'b1;
  h.slot_id = 11'(slot);
  h.cycle = 6'(count);
  h.length = 4;
  h.node_id = 6'(node_cfg[sender].node_id);
  payload = {};
  for (int i = 0; i < 8; i++) payload.push_back(8'(16 * count + i));
  $display("%t faulty node %0d: frame slot %0d count %0d with vector %h, heard by node%s",
           $realtime, sender, slot, count, vector, heard);
  fork
    inject_vector_frame(0, h, vector, payload);
    inject_vector_frame(1, h, vector, payload);
  join
  #(3000.0);
  for (int n = 0; n < nodes; n++) begin
    if (heard_by[n]) continue;
    rx_force[n][0] = 2'd0;
    rx_force[n][1] = 2'd0;
  end
endtask

// Return the cycle count of the first frame of node n on channel A after from_ns that carries
// a vector, or -1
function automatic int first_vector_count(int n, realtime from_ns);
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.start_ns < from_ns || f.is_symbol || !f.header_crc_ok || !f.header[36]) continue;
    if (int'(f.header[11:6]) == node_cfg[n].node_id) return int'(f.header[24:19]);
  end
  return -1;
endfunction

// Return the good nodes other than n whose frames reached channel A in cycle k
function automatic bit [MaxNodes-1:0] senders_in_cycle(int n, realtime cycle0_ns, int k);
  bit [MaxNodes-1:0] seen;
  realtime from;
  seen = '0;
  from = cycle0_ns + real'(k) * real'(cycle_ns(0));
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.start_ns < from || f.start_ns >= from + real'(cycle_ns(0))) continue;
    if (f.is_symbol || !f.header_crc_ok) continue;
    for (int m = 0; m < nodes; m++)
      if (m != n && replay_good[m] && int'(f.header[11:6]) == node_cfg[m].node_id) seen[m] = 1'b1;
  end
  return seen;
endfunction

// Model findings 13 to 15, a leader that votes before any other good node. The testbench plays
// the faulty coldstart node 0 of slot 1. The leader runs alone, and the faulty node's startup
// frames of cycles 2 and 3, heard by the leader alone, pass its consistency check. The other
// good nodes are run in the NIT of cycle join_cycle, and the faulty node sends one frame with
// the vector {leader} in cycle vector_cycle, heard by the leader alone, and then falls silent.
// V(vector_cycle) at the leader then holds the faulty node as the only other voter, which the
// clique test must never reject, so no good node may go passive. Every good node must be in
// NORMAL_ACTIVE by bound_cycle, only one schedule may run, and every active node must hold the
// same M. Once three good nodes vote, M holds exactly the good nodes.
task automatic replay_lone_leader(string name, int leader, int join_cycle, int vector_cycle,
                                  int bound_cycle, int end_cycle, output realtime cycle0);
  localparam int Forged = 0;
  localparam int Recovery = 2;
  realtime cycle;
  realtime ap_ns;
  logic [63:0] vector;
  logic [63:0] good_set;
  replay_cluster("cccp", Forged, Recovery);
  $display("%s: faulty coldstart node %0d, leader node %0d, the others run in cycle %0d", name,
           Forged, leader, join_cycle);
  run_node(leader);
  start_services();
  start_member_watch();
  member_watch_hold[Forged] = 1'b1;
  replay_cycle0(leader, cycle0);
  cycle = real'(cycle_ns(0));
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;
  start_replay_checks(cycle0 + real'(bound_cycle) * cycle);
  check_drivers = 1'b1;

  // Startup frames for the leader's consistency check, and the other nodes run
  for (int k = 1; k <= 3; k++) begin
    if (k >= 2) replay_frame(Forged, 1'b1, 1, k, cycle0 + real'(k) * cycle + ap_ns, 1 << leader);
    if (k == join_cycle) begin
      wait_until(cycle0 + real'(k) * cycle + 4.0 * real'(node_cfg[0].slot_len) * 1000.0);
      for (int n = 1; n < nodes; n++)
        if (n != leader) run_node(n);
    end
  end

  // One vector of the faulty node to the leader alone
  vector = '0;
  vector[node_cfg[leader].node_id] = 1'b1;
  replay_vector_frame(Forged, 1, vector_cycle, cycle0 + real'(vector_cycle) * cycle + ap_ns,
                      vector, 1 << leader);
  $display("%t faulty node silent, every good node must be active by %0.1f us", $realtime,
           replay_bound_ns / 1000.0);
  wait_until(cycle0 + real'(end_cycle) * cycle);
  end_replay_checks(name, cycle0);

  // Nobody went passive, and the last M holds the good nodes
  good_set = '0;
  for (int n = 1; n < nodes; n++) good_set[node_cfg[n].node_id] = 1'b1;
  for (int n = 1; n < nodes; n++) begin
    int last;
    last = member_reads[n].size() - 1;
    $display("%s: node %0d entered NORMAL_PASSIVE %0d times, last M %h", name, n,
             passive_entries[n], last >= 0 ? member_reads[n][last].members : 'x);
    if (passive_entries[n] != 0) error($sformatf("node %0d went passive", n));
    if (last < 0) error($sformatf("node %0d: M was never read", n));
    else if (!members_unreadable && member_reads[n][last].members !== good_set)
      error($sformatf("node %0d: the last M is %h, with three good voters it must be %h", n,
                      member_reads[n][last].members, good_set));
  end
endtask

// Model finding 13. Node 1 leads, and nodes 2 and 3 run in cycle 1 and integrate on the
// leader's frames of cycles 2 and 3. The leader votes from cycle 5 and node 2 from cycle 7. The
// faulty vector reaches the leader in cycle 6, so in cycle 7 the leader hears node 2, which is
// in neither M(6) nor V(6), and the faulty node is silent. Node 2 votes in cycle 7 and must be
// accepted, which outweighs the faulty node whatever it counts.
task automatic test_finding13_new_voter();
  realtime cycle0;
  int first;
  replay_lone_leader("finding13_new_voter", 1, 1, 6, 8, 12, cycle0);
  first = first_vector_count(1, cycle0);
  $display("finding13_new_voter: first vector of node 1 in cycle %0d, of node 2 in cycle %0d",
           first, first_vector_count(2, cycle0));
  if (first != 5 || first_vector_count(2, cycle0) != 7)
    error("the leader must vote from cycle 5 and node 2 from cycle 7 for the case of the finding");
endtask

// Model finding 14. Node 1 leads and votes from cycle 5, and the faulty vector reaches it in
// cycle 5. Nodes 2 and 3 run in cycle 3, so node 2 joins in cycles 6 and 7 and sends startup
// frames without a vector in cycle 6, in which the faulty node is silent.
task automatic test_finding14_joining();
  realtime cycle0;
  bit [MaxNodes-1:0] heard;
  replay_lone_leader("finding14_joining", 1, 3, 5, 10, 13, cycle0);
  heard = senders_in_cycle(1, cycle0, 6);
  $display("finding14_joining: first vector of node 1 in cycle %0d, of node 2 in cycle %0d",
           first_vector_count(1, cycle0), first_vector_count(2, cycle0));
  $display("finding14_joining: good senders besides node 1 in cycle 6: %b", heard);
  if (first_vector_count(1, cycle0) != 5 || heard != 4'b0100 ||
      first_vector_count(2, cycle0) <= 6)
    error("node 2 must join without a vector in cycle 6 for the case of the finding");
endtask

// Model finding 15. Node 2 leads, the faulty vector reaches it in cycle 4, its first full cycle
// in normal operation, in which it does not vote yet. Nodes 1 and 3 run in cycle 3 and check
// their integration in cycle 5, so the leader hears no other node in cycle 5.
task automatic test_finding15_lone_cycle();
  realtime cycle0;
  bit [MaxNodes-1:0] heard;
  replay_lone_leader("finding15_lone_cycle", 2, 3, 4, 10, 13, cycle0);
  heard = senders_in_cycle(2, cycle0, 5);
  $display("finding15_lone_cycle: first vector of node 2 in cycle %0d", first_vector_count(2, cycle0));
  $display("finding15_lone_cycle: good senders besides node 2 in cycle 5: %b", heard);
  if (first_vector_count(2, cycle0) != 5 || heard != 0)
    error("the leader must vote from cycle 5 and hear no other good node in cycle 5 for the case of the finding");
endtask
