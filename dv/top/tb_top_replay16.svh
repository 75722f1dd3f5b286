// Startup replay of a faulty plain node with two windows a cycle

localparam int F16Forged = 3;
localparam int F16Recovery = 2;

int f16_pad_passed;

// Configure the cluster of the replay. Unarmed, the faulty node is held in reset and the
// testbench sends on the star. Armed, the faulty node is configured and armed like the others,
// then its engine is held in reset, so that its guardian decides what its pads put on the bus.
task automatic finding16_cluster();
  int action_point;
  if (!$value$plusargs("action_point=%d", action_point)) action_point = 4;
  set_roles("cccp");
  for (int n = 0; n < nodes; n++) clk_ppb[n] = 0;
  setup_cluster(4, 300, action_point, 1'b0);
  foreach (model.buffers[n]) foreach (model.buffers[n][i]) model.buffers[n][i].continuous = 1'b1;
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
  quick_bring_up = 1'b1;
  power_up();
  if (!arm_guardians) crash_node(F16Forged, CrashReset);
  for (int n = 0; n < nodes; n++) begin
    if (n == F16Forged && !arm_guardians) continue;
    fork
      automatic int node = n;
      begin
        configure_node(node);
        set_poc_limits(node, 0, 0, 1, F16Recovery);
        ready_node(node);
      end
    join_none
  end
  wait fork;

  // Hold the faulty engine in reset behind its armed guardian
  if (arm_guardians) begin
    faulty[F16Forged] = 1'b1;
    crashed[F16Forged] = 1'b1;
    tx_block[F16Forged] = 1'b1;
    rst_n[F16Forged] = 1'b0;
    $display("%t node %0d: engine held in reset, its guardian armed", $realtime, F16Forged);
  end
endtask

// Hold the receivers of the good nodes outside heard_by idle, or release them
function automatic void f16_deafen(bit [MaxNodes-1:0] heard_by, bit on);
  for (int n = 0; n < nodes; n++) begin
    if (n == F16Forged || heard_by[n]) continue;
    rx_force[n][0] = on ? 2'd2 : 2'd0;
    rx_force[n][1] = on ? 2'd2 : 2'd0;
  end
endfunction

// Drive bits on the faulty node's pads, and count the bits that its guardian let through
task automatic f16_pad_bits(bit bits[$]);
  realtime start;
  start = $realtime;
  f16_pad_passed = 0;
  for (int ch = 0; ch < 2; ch++) begin
    inject_from[ch].push_back(start);
    inject_to[ch].push_back(start + real'(bits.size() + 2) * bit_ns(rate) + 1000.0);
  end
  babble_txd[F16Forged] = 2'b11;
  babble[F16Forged] = 1'b1;
  foreach (bits[i]) begin
    babble_txd[F16Forged] = {bits[i], bits[i]};
    #(0.5 * bit_ns(rate));
    if (bgen_n_all[F16Forged] != 2'b11) f16_pad_passed++;
    #(start + real'(i + 1) * bit_ns(rate) - $realtime);
  end
  babble[F16Forged] = 1'b0;
  babble_txd[F16Forged] = 2'b11;
endtask

// Send the faulty CAS to the good nodes in heard_by
task automatic f16_cas(realtime at_ns, bit [MaxNodes-1:0] heard_by);
  bit bits[$];
  wait_until(at_ns - 2000.0);
  f16_deafen(heard_by, 1'b1);
  wait_until(at_ns);
  if (!arm_guardians) begin
    replay_cas(F16Forged);
  end else begin
    $display("%t faulty node %0d: CAS on its pads", $realtime, F16Forged);
    for (int i = 0; i < 30; i++) bits.push_back(1'b0);
    f16_pad_bits(bits);
    $display("%t faulty node %0d: its guardian let %0d of 30 CAS bits through", $realtime,
             F16Forged, f16_pad_passed);
    if (f16_pad_passed >= 26)
      error("the armed guardian let a whole CAS through after its startup window closed");
  end
  #(3000.0);
  f16_deafen(heard_by, 1'b0);
endtask

// Send a faulty frame at an action point to the good nodes in heard_by. Unarmed, a frame that
// collides with a good node's frame is played as a low burst in the header of that frame at
// the receivers that hear the faulty node, because a frame on the star would reach every node.
task automatic f16_frame(bit startup, int slot, int count, realtime at_ns,
                         bit [MaxNodes-1:0] heard_by, bit collides);
  header_t h;
  byte unsigned payload[$];
  byte unsigned bytes[$];
  bit bits[$];
  if (!arm_guardians && !collides) begin
    replay_frame(F16Forged, startup, slot, count, at_ns, heard_by);
    return;
  end
  if (at_ns - 2000.0 < $realtime)
    fail_now($sformatf("the faulty frame of slot %0d count %0d is due in the past", slot, count));

  // Collide locally at the chosen receivers
  if (!arm_guardians) begin
    wait_until(at_ns + 3000.0);
    $display("%t faulty node %0d: plain frame slot %0d count %0d collides in slot %0d at node 0",
             $realtime, F16Forged, slot, count, slot - 1);
    for (int n = 0; n < nodes; n++) begin
      if (!heard_by[n] || n == F16Forged) continue;
      rx_force[n][0] = 2'd1;
      rx_force[n][1] = 2'd1;
    end
    #(2000.0);
    for (int n = 0; n < nodes; n++) begin
      if (!heard_by[n] || n == F16Forged) continue;
      rx_force[n][0] = 2'd0;
      rx_force[n][1] = 2'd0;
    end
    return;
  end

  // Drive the frame on the pads behind the guardian
  h.sync = startup;
  h.startup = startup;
  h.null_frame = 1'b0;
  h.membership = 1'b0;
  h.slot_id = 11'(slot);
  h.cycle = 6'(count);
  h.length = 4;
  h.node_id = 6'(node_cfg[F16Forged].node_id);
  payload = {};
  for (int i = 0; i < 8; i++) payload.push_back(8'(16 * count + i));
  frame_byte_list(h, 64'h0, payload, bytes);
  frame_wire_bits(bytes, node_cfg[F16Forged].tss_len, bits);
  wait_until(at_ns - 2000.0);
  if (!collides) f16_deafen(heard_by, 1'b1);
  wait_until(at_ns);
  $display("%t faulty node %0d: %s frame slot %0d count %0d on its pads", $realtime, F16Forged,
           startup ? "startup" : "plain", slot, count);
  f16_pad_bits(bits);
  $display("%t faulty node %0d: its guardian let %0d of %0d bits through", $realtime, F16Forged,
           f16_pad_passed, bits.size());
  if (f16_pad_passed != 0)
    error($sformatf("the armed guardian let the frame of slot %0d count %0d through", slot, count));
  #(3000.0);
  if (!collides) f16_deafen(heard_by, 1'b0);
endtask

// Return the first good node whose startup frame of cycle 0 in its key slot is on channel A
// after from_ns, with the start of that cycle, or -1
function automatic int f16_leader(realtime from_ns, output realtime cycle0_ns);
  cycle0_ns = -1;
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.start_ns < from_ns || f.is_symbol || !f.header_crc_ok || !f.header[38]) continue;
    if (f.header[24:19] != 0) continue;
    for (int n = 0; n < nodes; n++) begin
      if (n == F16Forged || int'(f.header[11:6]) != node_cfg[n].node_id) continue;
      if (int'(f.header[35:25]) != node_cfg[n].key_slot) continue;
      cycle0_ns = f.start_ns - real'((node_cfg[n].key_slot - 1) * node_cfg[0].slot_len +
                                     node_cfg[0].action_point) * 1000.0;
      return n;
    end
  end
  return -1;
endfunction

// Check that node n entered NORMAL_ACTIVE once per expected interval, each entry within its
// poll of the expected time, and left it within its poll of each expected exit
function automatic void f16_check_active(int n, realtime from_ns[$], realtime to_ns[$]);
  real late;
  late = 2.0 * real'(poll_ns) + 2000.0;
  $display("finding16: node %0d entered NORMAL_ACTIVE %0d times, the rules give %0d", n,
           replay_active_from[n].size(), from_ns.size());
  if (replay_active_from[n].size() != from_ns.size()) begin
    error($sformatf("node %0d entered NORMAL_ACTIVE %0d times, the rules give %0d", n,
                    replay_active_from[n].size(), from_ns.size()));
    return;
  end
  foreach (from_ns[k]) begin
    realtime seen_to;
    seen_to = k < replay_active_to[n].size() ? replay_active_to[n][k] : -1;
    $display("finding16: node %0d active from %0.1f us (rules %0.1f us) to %0.1f us (rules %0.1f us)",
             n, replay_active_from[n][k] / 1000.0, from_ns[k] / 1000.0, seen_to / 1000.0,
             to_ns[k] / 1000.0);
    if (replay_active_from[n][k] < from_ns[k] || replay_active_from[n][k] > from_ns[k] + late)
      error($sformatf("node %0d entered NORMAL_ACTIVE at %0.1f us, the rules give %0.1f us", n,
                      replay_active_from[n][k] / 1000.0, from_ns[k] / 1000.0));
    if (to_ns[k] < 0) continue;
    if (seen_to < to_ns[k] || seen_to > to_ns[k] + late)
      error($sformatf("node %0d left NORMAL_ACTIVE at %0.1f us, the rules give %0.1f us", n,
                      seen_to / 1000.0, to_ns[k] / 1000.0));
  end
endfunction

// Model finding 16. Coldstart nodes 0 to 2 are run together, and the testbench plays the faulty
// plain node 3 of slot 4. Its CAS reaches nodes 0 and 1 one slot before the listen timeout of
// node 2 ends, so node 2 leads. Node 1 integrates on node 2's pair of cycles 0 and 1. Node 0
// alone hears the faulty startup frames in slot 4, with the counts 2 and 3 in the leader's
// cycles 0 and 1, and the faulty frame in slot 3 of cycles 1 to 3 that collides with node 2's
// frame there. Node 0 thus drops node 2's frame for the faulty one, integrates on the faulty
// pair two counts ahead, and in JOIN counts the faulty startup frames (counts 4 and 5) against
// node 1's frames, which passes. Nodes 1 and 2 count each other against node 0. All three enter
// NORMAL_ACTIVE at the NIT of cycle 3, node 0 two cycle counts ahead. From cycle 4 the faulty
// node is silent, and node 0 hears no valid frame, so active recovery returns it to LISTEN at
// the cycle end of cycle 5. It keeps node 1's startup frame of cycle 6, pairs it in cycle 7,
// joins in cycles 8 and 9 and is active from the NIT of cycle 9. M stays empty until node 0's
// startup frames of cycle 8 are voted on in cycle 9, is {node 0} for cycles 9 and 10 and holds
// the three good nodes from cycle 11 on.
//
// With +arm_guardians the faulty node sends the same on its pads behind its armed guardian,
// with its engine in reset. Its startup window is open when the CAS starts, and the CAS on the
// line closes it, so the CAS is cut within a few bits, and nothing opens after it. The cut CAS
// also closes the startup windows of the guardians of nodes 0 and 1, so node 2 leads whether or
// not their engines take it for a frame start. The test accepts any leader. No faulty frame may
// reach the bus, and every good node must be in NORMAL_ACTIVE from the NIT of the leader's
// cycle 3 on, on one cycle count.
task automatic test_finding16();
  localparam int Leader = 2;
  realtime run_at;
  realtime cycle0;
  realtime cycle;
  realtime slot_ns;
  realtime ap_ns;
  realtime static_ns;
  realtime precise;
  int sent_before[3];
  int leader;
  int frames[2];
  int compared;
  int cas;
  logic [63:0] all_good;
  logic [63:0] first_only;
  realtime from_ns[$];
  realtime to_ns[$];
  finding16_cluster();
  $display("finding16: faulty plain node %0d, %s", F16Forged,
           arm_guardians ? "behind its armed guardian" : "on the star");
  cycle = real'(cycle_ns(0));
  slot_ns = real'(node_cfg[0].slot_len) * 1000.0;
  ap_ns = real'(node_cfg[0].action_point) * 1000.0;
  static_ns = real'(node_cfg[0].static_slots) * slot_ns;
  all_good = '0;
  for (int n = 0; n < 3; n++) all_good[node_cfg[n].node_id] = 1'b1;
  first_only = '0;
  first_only[node_cfg[0].node_id] = 1'b1;

  // Run the coldstart nodes together
  for (int n = 0; n < 3; n++) sent_before[n] = txen_fall[n][0].size();
  run_at = $realtime;
  for (int n = 0; n < 3; n++) begin
    fork
      automatic int node = n;
      run_node(node);
    join_none
  end
  wait fork;
  start_services();
  start_member_watch();
  member_watch_hold[F16Forged] = 1'b1;

  // Faulty CAS to nodes 0 and 1, one slot before the listen timeout of node 2 ends
  f16_cas(run_at + real'(node_cfg[Leader].listen_timeout) * 1000.0 - slot_ns, 4'b0011);

  // Take cycle 0 from the first CAS of a good node
  begin
    bit sent;
    sent = 1'b0;
    while (!sent && $realtime < run_at + 4.0 * cycle) begin
      #(100.0);
      for (int n = 0; n < 3; n++) if (txen_fall[n][0].size() > sent_before[n]) sent = 1'b1;
    end
    if (!sent) fail_now("no good node sent a CAS");
  end
  cycle0 = $realtime - 100.0 + 48.0 * bit_ns(rate);
  #(5000.0);
  for (int n = 0; n < 3; n++)
    if (txen_fall[n][0].size() > sent_before[n])
      $display("%t node %0d sent a CAS at %0.3f us", $realtime, n, txen_fall[n][0][sent_before[n]] / 1000.0);
  if (!arm_guardians)
    for (int n = 0; n < 3; n++)
      if ((txen_fall[n][0].size() > sent_before[n]) != (n == Leader))
        fail_now($sformatf("node %0d %s a CAS, the rules give a CAS of node %0d alone", n,
                           txen_fall[n][0].size() > sent_before[n] ? "sent" : "did not send", Leader));

  // Startup frame of count 2 in slot 4 of cycle 0 to node 0
  f16_frame(1'b1, 4, 2, cycle0 + 3.0 * slot_ns + ap_ns, 4'b0001, 1'b0);
  leader = f16_leader(run_at, precise);
  if (leader < 0) fail_now("no good node sent a startup frame of cycle 0");
  $display("%t node %0d leads, its cycle 0 starts at %0.3f us (%0.3f us from its CAS)", $realtime,
           leader, precise / 1000.0, (precise - cycle0) / 1000.0);
  if (!arm_guardians && leader != Leader)
    fail_now($sformatf("node %0d leads, the rules give node %0d", leader, Leader));
  if (magnitude(precise - cycle0) > 1000.0)
    error("the leader's cycle 0 is more than 1 us away from 48 bits after its CAS");
  cycle0 = precise;
  start_replay_checks(cycle0 + (arm_guardians ? 4.0 : 10.0) * cycle);
  replay_split_allowed = !arm_guardians;
  check_drivers = 1'b1;

  // Slot 3 collisions at node 0 and the startup frames of counts 3 to 5 in slot 4
  for (int k = 1; k <= 3; k++) begin
    realtime start;
    start = cycle0 + real'(k) * cycle;
    f16_frame(1'b0, 4, 0, start + 2.0 * slot_ns + ap_ns, 4'b0001, 1'b1);
    f16_frame(1'b1, 4, k + 2, start + 3.0 * slot_ns + ap_ns, 4'b0001, 1'b0);
  end
  $display("%t faulty node silent", $realtime);
  wait_until(cycle0 + 14.0 * cycle);
  replay_stop = 1'b1;
  #(real'(3 * poll_ns));
  end_membership_test();

  // NORMAL_ACTIVE at the NIT of cycle 3, and node 0 back from the NIT of cycle 9
  for (int n = 0; n < 3; n++) begin
    from_ns = {cycle0 + 3.0 * cycle + static_ns};
    to_ns = {-1.0};
    if (n == 0 && !arm_guardians) begin
      to_ns = {cycle0 + 5.0 * cycle + static_ns + 32.0 * 12.5};
      from_ns.push_back(cycle0 + 9.0 * cycle + static_ns);
      to_ns.push_back(-1.0);
    end
    f16_check_active(n, from_ns, to_ns);
    $display("finding16: node %0d entered NORMAL_PASSIVE %0d times", n, passive_entries[n]);
    if (passive_entries[n] != 0) error($sformatf("node %0d went passive", n));
  end

  // Node 0 two cycle counts ahead of nodes 1 and 2 while it is active on the faulty schedule
  if (!arm_guardians) begin
    int seen;
    seen = 0;
    foreach (replay_split_log[i]) begin
      replay_split_t s;
      s = replay_split_log[i];
      $display("finding16: split at %0.1f us, node %0d is %0d MT from node %0d", s.at_ns / 1000.0,
               s.first, s.diff_mt, s.second);
      if (s.first == 0 && s.second != 0 && s.diff_mt >= 2 * node_cfg[0].cycle_len - ReplaySlackMt &&
          s.diff_mt <= 2 * node_cfg[0].cycle_len + ReplaySlackMt &&
          s.at_ns > cycle0 + 3.0 * cycle + static_ns &&
          s.at_ns < cycle0 + 5.0 * cycle + static_ns + 3.0 * real'(poll_ns) + 5000.0)
        seen++;
      else error("a split other than node 0 two cycle counts ahead while it runs the faulty schedule");
    end
    $display("finding16: %0d samples show node 0 two cycle counts ahead, as the rules give", seen);
    if (seen == 0) error("no sample shows the split into two cycle counts that the rules give");
  end

  // Off-schedule frames only between node 0 and the others in cycles 4 and 5
  check_frames_on_schedule(cycle0, frames);
  $display("finding16: %0d frames on channel A and %0d on channel B compared with the schedule of an active node",
           frames[0], frames[1]);
  if (frames[0] == 0 || frames[1] == 0) error("no frame was compared with the schedule of an active node");
  if (!arm_guardians) begin
    int ahead;
    int behind;
    ahead = 0;
    behind = 0;
    foreach (replay_off_schedule_log[i]) begin
      replay_split_t s;
      s = replay_off_schedule_log[i];
      if (s.at_ns < cycle0 + 4.0 * cycle || s.at_ns >= cycle0 + 6.0 * cycle ||
          (s.first == 0) == (s.second == 0))
        error($sformatf("node %0d: frame at %0.1f us is off the schedule of node %0d, the rules give none",
                        s.first, s.at_ns / 1000.0, s.second));
      else if (s.first == 0) ahead++;
      else behind++;
    end
    $display("finding16: %0d frames of node 0 off the schedule of nodes 1 and 2, %0d of theirs off node 0's",
             ahead, behind);
    if (ahead == 0 || behind == 0)
      error("the frames of cycles 4 and 5 do not show the two schedules that the rules give");
  end

  // M as the rules give it
  compared = 0;
  for (int n = 0; n < 3; n++) begin
    foreach (member_reads[n][i]) begin
      member_read_t r;
      logic [63:0] want;
      r = member_reads[n][i];
      if (r.state != PocNormalActive || !r.has_members || r.at_ns < cycle0) continue;
      if (arm_guardians) want = r.cycle >= 5 ? all_good : '0;
      else if (n == 0 && r.at_ns < cycle0 + 6.0 * cycle) want = '0;
      else want = r.cycle >= 11 ? all_good : r.cycle >= 9 ? first_only : '0;
      compared++;
      if (r.members !== want)
        error($sformatf("node %0d: M of cycle %0d read at %0.1f us is %h, the rules give %h", n,
                        r.cycle, r.at_ns / 1000.0, r.members, want));
    end
  end
  $display("finding16: %0d reads of M checked against the rules", compared);
  if (!members_unreadable && compared < 20) error("too few reads of M in NORMAL_ACTIVE");

  // Every pair reading the same cycle count agrees, and no CAS reached an active node
  compared = check_member_agreement(cycle0, $realtime, 1.0e18);
  cas = cas_into_active(cycle0);
  $display("finding16: %0d pairs of M compared, %0d CAS into NORMAL_ACTIVE", compared, cas);
  $display("finding16: %0d samples, %0d pairs in normal operation compared, %0d splits, %0d nodes late",
           replay_samples, replay_pairs, replay_splits, replay_late);
  if (replay_pairs == 0) error("no two good nodes were ever compared in normal operation");

  // Nothing of the faulty node with a good header on the bus behind its guardian
  if (arm_guardians) begin
    int on_bus;
    on_bus = 0;
    for (int ch = 0; ch < 2; ch++)
      foreach (wire_frames[ch][i])
        if (!wire_frames[ch][i].is_symbol && wire_frames[ch][i].header_crc_ok &&
            wire_frames[ch][i].start_ns > run_at &&
            int'(wire_frames[ch][i].header[11:6]) == node_cfg[F16Forged].node_id)
          on_bus++;
    $display("finding16: %0d faulty frames on the bus", on_bus);
    if (on_bus != 0) error("a faulty frame passed the armed guardian");
  end
  replay_split_allowed = 1'b0;
  require_member_registers();
endtask
