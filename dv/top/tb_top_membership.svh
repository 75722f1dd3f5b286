// Membership, clique avoidance and passive recovery in a cluster

localparam logic [15:0] RegMembershipLo = 16'h0020;
localparam logic [15:0] RegMembershipHi = 16'h0024;
localparam logic [15:0] RegWakeupStatus = 16'h0028;

// One membership vector read by a host after a cycle end
typedef struct {
  int cycle;
  realtime at_ns;
  realtime cycle_start_ns;
  bit has_members;
  logic [63:0] members;
  poc_state_e state;
} member_read_t;

member_read_t member_reads[MaxNodes][$];
bit member_watch_stop;
bit members_unreadable;
bit member_watch_hold[MaxNodes];
poc_state_e last_state[MaxNodes];
int passive_entries[MaxNodes];

// Read M once in every cycle, early in the static segment, so that it is M of the cycle before
task automatic watch_members(int n);
  int last_cycle;
  last_cycle = -1;
  while (!member_watch_stop) begin
    int cycle;
    int macrotick;
    int segment;
    int again;
    logic [31:0] lo;
    logic [31:0] hi;
    poc_state_e state;
    bit running;
    realtime seen_at;
    logic [1:0] resp;
    int unsigned lost_before;
    #(real'(poll_ns));
    if (crashed[n] || !rst_n[n] || member_watch_hold[n]) begin
      last_cycle = -1;
      continue;
    end
    lost_before = host[n].lost;
    host[n].poc_state(state, running, 1'b1);
    if (host[n].lost != lost_before) begin
      last_cycle = -1;
      continue;
    end
    if (state != last_state[n]) begin
      $display("%t node %0d: POC state %s", $realtime, n, state.name());
      if (state == PocNormalPassive) passive_entries[n]++;
      last_state[n] = state;
    end
    if (!running) begin
      last_cycle = -1;
      continue;
    end
    host[n].cycle_position(cycle, macrotick, segment, 1'b1);
    if (host[n].lost != lost_before) begin
      last_cycle = -1;
      continue;
    end
    if (cycle == last_cycle || segment != 0) continue;
    seen_at = $realtime - real'(macrotick) * 1000.0;
    last_cycle = cycle;
    resp = 2'b00;
    lo = '0;
    hi = '0;
    if (!members_unreadable) begin
      host[n].read(RegMembershipLo, lo, resp, 1'b1);
      if (resp == 2'b00) host[n].read(RegMembershipHi, hi, resp, 1'b1);
      if (host[n].lost != lost_before) begin
        last_cycle = -1;
        continue;
      end
      if (resp != 2'b00) begin
        members_unreadable = 1'b1;
        $display("%t node %0d: MEMBERSHIP_LO or MEMBERSHIP_HI answered %0d", $realtime, n, resp);
      end
      host[n].cycle_position(again, macrotick, segment, 1'b1);
      if (host[n].lost != lost_before) begin
        last_cycle = -1;
        continue;
      end
      if (again != cycle || segment != 0) continue;
    end
    member_reads[n].push_back('{cycle: (cycle + 63) % 64, at_ns: $realtime,
                                cycle_start_ns: seen_at, has_members: !members_unreadable,
                                members: {hi, lo}, state: state});
  end
endtask

task automatic start_member_watch();
  member_watch_stop = 1'b0;
  members_unreadable = 1'b0;
  for (int n = 0; n < MaxNodes; n++) member_watch_hold[n] = 1'b0;
  for (int n = 0; n < nodes; n++) begin
    last_state[n] = PocConfig;
    passive_entries[n] = 0;
    fork
      automatic int node = n;
      watch_members(node);
    join_none
  end
endtask

// Compare the vectors that the active nodes read for the same cycle, and against the model
// for reads after model_from_ns. Returns the number of pairs compared.
function automatic int check_member_agreement(realtime from_ns, realtime to_ns,
                                              realtime model_from_ns);
  int compared;
  compared = 0;
  for (int n = 0; n < nodes; n++) begin
    foreach (member_reads[n][i]) begin
      member_read_t a;
      a = member_reads[n][i];
      if (a.at_ns < from_ns || a.at_ns > to_ns || a.state != PocNormalActive || !a.has_members)
        continue;
      if (a.at_ns >= model_from_ns) begin
        logic [63:0] want;
        if (model.predict_members(a.cycle_start_ns, real'(cycle_ns(0)), want) &&
            a.members !== want)
          error($sformatf("node %0d: M of cycle %0d is %h, the model predicts %h", n, a.cycle,
                          a.members, want));
      end
      for (int m = n + 1; m < nodes; m++) begin
        foreach (member_reads[m][j]) begin
          member_read_t b;
          b = member_reads[m][j];
          if (b.cycle != a.cycle || b.state != PocNormalActive || !b.has_members) continue;
          if (magnitude(b.at_ns - a.at_ns) > 0.5 * real'(cycle_ns(0))) continue;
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

// Check the flag and vector of every frame on channel A against the model. Node n sends in
// slot n + 1, and its vector is the set of nodes it received in the cycle before.
function automatic int check_wire_vectors(realtime from_ns, realtime to_ns);
  int checked;
  real t;
  checked = 0;
  t = real'(cycle_ns(0));
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    int sender;
    int flag;
    realtime cycle_start;
    f = wire_frames[0][i];
    if (f.start_ns < from_ns || f.start_ns > to_ns || f.is_symbol || !f.header_crc_ok) continue;
    sender = int'(f.header[35:25]) - 1;
    if (sender < 0 || sender >= nodes || int'(f.header[11:6]) != node_cfg[sender].node_id) continue;
    cycle_start = f.start_ns - real'(sender * node_cfg[0].slot_len + node_cfg[0].action_point) *
        1000.0;
    flag = model.flagged_in(sender, cycle_start, t);
    if (flag == 2) continue;
    checked++;
    if (f.header[36] != flag[0]) begin
      error($sformatf("node %0d: frame at %0.1f ns has membership flag %0d, expected %0d", sender,
                      f.start_ns, f.header[36], flag));
      continue;
    end
    if (flag == 1) begin
      logic [63:0] got;
      logic [63:0] want;
      bit known;
      if (f.bytes.size() < 15) begin
        error($sformatf("node %0d: frame at %0.1f ns too short for its vector", sender, f.start_ns));
        continue;
      end
      for (int b = 0; b < 8; b++) got[63-8*b-:8] = f.bytes[7+b];
      want = '0;
      known = 1'b1;
      for (int j = 0; j < nodes; j++) begin
        int sent;
        sent = model.sent_in(j, cycle_start - t, t);
        if (sent == 2) known = 1'b0;
        want[node_cfg[j].node_id] = sent == 1;
      end
      if (known && got !== want)
        error($sformatf("node %0d: frame at %0.1f ns carries vector %h, the model predicts %h",
                        sender, f.start_ns, got, want));
    end
  end
  return checked;
endfunction

// The checks of M need MEMBERSHIP_LO and MEMBERSHIP_HI, a check that cannot run fails
function automatic void require_member_registers();
  if (members_unreadable)
    error("MEMBERSHIP_LO and MEMBERSHIP_HI cannot be read, so M was not checked");
endfunction

// Tell the model which nodes send from when, for its membership prediction
function automatic void model_live(int n, bit live, realtime at_ns);
  model.set_live(n, live, at_ns, real'(cycle_ns(0)));
endfunction

// Write the passive return and recovery fields of POC_CFG, in CONFIG
task automatic set_poc_limits(int n, int passive_limit, int halt_limit, int active_return,
                              int recovery);
  node_cfg[n].passive_limit = passive_limit;
  node_cfg[n].halt_limit = halt_limit;
  node_cfg[n].active_return = active_return;
  host[n].write_ok(RegPocCfg, poc_cfg_word(node_cfg[n]) | (32'(recovery & 'hf) << 12));
endtask

// Bring up a four-node cluster with three coldstart nodes and a plain node
task automatic membership_cluster(int passive_limit, int halt_limit, int active_return,
                                  int recovery, output realtime all_at);
  set_roles("cccp");
  for (int n = 0; n < nodes; n++) clk_ppb[n] = (n % 2 ? -40_000 : 40_000) + 10_000 * n;
  setup_cluster(4, 300, 4, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(400) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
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
  start_member_watch();
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
endtask

task automatic end_membership_test();
  member_watch_stop = 1'b1;
  stop_services();
endtask

// Wait for node 0 to send in slot 1, and return its action point and the cycle count
task automatic next_slot1(output realtime ap_ns, output int cycle);
  int seen;
  int macrotick;
  int segment;
  seen = txen_fall[0][0].size();
  while (txen_fall[0][0].size() == seen) #(real'(poll_ns));
  ap_ns = txen_fall[0][0][txen_fall[0][0].size()-1];
  host[0].cycle_position(cycle, macrotick, segment);
endtask

// Read both error counters of every node, cleared before, against the counts expected
task automatic expect_error_counters(logic [23:0] want_a, logic [23:0] want_b);
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] got_a;
    logic [31:0] got_b;
    host[n].read_ok(ChanErrAReg, got_a);
    host[n].read_ok(ChanErrBReg, got_b);
    $display("%t node %0d: CHAN_ERR_A %08h CHAN_ERR_B %08h", $realtime, n, got_a, got_b);
    if (got_a !== {8'h0, want_a} || got_b !== {8'h0, want_b})
      error($sformatf("node %0d: CHAN_ERR_A %08h CHAN_ERR_B %08h, expected %08h and %08h", n,
                      got_a, got_b, want_a, want_b));
  end
endtask

// Inject frames into spare static slots and check the syntax, content and boundary counters
// of every node. Each good-format frame carries a node ID that no node has.
task automatic check_error_counters();
  localparam int Spare = 6;
  localparam int StrangerId = 60;
  header_t h;
  byte unsigned payload[$];
  realtime ap;
  realtime slot_start;
  int cycle;
  int header_bit;
  int length;
  if (node_cfg[0].static_slots < Spare + 1) fail_now("no spare slots for the error counter check");
  length = node_cfg[0].slot_len;
  payload = {};
  for (int i = 0; i < 8; i++) payload.push_back(8'(8'hA0 + i));

  // Clear the counters after a cycle of ordinary traffic
  next_slot1(ap, cycle);
  for (int n = 0; n < nodes; n++) begin
    host[n].write_ok(ChanErrAReg, 32'hFFFF_FFFF);
    host[n].write_ok(ChanErrBReg, 32'hFFFF_FFFF);
  end
  $display("%t error counters cleared", $realtime);

  // Break a header CRC on A and send a wrong slot ID on B in the same spare slot
  next_slot1(ap, cycle);
  h.sync = 1'b0;
  h.startup = 1'b0;
  h.null_frame = 1'b0;
  h.membership = 1'b0;
  h.slot_id = Spare;
  h.cycle = 6'(cycle);
  h.length = 4;
  h.node_id = StrangerId;
  header_bit = node_cfg[0].tss_len + 2 + 10 + 2 + 3;
  #(ap + real'((Spare - 1) * length) * 1000.0 - $realtime);
  $display("%t header CRC error on A, slot ID %0d on B in slot %0d", $realtime, Spare + 1,
           Spare);
  fork
    inject_frame(0, h, payload, node_cfg[0].tss_len, bit_ns(rate), header_bit, -1);
    begin
      header_t wrong;
      wrong = h;
      wrong.slot_id = Spare + 1;
      inject_frame(1, wrong, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
    end
  join

  // Send a frame on A that runs past the end of the spare slot into the next one
  next_slot1(ap, cycle);
  h.cycle = 6'(cycle);
  slot_start = ap - real'(node_cfg[0].action_point) * 1000.0 +
      real'((Spare - 1) * length) * 1000.0;
  #(slot_start + real'(length - 10) * 1000.0 - $realtime);
  $display("%t frame on A across the end of slot %0d", $realtime, Spare);
  inject_frame(0, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);

  // One syntax and two boundary errors on A, one content error on B
  next_slot1(ap, cycle);
  expect_error_counters({8'd2, 8'd0, 8'd1}, {8'd0, 8'd1, 8'd0});

  // A write clears only the counters of its byte lanes, whatever the data
  for (int n = 0; n < nodes; n++) begin
    host[n].write_ok(ChanErrAReg, 32'h0);
    host[n].write_ok(ChanErrBReg, 32'h0);
  end
  expect_error_counters('0, '0);
endtask

// Ordinary traffic: every active node ends every cycle with the same M, the one predicted, and
// every frame carries the predicted flag and vector
task automatic test_membership_agree();
  realtime all_at;
  int compared;
  int vectors;
  membership_cluster(3, 6, 2, 0, all_at);
  check_drivers = 1'b1;
  check_error_counters();
  #(16.0 * real'(cycle_ns(0)));
  end_membership_test();
  vectors = check_wire_vectors(all_at, $realtime);
  compared = check_member_agreement(all_at, $realtime, all_at + 3.0 * real'(cycle_ns(0)));
  $display("membership_agree: %0d frames checked on the wire, %0d pairs of M compared, %0d M predicted",
           vectors, compared, model.members_predicted);
  if (vectors < 40) error("too few frames with a predicted flag on the wire");
  require_member_registers();
  if (!members_unreadable && compared < 40) error("too few cycles with M from every node");
  if (!members_unreadable && model.members_predicted < 40)
    error("too few vectors compared with the model");
  for (int n = 0; n < nodes; n++)
    if (passive_entries[n] != 0) error($sformatf("node %0d went passive in ordinary traffic", n));
endtask

// A crashed node leaves M within one cycle and is a member again after it restarts
task automatic test_membership_crash();
  realtime all_at;
  realtime crash_ns;
  realtime back_ns;
  int compared;
  int vectors;
  int victim;
  int victim_id;
  victim = 3;
  membership_cluster(3, 6, 2, 0, all_at);
  victim_id = node_cfg[victim].node_id;
  check_drivers = 1'b1;
  #(6.0 * real'(cycle_ns(0)));
  member_watch_hold[victim] = 1'b1;
  #(real'(4 * poll_ns));
  crash_ns = $realtime;
  crash_node(victim, CrashReset);
  model_live(victim, 1'b0, crash_ns);
  #(8.0 * real'(cycle_ns(0)));

  // Restart the crashed node
  $display("%t node %0d: restart after the crash", $realtime, victim);
  crashed[victim] = 1'b0;
  tx_block[victim] = 1'b0;
  rst_n[victim] = 1'b1;
  bg_rst_n[victim] = 1'b1;
  #(500.0);
  configure_node(victim);
  set_poc_limits(victim, 3, 6, 2, 0);
  ready_node(victim);
  normal_since[victim] = -1;
  run_node(victim);
  member_watch_hold[victim] = 1'b0;
  fork
    automatic int node = victim;
    node_service(node);
  join_none
  begin
    realtime start;
    start = $realtime;
    while (normal_since[victim] < 0 && $realtime - start < 30.0 * real'(cycle_ns(0)))
      #(real'(poll_ns));
    if (normal_since[victim] < 0) fail_now("the restarted node never reached normal operation");
  end
  faulty[victim] = 1'b0;
  back_ns = normal_since[victim];
  #(10.0 * real'(cycle_ns(0)));
  end_membership_test();

  // The vectors drop the node after its crash and hold it again after its return, and M follows
  vectors = check_wire_vectors(all_at, $realtime);
  compared = check_member_agreement(all_at, $realtime, all_at + 3.0 * real'(cycle_ns(0)));
  $display("membership_crash: %0d frames checked on the wire, %0d pairs of M compared, %0d M predicted",
           vectors, compared, model.members_predicted);
  if (vectors < 40) error("too few frames with a predicted flag on the wire");
  foreach (member_reads[0][i]) begin
    member_read_t r;
    r = member_reads[0][i];
    if (!r.has_members) continue;
    if (r.at_ns > crash_ns + 2.2 * real'(cycle_ns(0)) && r.at_ns < back_ns && r.members[victim_id])
      error($sformatf("cycle %0d: the crashed node is still in M", r.cycle));
    if (r.at_ns > back_ns + 4.0 * real'(cycle_ns(0)) && !r.members[victim_id])
      error($sformatf("cycle %0d: the restarted node is not in M", r.cycle));
  end
  require_member_registers();
  if (!members_unreadable && model.members_predicted < 20)
    error("too few vectors compared with the model");
endtask

// A node that hears nobody goes passive alone, the majority stays active, and it returns to
// active after its good double cycles once it hears the others again
task automatic test_membership_passive();
  realtime all_at;
  realtime cut_ns;
  realtime heal_ns;
  int compared;
  int victim;
  victim = 2;
  membership_cluster(0, 0, 1, 0, all_at);
  check_drivers = 1'b1;
  #(5.0 * real'(cycle_ns(0)));
  cut_ns = $realtime;
  $display("%t node %0d: both receivers held idle", $realtime, victim);
  rx_force[victim][0] = 2'd2;
  rx_force[victim][1] = 2'd2;
  #(3.0 * real'(cycle_ns(0)));
  heal_ns = $realtime;
  rx_force[victim][0] = 2'd0;
  rx_force[victim][1] = 2'd0;
  $display("%t node %0d: receivers released", $realtime, victim);
  #(12.0 * real'(cycle_ns(0)));
  end_membership_test();

  if (passive_entries[victim] == 0) error("the deaf node never went passive");
  if (last_state[victim] != PocNormalActive)
    error($sformatf("the deaf node did not return to active, POC state %s",
                    last_state[victim].name()));
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    if (passive_entries[n] != 0) error($sformatf("node %0d of the majority went passive", n));
  end
  compared = check_member_agreement(all_at, $realtime, 1.0e18);
  $display("membership_passive: %0d pairs of M compared", compared);
  require_member_registers();
endtask

// A burst over both channels for a whole cycle sends every node passive, and the cluster
// restarts
task automatic test_membership_recovery();
  realtime all_at;
  realtime burst_ns;
  realtime again_at;
  int compared;
  membership_cluster(0, 0, 1, 2, all_at);
  check_drivers = 1'b1;
  #(5.0 * real'(cycle_ns(0)));
  burst_ns = $realtime;
  check_drivers = 1'b0;
  $display("%t both channels held low for 1.2 cycles", $realtime);
  force_star(0, 2'd1, burst_ns, 1.2 * real'(cycle_ns(0)));
  force_star(1, 2'd1, burst_ns, 1.2 * real'(cycle_ns(0)));
  #(3.2 * real'(cycle_ns(0)));
  for (int n = 0; n < nodes; n++) begin
    if (passive_entries[n] == 0) error($sformatf("node %0d did not go passive", n));
    normal_since[n] = -1;
  end

  // Every node restarts and the cluster forms again
  begin
    realtime start;
    bit all;
    start = $realtime;
    do begin
      #(real'(poll_ns));
      all = 1'b1;
      for (int n = 0; n < nodes; n++) if (last_state[n] != PocNormalActive) all = 1'b0;
    end while (!all && $realtime - start < 60.0 * real'(cycle_ns(0)));
    if (!all) fail_now("the cluster did not return to normal operation after the burst");
    again_at = $realtime;
  end
  $display("%t cluster back in normal operation, %0.2f ms after the burst", $realtime,
           (again_at - burst_ns) / 1.0e6);
  check_drivers = 1'b1;
  #(8.0 * real'(cycle_ns(0)));
  end_membership_test();
  compared = check_member_agreement(again_at + 3.0 * real'(cycle_ns(0)), $realtime, 1.0e18);
  $display("membership_recovery: %0d pairs of M compared after the restart", compared);
  require_member_registers();
  if (!members_unreadable && compared < 10) error("too few vectors compared after the restart");
endtask

// Every pair of active nodes whose reads fall in cycles that start together holds the same cycle
// count, so only one cluster runs. Returns the number of pairs compared.
function automatic int check_one_cluster(realtime from_ns, realtime to_ns);
  int compared;
  compared = 0;
  for (int n = 0; n < nodes; n++) begin
    foreach (member_reads[n][i]) begin
      member_read_t a;
      a = member_reads[n][i];
      if (a.at_ns < from_ns || a.at_ns > to_ns || a.state != PocNormalActive) continue;
      for (int m = n + 1; m < nodes; m++) begin
        foreach (member_reads[m][j]) begin
          member_read_t b;
          b = member_reads[m][j];
          if (b.state != PocNormalActive) continue;
          if (magnitude(b.cycle_start_ns - a.cycle_start_ns) > 0.1 * real'(cycle_ns(0))) continue;
          compared++;
          if (a.cycle != b.cycle)
            error($sformatf("two clusters: node %0d runs cycle %0d while node %0d runs cycle %0d",
                            n, a.cycle + 1, m, b.cycle + 1));
        end
      end
    end
  end
  return compared;
endfunction

// Model finding 1. The testbench plays a faulty coldstart node in slot 4. Its startup frame
// with cycle count 0 in the leader's cycle 1 aborts the leader, node 0, and it goes on sending
// startup frames one count behind the leader's schedule up to cycle 16. Nodes 1 and 2, which
// integrated on the leader, reach normal operation. Each faulty frame drops the even frame
// that node 0 kept from them, so node 0 can only integrate once the faulty node is silent.
//
// Node 0 must then be in NORMAL_ACTIVE by the end of cycle 21: it keeps node 1's even startup
// frame of cycle 18 (the first even cycle without a faulty frame), pairs it in cycle 19, ends
// the integration check at that NIT, and joins in cycles 20 and 21, entering NORMAL_ACTIVE at
// the start of the NIT of cycle 21.
//
// With +arm_guardians the faulty node is configured and its guardian armed like the others,
// then its engine is held in reset, and the testbench drives the faulty frames on its pads, so
// that its guardian decides what reaches the bus. The guardian sees no cycle start, opens no
// slot window and grants its startup window only after the listen timeout of idle bus, which
// the running cluster never leaves. No faulty frame may then reach the bus, and every good
// node must be in NORMAL_ACTIVE by the end of cycle 5, as without a fault.
task automatic test_forged_startup();
  localparam int LastForged = 16;
  realtime t0;
  realtime cycle0;
  realtime bound;
  int forged;
  int compared;
  int action_point;
  int on_bus;
  forged = 3;
  if (!$value$plusargs("action_point=%d", action_point)) action_point = 4;
  set_roles("cccc");
  for (int n = 0; n < nodes; n++) clk_ppb[n] = 0;
  setup_cluster(4, 300, action_point, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  if (!arm_guardians) crash_node(forged, CrashReset);
  for (int n = 0; n < nodes; n++) begin
    if (n == forged && !arm_guardians) continue;
    fork
      automatic int node = n;
      begin
        configure_node(node);
        set_poc_limits(node, 0, 0, 1, 0);
        ready_node(node);
      end
    join_none
  end
  wait fork;

  // Hold the faulty node's engine in reset behind its armed guardian
  if (arm_guardians) begin
    faulty[forged] = 1'b1;
    crashed[forged] = 1'b1;
    tx_block[forged] = 1'b1;
    rst_n[forged] = 1'b0;
    $display("%t node %0d: engine held in reset, its guardian armed", $realtime, forged);
  end
  for (int n = 0; n < 3; n++) begin
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  member_watch_hold[forged] = 1'b1;

  // Node 0 leads with its startup frame of cycle 0 in slot 1
  replay_cycle0(0, cycle0);
  t0 = cycle0 + real'(node_cfg[0].action_point) * 1000.0;
  bound = arm_guardians ? cycle0 + 6.0 * real'(cycle_ns(0)) :
      cycle0 + real'(LastForged + 6) * real'(cycle_ns(0));
  start_replay_checks(bound);
  $display("forged_startup: faulty node %0d sends up to cycle %0d, bound %0.1f us", forged,
           LastForged, replay_bound_ns / 1000.0);

  // Forge the faulty node's startup frames one count behind the leader's schedule
  for (int k = 1; k <= LastForged; k++) begin
    realtime at;
    at = t0 + real'(k) * real'(cycle_ns(0)) + real'(3 * node_cfg[0].slot_len) * 1000.0;
    if (arm_guardians) pad_startup_frame(forged, 4, k - 1, at);
    else replay_frame(forged, 1'b1, 4, k - 1, at, 4'b0111);
  end
  wait_until(replay_bound_ns + 3.0 * real'(cycle_ns(0)));

  // Only one cluster may run, whatever the faulty node sends
  compared = check_one_cluster(t0, $realtime);
  $display("forged_startup: %0d pairs of cycle counts compared in the reads of M", compared);
  on_bus = 0;
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.is_symbol || !f.header_crc_ok || f.start_ns < t0) continue;
    if (int'(f.header[11:6]) == node_cfg[forged].node_id) on_bus++;
  end
  $display("forged_startup: %0d faulty frames reached channel A", on_bus);
  if (arm_guardians && on_bus != 0) error("a faulty frame passed the armed guardian");
  if (replay_active_from[0].size() > 0)
    $display("forged_startup: node 0 in NORMAL_ACTIVE %0.2f cycles after its cycle 0 began",
             (replay_active_from[0][0] - cycle0) / real'(cycle_ns(0)));
  end_replay_checks("forged_startup", t0);

  // Behind the armed guardian the leader is never aborted, so it stays active from cycle 3 on
  if (arm_guardians) begin
    $display("forged_startup: node 0 entered NORMAL_ACTIVE %0d times", replay_active_from[0].size());
    if (replay_active_from[0].size() != 1)
      error("node 0 left NORMAL_ACTIVE behind the armed guardian of the faulty node");
    else if (replay_active_from[0][0] > cycle0 + 4.0 * real'(cycle_ns(0)) + real'(poll_ns))
      error("node 0 did not enter NORMAL_ACTIVE by the end of its cycle 3");
  end
endtask

// Drive a startup frame of node n on its own pads at an action point, so that its guardian
// passes it or not
task automatic pad_startup_frame(int n, int slot, int count, realtime at_ns);
  header_t h;
  byte unsigned payload[$];
  byte unsigned bytes[$];
  bit bits[$];
  realtime start;
  if (at_ns < $realtime)
    fail_now($sformatf("the faulty frame of slot %0d count %0d is due in the past", slot, count));
  #(at_ns - $realtime);
  h.sync = 1'b1;
  h.startup = 1'b1;
  h.null_frame = 1'b0;
  h.membership = 1'b0;
  h.slot_id = 11'(slot);
  h.cycle = 6'(count);
  h.length = 4;
  h.node_id = 6'(node_cfg[n].node_id);
  payload = {};
  for (int i = 0; i < 8; i++) payload.push_back(8'(16 * count + i));
  frame_byte_list(h, 64'h0, payload, bytes);
  frame_wire_bits(bytes, node_cfg[n].tss_len, bits);
  $display("%t faulty node %0d: startup frame slot %0d count %0d on its pads", $realtime, n, slot,
           count);
  start = $realtime;
  for (int ch = 0; ch < 2; ch++) begin
    inject_from[ch].push_back(start);
    inject_to[ch].push_back(start + real'(bits.size() + 2) * bit_ns(rate) + 1000.0);
  end
  babble_txd[n] = 2'b11;
  babble[n] = 1'b1;
  foreach (bits[i]) begin
    babble_txd[n] = {bits[i], bits[i]};
    #(start + real'(i + 1) * bit_ns(rate) - $realtime);
  end
  babble[n] = 1'b0;
  babble_txd[n] = 2'b11;
endtask

// Set the wakeup channel and a listen timeout, in CONFIG
task automatic set_wakeup_cfg(int n, int channel, int listen_mt);
  node_cfg[n].listen_timeout = listen_mt;
  host[n].write_ok(RegStartupCfg, startup_cfg_word(node_cfg[n]));
  host[n].write_ok(RegPocCfg, poc_cfg_word(node_cfg[n]) | (32'(channel & 1) << 16));
endtask

bit wakeup_unreadable;

// Issue WAKEUP and wait for the node to return to READY, returning the outcome (-1 when
// WAKEUP_STATUS cannot be read) and the time the node spent in WAKEUP
task automatic wakeup_and_wait(int n, output int result, output realtime spent_ns);
  logic [31:0] value;
  logic [1:0] resp;
  bit reached;
  realtime start;
  start = $realtime;
  host[n].poc_command(CmdWakeup);
  host[n].wait_poc_state(PocReady, 2000, reached);
  spent_ns = $realtime - start;
  if (!reached) error($sformatf("node %0d: WAKEUP did not return to READY", n));
  host[n].read(RegWakeupStatus, value, resp);
  result = resp == 2'b00 ? int'(value[1:0]) : -1;
  if (resp != 2'b00) wakeup_unreadable = 1'b1;
endtask

// Read the received-pattern flags, -1 when WAKEUP_STATUS cannot be read
task automatic wakeup_flags(int n, output int flags);
  logic [31:0] value;
  logic [1:0] resp;
  host[n].read(RegWakeupStatus, value, resp);
  flags = resp == 2'b00 ? int'(value[9:8]) : -1;
  if (resp != 2'b00) wakeup_unreadable = 1'b1;
endtask

function automatic void require_wakeup_register();
  if (wakeup_unreadable) error("WAKEUP_STATUS cannot be read, so the outcomes were not checked");
endfunction

// Configure nodes and move them to READY without running them
task automatic ready_nodes(int count, int listen_mt);
  for (int n = 0; n < count; n++) begin
    fork
      automatic int node = n;
      begin
        bit reached;
        configure_node(node);
        set_wakeup_cfg(node, 0, listen_mt);
        host[node].poc_command(CmdReady);
        host[node].wait_poc_state(PocReady, 100, reached);
        if (!reached) error($sformatf("node %0d: not READY", node));
      end
    join_none
  end
  wait fork;
endtask

// Count the wakeup symbols on a channel's wire after a time
function automatic int wire_wus(int ch, realtime from_ns);
  int count;
  count = 0;
  foreach (wire_frames[ch][i])
  if (wire_frames[ch][i].start_ns >= from_ns && wire_frames[ch][i].is_symbol &&
      wire_frames[ch][i].low_bits >= 50 && wire_frames[ch][i].low_bits <= 70)
    count++;
  return count;
endfunction

// One node wakes channel A, and the sleeping nodes see and flag the pattern
task automatic test_wakeup_sleeping();
  realtime start;
  realtime spent;
  int result;
  int flags;
  wakeup_unreadable = 1'b0;
  set_roles("cccp");
  setup_cluster(4, 300, 4, 1'b0);
  watchdog_cycles = longint'(100) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  ready_nodes(nodes, 20);
  start = $realtime;
  wakeup_and_wait(0, result, spent);
  #(5000.0);
  $display("wakeup_sleeping: outcome %0d after %0.1f us, %0d WUS on A and %0d on B", result,
           spent / 1000.0, wire_wus(0, start), wire_wus(1, start));
  if (result >= 0 && result != 1)
    error($sformatf("node 0: WAKEUP outcome %0d, expected 1 (sent)", result));
  if (spent < 480.0 * bit_ns(rate)) error("WAKEUP ended before the pattern could be sent");
  if (wire_wus(0, start) != 2) error("the wakeup pattern on channel A is not two WUS");
  if (wire_wus(1, start) != 0) error("a WUS appeared on channel B");
  for (int n = 0; n < nodes; n++) begin
    wakeup_flags(n, flags);
    if (flags < 0) continue;
    if (n == 0 && flags != 0)
      error($sformatf("node 0 flags its own pattern, flags %0d", flags));
    if (n != 0 && flags != 1)
      error($sformatf("node %0d: flags %0d, expected the pattern flagged on A only", n, flags));
  end
  require_wakeup_register();
endtask

// A wakeup into running traffic is refused and sends nothing
task automatic test_wakeup_traffic();
  realtime all_at;
  realtime start;
  realtime spent;
  int result;
  wakeup_unreadable = 1'b0;
  set_roles("cccp");
  setup_cluster(4, 300, 4, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      configure_node(node);
    join_none
  end
  wait fork;
  faulty[3] = 1'b1;
  set_wakeup_cfg(3, 0, 400);
  for (int n = 0; n < 3; n++) begin
    fork
      automatic int node = n;
      begin
        ready_node(node);
        run_node(node);
      end
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  member_watch_hold[3] = 1'b1;
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  host[3].poc_command(CmdReady);
  #(2.0 * real'(cycle_ns(0)));
  start = $realtime;
  wakeup_and_wait(3, result, spent);
  #(3.0 * real'(cycle_ns(0)));
  end_membership_test();
  $display("wakeup_traffic: outcome %0d after %0.1f us, %0d WUS on A", result, spent / 1000.0,
           wire_wus(0, start));
  if (result >= 0 && result != 2)
    error($sformatf("node 3: WAKEUP outcome %0d, expected 2 (traffic)", result));
  if (spent > 0.5 * real'(cycle_ns(0)))
    error("WAKEUP into traffic lasted longer than the gap between frames");
  if (wire_wus(0, start) != 0) error("a WUS was sent into running traffic");
  for (int n = 0; n < 3; n++)
    if (passive_entries[n] != 0) error($sformatf("node %0d went passive", n));
  require_wakeup_register();
endtask

// A second node wakes the channel in the high phase of the first node's pattern. The first node
// sees the second low phase where the channel must be idle, reports a collision and leaves out
// its second WUS. The second node sees nothing of the first after that and reports sent.
task automatic test_wakeup_collision();
  realtime start;
  realtime pattern;
  realtime spent[2];
  int result[2];
  wakeup_unreadable = 1'b0;
  set_roles("cccp");
  setup_cluster(4, 300, 4, 1'b0);
  watchdog_cycles = longint'(100) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  ready_nodes(nodes, 2);
  start = $realtime;
  fork
    wakeup_and_wait(0, result[0], spent[0]);
    begin
      while (txen_fall[0][0].size() == 0) #(50.0);
      pattern = txen_fall[0][0][txen_fall[0][0].size()-1];
      #(pattern + 80.0 * bit_ns(rate) - $realtime);
      wakeup_and_wait(1, result[1], spent[1]);
    end
  join
  #(5000.0);
  $display("wakeup_collision: outcomes %0d and %0d, %0d WUS on A", result[0], result[1],
           wire_wus(0, start));
  if (result[0] >= 0 && result[0] != 3)
    error($sformatf("node 0: WAKEUP outcome %0d, expected 3 (collision)", result[0]));
  if (result[1] >= 0 && result[1] != 1)
    error($sformatf("node 1: WAKEUP outcome %0d, expected 1 (sent)", result[1]));
  if (wire_wus(0, start) != 3) error("expected one WUS of node 0 and two of node 1 on channel A");
  require_wakeup_register();
endtask

// Model finding 2. The testbench plays the faulty coldstart node of slot 3 and hides its frames
// from chosen receivers. Its startup frame in cycle 1 reaches only the leader, node 0, which
// aborts. In cycle 2 every node hears it, in cycle 3 only the plain node 3 does, so the joiner,
// node 1, fails JOIN while node 3 counts two senders in both of its check cycles. Every good
// node must still reach normal operation, and no node may be active alone.
task automatic test_lone_plain();
  realtime t0;
  realtime cycle0;
  realtime quiet_from;
  int forged;
  bit all_active;
  int active;
  forged = 2;
  set_roles("ccpp");
  role[forged] = RoleColdstart;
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
        set_poc_limits(node, 0, 0, 1, 0);
        ready_node(node);
      end
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) begin
    if (n == forged) continue;
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();

  replay_cycle0(0, cycle0);
  t0 = cycle0 + real'(node_cfg[0].action_point) * 1000.0;

  // Faulty startup frames in slot 3 of cycles 1 to 3, each hidden from some receivers
  for (int k = 1; k <= 3; k++) begin
    header_t h;
    byte unsigned payload[$];
    realtime at;
    bit [3:0] hidden;
    hidden = k == 1 ? 4'b1010 : (k == 2 ? 4'b0000 : 4'b0010);
    at = t0 + real'(k) * real'(cycle_ns(0)) + real'(2 * node_cfg[0].slot_len) * 1000.0;
    if (at - 2000.0 > $realtime) #(at - 2000.0 - $realtime);
    for (int n = 0; n < nodes; n++) begin
      if (!hidden[n]) continue;
      rx_force[n][0] = 2'd2;
      rx_force[n][1] = 2'd2;
    end
    #(at - $realtime);
    h.sync = 1'b1;
    h.startup = 1'b1;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = 3;
    h.cycle = k;
    h.length = 4;
    h.node_id = node_cfg[forged].node_id;
    payload = {};
    for (int i = 0; i < 8; i++) payload.push_back(8'(16 * k + i));
    fork
      inject_frame(0, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
      inject_frame(1, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
    join
    #(3000.0);
    for (int n = 0; n < nodes; n++) begin
      rx_force[n][0] = 2'd0;
      rx_force[n][1] = 2'd0;
    end
  end

  // The faulty node is silent from now on, and every good node must reach normal operation
  quiet_from = $realtime;
  all_active = 1'b0;
  while (!all_active && $realtime - quiet_from < 30.0 * real'(cycle_ns(0))) begin
    #(real'(cycle_ns(0)));
    all_active = 1'b1;
    active = 0;
    for (int n = 0; n < nodes; n++) begin
      if (n == forged) continue;
      if (last_state[n] == PocNormalActive) active++;
      else all_active = 1'b0;
    end
    if (!all_active && active > 0 && $realtime - quiet_from > 10.0 * real'(cycle_ns(0)))
      $display("%t %0d good nodes active while the others are not", $realtime, active);
  end
  end_membership_test();
  for (int n = 0; n < nodes; n++)
    if (n != forged) $display("lone_plain: node %0d ends in %s", n, last_state[n].name());
  if (!all_active)
    error("the good nodes did not all reach normal operation within 30 cycles of the fault");
endtask

localparam logic [15:0] RegMemberSlot = 16'h012C;

// Give every node ID of the cluster its key slot in the membership slot table and check every
// other ID in no slot, then read one entry back. A refused write is an error, and the test goes
// on so that a design without the table also shows the membership it computes.
task automatic write_member_slots(int n);
  logic [31:0] word;
  logic [31:0] back;
  logic [1:0] resp;
  int refused;
  refused = 0;
  for (int id = 0; id < 64; id++) begin
    int slot;
    slot = 0;
    for (int m = 0; m < nodes; m++) if (node_cfg[m].node_id == id) slot = node_cfg[m].key_slot;
    word = (32'(id) << 16) | (32'h1 << 15) | 32'(slot);
    host[n].write(RegMemberSlot, word, resp);
    if (resp != 2'b00) refused++;
  end
  word = (32'(node_cfg[0].node_id) << 16) | (32'h1 << 15) | 32'(node_cfg[0].key_slot);
  host[n].write(RegMemberSlot, word, resp);
  host[n].read(RegMemberSlot, back, resp);
  if (refused != 0 || resp != 2'b00 || back !== word)
    error($sformatf("node %0d: MEMBER_SLOT refused %0d writes, reads %08h, expected %08h", n,
                    refused, back, word));
endtask

// Drive one frame with a membership vector onto one channel of the star
task automatic inject_vector_frame(int ch, header_t h, logic [63:0] vector,
                                   byte unsigned payload[$]);
  byte unsigned bytes[$];
  bit bits[$];
  realtime start;
  frame_byte_list(h, vector, payload, bytes);
  frame_wire_bits(bytes, node_cfg[0].tss_len, bits);
  start = $realtime;
  inject_from[ch].push_back(start);
  inject_to[ch].push_back(start + real'(bits.size() + 2) * bit_ns(rate) + 1000.0);
  foreach (bits[i]) begin
    inject[ch] = bits[i];
    #(start + real'(i + 1) * bit_ns(rate) - $realtime);
  end
  inject[ch] = 1'b1;
endtask

// Bring up a cluster at nominal rates, with the membership slot table in every node when asked,
// all but the node held in reset. Node n sends in slot n + 1.
task automatic member_table_cluster(string roles, int held, int recovery, bit with_table);
  set_roles(roles);
  for (int n = 0; n < nodes; n++) clk_ppb[n] = 0;
  setup_cluster(4, 300, 4, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  if (held >= 0) crash_node(held, CrashReset);
  for (int n = 0; n < nodes; n++) begin
    if (n == held) continue;
    fork
      automatic int node = n;
      begin
        configure_node(node);
        if (with_table) write_member_slots(node);
        set_poc_limits(node, 3, 0, 2, recovery);
        ready_node(node);
      end
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) begin
    if (n == held) continue;
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  if (held >= 0) member_watch_hold[held] = 1'b1;
endtask

// Hold the receivers of node n idle over one static slot, with slot 1 of that cycle sending at
// ap_ns. The edges keep 1 us from the slot boundaries, inside the precision.
task automatic deafen_slot(int n, int slot, realtime ap_ns);
  realtime from;
  from = ap_ns + real'((slot - 1) * node_cfg[0].slot_len - node_cfg[0].action_point) * 1000.0 +
      1000.0;
  fork
    begin
      #(from - $realtime);
      rx_force[n][0] = 2'd2;
      rx_force[n][1] = 2'd2;
      #(real'(node_cfg[0].slot_len) * 1000.0 - 2000.0);
      rx_force[n][0] = 2'd0;
      rx_force[n][1] = 2'd0;
    end
  join_none
endtask

// Read the POC state of every live node and return the nodes in NORMAL_ACTIVE
task automatic active_nodes(output bit [MaxNodes-1:0] active);
  active = '0;
  for (int n = 0; n < nodes; n++) begin
    poc_state_e state;
    bit running;
    if (crashed[n]) continue;
    host[n].poc_state(state, running);
    active[n] = state == PocNormalActive;
  end
endtask

// A faulty node in slot 1 sends valid frames under a foreign node ID: in odd cycles an ID that
// no node has, with a vector that holds it, and in even cycles the ID of node 1, with a vector
// that leaves out node 2. Node 1 sends later in the cycle, so without the table the faulty
// vector would be node 1's vote and M would lose node 2, and the absent ID would enter M.
// With the table neither frame counts, and every good node holds M = {nodes 1, 2, 3}.
task automatic test_member_foreign_id();
  localparam int ForeignId = 9;
  localparam int FirstForged = 12;
  localparam int LastForged = 23;
  realtime cycle0;
  realtime t0;
  realtime end_ns;
  logic [63:0] want;
  int checked;
  int forged;
  forged = 0;
  member_table_cluster("cccc", forged, 0, 1'b1);
  replay_cycle0(1, cycle0);
  t0 = cycle0 + real'(node_cfg[0].action_point) * 1000.0;
  want = '0;
  for (int n = 1; n < nodes; n++) want[node_cfg[n].node_id] = 1'b1;

  // Send the faulty frames at the action point of slot 1
  for (int k = FirstForged; k <= LastForged; k++) begin
    header_t h;
    logic [63:0] vector;
    byte unsigned payload[$];
    realtime at;
    at = t0 + real'(k) * real'(cycle_ns(0));
    h.sync = 1'b0;
    h.startup = 1'b0;
    h.null_frame = 1'b0;
    h.membership = 1'b1;
    h.slot_id = 11'd1;
    h.cycle = 6'(k % 64);
    h.length = 4;
    vector = want;
    if (k % 2 == 1) begin
      h.node_id = 6'(ForeignId);
      vector[ForeignId] = 1'b1;
    end else begin
      h.node_id = 6'(node_cfg[1].node_id);
      vector[node_cfg[2].node_id] = 1'b0;
    end
    payload = {};
    for (int i = 0; i < 8; i++) payload.push_back(8'(16 * k + i));
    #(at - $realtime);
    $display("%t faulty node %0d: slot 1 cycle %0d with node ID %0d, vector %h", $realtime,
             forged, k, h.node_id, vector);
    fork
      inject_vector_frame(0, h, vector, payload);
      inject_vector_frame(1, h, vector, payload);
    join
  end
  #(3.0 * real'(cycle_ns(0)));
  end_ns = $realtime;
  end_membership_test();

  // Every read of an active good node from cycle 10 on holds the good nodes and nothing else
  checked = 0;
  for (int n = 1; n < nodes; n++) begin
    foreach (member_reads[n][i]) begin
      member_read_t r;
      r = member_reads[n][i];
      if (!r.has_members || r.state != PocNormalActive) continue;
      if (r.at_ns < t0 + real'(FirstForged - 2) * real'(cycle_ns(0)) || r.at_ns > end_ns) continue;
      checked++;
      if (r.members !== want)
        error($sformatf("node %0d: M of cycle %0d is %h, expected %h", n, r.cycle, r.members,
                        want));
    end
  end
  $display("member_foreign_id: %0d reads of M checked", checked);
  require_member_registers();
  if (!members_unreadable && checked < 3 * (LastForged - FirstForged + 2))
    error("too few reads of M in NORMAL_ACTIVE");
endtask

// Three nodes, one crashes, and M of the survivors becomes empty. When the two then lose
// each other for one cycle, neither may stay active alone: accepted 1 against rejected 1
// sends both passive. Passive recovery then restarts them, and they form one cluster again.
task automatic test_member_three_lost();
  realtime all_at;
  realtime ap;
  bit [MaxNodes-1:0] active;
  int cycle;
  int victim;
  victim = 2;
  member_table_cluster("ccc", -1, 2, 1'b0);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  #(4.0 * real'(cycle_ns(0)));

  // Crash the victim after its own slot
  next_slot1(ap, cycle);
  #(ap + real'(3 * node_cfg[0].slot_len) * 1000.0 - $realtime);
  member_watch_hold[victim] = 1'b1;
  crash_node(victim, CrashReset);
  #(6.0 * real'(cycle_ns(0)));

  // Let nodes 0 and 1 miss each other's frame in one cycle, once M is empty
  next_slot1(ap, cycle);
  $display("%t M of node 0 before the loss: %h", $realtime,
           member_reads[0].size() ? member_reads[0][member_reads[0].size()-1].members : '0);
  ap += real'(cycle_ns(0));
  $display("%t nodes 0 and 1 miss each other in cycle %0d", $realtime, (cycle + 1) % 64);
  deafen_slot(0, 2, ap);
  deafen_slot(1, 1, ap);

  // Neither may be active alone after that cycle end
  #(ap + 1.5 * real'(cycle_ns(0)) - $realtime);
  active_nodes(active);
  $display("%t after the loss: node 0 %s, node 1 %s", $realtime, active[0] ? "active" : "not active",
           active[1] ? "active" : "not active");
  if (active[0] && active[1]) error("both survivors stay active after losing each other");
  #(real'(cycle_ns(0)));
  active_nodes(active);
  if (active[0] && active[1]) error("both survivors active again while silent to each other");

  // Passive recovery brings both back into one cluster
  begin
    realtime start;
    start = $realtime;
    do begin
      #(real'(cycle_ns(0)));
      active_nodes(active);
    end while (!(active[0] && active[1]) && $realtime - start < 40.0 * real'(cycle_ns(0)));
    if (!(active[0] && active[1])) error("the survivors did not return to NORMAL_ACTIVE");
  end
  #(3.0 * real'(cycle_ns(0)));
  end_membership_test();
  for (int n = 0; n < 2; n++)
    $display("member_three_lost: node %0d entered NORMAL_PASSIVE %0d times", n, passive_entries[n]);
  if (passive_entries[0] == 0 || passive_entries[1] == 0)
    error("a survivor never went passive after the loss");
  require_member_registers();
endtask

// Four nodes 0 to 3, node 3 standing for x. In cycle k - 2 nodes 0, 1 and 2 each miss one of
// the others in a ring (0 misses 2, 1 misses 0, 2 misses 1), and in cycle k - 1 nobody hears
// node 3, itself included. The votes of cycle k - 1 then leave M(k - 1) = {3} while nodes 0,
// 1 and 2 voted. In cycles k and k + 1 the cluster splits into {0, 1} and {2, 3}. Accepted 2
// against rejected 2 must send every node passive, so that no two halves stay active.
task automatic test_member_split_single();
  realtime all_at;
  realtime ap;
  bit [MaxNodes-1:0] active;
  logic [63:0] single;
  int cycle;
  int single_reads;
  member_table_cluster("cccc", -1, 2, 1'b0);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  #(6.0 * real'(cycle_ns(0)));
  next_slot1(ap, cycle);
  ap += real'(cycle_ns(0));
  $display("%t ring of misses in cycle %0d, node 3 unheard in %0d, split in %0d and %0d",
           $realtime, (cycle + 1) % 64, (cycle + 2) % 64, (cycle + 3) % 64, (cycle + 4) % 64);

  // Cycle k - 2: the ring
  deafen_slot(0, 3, ap);
  deafen_slot(1, 1, ap);
  deafen_slot(2, 2, ap);

  // Cycle k - 1: node 3 unheard
  ap += real'(cycle_ns(0));
  for (int n = 0; n < nodes; n++) deafen_slot(n, 4, ap);

  // Cycles k and k + 1: the split
  for (int c = 0; c < 2; c++) begin
    ap += real'(cycle_ns(0));
    for (int n = 0; n < 2; n++) begin
      deafen_slot(n, 3, ap);
      deafen_slot(n, 4, ap);
    end
    for (int n = 2; n < 4; n++) begin
      deafen_slot(n, 1, ap);
      deafen_slot(n, 2, ap);
    end
  end

  // After the cycle ends of k and k + 1, no half may be active beside the other
  for (int c = 0; c < 2; c++) begin
    #(ap + (real'(c) + 0.5) * real'(cycle_ns(0)) - $realtime);
    active_nodes(active);
    $display("%t active nodes %b", $realtime, active[3:0]);
    if ((active[0] || active[1]) && (active[2] || active[3]))
      error($sformatf("both halves of the split stay active, active nodes %b", active[3:0]));
  end
  #(3.0 * real'(cycle_ns(0)));
  end_membership_test();

  // M(k - 1) must have been node 3 alone at every node, read early in cycle k
  single = '0;
  single[node_cfg[3].node_id] = 1'b1;
  single_reads = 0;
  for (int n = 0; n < nodes; n++) begin
    foreach (member_reads[n][i]) begin
      if (member_reads[n][i].cycle == (cycle + 2) % 64 && member_reads[n][i].has_members &&
          member_reads[n][i].at_ns > all_at) begin
        single_reads++;
        if (member_reads[n][i].members !== single)
          error($sformatf("node %0d: M(k - 1) is %h, the case needs %h", n,
                          member_reads[n][i].members, single));
      end
    end
  end
  $display("member_split_single: %0d reads of M(k - 1)", single_reads);
  require_member_registers();
  if (!members_unreadable && single_reads < 4) error("M(k - 1) was not read at every node");
  for (int n = 0; n < nodes; n++)
    $display("member_split_single: node %0d entered NORMAL_PASSIVE %0d times", n,
             passive_entries[n]);
endtask
