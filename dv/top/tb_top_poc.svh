// Membership, passive operation, recovery and wakeup, checked in every cycle

localparam int IrqMembership = 12;
localparam int IrqMinority = 13;
localparam int IrqWakeupRx = 14;
localparam int IrqWakeupDone = 15;
localparam int ViewPollNs = 2000;

// One cycle end as a host saw it early in the static segment of the next cycle
typedef struct {
  int cycle;
  realtime at_ns;
  realtime next_start_ns;
  poc_state_e state;
  logic [63:0] members;
  logic [31:0] irq;
  int fails;
} cycle_view_t;

// One change of POC_STATUS state or running bit as a host saw it
typedef struct {
  realtime at_ns;
  poc_state_e state;
  bit running;
} state_seen_t;

cycle_view_t views[MaxNodes][$];
state_seen_t state_log[MaxNodes][$];
bit view_stop;
int view_gaps[MaxNodes];
realtime epoch_ns;
realtime deaf_from[MaxNodes][$];
realtime deaf_to[MaxNodes][$];

function automatic real cycle_length_ns();
  return real'(cycle_ns(0));
endfunction

// Index of the cycle that contains a time, counted from the epoch cycle
function automatic int index_at(realtime at_ns);
  return $rtoi($floor((at_ns - epoch_ns) / cycle_length_ns()));
endfunction

// Index of the cycle whose end a view shows
function automatic int view_index(cycle_view_t v);
  return $rtoi($floor((v.next_start_ns - epoch_ns) / cycle_length_ns() + 0.5)) - 1;
endfunction

// Index of a cycle from its start time, robust to the error of the epoch
function automatic int index_of_start(realtime start_ns);
  return $rtoi($floor((start_ns - epoch_ns) / cycle_length_ns() + 0.5));
endfunction

function automatic realtime index_start(int index);
  return epoch_ns + real'(index) * cycle_length_ns();
endfunction

// Read POC_STATUS all the time, and M, IRQ_STATUS and ERROR_COUNT once in every cycle
task automatic view_node(int n);
  int last_cycle;
  bit was_running;
  poc_state_e last_seen;
  bit last_running;
  last_cycle = -1;
  was_running = 1'b0;
  last_seen = PocConfig;
  last_running = 1'b0;
  while (!view_stop) begin
    int cycle;
    int again;
    int macrotick;
    int segment;
    poc_state_e state;
    bit running;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] irq;
    logic [31:0] count;
    logic [31:0] status;
    realtime seen_at;
    int unsigned lost_before;
    #(real'(ViewPollNs));
    if (crashed[n] || !rst_n[n]) begin
      last_cycle = -1;
      was_running = 1'b0;
      continue;
    end

    // Log every state change
    lost_before = host[n].lost;
    host[n].poc_state(state, running, 1'b1);
    if (host[n].lost != lost_before) begin
      last_cycle = -1;
      was_running = 1'b0;
      continue;
    end
    if (state != last_seen || running != last_running) begin
      $display("%t node %0d: POC state %s, schedule %s", $realtime, n, state.name(),
               running ? "running" : "stopped");
      state_log[n].push_back('{at_ns: $realtime, state: state, running: running});
      last_seen = state;
      last_running = running;
    end

    // Check that a schedule stop cleared M
    if (!running) begin
      if (was_running) begin
        host[n].read_ok(RegMembershipLo, lo, 1'b1);
        host[n].read_ok(RegMembershipHi, hi, 1'b1);
        if (host[n].lost == lost_before && {hi, lo} != '0)
          error($sformatf("node %0d: M reads %h with the schedule stopped", n, {hi, lo}));
      end
      was_running = 1'b0;
      last_cycle = -1;
      continue;
    end
    was_running = 1'b1;

    // Take one view per cycle in its static segment
    host[n].cycle_position(cycle, macrotick, segment, 1'b1);
    if (host[n].lost != lost_before) begin
      last_cycle = -1;
      continue;
    end
    if (cycle == last_cycle || segment != 0) continue;
    seen_at = $realtime - real'(macrotick) * 1000.0;
    host[n].read_ok(RegMembershipLo, lo, 1'b1);
    host[n].read_ok(RegMembershipHi, hi, 1'b1);
    host[n].read_ok(RegIrqStatus, irq, 1'b1);
    host[n].read_ok(RegErrorCount, count, 1'b1);
    host[n].read_ok(RegPocStatus, status, 1'b1);
    host[n].cycle_position(again, macrotick, segment, 1'b1);

    // Drop a view in which the node's reset cut a read
    if (host[n].lost != lost_before) begin
      $display("%t node %0d: view of cycle %0d cut by the node's reset, dropped", $realtime, n,
               (cycle + 63) % 64);
      last_cycle = -1;
      was_running = 1'b0;
      continue;
    end
    if (again != cycle || segment != 0) begin
      $display("%t node %0d: view of cycle %0d crossed a cycle start, dropped", $realtime, n,
               (cycle + 63) % 64);
      continue;
    end
    if (last_cycle >= 0 && cycle != (last_cycle + 1) % 64) begin
      view_gaps[n]++;
      $display("%t node %0d: no view of cycle %0d", $realtime, n, (last_cycle + 64) % 64);
    end
    if ((irq & 32'h0000_3000) != 0)
      host[n].write_ok(RegIrqStatus, irq & 32'h0000_3000, 1'b1);
    last_cycle = cycle;
    views[n].push_back('{cycle: (cycle + 63) % 64, at_ns: $realtime, next_start_ns: seen_at,
                         state: poc_state_e'(int'(status[3:0])), members: {hi, lo}, irq: irq,
                         fails: int'(count[3:0])});
  end
endtask

task automatic start_views();
  view_stop = 1'b0;
  for (int n = 0; n < nodes; n++) begin
    view_gaps[n] = 0;
    fork
      automatic int node = n;
      view_node(node);
    join_none
  end
endtask

// Set the epoch to the start of the cycle that node 0 runs now
task automatic set_epoch();
  int cycle;
  int macrotick;
  int segment;
  host[0].cycle_position(cycle, macrotick, segment);
  epoch_ns = $realtime - real'(macrotick) * 1000.0;
  $display("%t epoch at the start of cycle %0d, %0.1f ns", $realtime, cycle, epoch_ns);
endtask

function automatic bit deaf_during(int n, realtime from_ns, realtime to_ns);
  foreach (deaf_from[n][i]) if (from_ns <= deaf_to[n][i] && to_ns >= deaf_from[n][i]) return 1'b1;
  return 1'b0;
endfunction

// Hold both receivers of a node idle, or release them
task automatic set_deaf(int n, bit deaf);
  rx_force[n][0] = deaf ? 2'd2 : 2'd0;
  rx_force[n][1] = deaf ? 2'd2 : 2'd0;
  if (deaf) begin
    deaf_from[n].push_back($realtime);
    deaf_to[n].push_back(1.0e18);
  end else begin
    deaf_to[n][deaf_to[n].size()-1] = $realtime;
  end
  $display("%t node %0d: both receivers %s", $realtime, n, deaf ? "held idle" : "released");
endtask

// Wait for node 0's next slot 1 frame and return the start of that cycle, its NIT and count
task automatic next_cycle_of_node0(output realtime start_ns, output realtime nit_ns,
                                   output int cycle);
  realtime ap;
  next_slot1(ap, cycle);
  start_ns = ap - real'(node_cfg[0].action_point) * 1000.0;
  nit_ns = start_ns + real'(node_cfg[0].static_slots * node_cfg[0].slot_len) * 1000.0;
endtask

function automatic bit frame_valid(wire_frame_t f);
  return !f.is_symbol && f.complete && f.coding_ok && f.header_crc_ok && f.frame_crc_ok;
endfunction

function automatic logic [63:0] frame_vector(wire_frame_t f);
  logic [63:0] v;
  for (int b = 0; b < 8; b++) v[63-8*b-:8] = f.bytes[7+b];
  return v;
endfunction

// Resolve M of one cycle from the vectors on the wire. Each sender votes once, with its first
// valid frame that carries the membership flag, and nobody votes on itself. Node i is in M when
// at least two votes on it are yes and the yes votes outnumber the no votes. Returns the number
// of senders that voted.
function automatic int wire_members(int cycle, realtime next_start_ns, output logic [63:0] members);
  logic [63:0] vote[64];
  realtime vote_end[64];
  bit voted[64];
  int voters;
  realtime from_ns;
  from_ns = next_start_ns - 1.2 * cycle_length_ns();
  foreach (voted[i]) voted[i] = 1'b0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      int id;
      f = wire_frames[ch][i];
      if (f.start_ns < from_ns || f.start_ns >= next_start_ns || !frame_valid(f)) continue;
      if (int'(f.header[24:19]) != cycle || !f.header[36] || f.bytes.size() < 15) continue;
      id = int'(f.header[11:6]);
      if (voted[id] && vote_end[id] <= f.end_ns) continue;
      voted[id] = 1'b1;
      vote_end[id] = f.end_ns;
      vote[id] = frame_vector(f);
    end
  end
  voters = 0;
  foreach (voted[j]) voters += int'(voted[j]);
  members = '0;
  for (int i = 0; i < 64; i++) begin
    int yes;
    int no;
    yes = 0;
    no = 0;
    for (int j = 0; j < 64; j++) begin
      if (j == i || !voted[j]) continue;
      if (vote[j][i]) yes++;
      else no++;
    end
    members[i] = yes >= 2 && yes > no;
  end
  return voters;
endfunction

// Every pair of active nodes holds the same M for the same cycle. Returns the pairs compared.
function automatic int check_views_agree(realtime from_ns, realtime to_ns);
  int compared;
  compared = 0;
  for (int n = 0; n < nodes; n++) begin
    foreach (views[n][i]) begin
      cycle_view_t a;
      a = views[n][i];
      if (a.at_ns < from_ns || a.at_ns > to_ns || a.state != PocNormalActive) continue;
      for (int m = n + 1; m < nodes; m++) begin
        foreach (views[m][j]) begin
          cycle_view_t b;
          b = views[m][j];
          if (b.cycle != a.cycle || b.state != PocNormalActive) continue;
          if (magnitude(b.next_start_ns - a.next_start_ns) > 0.3 * cycle_length_ns()) continue;
          compared++;
          if (a.members !== b.members)
            error($sformatf("cycle %0d: node %0d holds M %h, node %0d holds %h", a.cycle, n,
                            a.members, m, b.members));
        end
      end
    end
  end
  return compared;
endfunction

// M of every active node that heard the whole cycle against the vectors on the wire
function automatic int check_views_wire(realtime from_ns, realtime to_ns);
  int compared;
  compared = 0;
  for (int n = 0; n < nodes; n++) begin
    foreach (views[n][i]) begin
      cycle_view_t v;
      logic [63:0] want;
      int voters;
      v = views[n][i];
      if (v.at_ns < from_ns || v.at_ns > to_ns || v.state != PocNormalActive) continue;
      if (deaf_during(n, v.next_start_ns - 1.2 * cycle_length_ns(), v.next_start_ns)) continue;
      voters = wire_members(v.cycle, v.next_start_ns, want);
      compared++;
      if (v.members !== want)
        error($sformatf("node %0d: M of cycle %0d is %h, the %0d vectors on the wire give %h", n,
                        v.cycle, v.members, voters, want));
    end
  end
  return compared;
endfunction

// M of every active node against the reference model, where the model predicts it
function automatic int check_views_model(realtime from_ns, realtime to_ns);
  int compared;
  compared = 0;
  for (int n = 0; n < nodes; n++) begin
    foreach (views[n][i]) begin
      cycle_view_t v;
      logic [63:0] want;
      v = views[n][i];
      if (v.at_ns < from_ns || v.at_ns > to_ns || v.state != PocNormalActive) continue;
      if (!model.predict_members(v.next_start_ns, cycle_length_ns(), want)) continue;
      compared++;
      if (v.members !== want)
        error($sformatf("node %0d: M of cycle %0d is %h, the model predicts %h", n, v.cycle,
                        v.members, want));
    end
  end
  return compared;
endfunction

// A node has a view of every cycle in a time range
function automatic void require_every_cycle(int n, realtime from_ns, realtime to_ns);
  cycle_view_t seen[$];
  int want;
  foreach (views[n][i]) if (views[n][i].at_ns >= from_ns && views[n][i].at_ns <= to_ns)
    seen.push_back(views[n][i]);
  want = $rtoi($floor((to_ns - from_ns) / cycle_length_ns())) - 1;
  if (seen.size() < want)
    error($sformatf("node %0d: %0d views of M between %0.1f and %0.1f us, expected %0d", n,
                    seen.size(), from_ns / 1000.0, to_ns / 1000.0, want));
  for (int i = 1; i < seen.size(); i++) begin
    if (seen[i].cycle != (seen[i-1].cycle + 1) % 64 ||
        magnitude(seen[i].next_start_ns - seen[i-1].next_start_ns - cycle_length_ns()) >
        0.3 * cycle_length_ns())
      error($sformatf("node %0d: view of cycle %0d follows cycle %0d", n, seen[i].cycle,
                      seen[i-1].cycle));
  end
endfunction

// The membership interrupt on every change of M between consecutive cycles, the minority
// interrupt only at the cycle of the given index (-1 for never)
function automatic int check_view_irqs(int n, realtime from_ns, realtime to_ns,
                                       int minority_index);
  int checked;
  checked = 0;
  foreach (views[n][i]) begin
    cycle_view_t v;
    cycle_view_t p;
    v = views[n][i];
    if (i == 0 || v.at_ns < from_ns || v.at_ns > to_ns) continue;
    p = views[n][i-1];
    if (v.cycle != (p.cycle + 1) % 64 ||
        magnitude(v.next_start_ns - p.next_start_ns - cycle_length_ns()) > 0.3 * cycle_length_ns())
      continue;
    checked++;
    if (v.irq[IrqMembership] != (v.members != p.members))
      error($sformatf("node %0d: cycle %0d, M %h after %h, membership interrupt %0d", n, v.cycle,
                      v.members, p.members, v.irq[IrqMembership]));
    if (v.irq[IrqMinority] != (view_index(v) == minority_index))
      error($sformatf("node %0d: cycle %0d, minority interrupt %0d, expected %0d", n, v.cycle,
                      v.irq[IrqMinority], view_index(v) == minority_index));
  end
  return checked;
endfunction

// The host saw a node in NORMAL_ACTIVE with its schedule running for a whole time range
function automatic void require_active(int n, realtime from_ns, realtime to_ns);
  poc_state_e state;
  bit running;
  state = PocConfig;
  running = 1'b0;
  foreach (state_log[n][i]) begin
    if (state_log[n][i].at_ns > to_ns) break;
    if (state_log[n][i].at_ns > from_ns &&
        (state_log[n][i].state != PocNormalActive || !state_log[n][i].running))
      error($sformatf("node %0d: left NORMAL_ACTIVE at %0.1f us, POC state %s, in cycle %0d", n,
                      state_log[n][i].at_ns / 1000.0, state_log[n][i].state.name(),
                      index_at(state_log[n][i].at_ns)));
    if (state_log[n][i].at_ns <= from_ns) begin
      state = state_log[n][i].state;
      running = state_log[n][i].running;
    end
  end
  if (state != PocNormalActive || !running)
    error($sformatf("node %0d: not in NORMAL_ACTIVE at %0.1f us", n, from_ns / 1000.0));
endfunction

// Valid frames of a node in its key slot on each channel, one at least every 1.5 cycles
function automatic void require_frames(int n, realtime from_ns, realtime to_ns);
  for (int ch = 0; ch < 2; ch++) begin
    realtime last;
    int count;
    last = from_ns;
    count = 0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (f.start_ns < from_ns || f.start_ns > to_ns || !frame_valid(f)) continue;
      if (int'(f.header[11:6]) != node_cfg[n].node_id ||
          int'(f.header[35:25]) != node_cfg[n].key_slot)
        continue;
      if (f.start_ns - last > 1.5 * cycle_length_ns())
        error($sformatf("node %0d: no valid frame on %s from %0.1f to %0.1f us", n,
                        ch ? "B" : "A", last / 1000.0, f.start_ns / 1000.0));
      last = f.start_ns;
      count++;
    end
    if (to_ns - last > 1.5 * cycle_length_ns())
      error($sformatf("node %0d: no valid frame on %s from %0.1f to %0.1f us", n, ch ? "B" : "A",
                      last / 1000.0, to_ns / 1000.0));
    $display("node %0d: %0d valid frames on %s", n, count, ch ? "B" : "A");
  end
endfunction

// Frames of a node with a good header in a time range
function automatic int frames_of(int n, int ch, realtime from_ns, realtime to_ns);
  int count;
  count = 0;
  foreach (wire_frames[ch][i]) begin
    wire_frame_t f;
    f = wire_frames[ch][i];
    if (f.start_ns < from_ns || f.start_ns > to_ns || f.is_symbol || !f.header_crc_ok) continue;
    if (int'(f.header[11:6]) == node_cfg[n].node_id) count++;
  end
  return count;
endfunction

// Cluster of 300 us cycles with continuous transmit buffers, node n in slot n + 1
task automatic poc_setup(string roles);
  set_roles(roles);
  for (int n = 0; n < nodes; n++) clk_ppb[n] = (n % 2 ? -40_000 : 40_000) + 10_000 * n;
  setup_cluster(4, 300, 4, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(400) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
endtask

// Configure and run every node, then wait for normal operation
task automatic poc_start(int passive_limit, int halt_limit, int active_return, int recovery,
                         output realtime all_at);
  power_up();
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      begin
        configure_node(node);
        set_poc_limits(node, passive_limit, halt_limit, active_return, recovery);
        ready_node(node);
      end
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_views();
  wait_live_normal(40.0 * cycle_length_ns(), all_at);
  set_epoch();
endtask

task automatic end_poc_test();
  view_stop = 1'b1;
  stop_services();
endtask

// Bring a crashed node back: release its reset, configure and run it
task automatic restart_node(int n, int passive_limit, int halt_limit, int active_return,
                            int recovery);
  $display("%t node %0d: restart after the crash", $realtime, n);
  crashed[n] = 1'b0;
  tx_block[n] = 1'b0;
  rst_n[n] = 1'b1;
  bg_rst_n[n] = 1'b1;
  #(500.0);
  configure_node(n);
  set_poc_limits(n, passive_limit, halt_limit, active_return, recovery);
  ready_node(n);
  normal_since[n] = -1;
  run_node(n);
  fork
    automatic int node = n;
    node_service(node);
  join_none
endtask

// Three sync nodes, two of them coldstart nodes or all three. One crashes in normal operation
// just after its slot. The other two must stay in NORMAL_ACTIVE, agree on M in every cycle, with
// M as the vectors on the wire resolve, and keep sending their frames in every cycle.
task automatic test_three_node_crash();
  realtime all_at;
  realtime crash_ns;
  realtime ap;
  realtime end_ns;
  int victim;
  int crash_index;
  int agreed;
  int wired;
  int modelled;
  victim = 2;
  poc_setup("ccc");
  for (int n = 0; n < nodes; n++) service_read[n] = 1'b1;
  poc_start(3, 6, 2, 0, all_at);
  check_drivers = 1'b1;
  #(4.0 * cycle_length_ns());

  // Crash the victim just after its own slot
  begin
    int seen;
    seen = txen_fall[victim][0].size();
    while (txen_fall[victim][0].size() == seen) #(real'(poll_ns));
    ap = txen_fall[victim][0][txen_fall[victim][0].size()-1];
  end
  #(ap + real'(node_cfg[victim].slot_len - node_cfg[victim].action_point) * 1000.0 + 2000.0 -
    $realtime);
  crash_ns = $realtime;
  crash_index = index_at(crash_ns);
  crash_node(victim, CrashReset);
  model_live(victim, 1'b0, crash_ns);
  #(12.0 * cycle_length_ns());
  end_ns = $realtime;
  end_poc_test();

  // The survivors stay active, are seen every cycle and keep sending
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    require_active(n, all_at + cycle_length_ns(), end_ns);
    require_every_cycle(n, all_at + cycle_length_ns(), end_ns);
    require_frames(n, crash_ns, end_ns);
    void'(check_view_irqs(n, all_at + cycle_length_ns(), end_ns, -1));
  end

  // The crashed node leaves M by the cycle after the next
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    foreach (views[n][i]) begin
      cycle_view_t v;
      v = views[n][i];
      if (view_index(v) >= crash_index + 2 && v.members[node_cfg[victim].node_id])
        error($sformatf("node %0d: the crashed node is still in M of cycle %0d", n, v.cycle));
    end
  end
  agreed = check_views_agree(all_at, end_ns);
  wired = check_views_wire(all_at, end_ns);
  modelled = check_views_model(all_at + 3.0 * cycle_length_ns(), end_ns);
  $display("three_node_crash: %0d pairs of M compared, %0d against the wire, %0d against the model",
           agreed, wired, modelled);
  if (agreed < 14) error("too few pairs of M compared");
  if (wired < 28) error("too few M compared with the wire");
endtask

// Five nodes with node IDs in both halves of the vector. M is read in every cycle and compared
// between the nodes, with the wire and with the model. Two nodes crash at once, so both halves
// of M change on one cycle end, and the host reads MEMBERSHIP_LO before that cycle end and
// MEMBERSHIP_HI after it. The two nodes then restart and join M again in the cycle that the
// rules give.
task automatic test_membership_each_cycle();
  int ids[5] = '{5, 40, 63, 31, 32};
  realtime all_at;
  realtime crash_ns;
  realtime end_ns;
  realtime start;
  realtime nit;
  realtime cycle_end;
  realtime low_done;
  realtime high_issued;
  realtime irq_at;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] old_members;
  logic [63:0] new_members;
  int cycle;
  int crash_index;
  int rises;
  int agreed;
  int wired;
  int modelled;
  int high_views;
  if (nodes != 5) fail_now("membership_each_cycle needs +nodes=5");
  poc_setup("cccpp");
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n].node_id = ids[n];
    model.cfg[n].node_id = ids[n];
  end
  poc_start(3, 6, 2, 0, all_at);
  check_drivers = 1'b1;
  #(10.0 * cycle_length_ns());

  // Crash nodes 3 and 4 in slot 1 of cycle c, before their own slots
  next_cycle_of_node0(start, nit, cycle);
  crash_ns = $realtime;
  crash_index = index_at(crash_ns);
  crash_node(3, CrashReset);
  crash_node(4, CrashReset);
  model_live(3, 1'b0, crash_ns);
  model_live(4, 1'b0, crash_ns);

  // Both leave M at the cycle end of c + 1. Read LO before it and HI after it.
  next_cycle_of_node0(start, nit, cycle);
  host[0].write_ok(RegIrqLine, 32'h0);
  host[0].write_ok(RegIrqEnable, 32'(1) << IrqMembership);
  cycle_end = nit + 32.0 * 12.5;
  #(cycle_end - 1500.0 - $realtime);
  host[0].write_ok(RegIrqStatus, 32'(1) << IrqMembership);
  rises = irq_rises[0][0];
  #(cycle_end - 900.0 - $realtime);
  host[0].read_ok(RegMembershipLo, low);
  low_done = $realtime;
  #(cycle_end + 700.0 - $realtime);
  high_issued = $realtime;
  host[0].read_ok(RegMembershipHi, high);
  #(2000.0);
  host[0].write_ok(RegIrqEnable, 32'h0);
  old_members = '0;
  new_members = '0;
  for (int n = 0; n < nodes; n++) begin
    old_members[ids[n]] = 1'b1;
    if (n < 3) new_members[ids[n]] = 1'b1;
  end
  if (irq_rises[0][0] == rises) begin
    error("node 0: no membership interrupt at the cycle end after the crash, read not placed");
  end else begin
    irq_at = irq_rise_at[0][0];
    $display("%t M changed at %0.1f ns, LO read done at %0.1f ns, HI read issued at %0.1f ns",
             $realtime, irq_at, low_done, high_issued);
    if (!(low_done < irq_at - 12.5 && high_issued > irq_at))
      error("the LO and HI reads do not straddle the cycle end");
    if ({high, low} !== old_members)
      error($sformatf("M read across the cycle end as %h, expected the whole old vector %h",
                      {high, low}, old_members));
  end

  // Restart both and wait for them to return
  #(3.0 * cycle_length_ns());
  restart_node(3, 3, 6, 2, 0);
  restart_node(4, 3, 6, 2, 0);
  start = $realtime;
  while ((normal_since[3] < 0 || normal_since[4] < 0) &&
         $realtime - start < 30.0 * cycle_length_ns())
    #(real'(poll_ns));
  if (normal_since[3] < 0 || normal_since[4] < 0)
    fail_now("the restarted nodes did not reach normal operation");
  faulty[3] = 1'b0;
  faulty[4] = 1'b0;
  #(8.0 * cycle_length_ns());
  end_ns = $realtime;
  end_poc_test();

  // Every node was seen every cycle, active, with the interrupts M gives
  for (int n = 0; n < 3; n++) begin
    require_active(n, all_at + cycle_length_ns(), end_ns);
    require_every_cycle(n, all_at + cycle_length_ns(), end_ns);
    void'(check_view_irqs(n, all_at + cycle_length_ns(), end_ns, -1));
  end
  for (int n = 3; n < 5; n++) begin
    require_every_cycle(n, all_at + cycle_length_ns(), crash_ns);
    require_every_cycle(n, normal_since[n] + cycle_length_ns(), end_ns);
    require_active(n, normal_since[n] + cycle_length_ns(), end_ns);
    void'(check_view_irqs(n, normal_since[n] + cycle_length_ns(), end_ns, -1));
  end

  // M of cycle c holds both crashed nodes, M of cycle c + 1 neither
  foreach (views[0][i]) begin
    cycle_view_t v;
    v = views[0][i];
    if (view_index(v) == crash_index && v.members !== old_members)
      error($sformatf("node 0: M of the crash cycle %0d is %h, expected %h", v.cycle, v.members,
                      old_members));
    if (view_index(v) == crash_index + 1 && v.members !== new_members)
      error($sformatf("node 0: M of cycle %0d after the crash is %h, expected %h", v.cycle,
                      v.members, new_members));
  end

  // A returning node enters NORMAL_ACTIVE in the NIT of cycle k, sends from k + 1, is voted
  // on from k + 2, and is in M(k + 2) but not in M(k + 1)
  for (int r = 3; r < 5; r++) begin
    int entry;
    entry = -1;
    foreach (views[r][i]) begin
      if (views[r][i].at_ns > crash_ns && views[r][i].state == PocNormalActive) begin
        entry = view_index(views[r][i]);
        break;
      end
    end
    if (entry < 0) begin
      error($sformatf("node %0d: no view in NORMAL_ACTIVE after its restart", r));
      continue;
    end
    for (int n = 0; n < 3; n++) begin
      int found;
      found = 0;
      foreach (views[n][i]) begin
        cycle_view_t v;
        v = views[n][i];
        if (view_index(v) == entry + 1) begin
          found++;
          if (v.members[ids[r]])
            error($sformatf("node %0d: node ID %0d in M of cycle %0d, one cycle early", n,
                            ids[r], v.cycle));
        end
        if (view_index(v) == entry + 2) begin
          found++;
          if (!v.members[ids[r]])
            error($sformatf("node %0d: node ID %0d not in M of cycle %0d after its return", n,
                            ids[r], v.cycle));
        end
      end
      if (found != 2)
        error($sformatf("node %0d: no views of the cycles in which node %0d returns", n, r));
    end
  end

  high_views = 0;
  foreach (views[0][i]) if (views[0][i].members[63:32] != '0) high_views++;
  agreed = check_views_agree(all_at, end_ns);
  wired = check_views_wire(all_at, end_ns);
  modelled = check_views_model(all_at + 3.0 * cycle_length_ns(), end_ns);
  $display(
      "membership_each_cycle: %0d pairs of M compared, %0d against the wire, %0d against the model, %0d views with MEMBERSHIP_HI set",
      agreed, wired, modelled, high_views);
  if (agreed < 120) error("too few pairs of M compared");
  if (wired < 80) error("too few M compared with the wire");
  if (modelled < 50) error("too few M compared with the model");
  if (high_views < 10) error("MEMBERSHIP_HI never held a member");
endtask

// A plain node loses both receivers for 17 or 18 cycles. Clique avoidance sends it passive
// alone at the end of the first deaf cycle, its correction-failed counter counts every deaf
// cycle up to 15, and the others stay active. Its receivers come back in the NIT before an
// even cycle h, and with an active_return of 2 it returns to NORMAL_ACTIVE at the cycle end of
// h + 3, after the good double cycles (h, h + 1) and (h + 2, h + 3).
task automatic test_passive_return();
  realtime all_at;
  realtime start;
  realtime nit;
  realtime end_ns;
  int victim;
  int cycle;
  int first_deaf;
  int healed;
  int deaf_cycles;
  int back_at;
  int agreed;
  int wired;
  victim = 3;
  poc_setup("cccp");
  poc_start(0, 0, 2, 0, all_at);
  check_drivers = 1'b1;
  #(4.0 * cycle_length_ns());

  // Cut the victim off after the cycle end of cycle c0 - 1
  next_cycle_of_node0(start, nit, cycle);
  #(nit + 3000.0 - $realtime);
  set_deaf(victim, 1'b1);
  first_deaf = index_of_start(start) + 1;
  deaf_cycles = ((cycle + 1 + 17) % 2 == 0) ? 17 : 18;
  healed = first_deaf + deaf_cycles;
  $display("%t deaf from cycle %0d for %0d cycles", $realtime, (cycle + 1) % 64, deaf_cycles);

  // Release it in the NIT of cycle h - 1
  do next_cycle_of_node0(start, nit, cycle); while (index_of_start(start) < healed - 1);
  if (index_of_start(start) != healed - 1) fail_now("missed the cycle before the release");
  #(nit + 3000.0 - $realtime);
  set_deaf(victim, 1'b0);
  back_at = healed + 3;
  #(10.0 * cycle_length_ns());
  end_ns = $realtime;
  end_poc_test();

  // The victim: passive from the first deaf cycle end to the cycle end of h + 3
  foreach (views[victim][i]) begin
    cycle_view_t v;
    int k;
    int want_fails;
    poc_state_e want_state;
    v = views[victim][i];
    k = view_index(v);
    if (k < first_deaf - 2) continue;
    want_state = (k >= first_deaf && k < back_at) ? PocNormalPassive : PocNormalActive;
    want_fails = 0;
    if (k >= first_deaf && k < healed) want_fails = k - first_deaf + 1;
    if (want_fails > 15) want_fails = 15;
    if (v.state != want_state)
      error($sformatf("node %0d: POC state %s after cycle %0d (index %0d), expected %s", victim,
                      v.state.name(), v.cycle, k, want_state.name()));
    if (v.fails != want_fails)
      error($sformatf("node %0d: ERROR_COUNT %0d after cycle %0d (index %0d), expected %0d",
                      victim, v.fails, v.cycle, k, want_fails));
  end
  require_every_cycle(victim, all_at + cycle_length_ns(), end_ns);
  void'(check_view_irqs(victim, all_at + cycle_length_ns(), end_ns, first_deaf));

  // The victim sends nothing while passive, and sends again from h + 4
  for (int ch = 0; ch < 2; ch++) begin
    if (frames_of(victim, ch, index_start(first_deaf + 1) + 0.05 * cycle_length_ns(),
                  index_start(back_at + 1) - 0.05 * cycle_length_ns()) != 0)
      error($sformatf("node %0d sent on %s while passive", victim, ch ? "B" : "A"));
    if (frames_of(victim, ch, index_start(back_at + 1), index_start(back_at + 2)) == 0)
      error($sformatf("node %0d sent nothing on %s in the cycle after its return", victim,
                      ch ? "B" : "A"));
  end

  // The others: active throughout, seen every cycle, never a failed correction
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    require_active(n, all_at + cycle_length_ns(), end_ns);
    require_every_cycle(n, all_at + cycle_length_ns(), end_ns);
    void'(check_view_irqs(n, all_at + cycle_length_ns(), end_ns, -1));
    foreach (views[n][i])
    if (views[n][i].at_ns > all_at + 2.0 * cycle_length_ns() && views[n][i].fails != 0)
      error($sformatf("node %0d: ERROR_COUNT %0d after cycle %0d", n, views[n][i].fails,
                      views[n][i].cycle));
  end
  agreed = check_views_agree(all_at, end_ns);
  wired = check_views_wire(all_at, end_ns);
  $display("passive_return: %0d pairs of M compared, %0d against the wire", agreed, wired);
  if (agreed < 80) error("too few pairs of M compared");
  if (wired < 80) error("too few M compared with the wire");
endtask

// Noise over both channels for one whole cycle c. Every node finds itself in a minority at the
// cycle end of c and goes passive, hears nobody afterwards, and with a recovery of 2 restarts its
// startup. The cluster must be back in NORMAL_ACTIVE within the 10 ms restart budget of the
// requirements, with one M.
task automatic test_recovery_noise();
  realtime all_at;
  realtime start;
  realtime nit;
  realtime burst_ns;
  realtime burst_end;
  realtime again_at;
  realtime restart_at[MaxNodes];
  realtime end_ns;
  int cycle;
  int burst_index;
  int agreed;
  int wired;
  poc_setup("cccp");
  poc_start(0, 0, 2, 2, all_at);
  check_drivers = 1'b1;
  #(4.0 * cycle_length_ns());

  // Burst from the NIT of cycle c - 1 to the NIT of cycle c
  next_cycle_of_node0(start, nit, cycle);
  #(nit + 3000.0 - $realtime);
  burst_ns = $realtime;
  burst_index = index_of_start(start) + 1;
  burst_end = burst_ns + cycle_length_ns();
  check_drivers = 1'b0;
  for (int n = 0; n < nodes; n++) normal_since[n] = -1;
  $display("%t noise on both channels for one cycle, cycle %0d", $realtime, (cycle + 1) % 64);
  noise_burst(0, burst_ns, cycle_length_ns());
  noise_burst(1, burst_ns, cycle_length_ns());
  #(cycle_length_ns() + 1000.0);

  // Wait for every node to pass through a restart and reach NORMAL_ACTIVE again
  start = $realtime;
  again_at = -1;
  while (again_at < 0 && $realtime - burst_end < 10.0e6) begin
    bit all;
    #(real'(poll_ns));
    all = 1'b1;
    for (int n = 0; n < nodes; n++) begin
      bit restarted;
      bit active;
      restarted = 1'b0;
      active = 1'b0;
      foreach (state_log[n][i]) begin
        if (state_log[n][i].at_ns < burst_ns) continue;
        if (state_log[n][i].state == PocStartup || !state_log[n][i].running) restarted = 1'b1;
        if (restarted) active = state_log[n][i].state == PocNormalActive;
      end
      if (!active) all = 1'b0;
    end
    if (all) again_at = $realtime;
  end
  if (again_at < 0) begin
    end_poc_test();
    fail_now("the cluster was not back in NORMAL_ACTIVE within 10 ms of the burst end");
  end
  $display("%t cluster back in NORMAL_ACTIVE, %0.3f ms after the burst ended", $realtime,
           (again_at - burst_end) / 1.0e6);
  check_drivers = 1'b1;
  #(8.0 * cycle_length_ns());
  end_ns = $realtime;
  end_poc_test();

  // Every node went passive at the cycle end of c with the minority interrupt
  for (int n = 0; n < nodes; n++) begin
    bit seen_before;
    bit seen_burst;
    seen_before = 1'b0;
    seen_burst = 1'b0;
    foreach (views[n][i]) begin
      cycle_view_t v;
      v = views[n][i];
      if (v.at_ns > again_at) break;
      if (view_index(v) == burst_index - 1) begin
        seen_before = 1'b1;
        if (v.state != PocNormalActive)
          error($sformatf("node %0d: POC state %s before the burst", n, v.state.name()));
      end
      if (view_index(v) == burst_index) begin
        seen_burst = 1'b1;
        if (v.state != PocNormalPassive)
          error($sformatf("node %0d: POC state %s after the burst cycle, expected NORMAL_PASSIVE",
                          n, v.state.name()));
        if (v.members != '0)
          error($sformatf("node %0d: M %h after a cycle without any vector", n, v.members));
      end
    end
    if (!seen_before || !seen_burst)
      error($sformatf("node %0d: no view of the cycles around the burst", n));
    void'(check_view_irqs(n, all_at + cycle_length_ns(), burst_end + 3.0 * cycle_length_ns(),
                          burst_index));
  end

  // Every node restarts at the cycle end of c + 1 or c + 2
  for (int n = 0; n < nodes; n++) begin
    restart_at[n] = -1;
    foreach (state_log[n][i]) begin
      if (state_log[n][i].at_ns < burst_ns) continue;
      if (state_log[n][i].state == PocStartup || !state_log[n][i].running) begin
        restart_at[n] = state_log[n][i].at_ns;
        break;
      end
    end
    $display("node %0d: restarted at %0.1f us, %0.2f cycles after the start of the burst cycle",
             n, restart_at[n] / 1000.0,
             (restart_at[n] - index_start(burst_index)) / cycle_length_ns());
    if (restart_at[n] < index_start(burst_index + 2) - 0.2 * cycle_length_ns() ||
        restart_at[n] > index_start(burst_index + 3) + 0.05 * cycle_length_ns())
      error($sformatf("node %0d: restart not at the cycle end of the second or third cycle", n));
  end

  // One M after the restart, and no failed correction carried over
  for (int n = 0; n < nodes; n++) begin
    require_active(n, again_at, end_ns);
    require_every_cycle(n, again_at, end_ns);
    void'(check_view_irqs(n, again_at, end_ns, -1));
    foreach (views[n][i])
    if (views[n][i].at_ns > restart_at[n] && views[n][i].fails != 0)
      error($sformatf("node %0d: ERROR_COUNT %0d after the restart", n, views[n][i].fails));
  end
  agreed = check_views_agree(again_at, end_ns);
  wired = check_views_wire(again_at, end_ns);
  $display("recovery_noise: %0d pairs of M compared after the restart, %0d against the wire",
           agreed, wired);
  if (agreed < 30) error("too few pairs of M compared after the restart");
  if (wired < 20) error("too few M compared with the wire after the restart");
endtask

// Read and clear the wakeup interrupt and flags of a node
task automatic take_wakeup_flags(int n, output bit rx_irq, output bit done_irq,
                                 output logic [1:0] flags, output int result);
  logic [31:0] irq;
  logic [31:0] status;
  host[n].read_ok(RegIrqStatus, irq);
  host[n].read_ok(RegWakeupStatus, status);
  rx_irq = irq[IrqWakeupRx];
  done_irq = irq[IrqWakeupDone];
  flags = status[9:8];
  result = int'(status[1:0]);
  host[n].write_ok(RegIrqStatus, irq & ((32'(1) << IrqWakeupRx) | (32'(1) << IrqWakeupDone)));
  host[n].write_ok(RegWakeupStatus, status & 32'h0000_0300);
endtask

// Node 1 wakes channel B while the others wait in READY. Every other node flags each of the two
// WUS on B and none on A, with the wakeup_rx interrupt on its line, and stays in READY. The
// sender flags nothing of its own pattern and reports sent with wakeup_done.
task automatic test_wakeup_channel_b();
  int sender;
  int result;
  int wus_b;
  int rises[MaxNodes][2];
  realtime start;
  bit reached;
  sender = 1;
  poc_setup("cccp");
  power_up();
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      begin
        bit ok;
        configure_node(node);
        set_wakeup_cfg(node, 1, 20);
        host[node].poc_command(CmdReady);
        host[node].wait_poc_state(PocReady, 100, ok);
        if (!ok) error($sformatf("node %0d: not READY", node));
        host[node].write_ok(RegIrqStatus, 32'hFFFF_FFFF);
        host[node].write_ok(RegWakeupStatus, 32'hFFFF_FFFF);
        host[node].write_ok(RegIrqLine, 32'(1) << IrqWakeupRx);
        host[node].write_ok(RegIrqEnable, (32'(1) << IrqWakeupRx) | (32'(1) << IrqWakeupDone));
      end
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) rises[n] = irq_rises[n];
  start = $realtime;
  wus_b = 0;
  host[sender].poc_command(CmdWakeup);

  // Take the flags after each WUS on the wire
  for (int k = 0; k < 2; k++) begin
    realtime wait_from;
    wait_from = $realtime;
    while (wire_wus(1, start) == wus_b && $realtime - wait_from < 100.0 * 1000.0) #(100.0);
    if (wire_wus(1, start) == wus_b) fail_now($sformatf("WUS %0d never appeared on B", k + 1));
    wus_b = wire_wus(1, start);
    #(40.0 * bit_ns(rate));
    $display("%t WUS %0d on B seen", $realtime, k + 1);
    for (int n = 0; n < nodes; n++) begin
      bit rx_irq;
      bit done_irq;
      logic [1:0] flags;
      int got;
      take_wakeup_flags(n, rx_irq, done_irq, flags, got);
      $display("%t node %0d after WUS %0d: wakeup_rx %0d, flags %b", $realtime, n, k + 1, rx_irq,
               flags);
      if (n == sender) begin
        if (rx_irq || flags != 2'b00)
          error($sformatf("node %0d flags its own pattern, flags %b, interrupt %0d", n, flags,
                          rx_irq));
      end else begin
        if (!rx_irq) error($sformatf("node %0d: no wakeup_rx interrupt after WUS %0d", n, k + 1));
        if (flags != 2'b10)
          error($sformatf("node %0d: flags %b after WUS %0d, expected B only", n, flags, k + 1));
      end
    end
  end

  // The sender returns to READY with the outcome sent
  host[sender].wait_poc_state(PocReady, 2000, reached);
  if (!reached) error("the sender did not return to READY");
  #(5000.0);
  for (int n = 0; n < nodes; n++) begin
    bit rx_irq;
    bit done_irq;
    logic [1:0] flags;
    poc_state_e state;
    bit running;
    take_wakeup_flags(n, rx_irq, done_irq, flags, result);
    host[n].poc_state(state, running);
    $display("node %0d: outcome %0d, wakeup_done %0d, line rises %0d and %0d, state %s", n,
             result, done_irq, irq_rises[n][0] - rises[n][0], irq_rises[n][1] - rises[n][1],
             state.name());
    if (state != PocReady) error($sformatf("node %0d: POC state %s, expected READY", n,
                                           state.name()));
    if (rx_irq || flags != 2'b00)
      error($sformatf("node %0d: a wakeup flag after the pattern ended", n));
    if (n == sender) begin
      if (result != 1) error($sformatf("node %0d: outcome %0d, expected 1 (sent)", n, result));
      if (!done_irq) error("the sender raised no wakeup_done interrupt");
      if (irq_rises[n][0] - rises[n][0] != 1 || irq_rises[n][1] != rises[n][1])
        error("the sender's interrupt lines did not rise once on line 0 and never on line 1");
    end else begin
      if (result != 0) error($sformatf("node %0d: outcome %0d without a WAKEUP", n, result));
      if (done_irq) error($sformatf("node %0d: wakeup_done without a WAKEUP", n));
      if (irq_rises[n][1] - rises[n][1] != 2 || irq_rises[n][0] != rises[n][0])
        error($sformatf("node %0d: line 1 rose %0d times, line 0 %0d times, expected 2 and 0", n,
                        irq_rises[n][1] - rises[n][1], irq_rises[n][0] - rises[n][0]));
    end
  end
  if (wire_wus(1, start) != 2) error("the pattern on B is not two WUS");
  if (wire_wus(0, start) != 0) error("a WUS appeared on A");
endtask

// Rule 13 of the configuration check: passive_limit + recovery < halt_limit when recovery and
// halt_limit are both not 0. The recovery field reads back as written.
typedef struct {
  int passive_limit;
  int halt_limit;
  int recovery;
  bit pass;
} rule_case_t;

task automatic test_cfg_recovery();
  rule_case_t cases[$];
  cases = '{
      '{3, 6, 2, 1'b1},
      '{3, 6, 3, 1'b0},
      '{0, 6, 5, 1'b1},
      '{0, 6, 6, 1'b0},
      '{13, 15, 1, 1'b1},
      '{14, 15, 1, 1'b0},
      '{0, 1, 15, 1'b0},
      '{15, 0, 15, 1'b1},
      '{15, 1, 0, 1'b1},
      '{2, 4, 1, 1'b1},
      '{2, 3, 1, 1'b0}
  };
  set_roles("cc");
  setup_cluster(4, 300, 4, 1'b0);
  quick_bring_up = 1'b1;
  power_up();
  configure_node(0);
  foreach (cases[i]) begin
    logic [31:0] word;
    logic [31:0] value;
    logic [31:0] flags;
    poc_state_e state;
    bit running;
    node_cfg[0].passive_limit = cases[i].passive_limit;
    node_cfg[0].halt_limit = cases[i].halt_limit;
    word = poc_cfg_word(node_cfg[0]) | (32'(cases[i].recovery) << 12);
    host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
    host[0].write_ok(RegPocCfg, word);
    host[0].read_ok(RegPocCfg, value);
    if (value[15:0] !== word[15:0])
      error($sformatf("POC_CFG reads %08h after writing %08h", value, word));
    host[0].poc_command(CmdReady);
    #(2000.0);
    host[0].poc_state(state, running);
    host[0].read_ok(RegErrorFlags, flags);
    $display("%t passive limit %0d, halt limit %0d, recovery %0d: %s, config_check_failed %0d",
             $realtime, cases[i].passive_limit, cases[i].halt_limit, cases[i].recovery,
             state.name(), flags[1]);
    if (cases[i].pass && (state != PocReady || flags[1]))
      error("the configuration check refused a configuration that rule 13 allows");
    if (!cases[i].pass && (state != PocConfig || !flags[1]))
      error("the configuration check passed a configuration that rule 13 forbids");
    if (state == PocReady) host[0].poc_command(CmdConfig);
  end
endtask

// A coldstart node, and so a sync node, loses both receivers for 10 cycles with an
// active_return of 1. It hears no vector, so its M is empty and every clique test finds it in
// the majority, and its own sync reading keeps its corrections good. It must still not return
// to NORMAL_ACTIVE, nor send, before it hears the cluster again.
task automatic test_deaf_sync_node();
  realtime all_at;
  realtime start;
  realtime nit;
  realtime end_ns;
  int victim;
  int cycle;
  int first_deaf;
  int healed;
  victim = 2;
  poc_setup("cccp");
  poc_start(0, 0, 1, 0, all_at);
  check_drivers = 1'b1;
  #(4.0 * cycle_length_ns());

  // Cut the victim off after a cycle end and release it 10 cycles later
  next_cycle_of_node0(start, nit, cycle);
  #(nit + 3000.0 - $realtime);
  set_deaf(victim, 1'b1);
  first_deaf = index_of_start(start) + 1;
  healed = first_deaf + 10;
  do next_cycle_of_node0(start, nit, cycle); while (index_of_start(start) < healed - 1);
  #(nit + 3000.0 - $realtime);
  set_deaf(victim, 1'b0);
  #(6.0 * cycle_length_ns());
  end_ns = $realtime;
  end_poc_test();

  // Passive from the end of the first deaf cycle until it hears the cluster again
  foreach (views[victim][i]) begin
    cycle_view_t v;
    int k;
    v = views[victim][i];
    k = view_index(v);
    if (k >= first_deaf && k < healed && v.state != PocNormalPassive)
      error($sformatf("node %0d: POC state %s after deaf cycle %0d (index %0d)", victim,
                      v.state.name(), v.cycle, k));
  end
  for (int ch = 0; ch < 2; ch++)
  if (frames_of(victim, ch, index_start(first_deaf + 1) + 0.05 * cycle_length_ns(),
                index_start(healed) + 0.05 * cycle_length_ns()) != 0)
    error($sformatf("node %0d sent on %s while deaf", victim, ch ? "B" : "A"));
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    require_active(n, all_at + cycle_length_ns(), end_ns);
  end
  $display("deaf_sync_node: %0d pairs of M compared", check_views_agree(all_at, end_ns));
endtask

// Node 0, with key slot 1, loses both receivers for good. It goes passive at the end of its
// first deaf cycle, then fails every correction, because it hears no sync frame and sends none
// of its own, and enters HALT once ERROR_COUNT reaches the halt limit of 6. The others stay
// active.
task automatic test_passive_halt();
  realtime all_at;
  realtime start;
  realtime nit;
  realtime end_ns;
  realtime halt_at;
  int victim;
  int cycle;
  int first_deaf;
  victim = 0;
  poc_setup("cccp");
  poc_start(3, 6, 2, 0, all_at);
  check_drivers = 1'b1;
  #(4.0 * cycle_length_ns());
  next_cycle_of_node0(start, nit, cycle);
  #(nit + 3000.0 - $realtime);
  halt_commanded[victim] = 1'b1;
  set_deaf(victim, 1'b1);
  first_deaf = index_of_start(start) + 1;

  // Wait for the halt
  halt_at = -1;
  while (halt_at < 0 && $realtime - start < 16.0 * cycle_length_ns()) begin
    #(real'(poll_ns));
    foreach (state_log[victim][i])
    if (state_log[victim][i].state == PocHalt && state_log[victim][i].at_ns > start)
      halt_at = state_log[victim][i].at_ns;
  end
  #(3.0 * cycle_length_ns());
  end_ns = $realtime;
  end_poc_test();
  if (halt_at < 0) error($sformatf("node %0d did not halt", victim));
  else $display("node %0d halted in cycle index %0d, deaf from %0d", victim, index_at(halt_at),
                first_deaf);
  // Check the passive cycles up to the halt, whose own cycle may already end in HALT
  foreach (views[victim][i]) begin
    cycle_view_t v;
    int k;
    v = views[victim][i];
    k = view_index(v);
    if (k >= first_deaf && (halt_at < 0 || k < index_at(halt_at)) && v.state != PocNormalPassive)
      error($sformatf("node %0d: POC state %s after cycle %0d (index %0d)", victim,
                      v.state.name(), v.cycle, k));
  end
  for (int n = 1; n < nodes; n++) require_active(n, all_at + cycle_length_ns(), end_ns);
endtask

// Rules 3, 14 and 15 of the configuration check
function automatic bit nit_rule_ok(node_cfg_t c);
  if (c.nit_len < 2) return 1'b0;
  return 2 * longint'(c.offset_limit) * c.cycle_len <=
      longint'(c.nit_len - 2) * (longint'(c.cycle_len) * ut_per_mt(c.rate) - c.rate_limit);
endfunction

function automatic bit window_rule_ok(node_cfg_t c);
  longint room;
  room = longint'(c.slot_len - 2 * c.action_point) * ut_per_mt(c.rate) - 2 * c.offset_limit;
  return 1000 * room > 6 * longint'(c.static_slots) * c.slot_len * ut_per_mt(c.rate);
endfunction

function automatic bit idle_rule_ok(node_cfg_t c);
  return (c.slot_len - c.action_point) * ut_per_mt(c.rate) >=
      8 * (frame_bits(c.static_payload, 1'b1, c.tss_len) + 11);
endfunction

function automatic bit pair_rule_ok(node_cfg_t c);
  longint room;
  room = longint'(c.slot_len - c.action_point) * ut_per_mt(c.rate) - c.offset_limit - 1;
  return 1000 * room > 3 * longint'(c.cycle_len) * ut_per_mt(c.rate);
endfunction

function automatic bit frame_rule_ok(node_cfg_t c);
  return (c.slot_len - 2 * c.action_point) * ut_per_mt(c.rate) >=
      8 * frame_bits(c.static_payload, 1'b1, c.tss_len);
endfunction

// Write one configuration to node 0 and issue READY, which must be taken or refused
task automatic expect_ready(string name, node_cfg_t c, bit accept);
  poc_state_e state;
  bit running;
  logic [31:0] flags;
  c.cycle_len = c.static_slots * c.slot_len + c.minislots * c.minislot_len + c.symbol_window +
      c.nit_len;
  host[0].configure(c, errors);
  host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  host[0].poc_command(CmdReady);
  host[0].poc_state(state, running);
  host[0].read_ok(RegErrorFlags, flags);
  $display("%t %s: %s, config_check_failed %0d", $realtime, name, state.name(), flags[1]);
  if (accept && (state != PocReady || flags[1]))
    error($sformatf("%s: refused, expected taken", name));
  if (!accept && (state != PocConfig || !flags[1]))
    error($sformatf("%s: taken, expected refused", name));
  if (state == PocReady) host[0].poc_command(CmdConfig);
endtask

// Each of rules 3, 14, 15 and 16 at its bound and one step past it, seen at the register port
task automatic test_cfg_rules();
  node_cfg_t base;
  node_cfg_t c;
  int bound;
  int idle_slot;
  int frame_slot;
  rate = 0;
  set_roles("cc");
  setup_cluster(4, 300, 4, 1'b0);
  quick_bring_up = 1'b1;
  power_up();
  configure_node(0);
  base = make_cfg(0, 8, 4, 0);

  // Rule 3: a rate limit of 6,000 uT shortens the NIT below the nominal bound of 720 uT
  c = base;
  c.rate_limit = 6000;
  c.cycle_len = c.static_slots * c.slot_len + c.nit_len;
  bound = int'(longint'(c.nit_len - 2) * (longint'(c.cycle_len) * 80 - c.rate_limit) /
               (2 * longint'(c.cycle_len)));
  c.offset_limit = bound;
  if (!nit_rule_ok(c) || !window_rule_ok(c)) error("rule 3 case: the bound is not legal");
  expect_ready($sformatf("rule 3, offset limit %0d uT at the bound", bound), c, 1'b1);
  c.offset_limit = bound + 1;
  if (nit_rule_ok(c) || 2 * c.offset_limit > (c.nit_len - 2) * 80)
    error("rule 3 case: one past the bound must fail the rate term alone");
  expect_ready("rule 3, one microtick past the bound", c, 1'b0);

  // Rule 14: the offset limit against half a slot less D and the drift of the static segment
  c = base;
  c.rate_limit = 0;
  c.offset_limit = int'((1000 * (longint'(c.slot_len - 2 * c.action_point) * 80) -
                         6 * longint'(c.static_slots) * c.slot_len * 80 - 1) / 2000);
  c.nit_len = 2 + (2 * (c.offset_limit + 1) + 79) / 80;
  c.cycle_len = c.static_slots * c.slot_len + c.nit_len;
  if (!window_rule_ok(c) || !nit_rule_ok(c)) error("rule 14 case: the bound is not legal");
  expect_ready($sformatf("rule 14, offset limit %0d uT at the bound", c.offset_limit), c, 1'b1);
  c.offset_limit++;
  if (window_rule_ok(c) || !nit_rule_ok(c))
    error("rule 14 case: one past the bound must fail rule 14 alone");
  expect_ready("rule 14, one microtick past the bound", c, 1'b0);

  // Rule 15 at 5 and 2.5 Mbit/s with D of 1 MT, where the idle needs more than rule 2
  for (int r = 1; r <= 2; r++) begin
    c = base;
    c.rate = r;
    c.action_point = 1;
    c.offset_limit = 4 * ut_per_mt(r);
    c.rate_limit = 0;
    idle_slot = 1 + (8 * (frame_bits(c.static_payload, 1'b1, c.tss_len) + 11) + ut_per_mt(r) - 1) /
        ut_per_mt(r);
    frame_slot = 2 + (8 * frame_bits(c.static_payload, 1'b1, c.tss_len) + ut_per_mt(r) - 1) /
        ut_per_mt(r);
    c.slot_len = idle_slot;
    c.cycle_len = c.static_slots * c.slot_len + c.nit_len;
    if (frame_slot >= idle_slot) error("rule 15 case: rule 2 decides the slot");
    if (!idle_rule_ok(c) || !window_rule_ok(c) || !nit_rule_ok(c))
      error("rule 15 case: the bound is not legal");
    expect_ready($sformatf("rule 15 at rate %0d, slot of %0d MT", r, c.slot_len), c, 1'b1);
    c.slot_len--;
    if (idle_rule_ok(c) || !frame_rule_ok(c))
      error("rule 15 case: one macrotick short must fail rule 15 alone");
    expect_ready($sformatf("rule 15 at rate %0d, slot of %0d MT", r, c.slot_len), c, 1'b0);
  end

  // Rule 16 in a 16 ms cycle with D of 2 MT, the rest of the cycle in the symbol window and
  // minislots of 10 MT
  c = base;
  c.action_point = 2;
  c.offset_limit = 40;
  c.rate_limit = 0;
  c.nit_len = 4;
  c.minislot_len = 10;
  c.minislot_ap = 2;
  c.cycle_len = 16000;
  c.slot_len = 4;
  while (!pair_rule_ok(c) || !frame_rule_ok(c) || !idle_rule_ok(c) || !window_rule_ok(c))
    c.slot_len++;
  for (int k = 0; k < 2; k++) begin
    c.minislots = (16000 - c.static_slots * c.slot_len - c.nit_len) / 10;
    c.symbol_window = (16000 - c.static_slots * c.slot_len - c.nit_len) % 10;
    if (k == 0) begin
      expect_ready($sformatf("rule 16, 16 ms cycle with slots of %0d MT", c.slot_len), c, 1'b1);
      c.slot_len--;
    end else begin
      if (pair_rule_ok(c) || !frame_rule_ok(c) || !idle_rule_ok(c) || !window_rule_ok(c))
        error("rule 16 case: one macrotick short must fail rule 16 alone");
      expect_ready($sformatf("rule 16, 16 ms cycle with slots of %0d MT", c.slot_len), c, 1'b0);
    end
  end
endtask

// Senders other than node n with a valid frame in a static slot of one cycle on the wire, and
// those of them whose frames carry a vector
function automatic void wire_senders(int n, int cycle, realtime from_ns, realtime to_ns,
                                     output logic [63:0] heard, output logic [63:0] voters);
  heard = '0;
  voters = '0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      int id;
      int slot;
      f = wire_frames[ch][i];
      if (f.start_ns < from_ns || f.start_ns >= to_ns || !frame_valid(f)) continue;
      id = int'(f.header[11:6]);
      slot = int'(f.header[35:25]);
      if (int'(f.header[24:19]) != cycle || slot < 1 || slot > node_cfg[n].static_slots ||
          id == node_cfg[n].node_id)
        continue;
      heard[id] = 1'b1;
      if (f.header[36] && f.bytes.size() >= 15) voters[id] = 1'b1;
    end
  end
endfunction

// Clique test of one cycle end at node ID self: accepted counts the node and every other node of
// M(c - 1), V(c - 1) or V(c) heard in cycle c, rejected every other node of M(c - 1) or W(c - 1)
// not heard, where W(c - 1) is V(c - 1) when it holds two other nodes
function automatic bit clique_minority(int self, logic [63:0] members_before,
                                       logic [63:0] voters_before, logic [63:0] voters_now,
                                       logic [63:0] heard);
  logic [63:0] others;
  logic [63:0] watched;
  int accepted;
  int rejected;
  others = ~(64'd1 << self);
  watched = members_before;
  if ($countones(voters_before & others) >= 2) watched |= voters_before;
  accepted = 1 + $countones((members_before | voters_before | voters_now) & heard & others);
  rejected = $countones(watched & ~heard & others);
  return accepted <= rejected;
endfunction

// A plain node goes active, and both coldstart nodes crash in the slot of its first frame, or on
// entry, in the NIT before its first sending cycle. No vector on the wire holds the plain node,
// so its M stays empty. The passive and halt limits are 0, the recovery is 3, and the coldstart
// nodes restart two cycles after the crash. The plain node must leave normal operation at the
// cycle ends that clique avoidance and recovery give for the traffic on the wire, and the
// cluster must form again. When both coldstart nodes voted in the last cycle heard, the clique
// test sends the plain node passive at the end of its first silent cycle and passive recovery
// restarts it at the end of the third after that. When they did not, the node is active alone
// and active recovery restarts it at the end of its third silent cycle.
task automatic test_lone_active(bit on_entry);
  realtime crash_ns;
  realtime first_ns;
  realtime active_ns;
  realtime start_ns;
  realtime cycle_start_ns;
  realtime passive_at;
  realtime left_at;
  realtime again_at;
  real length_ns;
  logic [63:0] members_before;
  logic [63:0] voters_before;
  int plain;
  int recovery;
  int first_cycle;
  int passive_index;
  int restart_index;
  int silent;
  bit active;
  plain = 2;
  recovery = 3;
  poc_setup("ccp");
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
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_views();
  length_ns = cycle_length_ns();

  // Crash both coldstart nodes in the slot of the first frame of the plain node, or as soon as it
  // is seen in NORMAL_ACTIVE
  // Take only a transmit start after the plain node was seen in NORMAL_ACTIVE, because a plain
  // node sends nothing before, and the pin monitor can record a fall as the model settles at
  // time 0.
  active_ns = -1.0;
  first_ns = -1.0;
  crash_ns = -1.0;
  start_ns = $realtime;
  while (first_ns < 0.0 && $realtime - start_ns < 20.0 * length_ns) begin
    #(real'(poll_ns));
    if (active_ns < 0.0) begin
      foreach (state_log[plain][i])
      if (active_ns < 0.0 && state_log[plain][i].state == PocNormalActive)
        active_ns = state_log[plain][i].at_ns;
    end
    if (active_ns >= 0.0) begin
      foreach (txen_fall[plain][0][i])
      if (first_ns < 0.0 && txen_fall[plain][0][i] > active_ns) first_ns = txen_fall[plain][0][i];
    end
    if (crash_ns < 0.0 && (first_ns >= 0.0 || (on_entry && active_ns >= 0.0))) begin
      crash_ns = $realtime;
      foreach (wire_frames[0][i])
      if (frame_valid(wire_frames[0][i]) && wire_frames[0][i].header[36] &&
          frame_vector(wire_frames[0][i])[node_cfg[plain].node_id])
        error("a vector on the wire before the crash holds the plain node");
      for (int n = 0; n < plain; n++) begin
        crash_node(n, CrashReset);
        model_live(n, 1'b0, crash_ns);
      end
      $display("%t lone_active: coldstart nodes crashed", $realtime);
    end
  end
  if (first_ns < 0.0) begin
    end_poc_test();
    fail_now("the plain node sent nothing in NORMAL_ACTIVE within 20 cycles");
  end
  $display("%t lone_active: plain node active at %0.3f us, first frame at %0.3f us", $realtime,
           active_ns / 1000.0, first_ns / 1000.0);
  cycle_start_ns = first_ns -
      real'((node_cfg[plain].key_slot - 1) * node_cfg[plain].slot_len +
            node_cfg[plain].action_point) * 1000.0;

  // Restart the coldstart nodes two cycles after the crash, while the plain node still sends
  #(crash_ns + 2.0 * length_ns - $realtime);
  for (int n = 0; n < plain; n++) restart_node(n, 0, 0, 1, recovery);

  // Find the plain node leaving NORMAL_ACTIVE and stopping its schedule, then every node active
  passive_at = -1;
  left_at = -1;
  again_at = -1;
  while (again_at < 0 && $realtime - crash_ns < 30.0 * length_ns) begin
    bit all;
    #(real'(poll_ns));
    foreach (state_log[plain][i]) begin
      state_seen_t e;
      e = state_log[plain][i];
      if (e.at_ns <= crash_ns) continue;
      if (passive_at < 0 && e.state == PocNormalPassive && e.running) passive_at = e.at_ns;
      if (left_at < 0 && (e.state != PocNormalActive || !e.running) &&
          (e.state != PocNormalPassive || !e.running))
        left_at = e.at_ns;
    end
    all = left_at >= 0;
    for (int n = 0; n < nodes; n++) begin
      bit active_now;
      active_now = 1'b0;
      foreach (state_log[n][i])
      if (state_log[n][i].at_ns > crash_ns)
        active_now = state_log[n][i].state == PocNormalActive && state_log[n][i].running;
      if (!active_now) all = 1'b0;
    end
    if (all) again_at = $realtime;
  end
  end_poc_test();

  // Predict the plain node's cycle ends from the frames on the wire, starting with M and V of
  // the cycle before its first sending cycle
  first_cycle = -1;
  foreach (wire_frames[0][i])
  if (first_cycle < 0 && frame_valid(wire_frames[0][i]) &&
      int'(wire_frames[0][i].header[11:6]) == node_cfg[plain].node_id &&
      wire_frames[0][i].start_ns >= first_ns - 1000.0)
    first_cycle = int'(wire_frames[0][i].header[24:19]);
  if (first_cycle < 0) fail_now("the first frame of the plain node is not on channel A");
  begin
    logic [63:0] heard;
    void'(wire_members((first_cycle + 63) % 64, cycle_start_ns, members_before));
    wire_senders(plain, (first_cycle + 63) % 64, cycle_start_ns - length_ns, cycle_start_ns, heard,
                 voters_before);
  end
  passive_index = -1;
  restart_index = -1;
  active = 1'b1;
  silent = 0;
  for (int i = 1; i <= 12 && restart_index < 0; i++) begin
    logic [63:0] heard;
    logic [63:0] voters_now;
    logic [63:0] members_now;
    int cycle;
    realtime from_ns;
    cycle = (first_cycle + i - 1) % 64;
    from_ns = cycle_start_ns + real'(i - 1) * length_ns;
    wire_senders(plain, cycle, from_ns, from_ns + length_ns, heard, voters_now);
    void'(wire_members(cycle, from_ns + length_ns, members_now));
    silent = heard != '0 ? 0 : silent + 1;
    if (silent >= recovery) begin
      restart_index = i;
    end else if (active && clique_minority(node_cfg[plain].node_id, members_before, voters_before,
                                           voters_now, heard)) begin
      active = 1'b0;
      passive_index = i;
      silent = 0;
    end
    $display("cycle %0d: heard %h, voters %h, M %h, silent %0d, %s", cycle, heard, voters_now,
             members_now, silent, restart_index == i ? "restart" : passive_index == i ?
             "minority" : active ? "active" : "passive");
    members_before = members_now;
    voters_before = voters_now;
  end
  if (restart_index < 0) fail_now("the rules predict no restart of the plain node in 12 cycles");

  // Check each change at its cycle end, which lies the NIT before the next cycle start
  if (passive_index >= 0) begin
    realtime want;
    want = cycle_start_ns + real'(passive_index * node_cfg[plain].cycle_len -
                                  node_cfg[plain].nit_len) * 1000.0;
    if (passive_at < 0) error("the plain node never entered NORMAL_PASSIVE");
    else if (passive_at < want - 0.02 * length_ns || passive_at > want + 0.03 * length_ns)
      error($sformatf("plain node passive at %0.3f us, its minority cycle end at %0.3f us",
                      passive_at / 1000.0, want / 1000.0));
    foreach (views[plain][i]) begin
      cycle_view_t v;
      bit at_minority;
      v = views[plain][i];
      if (v.at_ns <= crash_ns) continue;
      at_minority = magnitude(v.next_start_ns - cycle_start_ns - real'(passive_index) * length_ns) <
          0.3 * length_ns;
      if (v.irq[IrqMinority] != at_minority)
        error($sformatf("plain node: minority interrupt %0d in the view of cycle %0d",
                        v.irq[IrqMinority], v.cycle));
    end
  end else if (passive_at >= 0) begin
    error($sformatf("plain node passive at %0.3f us, the rules predict no minority",
                    passive_at / 1000.0));
  end
  if (left_at < 0) fail_now("the plain node kept its schedule for 30 cycles");
  $display("%t plain node: passive %0.3f and stopped %0.3f cycles after its first sending cycle started, predicted at the ends of cycles %0d and %0d",
           $realtime, passive_at < 0 ? -1.0 : (passive_at - cycle_start_ns) / length_ns,
           (left_at - cycle_start_ns) / length_ns, passive_index, restart_index);
  begin
    realtime want;
    want = cycle_start_ns + real'(restart_index * node_cfg[plain].cycle_len -
                                  node_cfg[plain].nit_len) * 1000.0;
    if (left_at < want - 0.02 * length_ns || left_at > want + 0.03 * length_ns)
      error($sformatf("plain node stopped at %0.3f us, its recovery cycle end at %0.3f us",
                      left_at / 1000.0, want / 1000.0));
  end
  if (again_at < 0) fail_now("the cluster was not back in NORMAL_ACTIVE within 30 cycles");
  $display("lone_active: cluster back in NORMAL_ACTIVE %0.2f cycles after the crash",
           (again_at - crash_ns) / length_ns);
endtask
