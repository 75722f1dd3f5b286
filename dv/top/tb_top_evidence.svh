// Guardian bus evidence against one faulty node

// Nodes of guardian_late_candidate: coldstart nodes in slots 1 and 2, a sync node in slot 3,
// the joining sync node in key slot 4 and the faulty sync node in slot 8
localparam int LateJoiner = 3;
localparam int LateFaulty = 4;

// Node under test of guardian_count_vote, a sync node in key slot 6. The faulty plain node is
// ForgedNode, whose encoder requests the forces below reach in both builds.
localparam int VoteNode = 4;
localparam int VoteFaultCycle = 8;

// Precision of the cluster that the guardian rules take, in ticks. The precision test measures
// about 200 ns with oscillators across 3,000 ppm, and these tests spread them across 200 ppm.
localparam int EvidencePrecisionTicks = 40;

// Static slots in which each node sends
int evidence_slots[MaxNodes][$];

// Frames of the faulty node, as the testbench sent or forced them
bit late_stop;
int late_sent;
realtime late_fall[$];
int late_cycle[$];
bit vote_stop;
realtime vote_fault_ns;
logic [5:0] vote_count;
realtime vote_cycle_start[$];
int vote_cycle[$];
wire_frame_t vote_wire[2][$];

// Guardian enable of the node under test 1.5 us after each of its transmit starts
realtime own_fall[2][$];
bit own_blocked[2][$];
bit own_watch_stop;

// Configuration of a node for a schedule given in full
function automatic node_cfg_t evidence_cfg(int n, int key_slot, int slots, int slot_len,
                                           int cycle_mt, int action_point, int payload_words,
                                           int offset_limit);
  node_cfg_t c;
  c = make_cfg(n, payload_words, slots, 0);
  c.key_slot = key_slot;
  c.coldstart = role[n] == RoleColdstart;
  c.sync_node = role[n] != RolePlain;
  c.action_point = action_point;
  c.slot_len = slot_len;
  c.static_slots = slots;
  c.cycle_len = cycle_mt;
  c.nit_len = cycle_mt - slots * slot_len;
  c.rate_limit = cycle_mt * ut_per_mt(rate) * 4 / 1000 + 8;
  c.offset_limit = offset_limit;
  c.listen_timeout = cycle_mt * 11 / 10;
  c.noise_timeout = cycle_mt * 2;
  return c;
endfunction

// Give every node two buffer classes (even and odd cycles) in each of its slots, and let it
// receive the key slot of every other node but the faulty one
task automatic evidence_buffers(int liar);
  for (int n = 0; n < nodes; n++) begin
    foreach (evidence_slots[n][i]) begin
      for (int k = 0; k < 2; k++) begin
        model.add_buffer(n, make_buffer(2 * i + k, 1'b1, evidence_slots[n][i], k, 1, 1'b1, 1'b1,
                                        node_cfg[n].static_payload));
      end
    end
    for (int m = 0; m < nodes; m++) begin
      if (m == n || m == liar) continue;
      for (int k = 0; k < 2; k++) begin
        model.add_buffer(n, make_buffer(8 + 2 * m + k, 1'b0, node_cfg[m].key_slot, k, 1, 1'b1,
                                        1'b1, node_cfg[n].static_payload));
      end
    end
  end
  $display("cluster: %0d nodes, %0d slots of %0d MT, cycle %0d MT, action point %0d MT, offset limit %0d uT",
           nodes, node_cfg[0].static_slots, node_cfg[0].slot_len, node_cfg[0].cycle_len,
           node_cfg[0].action_point, node_cfg[0].offset_limit);
  for (int n = 0; n < nodes; n++) begin
    string slots;
    slots = "";
    foreach (evidence_slots[n][i]) slots = {slots, $sformatf(" %0d", evidence_slots[n][i])};
    $display("node %0d: %s, slots%s, clk_i %0d ppm, bg_clk_i %0d ppm%s", n, role_name(n), slots,
             clk_ppb[n] / 1000, bg_ppb[n] / 1000, n == liar ? ", faulty" : "");
  end
endtask

// Check a guardian margin and tolerance against rules 1 and 2 of the protocol's guardian
// configuration, for every node
task automatic check_guardian_rules(int margin, int tolerance);
  int lowest;
  int highest;
  lowest = 0;
  highest = 0;
  for (int n = 0; n < nodes; n++) begin
    if (clk_ppb[n] < lowest) lowest = clk_ppb[n];
    if (bg_ppb[n] < lowest) lowest = bg_ppb[n];
    if (clk_ppb[n] > highest) highest = clk_ppb[n];
    if (bg_ppb[n] > highest) highest = bg_ppb[n];
  end
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    longint cycle_ticks;
    int offset;
    int spread;
    int line;
    c = node_cfg[n];
    cycle_ticks = longint'(c.cycle_len) * 80;
    offset = c.offset_limit * clocks_per_ut(c.rate);
    spread = int'((cycle_ticks * longint'(highest - lowest) + 999_999_999) / 1_000_000_000);
    line = 0;
    for (int m = 0; m < nodes; m++)
      for (int ch = 0; ch < 2; ch++)
        if (int'(line_delay_ns(m, n, ch) / 12.5) + 1 > line)
          line = int'(line_delay_ns(m, n, ch) / 12.5) + 1;
    if (n == 0)
      $display("guardian rules: O %0d, R %0d, P %0d, E %0d ticks: %0d <= m %0d < %0d, %0d <= tol %0d < %0d",
               offset, spread, EvidencePrecisionTicks, line, 7 + offset + spread, margin,
               c.action_point * 80, 7 + 2 * offset + spread + EvidencePrecisionTicks + line,
               tolerance, (c.cycle_len - c.static_slots * c.slot_len) * 80);
    if (7 + offset + spread > margin || margin >= c.action_point * 80)
      fail_now($sformatf("node %0d: margin %0d breaks rule 1 of the guardian configuration", n,
                         margin));
    if (7 + 2 * offset + spread + EvidencePrecisionTicks + line > tolerance ||
        tolerance >= (c.cycle_len - c.static_slots * c.slot_len) * 80)
      fail_now($sformatf("node %0d: tolerance %0d breaks rule 2 of the guardian configuration",
                         n, tolerance));
  end
endtask

// Configure every node and arm its guardian, then take it to READY
task automatic configure_all();
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          begin
            configure_node(node);
            ready_node(node);
          end
        join_none
      end
      wait fork;
    end
  join
endtask

// Record whether the guardian of a node held its enable high 1.5 us after each transmit start
task automatic watch_own_enable(int n);
  for (int ch = 0; ch < 2; ch++) begin
    fork
      automatic int c = ch;
      begin
        while (!own_watch_stop) begin
          while (txen_n_all[n][c] !== 1'b1) #(50.0);
          while (txen_n_all[n][c] !== 1'b0 && !own_watch_stop) #(20.0);
          if (own_watch_stop) break;
          own_fall[c].push_back($realtime);
          #(1500.0);
          own_blocked[c].push_back(bgen_n_all[n][c] !== 1'b0);
        end
      end
    join_none
  end
endtask

// Cycle count of the last frame with a good header from a good node, within a static segment
// before a time
function automatic bit good_cycle_before(realtime at_ns, output int cycle);
  for (int i = wire_frames[0].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    int sender;
    f = wire_frames[0][i];
    if (f.start_ns > at_ns) continue;
    if (at_ns - f.start_ns > real'(node_cfg[0].static_slots * node_cfg[0].slot_len) * 1000.0)
      break;
    if (f.is_symbol || !f.header_crc_ok) continue;
    sender = int'(f.header[11:6]) - 1;
    if (sender < 0 || sender >= nodes || faulty[sender]) continue;
    cycle = int'(f.header[24:19]);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Send the faulty node's sync frame of every cycle from the testbench, late_ticks guardian ticks
// after its own action point, in place of its own frame, which its transceiver holds back
task automatic send_late_frames(int n, int late_ticks, bit ahead, bit cut);
  int stop_bits;
  stop_bits = cut ? node_cfg[n].tss_len + 2 + 10 * 7 : -1;
  tx_block[n] = 1'b1;
  while (!late_stop) begin
    header_t h;
    byte unsigned payload[$];
    int cycle;
    realtime fall_ns;

    // Wait for the action point of its own engine
    while (txen_n_all[n][0] !== 1'b1) #(50.0);
    while (txen_n_all[n][0] !== 1'b0 && !late_stop) #(5.0);
    if (late_stop) break;
    fall_ns = $realtime;
    if (!good_cycle_before(fall_ns, cycle))
      fail_now($sformatf("no frame of a good node before the faulty node's slot at %0.1f us",
                         fall_ns / 1000.0));

    // Build the frame with the cluster's count, or the next
    h.sync = 1'b1;
    h.startup = node_cfg[n].coldstart;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = node_cfg[n].key_slot;
    h.cycle = ahead ? (cycle + 1) % 64 : cycle;
    h.length = node_cfg[n].static_payload;
    h.node_id = node_cfg[n].node_id;
    for (int i = 0; i < 2 * h.length; i++) payload.push_back(8'(random_below(256)));
    late_fall.push_back(fall_ns);
    late_cycle.push_back(cycle);

    // Start it on both channels where its own would reach the star, late_ticks later
    fork
      begin
        #(real'(tx_fall_ps[n][0]) / 1000.0 + 12.5 * real'(late_ticks));
        inject_frame(0, h, payload, node_cfg[n].tss_len, bit_ns(rate), -1, stop_bits);
      end
      begin
        #(real'(tx_fall_ps[n][1]) / 1000.0 + 12.5 * real'(late_ticks));
        inject_frame(1, h, payload, node_cfg[n].tss_len, bit_ns(rate), -1, stop_bits);
      end
    join
    late_sent++;
  end
endtask

// Expect the late frame of a cycle on both channels as sent
function automatic void check_late_frame(int k, int n, int late_ticks, bit ahead, bit cut);
  for (int ch = 0; ch < 2; ch++) begin
    realtime due;
    realtime star_ns;
    int found;
    star_ns = real'(star_delay_ps[ch]) / 1000.0 + real'(star_truncate_bits[ch]) * bit_ns(rate);
    due = late_fall[k] + real'(tx_fall_ps[n][ch]) / 1000.0 + 12.5 * real'(late_ticks) + star_ns;
    found = 0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (f.is_symbol || f.start_ns < due - 200.0 || f.start_ns > due + 200.0) continue;
      found++;
      $display("guardian_late_candidate: channel %s, faulty frame at the star %0.1f ns after its transmit start at the pins, header %010h, %0d bytes, complete %0d, frame CRC %0d",
               ch ? "B" : "A", f.start_ns - late_fall[k] - star_ns,
               f.header, f.bytes.size(), f.complete, f.frame_crc_ok);
      if (!f.header_crc_ok || !f.header[39] || int'(f.header[35:25]) != node_cfg[n].key_slot ||
          int'(f.header[24:19]) != (late_cycle[k] + int'(ahead)) % 64 ||
          int'(f.header[11:6]) != node_cfg[n].node_id)
        error($sformatf("channel %s: faulty frame header %010h, expected sync, slot %0d, cycle %0d",
                        ch ? "B" : "A", f.header, node_cfg[n].key_slot,
                        (late_cycle[k] + int'(ahead)) % 64));
      if (cut && (f.complete || f.bytes.size() != 7))
        error($sformatf("channel %s: faulty frame not cut after its header CRC", ch ? "B" : "A"));
      if (!cut && !frame_valid(f))
        error($sformatf("channel %s: faulty frame not whole with good CRCs", ch ? "B" : "A"));
    end
    if (found != 1)
      error($sformatf("%0d frames on channel %s where the late frame was sent", found,
                      ch ? "B" : "A"));
  end
endfunction

// Check every frame that a node started in a time range: each must reach the wire whole with the
// cycle count of the last frame of a good node before it in the same cycle
function automatic void check_own_frames(string label, int n, realtime from_ns, realtime to_ns,
                                         output int started, output int whole,
                                         output int counted);
  int blocked;
  int cut_frames;
  started = 0;
  whole = 0;
  blocked = 0;
  cut_frames = 0;
  counted = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (own_fall[ch][i]) begin
      int j;
      wire_frame_t f;
      realtime t;
      t = own_fall[ch][i];
      if (t < from_ns || t > to_ns) continue;
      started++;
      j = frame_at_pins(n, ch, t);
      if (j < 0) begin
        if (i < own_blocked[ch].size() && own_blocked[ch][i]) blocked++;
        error($sformatf("node %0d started a frame on %s at %0.1f us, none with a good header on the wire (bgen_n_o %s)",
                        n, ch ? "B" : "A", t / 1000.0,
                        (i < own_blocked[ch].size() && own_blocked[ch][i]) ? "high" : "low"));
        continue;
      end
      f = wire_frames[ch][j];
      if (!frame_valid(f)) begin
        cut_frames++;
        error($sformatf(
              "node %0d frame on %s at %0.1f us (slot %0d, cycle %0d) reached the wire cut: %0d bytes, complete %0d, coding %0d, frame CRC %0d",
              n, ch ? "B" : "A", t / 1000.0, f.header[35:25], f.header[24:19], f.bytes.size(),
              f.complete, f.coding_ok, f.frame_crc_ok));
        continue;
      end
      whole++;

      // Compare the count with the last frame of a good node before it in the same cycle
      for (int k = j - 1; k >= 0; k--) begin
        wire_frame_t g;
        int sender;
        g = wire_frames[ch][k];
        if (g.start_ns < f.start_ns - real'((int'(f.header[35:25]) - 1) * node_cfg[n].slot_len) *
            1000.0)
          break;
        if (g.is_symbol || !g.header_crc_ok) continue;
        sender = int'(g.header[11:6]) - 1;
        if (sender < 0 || sender >= nodes || faulty[sender]) continue;
        counted++;
        if (g.header[24:19] != f.header[24:19])
          error($sformatf("node %0d frame on %s at %0.1f us has cycle count %0d, node %0d sent %0d before it",
                          n, ch ? "B" : "A", t / 1000.0, f.header[24:19], sender,
                          g.header[24:19]));
        break;
      end
    end
  end
  $display("%s: node %0d started %0d frames, %0d whole, %0d cut, %0d with no frame on the wire (%0d of them with bgen_n_o high), %0d compared with the count of a good node",
           label, n, started, whole, cut_frames, started - whole - cut_frames, blocked, counted);
endfunction

// Expect every other good host to have read a node's slot against the model since a snapshot
function automatic void check_slot_reads(string label, int n, int earlier[MaxNodes], int least);
  for (int m = 0; m < nodes; m++) begin
    int reads;
    if (m == n || faulty[m]) continue;
    reads = rx_checked[m].exists(node_cfg[n].key_slot) ? rx_checked[m][node_cfg[n].key_slot] : 0;
    reads -= earlier[m];
    $display("%s: node %0d read slot %0d %0d times against the model", label, m,
             node_cfg[n].key_slot, reads);
    if (reads < least)
      error($sformatf("node %0d read slot %0d only %0d times against the model", m,
                      node_cfg[n].key_slot, reads));
  end
endfunction

// A sync node in key slot 4 integrates on the startup frames of a running cluster of two
// coldstart nodes and a sync node, with its guardian armed, its rate learned and in UNSYNC. A
// faulty sync node in slot 8, the last sync slot before the joiner's first cycle start, sends
// its sync frame of every cycle inside its slot and its own window, late_ticks guardian ticks
// after its action point, with the cluster's count and good CRCs, or with the next count
// (+count_ahead), or cut after its header CRC (+cut_after_header). It starts two cycles before
// the joiner's RUN. The joiner's guardian must be in SYNC at the second cycle start of its
// engine and stay there, and every frame that the joiner sends must reach the wire whole with
// the cluster's count and be read by every good host against the model.
task automatic test_guardian_late_candidate();
  int joiner;
  int liar;
  int late_ticks;
  int cycle;
  int check_cycle;
  int macrotick;
  int segment;
  int started;
  int whole;
  int counted;
  int frames;
  int lengths;
  int reads_before[MaxNodes];
  bit ahead;
  bit cut;
  bit reached;
  int keys[5] = '{1, 2, 3, 4, 8};
  real late_ns;
  real window_ns;
  logic [31:0] poc;
  logic [31:0] status;
  realtime start;
  realtime run_at;
  realtime joined_at;
  realtime end_ns;
  joiner = LateJoiner;
  liar = LateFaulty;
  if (!$value$plusargs("late_ticks=%d", late_ticks)) late_ticks = 155;
  ahead = $test$plusargs("count_ahead");
  cut = $test$plusargs("cut_after_header");
  if (nodes != 5 || !arm_guardians || rate != 0)
    fail_now("guardian_late_candidate needs +nodes=5, +arm_guardians and +rate=0");

  // Build the schedule of 8 slots of 35 MT in cycles of 492 MT with D = 4 MT
  set_roles("ccsss");
  spread_oscillators(100, 40);
  for (int n = 0; n < nodes; n++) begin
    evidence_slots[n] = {keys[n]};
    node_cfg[n] = evidence_cfg(n, keys[n], 8, 35, 492, 4, 3, 24);
    model.add_node(node_cfg[n]);
  end
  evidence_buffers(liar);
  guardian_margin_set = 174;
  guardian_tolerance_set = 125;
  check_guardian_rules(guardian_margin_set, guardian_tolerance_set);
  watchdog_cycles = longint'(90) * longint'(node_cfg[0].cycle_len) * 80;

  // Keep the late frame inside the faulty node's own owner window
  late_ns = 12.5 * real'(late_ticks) + real'(frame_bits(node_cfg[liar].static_payload, 1'b0,
                                                        node_cfg[liar].tss_len)) * bit_ns(rate);
  window_ns = real'(node_cfg[liar].slot_len - 2 * node_cfg[liar].action_point) * 1000.0 +
      12.5 * real'(guardian_margin_set);
  $display("guardian_late_candidate: faulty frame %0d ticks late, %0.0f ns from its action point to its end, owner window %0.0f ns",
           late_ticks, late_ns, window_ns);
  if (late_ns > window_ns - 1000.0)
    fail_now("the late frame does not end inside the faulty node's own window");

  // Configure every node and arm its guardian, then run the cluster without the joiner
  power_up();
  for (int n = 0; n < nodes; n++) begin
    service_write[n] = 1'b1;
    service_read[n]  = 1'b1;
  end
  configure_all();
  for (int n = 0; n < nodes; n++) if (n != joiner) run_node(n);
  start_services();
  start = $realtime;
  forever begin
    bit all;
    all = 1'b1;
    for (int n = 0; n < nodes; n++) if (n != joiner && normal_since[n] < 0) all = 1'b0;
    if (all) break;
    if ($realtime - start > 40.0 * real'(cycle_ns(0)))
      fail_now("the cluster without the joiner reached no normal operation within 40 cycles");
    #(real'(poll_ns));
  end
  #(3.0 * real'(cycle_ns(0)));
  check_drivers = 1'b1;
  for (int n = 0; n < nodes; n++) begin
    if (n == joiner) continue;
    show_guardian(n, "cluster running", status);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d in the running cluster, expected SYNC", n,
                      status[2:0]));
  end
  show_guardian(joiner, "before its RUN", status);
  if (status[2:0] != 3'd1 || !status[13])
    fail_now($sformatf("node %0d guardian not in UNSYNC with a learned rate before its RUN", joiner));

  // Make the faulty node send late from here on
  faulty[liar] = 1'b1;
  checked_apart[liar] = 1'b1;
  service_read[liar] = 1'b0;
  late_stop = 1'b0;
  late_sent = 0;
  fork
    send_late_frames(liar, late_ticks, ahead, cut);
  join_none
  start = $realtime;
  while (late_sent < 2) begin
    if ($realtime - start > 4.0 * real'(cycle_ns(0)))
      fail_now("the faulty node sent no two frames within 4 cycles");
    #(real'(poll_ns));
  end
  check_late_frame(0, liar, late_ticks, ahead, cut);
  check_late_frame(1, liar, late_ticks, ahead, cut);
  for (int n = 0; n < nodes; n++) begin
    if (n == joiner || n == liar) continue;
    show_guardian(n, "faulty node late", status);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d with the faulty node late, expected SYNC",
                      n, status[2:0]));
  end

  // Run the joiner and wait until it integrates
  own_watch_stop = 1'b0;
  watch_own_enable(joiner);
  run_node(joiner);
  run_at = $realtime;
  poc = '0;
  while (!(poc[3:0] == 4'(PocStartup) && poc[7:4] == 4'd6)) begin
    if ($realtime - run_at > 6.0 * real'(cycle_ns(0)))
      fail_now($sformatf("node %0d did not integrate within 6 cycles of its RUN (POC_STATUS %08h)",
                         joiner, poc));
    host[joiner].read_ok(RegPocStatus, poc);
    #(1000.0);
  end
  host[joiner].cycle_position(cycle, macrotick, segment);
  $display("%t guardian_late_candidate: node %0d in INTEGRATION_CHECK in cycle %0d", $realtime,
           joiner, cycle);

  // Expect SYNC after the engine's second cycle start
  check_cycle = (cycle + 2) % 64;
  start = $realtime;
  reached = 1'b0;
  while ($realtime - start < 3.0 * real'(cycle_ns(0))) begin
    int now;
    host[joiner].cycle_position(now, macrotick, segment);
    if (now == check_cycle) begin
      reached = 1'b1;
      break;
    end
    #(2000.0);
  end
  if (!reached)
    fail_now($sformatf("node %0d engine did not reach cycle %0d", joiner, check_cycle));
  show_guardian(joiner, $sformatf("engine in cycle %0d at MT %0d", check_cycle, macrotick), status);
  if (int'(status[2:0]) != GuardianSync)
    error($sformatf("node %0d guardian in state %0d after the second cycle start of its engine, expected SYNC",
                    joiner, status[2:0]));

  // Wait for normal operation and follow the guardian once per cycle for 6 cycles
  start = $realtime;
  while (normal_since[joiner] < 0) begin
    if ($realtime - start > 8.0 * real'(cycle_ns(0)))
      fail_now($sformatf("node %0d reached no normal operation within 8 cycles", joiner));
    #(real'(poll_ns));
  end
  joined_at = normal_since[joiner];
  for (int n = 0; n < nodes; n++) begin
    reads_before[n] = rx_checked[n].exists(node_cfg[joiner].key_slot) ?
        rx_checked[n][node_cfg[joiner].key_slot] : 0;
  end
  for (int k = 1; k <= 6; k++) begin
    #(real'(cycle_ns(0)));
    show_guardian(joiner, $sformatf("cycle %0d in normal operation", k), status);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d in its cycle %0d of normal operation", joiner,
                      status[2:0], k));
  end
  end_ns = $realtime;
  late_stop = 1'b1;
  own_watch_stop = 1'b1;
  stop_services();

  // Expect every frame of the joiner whole on the wire and read by every good host
  check_own_frames("guardian_late_candidate", joiner, run_at, end_ns - 50_000.0, started, whole,
                   counted);
  if (started < 10 || counted < started / 2)
    error($sformatf("only %0d frames of node %0d to check, %0d compared", started, joiner, counted));
  check_slot_reads("guardian_late_candidate", joiner, reads_before, 3);
  for (int n = 0; n < nodes; n++)
    if (n != liar && normal_since[n] < 0) error($sformatf("node %0d left normal operation", n));
  check_wire(joined_at + real'(cycle_ns(0)), end_ns - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("guardian_late_candidate: %0d late frames sent, %0d frames checked on the wire from one cycle after node %0d joined",
           late_sent, frames, joiner);
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask

// Force the next cycle count and the sync flag on both encoder requests of the faulty node
task automatic force_vote_headers();
`ifdef STG_NETLIST
  fail_now("guardian_count_vote forces the encoder requests, which a netlist does not keep");
`else
  force g_node[ForgedNode].u_dut.tx_req[0].header.cycle = vote_count;
  force g_node[ForgedNode].u_dut.tx_req[1].header.cycle = vote_count;
  force g_node[ForgedNode].u_dut.tx_req[0].header.sync = 1'b1;
  force g_node[ForgedNode].u_dut.tx_req[1].header.sync = 1'b1;
`endif
endtask

task automatic release_vote_headers();
`ifndef STG_NETLIST
  release g_node[ForgedNode].u_dut.tx_req[0].header.cycle;
  release g_node[ForgedNode].u_dut.tx_req[1].header.cycle;
  release g_node[ForgedNode].u_dut.tx_req[0].header.sync;
  release g_node[ForgedNode].u_dut.tx_req[1].header.sync;
`endif
endtask

// Follow the cycles by the frames of a good node in slot 1, and from cycle VoteFaultCycle on set
// the faulty node's headers in the NIT before each cycle
task automatic forge_vote_counts(int leader);
  int seen;
  seen = txen_fall[leader][0].size();
  while (!vote_stop) begin
    int cycle;
    int next;
    realtime fall_ns;
    realtime next_start;
    while (txen_fall[leader][0].size() <= seen && !vote_stop) #(1000.0);
    if (vote_stop) break;
    fall_ns = txen_fall[leader][0][txen_fall[leader][0].size()-1];
    seen = txen_fall[leader][0].size();

    // Read the count of this cycle once the leader's header has passed
    #(real'(frame_mt(node_cfg[leader].static_payload, 1'b1, 5, rate) + 2) * 1000.0);
    cycle = last_wire_cycle(leader);
    if (cycle < 0) continue;
    next = (cycle + 1) % 64;
    if (vote_fault_ns < 0 && next != VoteFaultCycle) continue;

    // Force the counts of the next cycle in the NIT of this one
    next_start = fall_ns - real'(node_cfg[leader].action_point) * 1000.0 +
        real'(cycle_ns(leader));
    wait_until(next_start - 0.5 * real'((node_cfg[leader].cycle_len -
                                         node_cfg[leader].static_slots *
                                         node_cfg[leader].slot_len) * 1000));
    vote_count = 6'((next + 1) % 64);
    force_vote_headers();
    if (vote_fault_ns < 0) begin
      vote_fault_ns = next_start;
      $display("%t guardian_count_vote: node %0d sends cycle %0d and on with the sync flag and the next count",
               $realtime, ForgedNode, next);
    end
    vote_cycle_start.push_back(next_start);
    vote_cycle.push_back(next);
  end
  release_vote_headers();
endtask

// A sync node in key slot 6 runs NORMAL_ACTIVE behind its guardian in SYNC with three other sync
// nodes, two of them coldstart nodes, at 5 Mbit/s. From cycle 8 on the faulty plain node sends
// in each of its four static slots, on time, a frame with the sync flag and the cycle count one
// ahead, forced at its encoder inputs, so that its own guardian cuts it after the header CRC.
// The guardian of the node must stay in SYNC, and every frame that the node sends from the fault
// on must reach the wire whole with the cluster's count and be read by every good host against
// the model.
task automatic test_guardian_count_vote();
  int victim;
  int liar;
  int started;
  int whole;
  int counted;
  int frames;
  int lengths;
  int forged;
  int reads_before[MaxNodes];
  int keys[5] = '{1, 5, 2, 3, 6};
  logic [31:0] status;
  logic [31:0] poc;
  realtime all_at;
  realtime end_ns;
  victim = VoteNode;
  liar = ForgedNode;
  if (nodes != 5 || !arm_guardians || rate != 1)
    fail_now("guardian_count_vote needs +nodes=5, +arm_guardians and +rate=1");

  // Build the schedule of 13 slots of 64 MT in cycles of 1,142 MT with D = 4 MT
  set_roles("cpcss");
  spread_oscillators(100, 40);
  for (int n = 0; n < nodes; n++) begin
    evidence_slots[n] = {keys[n]};
    node_cfg[n] = evidence_cfg(n, keys[n], 13, 64, 1142, 4, 4, 32);
    model.add_node(node_cfg[n]);
  end
  evidence_slots[liar] = {5, 8, 10, 12};
  evidence_buffers(liar);
  guardian_margin_set = 199;
  guardian_tolerance_set = 222;
  check_guardian_rules(guardian_margin_set, guardian_tolerance_set);
  watchdog_cycles = longint'(40) * longint'(node_cfg[0].cycle_len) * 80;

  // Start every node and wait for normal operation with every guardian in SYNC
  start_nodes(1'b1, 1'b1);
  service_read[liar] = 1'b0;
  wait_live_normal(20.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  if (last_wire_cycle(0) >= VoteFaultCycle - 1)
    fail_now($sformatf("normal operation began only in cycle %0d", last_wire_cycle(0)));
  check_guardians("before the fault", 2'b00);

  // Forge the counts from cycle 8 on
  own_watch_stop = 1'b0;
  watch_own_enable(victim);
  vote_stop = 1'b0;
  vote_fault_ns = -1;
  fork
    forge_vote_counts(0);
  join_none
  while (vote_fault_ns < 0) begin
    if (last_wire_cycle(0) >= VoteFaultCycle)
      fail_now("the faulty node's headers were not forced before cycle 8");
    #(real'(poll_ns));
  end
  faulty[liar] = 1'b1;
  checked_apart[liar] = 1'b1;
  wait_until(vote_fault_ns);
  for (int n = 0; n < nodes; n++) begin
    reads_before[n] = rx_checked[n].exists(node_cfg[victim].key_slot) ?
        rx_checked[n][node_cfg[victim].key_slot] : 0;
  end

  // Follow the node's guardian and state once per cycle for 6 cycles
  #(0.5 * real'(cycle_ns(0)));
  for (int k = 0; k < 6; k++) begin
    show_guardian(victim, $sformatf("cycle %0d", VoteFaultCycle + k), status);
    host[victim].read_ok(RegPocStatus, poc);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d in cycle %0d, expected SYNC", victim,
                      status[2:0], VoteFaultCycle + k));
    if (poc[3:0] != 4'(PocNormalActive))
      error($sformatf("node %0d POC_STATUS %08h in cycle %0d, expected NORMAL_ACTIVE", victim, poc,
                      VoteFaultCycle + k));
    #(real'(cycle_ns(0)));
  end
  end_ns = $realtime;
  vote_stop = 1'b1;
  own_watch_stop = 1'b1;
  stop_services();

  // Move the faulty node's frames from the fault on out of the wire record
  for (int ch = 0; ch < 2; ch++) begin
    for (int i = wire_frames[ch].size() - 1; i >= 0; i--) begin
      if (wire_frames[ch][i].start_ns < vote_fault_ns) break;
      if (wire_frames[ch][i].is_symbol || !wire_frames[ch][i].header_crc_ok ||
          int'(wire_frames[ch][i].header[11:6]) != node_cfg[liar].node_id)
        continue;
      vote_wire[ch].push_front(wire_frames[ch][i]);
      wire_frames[ch].delete(i);
    end
  end

  // Expect every forced frame on the wire with its header, in each slot of the faulty node
  forged = 0;
  foreach (vote_cycle[k]) begin
    if (vote_cycle_start[k] + real'(cycle_ns(0)) > end_ns) continue;
    foreach (evidence_slots[liar][s]) begin
      for (int ch = 0; ch < 2; ch++) begin
        bit found;
        found = 1'b0;
        foreach (vote_wire[ch][i]) begin
          wire_frame_t f;
          f = vote_wire[ch][i];
          if (f.start_ns < vote_cycle_start[k] ||
              f.start_ns > vote_cycle_start[k] + real'(cycle_ns(0)))
            continue;
          if (int'(f.header[35:25]) != evidence_slots[liar][s]) continue;
          found = 1'b1;
          if (!f.header[39] || int'(f.header[24:19]) != (vote_cycle[k] + 1) % 64)
            error($sformatf("faulty frame of cycle %0d slot %0d on %s: header %010h, expected sync and cycle %0d",
                            vote_cycle[k], evidence_slots[liar][s], ch ? "B" : "A", f.header,
                            (vote_cycle[k] + 1) % 64));
          if (k == 0)
            $display("guardian_count_vote: cycle %0d slot %0d on %s: header %010h, %0d bytes, complete %0d",
                     vote_cycle[k], evidence_slots[liar][s], ch ? "B" : "A", f.header,
                     f.bytes.size(), f.complete);
          break;
        end
        if (found) forged++;
        else
          error($sformatf("no faulty frame with a good header in cycle %0d slot %0d on %s",
                          vote_cycle[k], evidence_slots[liar][s], ch ? "B" : "A"));
      end
    end
  end

  // Expect every frame of the node whole on the wire and read by every good host
  check_own_frames("guardian_count_vote", victim, vote_fault_ns, end_ns - 50_000.0, started,
                   whole, counted);
  if (started < 10 || counted < started / 2)
    error($sformatf("only %0d frames of node %0d to check, %0d compared", started, victim, counted));
  check_slot_reads("guardian_count_vote", victim, reads_before, 4);
  for (int n = 0; n < nodes; n++)
    if (n != liar && normal_since[n] < 0) error($sformatf("node %0d left normal operation", n));
  check_wire(all_at + real'(cycle_ns(0)), end_ns - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("guardian_count_vote: %0d faulty frames with the next count found, %0d frames checked on the wire",
           forged, frames);
  if (forged < 32) error($sformatf("only %0d faulty frames with a good header found", forged));
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask
