// Nodes that join or return to a running cluster

// The joining node in key slot 1 and the faulty sync node in slot 4 of guardian_faulty_count
localparam int CountJoiner = 0;
localparam int CountFaulty = 3;

// Frame of a node with a good header on one channel that starts within 1 us of a transmit start
// at its pins, or -1
function automatic int frame_at_pins(int n, int ch, realtime fall_ns);
  for (int i = wire_frames[ch].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    f = wire_frames[ch][i];
    if (f.start_ns < fall_ns) break;
    if (f.start_ns > fall_ns + 1000.0 || f.is_symbol || !f.header_crc_ok) continue;
    if (int'(f.header[11:6]) == node_cfg[n].node_id) return i;
  end
  return -1;
endfunction

// Cycle count and slot of the last frame on channel A with a good header from another node
function automatic bit last_other_frame(int n, output int cycle, output int slot);
  for (int i = wire_frames[0].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.is_symbol || !f.header_crc_ok || int'(f.header[11:6]) == node_cfg[n].node_id) continue;
    cycle = int'(f.header[24:19]);
    slot = int'(f.header[35:25]);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Drive the faulty node's frame from the testbench in place of its own, which its transceiver
// holds back, starting where its own would start at the star
task automatic replace_frame(int n, header_t h, int stop_bits, realtime due_ns,
                             output realtime fall_ns);
  byte unsigned payload[$];
  for (int i = 0; i < 2 * h.length; i++) payload.push_back(8'(random_below(256)));
  wait_until(due_ns - 10_000.0);
  tx_block[n] = 1'b1;
  while (txen_n_all[n][0] !== 1'b0) begin
    if ($realtime > due_ns + 10_000.0)
      fail_now($sformatf("node %0d did not start its frame within 10 us of %0.1f us", n,
                         due_ns / 1000.0));
    #(5.0);
  end
  fall_ns = $realtime;
  fork
    begin
      #(real'(tx_fall_ps[n][0]) / 1000.0);
      inject_frame(0, h, payload, node_cfg[n].tss_len, bit_ns(rate), -1, stop_bits);
    end
    begin
      #(real'(tx_fall_ps[n][1]) / 1000.0);
      inject_frame(1, h, payload, node_cfg[n].tss_len, bit_ns(rate), -1, stop_bits);
    end
  join

  // Let the node drive again once its own frame has ended
  while (txen_n_all[n] !== 2'b11) #(100.0);
  #(1000.0);
  tx_block[n] = 1'b0;
endtask

// A sync node with key slot 1 joins a running cluster of two coldstart nodes and a sync node,
// with its guardian armed and its rate learned, so the guardian is in UNSYNC and takes every
// sync frame as its candidate. In the cycle in which the node integrates, the faulty sync node
// sends its slot 4 frame on time and with a good header CRC but with the cycle count one ahead,
// and with +cut_after_header it stops the frame after its header CRC, as its own guardian does.
// No sync frame follows in that cycle, so this frame is the last candidate before the node's
// first cycle start, and it names a count other than the engine's. The guardian must refuse that
// start as one violation, enter SYNC at the next start through the confirmed span of the correct
// candidates in between and count no violation from then on. Every frame that the node starts
// from its second cycle start must reach the wire whole, be delivered at the other hosts and
// carry the cycle count of the cluster.
task automatic test_guardian_faulty_count();
  int joiner;
  int liar;
  int stop_bits;
  int integration_cycle;
  int integration_slot;
  int wrong_count;
  int frames;
  int lengths;
  int whole;
  int started;
  int counted;
  int late_syncs;
  int early;
  int cut_frames;
  int violations_before;
  int violations_at_first;
  int violations_after;
  bit cut;
  header_t h;
  logic [31:0] poc;
  logic [31:0] status;
  logic [31:0] before_end[MaxNodes];
  logic [31:0] at_end[MaxNodes];
  realtime start;
  realtime run_at;
  realtime due;
  realtime fall_at;
  realtime first_start;
  realtime second_start;
  realtime joined_at;
  realtime end_ns;
  joiner = CountJoiner;
  liar = CountFaulty;
  cut = $test$plusargs("cut_after_header");
  if (nodes != 4 || !arm_guardians)
    fail_now("guardian_faulty_count needs +nodes=4 and +arm_guardians");
  set_roles("sccs");
  spread_oscillators(500, 40);
  guardian_precision_ticks = 80;
  setup_cluster(4, 250, 8, 1'b1);
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;

  // Configure every node and arm its guardian, then run the cluster without the joiner
  power_up();
  for (int n = 0; n < nodes; n++) begin
    service_write[n] = 1'b1;
    service_read[n]  = 1'b1;
  end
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
  for (int n = 0; n < nodes; n++) if (n != joiner) run_node(n);
  start_services();
  start = $realtime;
  forever begin
    bit all;
    all = 1'b1;
    for (int n = 0; n < nodes; n++) if (n != joiner && normal_since[n] < 0) all = 1'b0;
    if (all) break;
    if ($realtime - start > 40.0 * real'(cycle_ns(0)))
      fail_now("the cluster without node 0 reached no normal operation within 40 cycles");
    #(real'(poll_ns));
  end
  #(4.0 * real'(cycle_ns(0)));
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

  // Run the joiner and wait until it integrates
  run_node(joiner);
  run_at = $realtime;
  poc = '0;
  while (!(poc[3:0] == 4'(PocStartup) && poc[7:4] == 4'd6)) begin
    if ($realtime - run_at > 4.0 * real'(cycle_ns(0)))
      fail_now($sformatf("node %0d did not integrate within 4 cycles of its RUN (POC_STATUS %08h)",
                         joiner, poc));
    host[joiner].read_ok(RegPocStatus, poc);
    #(1000.0);
  end
  if (!last_other_frame(joiner, integration_cycle, integration_slot))
    fail_now("no frame of the cluster on the wire at the integration");
  $display("%t guardian_faulty_count: node %0d in INTEGRATION_CHECK after the slot %0d frame of cycle %0d",
           $realtime, joiner, integration_slot, integration_cycle);
  if (integration_cycle % 2 != 1)
    error($sformatf("node %0d integrated in cycle %0d, a pair completes in an odd cycle", joiner,
                    integration_cycle));
  if (integration_slot >= node_cfg[liar].key_slot)
    fail_now($sformatf("node %0d integrated in slot %0d, not before the faulty node's slot %0d",
                       joiner, integration_slot, node_cfg[liar].key_slot));

  // Send the faulty node's frame of this cycle with the next cycle count
  if (txen_fall[liar][0].size() == 0) fail_now("no frame of the faulty node before the fault");
  due = txen_fall[liar][0][txen_fall[liar][0].size()-1] + real'(cycle_ns(liar));
  if (due < $realtime + 5000.0 || due > $realtime + real'((node_cfg[liar].key_slot -
      integration_slot + 1) * node_cfg[liar].slot_len) * 1000.0)
    fail_now($sformatf("the faulty node's action point of cycle %0d is not ahead in that cycle",
                       integration_cycle));
  wrong_count = (integration_cycle + 1) % 64;
  h.sync = 1'b1;
  h.startup = node_cfg[liar].coldstart;
  h.null_frame = 1'b0;
  h.membership = 1'b0;
  h.slot_id = node_cfg[liar].key_slot;
  h.cycle = wrong_count;
  h.length = node_cfg[liar].static_payload;
  h.node_id = node_cfg[liar].node_id;
  stop_bits = cut ? node_cfg[liar].tss_len + 2 + 10 * 7 : -1;
  replace_frame(liar, h, stop_bits, due, fall_at);
  $display("%t guardian_faulty_count: node %0d sent slot %0d of cycle %0d as cycle %0d, %s", fall_at,
           liar, h.slot_id, integration_cycle, wrong_count,
           cut ? "cut after its header CRC" : "whole with good CRCs");

  // The joiner is still in INTEGRATION_CHECK and its guardian in UNSYNC
  host[joiner].read_ok(RegPocStatus, poc);
  if (!(poc[3:0] == 4'(PocStartup) && poc[7:4] == 4'd6))
    error($sformatf("node %0d POC_STATUS %08h after the faulty frame, expected INTEGRATION_CHECK",
                    joiner, poc));
  show_guardian(joiner, "after the faulty frame", status);
  violations_before = int'(status[31:16]);
  if (status[2:0] != 3'd1)
    error($sformatf("node %0d guardian in state %0d before its first cycle start, expected UNSYNC",
                    joiner, status[2:0]));

  // The faulty frame is on the wire as sent
  for (int ch = 0; ch < 2; ch++) begin
    int i;
    wire_frame_t f;
    i = frame_at_pins(liar, ch, fall_at);
    if (i < 0) begin
      error($sformatf("no faulty frame on channel %s", ch ? "B" : "A"));
      continue;
    end
    f = wire_frames[ch][i];
    $display("guardian_faulty_count: channel %s, faulty frame header %010h, %0d bytes, complete %0d, frame CRC %0d",
             ch ? "B" : "A", f.header, f.bytes.size(), f.complete, f.frame_crc_ok);
    if (int'(f.header[24:19]) != wrong_count || int'(f.header[35:25]) != h.slot_id ||
        !f.header[39])
      error($sformatf("channel %s: faulty frame header %010h, expected sync, slot %0d, cycle %0d",
                      ch ? "B" : "A", f.header, h.slot_id, wrong_count));
    if (cut && (f.complete || f.bytes.size() != 7))
      error($sformatf("channel %s: faulty frame not cut after its header CRC", ch ? "B" : "A"));
    if (!cut && !frame_valid(f))
      error($sformatf("channel %s: faulty frame not whole with good CRCs", ch ? "B" : "A"));
  end

  // No other sync frame follows before the joiner's first cycle start
  first_start = fall_at - real'((h.slot_id - 1) * node_cfg[liar].slot_len +
                                node_cfg[liar].action_point) * 1000.0 + real'(cycle_ns(liar));
  wait_until(first_start + 5000.0);
  late_syncs = 0;
  for (int ch = 0; ch < 2; ch++)
    foreach (wire_frames[ch][i])
      if (wire_frames[ch][i].start_ns > fall_at + 2000.0 &&
          wire_frames[ch][i].start_ns < first_start && !wire_frames[ch][i].is_symbol &&
          wire_frames[ch][i].header_crc_ok && wire_frames[ch][i].header[39])
        late_syncs++;
  if (late_syncs != 0)
    error($sformatf("%0d sync frames between the faulty frame and the first cycle start",
                    late_syncs));

  // Expect the first cycle start accepted through the correct candidates of the cycle, which name
  // the engine's count, whatever the faulty frame names
  show_guardian(joiner, "after its first cycle start", status);
  if (int'(status[2:0]) != GuardianSync)
    error($sformatf("node %0d guardian in state %0d after its first cycle start, expected SYNC",
                    joiner, status[2:0]));
  if (int'(status[31:16]) != violations_before)
    error($sformatf("node %0d guardian counted %0d violations at its first cycle start, expected 0",
                    joiner, int'(status[31:16]) - violations_before));
  violations_at_first = int'(status[31:16]);

  // Expect SYNC at the second cycle start, with no violation in the cycle between
  second_start = first_start + real'(cycle_ns(0));
  wait_until(second_start + 5000.0);
  show_guardian(joiner, "after its second cycle start", status);
  if (int'(status[2:0]) != GuardianSync)
    error($sformatf("node %0d guardian in state %0d after its second cycle start, expected SYNC",
                    joiner, status[2:0]));
  violations_after = int'(status[31:16]);
  if (violations_after != violations_at_first)
    error($sformatf("node %0d guardian counted %0d violations between its first and second cycle starts",
                    joiner, violations_after - violations_at_first));

  // Follow the joiner's guardian once per cycle until the joiner has sent for 9 cycles
  wait_until(second_start + 0.5 * real'(cycle_ns(0)));
  joined_at = -1;
  for (int k = 2; k <= 24; k++) begin
    show_guardian(joiner, $sformatf("cycle %0d after its first start", k), status);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d in cycle %0d after its first start", joiner,
                      status[2:0], k));
    if (joined_at < 0 && normal_since[joiner] >= 0) joined_at = normal_since[joiner];
    if (joined_at >= 0 && $realtime - joined_at > 9.0 * real'(cycle_ns(0))) break;
    #(real'(cycle_ns(0)));
  end
  if (joined_at < 0) fail_now($sformatf("node %0d reached no normal operation", joiner));

  // Expect every guardian in SYNC at the end, the joiner's without a violation since its second
  // cycle start and the others' without one over the last 4 cycles
  read_guardians(before_end);
  #(4.0 * real'(cycle_ns(0)));
  read_guardians(at_end);
  check_guardians("end of the test", 2'b00);
  for (int n = 0; n < nodes; n++)
    if (at_end[n][31:16] != before_end[n][31:16])
      error($sformatf("node %0d guardian counted %0d violations in the last 4 cycles", n,
                      at_end[n][31:16] - before_end[n][31:16]));
  if (int'(at_end[joiner][31:16]) != violations_after)
    error($sformatf("node %0d guardian counted %0d violations after its second cycle start",
                    joiner, int'(at_end[joiner][31:16]) - violations_after));
  end_ns = $realtime;
  stop_services();

  // Expect every frame that the joiner started from its first cycle start on the wire whole, in
  // the cluster's cycle count
  started = 0;
  early = 0;
  whole = 0;
  cut_frames = 0;
  counted = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (txen_fall[joiner][ch][i]) begin
      int j;
      wire_frame_t f;
      realtime t;
      t = txen_fall[joiner][ch][i];
      if (t < run_at || t > end_ns - 50_000.0) continue;
      if (t < first_start) begin
        early++;
        continue;
      end
      started++;
      j = frame_at_pins(joiner, ch, t);
      if (j < 0) begin
        cut_frames++;
        error($sformatf("node %0d started a frame on %s at %0.1f us, none with a good header on the wire",
                        joiner, ch ? "B" : "A", t / 1000.0));
        continue;
      end
      f = wire_frames[ch][j];
      if (!frame_valid(f)) begin
        cut_frames++;
        error($sformatf(
              "node %0d frame on %s at %0.1f us (slot %0d, cycle %0d) reached the wire cut: %0d bytes, complete %0d, coding %0d, frame CRC %0d",
              joiner, ch ? "B" : "A", t / 1000.0, f.header[35:25], f.header[24:19],
              f.bytes.size(), f.complete, f.coding_ok, f.frame_crc_ok));
        continue;
      end
      whole++;

      // Compare the count with the next frame of another node within the static segment
      for (int k = j + 1; k < wire_frames[ch].size(); k++) begin
        wire_frame_t g;
        g = wire_frames[ch][k];
        if (g.start_ns > f.start_ns + real'(node_cfg[0].static_slots * node_cfg[0].slot_len) *
            1000.0)
          break;
        if (g.is_symbol || !g.header_crc_ok) continue;
        counted++;
        if (g.header[24:19] != f.header[24:19])
          error($sformatf("node %0d frame on %s at %0.1f us has cycle count %0d, node %0d sent %0d after it",
                          joiner, ch ? "B" : "A", t / 1000.0, f.header[24:19], g.header[11:6] - 1,
                          g.header[24:19]));
        break;
      end
    end
  end
  $display("guardian_faulty_count: node %0d started %0d frames before its first cycle start and %0d from then on, %0d passed whole and %0d cut, %0d compared with the cluster's count",
           joiner, early, started, whole, cut_frames, counted);
  if (started < 16) error($sformatf("only %0d frames of node %0d to check", started, joiner));

  // Every other host read the joiner's slot against the model
  for (int n = 0; n < nodes; n++) begin
    int reads;
    if (n == joiner) continue;
    reads = rx_checked[n].exists(node_cfg[joiner].key_slot) ?
        rx_checked[n][node_cfg[joiner].key_slot] : 0;
    $display("guardian_faulty_count: node %0d read slot %0d %0d times against the model", n,
             node_cfg[joiner].key_slot, reads);
    if (reads < 6)
      error($sformatf("node %0d read slot %0d only %0d times against the model", n,
                      node_cfg[joiner].key_slot, reads));
  end
  check_wire(joined_at + real'(cycle_ns(0)), end_ns - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("guardian_faulty_count: %0d frames checked on the wire from one cycle after node %0d joined",
           frames, joiner);
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask

// Sync registers of a node as its host read them early in a cycle, for the cycle before
typedef struct {
  int cycle;
  realtime at_ns;
  realtime next_start_ns;
  poc_state_e state;
  int fails;
  logic [31:0] flags;
  logic [31:0] count;
  logic [31:0] ids[2][8];
} sync_view_t;

sync_view_t sync_views[$];
bit sync_watch_stop;

// Read POC_STATUS, ERROR_COUNT and every sync register of a node early in every cycle
task automatic watch_sync_registers(int n);
  int last_cycle;
  last_cycle = -1;
  while (!sync_watch_stop) begin
    int cycle;
    int again;
    int macrotick;
    int segment;
    logic [31:0] poc;
    logic [31:0] count;
    realtime seen_at;
    sync_view_t v;
    #(real'(ViewPollNs));
    host[n].cycle_position(cycle, macrotick, segment);
    if (cycle == last_cycle || segment != 0) continue;
    seen_at = $realtime - real'(macrotick) * 1000.0;
    host[n].read_ok(RegPocStatus, poc);
    host[n].read_ok(RegErrorCount, count);
    host[n].read_ok(RegSyncFlags, v.flags);
    host[n].read_ok(RegSyncCount, v.count);
    for (int w = 0; w < 8; w++) begin
      host[n].read_ok(RegSyncIdEven0 + 16'(4 * w), v.ids[0][w]);
      host[n].read_ok(RegSyncIdOdd0 + 16'(4 * w), v.ids[1][w]);
    end
    host[n].cycle_position(again, macrotick, segment);
    if (again != cycle || segment != 0) begin
      $display("%t node %0d: sync registers of cycle %0d read across a cycle start, dropped",
               $realtime, n, (cycle + 63) % 64);
      continue;
    end
    last_cycle = cycle;
    v.cycle = (cycle + 63) % 64;
    v.at_ns = $realtime;
    v.next_start_ns = seen_at;
    v.state = poc_state_e'(int'(poc[3:0]));
    v.fails = int'(count[3:0]);
    sync_views.push_back(v);
  end
endtask

// Slots of the readings that a node takes in a cycle, from the frames on the wire. Every valid
// sync frame of a static slot gives one, the node's own when it carries the sync flag.
function automatic void wire_sync_slots(int cycle, realtime next_start_ns, output int slots[$]);
  bit seen[int];
  slots = {};
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      int slot;
      f = wire_frames[ch][i];
      if (f.start_ns < next_start_ns - 1.2 * real'(cycle_ns(0)) || f.start_ns >= next_start_ns)
        continue;
      if (!frame_valid(f) || !f.header[39] || int'(f.header[24:19]) != cycle) continue;
      slot = int'(f.header[35:25]);
      if (slot >= 1 && slot <= node_cfg[0].static_slots) seen[slot] = 1'b1;
    end
  end
  foreach (seen[s]) slots.push_back(s);
endfunction

function automatic string slot_list(int slots[$]);
  string text;
  text = "";
  foreach (slots[i]) text = {text, $sformatf("%s%0d", i ? " " : "", slots[i])};
  return slots.size() ? text : "none";
endfunction

// Compare one reading of the sync registers with the readings that the wire gives
function automatic void check_sync_view(int n, sync_view_t v, string label);
  int want[$];
  int parity;
  int readings;
  int listed;
  int listed_cycle;
  wire_sync_slots(v.cycle, v.next_start_ns, want);
  readings = want.size() > 15 ? 15 : want.size();
  parity = v.cycle % 2;
  listed = parity ? int'(v.count[11:8]) : int'(v.count[3:0]);
  listed_cycle = parity ? int'(v.count[29:24]) : int'(v.count[21:16]);
  $display("%s: cycle %0d, %s, SYNC_FLAGS %08h, SYNC_COUNT %08h, SYNC_ID_%s0 %08h, wire sync slots %s",
           label, v.cycle, v.state.name(), v.flags, v.count, parity ? "ODD" : "EVEN",
           v.ids[parity][0], slot_list(want));
  if (int'(v.flags[3:0]) != readings || v.flags[4] != (readings >= 1 && readings <= 3) ||
      v.flags[5] != (readings == 0))
    error($sformatf("node %0d, cycle %0d: SYNC_FLAGS %08h, the wire gives %0d readings (slots %s)",
                    n, v.cycle, v.flags, readings, slot_list(want)));
  if (listed != readings || listed_cycle != v.cycle)
    error($sformatf("node %0d: SYNC_COUNT %08h lists %0d entries for cycle %0d, the wire gives %0d for cycle %0d",
                    n, v.count, listed, listed_cycle, readings, v.cycle));
  for (int w = 0; w < 8; w++) begin
    logic [31:0] expect_word;
    expect_word = '0;
    if (2 * w < readings) expect_word[9:0] = 10'(want[2*w]);
    if (2 * w + 1 < readings) expect_word[25:16] = 10'(want[2*w+1]);
    if (v.ids[parity][w] !== expect_word)
      error($sformatf("node %0d, cycle %0d: SYNC_ID_%s%0d %08h, the wire gives %08h (slots %s)", n,
                      v.cycle, parity ? "ODD" : "EVEN", w, v.ids[parity][w], expect_word,
                      slot_list(want)));
  end
endfunction

// A sync node with key slot 1 among four other sync nodes, with a passive limit of 1, a halt
// limit of 0, an active_return of 1 and an offset limit of 1 MT. Its clk_i is held in the NIT
// before an even cycle c for 1.5 offset limits, so that every reading of c is that far off. The
// clamped correction of c sends it passive, c + 1 corrects the rest, and the good double cycle
// (c + 2, c + 3) returns it to NORMAL_ACTIVE at the cycle end of c + 3. Its slot 1 frame of c + 4,
// prepared in the NIT before the return, carries no sync flag, so it takes no own reading in
// c + 4. From c - 2 on, SYNC_FLAGS, SYNC_COUNT and the sync ID list of every cycle must show the
// valid sync frames of that cycle on the wire, its own only where it carried the sync flag.
task automatic test_return_own_reading();
  int victim;
  int cycle;
  int after_return;
  int own_listed;
  int own_unlisted;
  int checked;
  int seen[int];
  real hold_ns;
  realtime all_at;
  realtime start;
  realtime nit;
  realtime disturbed_start;
  realtime end_ns;
  victim = 0;
  if (nodes != 5) fail_now("return_own_reading needs +nodes=5");
  poc_setup("scccs");
  for (int n = 0; n < nodes; n++) node_cfg[n].offset_limit = ut_per_mt(rate);
  poc_start(1, 0, 1, 0, all_at);
  sync_watch_stop = 1'b0;
  fork
    watch_sync_registers(victim);
  join_none
  check_drivers = 1'b1;
  #(4.0 * cycle_length_ns());

  // Hold the victim's clk_i in the NIT of an odd cycle
  do next_cycle_of_node0(start, nit, cycle); while (cycle % 2 == 0);
  disturbed_start = start + cycle_length_ns();
  hold_ns = 1.5 * real'(node_cfg[victim].offset_limit) * ut_ns_of(victim);
  wait_until(nit + 4000.0);
  $display("%t return_own_reading: node %0d clk_i held for %0.0f ns in the NIT before cycle %0d",
           $realtime, victim, hold_ns, (cycle + 1) % 64);
  clk_hold[victim] = 1'b1;
  #(hold_ns);
  clk_hold[victim] = 1'b0;
  #(12.0 * cycle_length_ns());
  end_ns = $realtime;
  sync_watch_stop = 1'b1;
  end_poc_test();

  // Check every cycle from c - 2 on, with the state and count the stimulus gives
  checked = 0;
  own_listed = 0;
  own_unlisted = 0;
  after_return = 0;
  foreach (sync_views[i]) begin
    sync_view_t v;
    int rel;
    int fails_expected;
    poc_state_e state_expected;
    bit own_sync;
    bit own_sent;
    v = sync_views[i];
    rel = $rtoi($floor((v.next_start_ns - cycle_length_ns() - disturbed_start) /
                       cycle_length_ns() + 0.5));
    if (rel < -2) continue;
    if (seen.exists(rel)) seen[rel]++;
    else seen[rel] = 1;
    check_sync_view(victim, v, $sformatf("return_own_reading: c%s%0d", rel < 0 ? "" : "+", rel));
    checked++;

    // Passive from the cycle end of c to the cycle end of c + 3
    state_expected = (rel >= 0 && rel <= 2) ? PocNormalPassive : PocNormalActive;
    fails_expected = rel == 0 ? 1 : 0;
    if (v.state != state_expected || v.fails != fails_expected)
      error($sformatf("node %0d: %s with ERROR_COUNT %0d after cycle c%s%0d, expected %s and %0d",
                      victim, v.state.name(), v.fails, rel < 0 ? "" : "+", rel,
                      state_expected.name(), fails_expected));
    if (v.flags[6] != (rel == 0))
      error($sformatf("node %0d: offset_clamped %0d in SYNC_FLAGS of cycle c%s%0d", victim,
                      v.flags[6], rel < 0 ? "" : "+", rel));

    // Find the victim's own frames of the cycle and their sync flags
    own_sent = 1'b0;
    own_sync = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      foreach (wire_frames[ch][k]) begin
        wire_frame_t f;
        f = wire_frames[ch][k];
        if (f.start_ns < v.next_start_ns - 1.2 * cycle_length_ns() || f.start_ns >= v.next_start_ns)
          continue;
        if (!frame_valid(f) || int'(f.header[11:6]) != node_cfg[victim].node_id ||
            int'(f.header[24:19]) != v.cycle)
          continue;
        own_sent = 1'b1;
        if (f.header[39]) own_sync = 1'b1;
        if (rel == 4 && (f.header[39] || f.header[38]))
          error($sformatf("node %0d: its slot 1 frame of cycle c+4 on %s carries sync %0d startup %0d, the frame prepared before the return carries neither",
                          victim, ch ? "B" : "A", f.header[39], f.header[38]));
      end
    end
    if ((rel >= 1 && rel <= 3) == own_sent)
      error($sformatf("node %0d %s in cycle c%s%0d", victim, own_sent ? "sent" : "did not send",
                      rel < 0 ? "" : "+", rel));
    if (rel == 4) after_return++;
    if (own_sent && own_sync) own_listed++;
    if (own_sent && !own_sync) own_unlisted++;
  end
  for (int rel = -2; rel <= 8; rel++)
    if (!seen.exists(rel) || seen[rel] != 1)
      error($sformatf("node %0d: %0d readings of the sync registers for cycle c%s%0d, expected 1",
                      victim, seen.exists(rel) ? seen[rel] : 0, rel < 0 ? "" : "+", rel));
  for (int n = 1; n < nodes; n++) require_active(n, all_at + cycle_length_ns(), end_ns);
  $display("return_own_reading: %0d cycles checked, %0d with an own sync frame, %0d with an own frame without the sync flag",
           checked, own_listed, own_unlisted);
  if (after_return != 1 || own_unlisted != 1)
    error("the cycle after the return with an own frame without the sync flag was not checked");
  if (own_listed < 5) error("too few cycles with an own sync frame checked");
endtask
