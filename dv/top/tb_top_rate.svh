// Guardian rate against one faulty sync node

// Nodes of guardian_rate_late: the faulty sync node in slot 1, coldstart nodes in slots 2 and 5,
// the node under test in key slot 6 and a sync node in slot 7
localparam int LateRateFaulty = 0;
localparam int LateRateNode = 3;
localparam int LateRateMargin = 769;
localparam int LateRateTolerance = 619;
localparam int LateRateBound = 3200;
localparam int LateRateCycles = 14;

// Frames of the faulty node, as the testbench sent them
bit rate_stop;
int rate_sent;
realtime rate_fall[$];
int rate_cycle[$];
real rate_late_ns[$];

// Count of the cycle that a slot 1 transmit start opens, one past the last frame of a good node
function automatic bit count_after(realtime at_ns, output int cycle);
  for (int i = wire_frames[0].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    int sender;
    f = wire_frames[0][i];
    if (f.start_ns > at_ns) continue;
    if (at_ns - f.start_ns > real'(cycle_ns(0))) break;
    if (f.is_symbol || !f.header_crc_ok) continue;
    sender = int'(f.header[11:6]) - 1;
    if (sender < 0 || sender >= nodes || faulty[sender]) continue;
    cycle = (int'(f.header[24:19]) + 1) % 64;
    return 1'b1;
  end
  return 1'b0;
endfunction

// Send the faulty node's sync frame of every cycle from the testbench in place of its own: on
// time in even cycles, late_ticks ticks of its own guardian after its action point in odd ones
task automatic send_rate_frames(int n, int late_ticks);
  tx_block[n] = 1'b1;
  while (!rate_stop) begin
    header_t h;
    byte unsigned payload[$];
    int cycle;
    real late_ns;
    realtime fall_ns;

    // Wait for the action point of its own engine
    while (txen_n_all[n][0] !== 1'b1) #(50.0);
    while (txen_n_all[n][0] !== 1'b0 && !rate_stop) #(5.0);
    if (rate_stop) break;
    fall_ns = $realtime;
    if (!count_after(fall_ns, cycle))
      fail_now($sformatf("no frame of a good node in the cycle before the faulty node's slot at %0.1f us",
                         fall_ns / 1000.0));

    // Build the frame with the cluster's count
    late_ns = (cycle % 2 == 1) ? 12.5 * real'(late_ticks) / (1.0 + real'(bg_ppb[n]) * 1.0e-9) :
        0.0;
    h.sync = 1'b1;
    h.startup = node_cfg[n].coldstart;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = node_cfg[n].key_slot;
    h.cycle = cycle;
    h.length = node_cfg[n].static_payload;
    h.node_id = node_cfg[n].node_id;
    for (int i = 0; i < 2 * h.length; i++) payload.push_back(8'(random_below(256)));
    rate_fall.push_back(fall_ns);
    rate_cycle.push_back(cycle);
    rate_late_ns.push_back(late_ns);

    // Start it on both channels where its own would reach the star, late_ns later
    fork
      begin
        #(real'(tx_fall_ps[n][0]) / 1000.0 + late_ns);
        inject_frame(0, h, payload, node_cfg[n].tss_len, bit_ns(rate), -1, -1);
      end
      begin
        #(real'(tx_fall_ps[n][1]) / 1000.0 + late_ns);
        inject_frame(1, h, payload, node_cfg[n].tss_len, bit_ns(rate), -1, -1);
      end
    join
    rate_sent++;
  end
endtask

// Expect a frame of the faulty node on both channels, whole, at the time and with the count sent
function automatic void check_rate_frame(int k, int n, bit show);
  for (int ch = 0; ch < 2; ch++) begin
    realtime due;
    realtime star_ns;
    int found;
    star_ns = real'(star_delay_ps[ch]) / 1000.0 + real'(star_truncate_bits[ch]) * bit_ns(rate);
    due = rate_fall[k] + real'(tx_fall_ps[n][ch]) / 1000.0 + rate_late_ns[k] + star_ns;
    found = 0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (f.is_symbol || f.start_ns < due - 200.0 || f.start_ns > due + 200.0) continue;
      found++;
      if (show)
        $display("guardian_rate_late: cycle %0d, channel %s, faulty frame at the star %0.1f ns after its action point at the pins, header %010h, %0d bytes, complete %0d, frame CRC %0d",
                 rate_cycle[k], ch ? "B" : "A", f.start_ns - rate_fall[k] - star_ns, f.header,
                 f.bytes.size(), f.complete, f.frame_crc_ok);
      if (!f.header_crc_ok || !f.header[39] || int'(f.header[35:25]) != node_cfg[n].key_slot ||
          int'(f.header[24:19]) != rate_cycle[k] || int'(f.header[11:6]) != node_cfg[n].node_id)
        error($sformatf("channel %s: faulty frame header %010h, expected sync, slot %0d, cycle %0d",
                        ch ? "B" : "A", f.header, node_cfg[n].key_slot, rate_cycle[k]));
      if (!frame_valid(f))
        error($sformatf("channel %s: faulty frame of cycle %0d not whole with good CRCs",
                        ch ? "B" : "A", rate_cycle[k]));
    end
    if (found != 1)
      error($sformatf("%0d frames on channel %s where the faulty frame of cycle %0d was sent",
                      found, ch ? "B" : "A", rate_cycle[k]));
  end
endfunction

// Configure a node and load its buffers with its guardian left unarmed. The guardian gets its
// macrotick and rate bound, so that it learns the rate before it is armed.
task automatic configure_unarmed(int n, int rate_bound);
  bit ok;
  $display("%t node %0d: configure, guardian unarmed", $realtime, n);
  host[n].reset_signals();
  host[n].configure(node_cfg[n], errors);
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    b = model.buffers[n][i];
    if (b.transmit) begin
      write_tx(n, b, 1'b1, 1'b1, ok);
    end else begin
      logic [31:0] none[$];
      host[n].input_transfer(b, none, 1'b1, 1'b0, 1'b0, ok);
      if (ok) host[n].wait_not_busy(RegIbfStatus, 200, ok);
      if (!ok) error($sformatf("node %0d: configuration of buffer %0d failed", n, b.number));
    end
  end
  read_back_buffers(n);
  host[n].write_check(GdLineCfg, 32'(node_cfg[n].rate & 3) | (32'(node_cfg[n].tss_len & 'hf) << 4) |
                      (32'd80 << 8), errors);
  host[n].write_check(GdRateCfg, 32'(rate_bound & 'hffff), errors);
endtask

// Read and show a node's guardian state and measured cycle length
task automatic show_rate_guardian(int n, string step, output logic [31:0] status,
                                  output logic [31:0] measured);
  host[n].read_ok(GdStatus, status);
  host[n].read_ok(GdMeasured, measured);
  $display("%t %s: node %0d GD_STATUS %08h (state %0d, violations %0d), GD_MEASURED %0d",
           $realtime, step, n, status, status[2:0], status[31:16], measured[20:0]);
endtask

// A sync node in key slot 6, not a coldstart node, joins a running cluster of two coldstart
// nodes (slots 2 and 5) and two sync nodes (slots 7 and 1) at 10 Mbit/s, in cycles of 2,000 MT
// with 7 static slots of 54 MT, D = 13 MT, 29 minislots of 28 MT, a symbol window of 9 MT and a
// NIT of 801 MT. Its bg_clk_i runs bg_slow_ppm slower than its clk_i, and the cluster runs at
// its clk_i. The faulty sync node of slot 1 sends its sync frame on time in even cycles and
// late_ticks ticks after its action point in odd ones, with good headers, counts and CRCs,
// inside its slot and its own owner window. The node's guardian learns its rate unarmed and
// is armed in the dynamic segment of an odd cycle, so that the first frame it hears is the
// faulty node's on-time frame, and the node integrates on the startup frames of the next two
// cycles. Its guardian must accept the engine's first cycle start, enter SYNC with no length
// measured, and stay in SYNC without a violation, measuring the cluster's cycle. Every frame
// that the node sends must pass bgen_n_o, reach the wire whole and be read by every other good
// host against the model.
task automatic test_guardian_rate_late();
  int victim;
  int liar;
  int late_ticks;
  int slow_ppm;
  int clk_rate_ppb;
  int keys[5] = '{1, 2, 5, 6, 7};
  int owner_slots[$];
  int shadow_slots[$];
  int rate_bound_ticks;
  int cycle_bound_ticks;
  int arm_cycle;
  int integration_cycle;
  int integration_slot;
  int first_cycle;
  int cycle;
  int macrotick;
  int segment;
  int seen;
  int started;
  int whole;
  int counted;
  int frames;
  int lengths;
  int compared;
  int reads_before[MaxNodes];
  bit reached;
  real ticks_per_clock;
  real cluster_ticks;
  real kept_ticks;
  real shift_ticks;
  real late_ns;
  real window_ns;
  real cycle_actual_ns;
  logic [31:0] status;
  logic [31:0] measured;
  logic [31:0] value;
  logic [31:0] poc;
  realtime start;
  realtime armed_at;
  realtime run_at;
  realtime first_start_at;
  realtime follow_at;
  realtime joined_at;
  realtime end_ns;
  victim = LateRateNode;
  liar = LateRateFaulty;
  if (!$value$plusargs("late_ticks=%d", late_ticks)) late_ticks = 951;
  if (!$value$plusargs("bg_slow_ppm=%d", slow_ppm)) slow_ppm = 2847;
  if (nodes != 5 || !arm_guardians || rate != 0)
    fail_now("guardian_rate_late needs +nodes=5, +arm_guardians and +rate=0");

  // Run every clk_i and the other guardians at the node's clk_i, its guardian slow_ppm slower
  set_roles("sccss");
  clk_rate_ppb = slow_ppm * 500;
  for (int n = 0; n < nodes; n++) begin
    clk_ppb[n] = clk_rate_ppb;
    bg_ppb[n] = clk_rate_ppb;
    jitter_ps[n] = 40;
  end
  bg_ppb[victim] = int'(((1.0 + real'(clk_rate_ppb) * 1.0e-9) * (1.0 - real'(slow_ppm) * 1.0e-6) -
                         1.0) * 1.0e9);
  if (clk_rate_ppb > 1_500_000 || bg_ppb[victim] < -1_500_000)
    fail_now($sformatf("%0d ppm between the oscillators of node %0d does not fit 1,500 ppm each",
                       slow_ppm, victim));

  // Build the schedule of 7 static slots of 54 MT and 29 minislots in cycles of 2,000 MT
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    evidence_slots[n] = {keys[n]};
    c = evidence_cfg(n, keys[n], 7, 54, 2000, 13, 4, 10);
    c.minislots = 29;
    c.minislot_len = 28;
    c.minislot_ap = 14;
    c.symbol_window = 9;
    c.nit_len = 801;
    c.rate_limit = 148;
    c.listen_timeout = 2040;
    node_cfg[n] = c;
    model.add_node(c);
  end
  evidence_buffers(liar);
  guardian_margin_set = LateRateMargin;
  guardian_tolerance_set = LateRateTolerance;
  check_guardian_rules(guardian_margin_set, guardian_tolerance_set);
  watchdog_cycles = longint'(70) * longint'(node_cfg[0].cycle_len) * 80;

  // Predict what the node's guardian counts, and stop where the faulty node cannot move it
  ticks_per_clock = (1.0 + real'(bg_ppb[victim]) * 1.0e-9) /
      (1.0 + real'(clk_ppb[victim]) * 1.0e-9);
  cluster_ticks = real'(node_cfg[victim].cycle_len) * 80.0 * ticks_per_clock;
  kept_ticks = cluster_ticks + real'(late_ticks) * (1.0 + real'(bg_ppb[victim]) * 1.0e-9) /
      (1.0 + real'(bg_ppb[liar]) * 1.0e-9);
  rate_bound_ticks = int'((longint'(80) * LateRateBound * 1074) >> 20);
  cycle_bound_ticks = node_cfg[victim].cycle_len * rate_bound_ticks / 1024;
  shift_ticks = (real'(node_cfg[victim].cycle_len * 80) -
                 real'((node_cfg[liar].static_slots - 1) * node_cfg[liar].slot_len * 80 +
                       node_cfg[liar].action_point * 80 + (node_cfg[liar].tss_len + 3) * 8)) *
      (kept_ticks - cluster_ticks) / kept_ticks;
  $display("guardian_rate_late: node %0d guardian counts %0.1f ticks in a cycle of the cluster and %0.1f from an on-time faulty frame to the late one (C %0d, B_r %0d, B_c %0d), a slot %0d prediction at that rate %0.1f ticks late",
           victim, cluster_ticks, kept_ticks, node_cfg[victim].cycle_len * 80, rate_bound_ticks,
           cycle_bound_ticks, node_cfg[liar].static_slots, shift_ticks);
  if (kept_ticks - real'(node_cfg[victim].cycle_len * 80) > real'(cycle_bound_ticks) ||
      shift_ticks <= real'(LateRateTolerance))
    fail_now("the faulty node's late frame measures no length within B_c that moves a prediction past the tolerance");

  // Keep the late frame inside the faulty node's own owner window
  late_ns = 12.5 * real'(late_ticks) / (1.0 + real'(bg_ppb[liar]) * 1.0e-9) +
      real'(frame_bits(node_cfg[liar].static_payload, 1'b0, node_cfg[liar].tss_len)) * bit_ns(rate);
  window_ns = real'(node_cfg[liar].slot_len - 2 * node_cfg[liar].action_point) * 1000.0 +
      12.5 * real'(LateRateMargin);
  $display("guardian_rate_late: faulty frame %0d ticks late, %0.0f ns from its action point to its end, owner window %0.0f ns",
           late_ticks, late_ns, window_ns);
  if (late_ns > window_ns - 1000.0)
    fail_now("the late frame does not end inside the faulty node's own window");

  // Configure every node, arm every guardian but the node's, and wait for the node's rate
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
            if (node == victim) configure_unarmed(node, LateRateBound);
            else configure_node(node);
            ready_node(node);
          end
        join_none
      end
      wait fork;
    end
  join
  show_rate_guardian(victim, "rate learned", status, measured);
  host[victim].read_ok(GdRate, value);
  $display("guardian_rate_late: node %0d GD_RATE %0d, expected %0.1f", victim, value[20:0],
           81920.0 * ticks_per_clock);
  if (status[2:0] != 3'd0 || !status[13])
    fail_now($sformatf("node %0d guardian not UNARMED with a learned rate", victim));
  if (real'(value[20:0]) < 81920.0 * ticks_per_clock - 2.0 ||
      real'(value[20:0]) > 81920.0 * ticks_per_clock + 2.0)
    error($sformatf("node %0d GD_RATE %0d, expected %0.1f", victim, value[20:0],
                    81920.0 * ticks_per_clock));

  // Run the cluster without the node
  for (int n = 0; n < nodes; n++) if (n != victim) run_node(n);
  start_services();
  start = $realtime;
  forever begin
    bit all;
    all = 1'b1;
    for (int n = 0; n < nodes; n++) if (n != victim && normal_since[n] < 0) all = 1'b0;
    if (all) break;
    if ($realtime - start > 30.0 * real'(cycle_ns(0)))
      fail_now("the cluster without the node reached no normal operation within 30 cycles");
    #(real'(poll_ns));
  end
  #(2.0 * real'(cycle_ns(0)));
  check_drivers = 1'b1;
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    show_guardian(n, "cluster running", status);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d in the running cluster, expected SYNC", n,
                      status[2:0]));
  end

  // Make the faulty node send from here on
  faulty[liar] = 1'b1;
  checked_apart[liar] = 1'b1;
  service_read[liar] = 1'b0;
  rate_stop = 1'b0;
  rate_sent = 0;
  fork
    send_rate_frames(liar, late_ticks);
  join_none
  start = $realtime;
  while (rate_sent < 2) begin
    if ($realtime - start > 4.0 * real'(cycle_ns(0)))
      fail_now("the faulty node sent no two frames within 4 cycles");
    #(real'(poll_ns));
  end
  check_rate_frame(0, liar, 1'b1);
  check_rate_frame(1, liar, 1'b1);

  // Wait for the late frame of an odd cycle, then for the end of that static segment
  seen = rate_sent;
  forever begin
    while (rate_sent == seen) #(real'(poll_ns));
    seen = rate_sent;
    if (rate_cycle[seen-1] % 2 == 1) break;
  end
  arm_cycle = rate_cycle[seen-1];
  wait_until(rate_fall[seen-1] + real'(node_cfg[liar].static_slots * node_cfg[liar].slot_len -
                                       node_cfg[liar].action_point + 10) * 1000.0);

  // Arm the node's guardian and run the node
  owner_slots = {node_cfg[victim].key_slot};
  host[victim].configure_guardian(node_cfg[victim], owner_slots, shadow_slots, LateRateMargin,
                                  LateRateTolerance, LateRateBound, node_cfg[victim].slot_len,
                                  node_cfg[victim].minislots * node_cfg[victim].minislot_len, 1'b0,
                                  1'b0, errors);
  armed_at = $realtime;
  show_rate_guardian(victim, $sformatf("armed in cycle %0d", arm_cycle), status, measured);
  if (status[2:0] != 3'd1 || !status[13] || status[31:16] != 0 || measured[20:0] != 0)
    error($sformatf("node %0d guardian GD_STATUS %08h GD_MEASURED %0d after arming, expected UNSYNC with a rate and none measured",
                    victim, status, measured[20:0]));
  own_watch_stop = 1'b0;
  watch_own_enable(victim);
  run_node(victim);
  run_at = $realtime;

  // Wait until the node integrates
  poc = '0;
  while (!(poc[3:0] == 4'(PocStartup) && poc[7:4] == 4'd6)) begin
    if ($realtime - run_at > 6.0 * real'(cycle_ns(0)))
      fail_now($sformatf("node %0d did not integrate within 6 cycles of its RUN (POC_STATUS %08h)",
                         victim, poc));
    host[victim].read_ok(RegPocStatus, poc);
    #(1000.0);
  end
  if (!last_other_frame(victim, integration_cycle, integration_slot))
    fail_now("no frame of the cluster on the wire at the integration");
  $display("%t guardian_rate_late: node %0d in INTEGRATION_CHECK after the slot %0d frame of cycle %0d",
           $realtime, victim, integration_slot, integration_cycle);
  if (integration_cycle != (arm_cycle + 2) % 64)
    error($sformatf("node %0d integrated in cycle %0d, expected on the pair of cycles %0d and %0d",
                    victim, integration_cycle, (arm_cycle + 1) % 64, (arm_cycle + 2) % 64));

  // Expect the faulty node's on-time frame as the first frame after the arming
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.start_ns < armed_at) continue;
    $display("guardian_rate_late: first frame after the arming %0.1f us later, header %010h",
             (f.start_ns - armed_at) / 1000.0, f.header);
    if (f.is_symbol || int'(f.header[11:6]) != node_cfg[liar].node_id ||
        int'(f.header[24:19]) != (arm_cycle + 1) % 64)
      error($sformatf("the first frame after the arming is not the faulty node's frame of cycle %0d",
                      (arm_cycle + 1) % 64));
    break;
  end

  // Expect SYNC at the engine's first cycle start, with no cycle length measured yet
  first_cycle = (integration_cycle + 1) % 64;
  start = $realtime;
  reached = 1'b0;
  while ($realtime - start < 2.0 * real'(cycle_ns(0))) begin
    host[victim].cycle_position(cycle, macrotick, segment);
    if (cycle == first_cycle) begin
      reached = 1'b1;
      break;
    end
    #(2000.0);
  end
  if (!reached)
    fail_now($sformatf("node %0d engine did not reach cycle %0d", victim, first_cycle));
  first_start_at = $realtime;
  show_rate_guardian(victim, $sformatf("first cycle start, engine in cycle %0d at MT %0d",
                                       first_cycle, macrotick), status, measured);
  if (int'(status[2:0]) != GuardianSync || status[31:16] != 0)
    error($sformatf("node %0d guardian GD_STATUS %08h after the first cycle start of its engine, expected SYNC without a violation",
                    victim, status));
  if (measured[20:0] != 0)
    error($sformatf("node %0d GD_MEASURED %0d after the first cycle start of its run, expected none",
                    victim, measured[20:0]));

  // Follow the guardian once per cycle, after the node's key slot action point
  cycle_actual_ns = real'(cycle_ns(victim)) * clk_period_ns(victim) / 12.5;
  follow_at = first_start_at + real'((node_cfg[victim].key_slot - 1) * node_cfg[victim].slot_len +
                                     node_cfg[victim].action_point + 20) * 1000.0;
  compared = 0;
  joined_at = -1;
  for (int k = 1; k < LateRateCycles; k++) begin
    int last;
    wait_until(follow_at + real'(k - 1) * cycle_actual_ns);
    if (joined_at < 0 && normal_since[victim] >= 0) begin
      joined_at = normal_since[victim];
      for (int n = 0; n < nodes; n++)
        reads_before[n] = rx_checked[n].exists(node_cfg[victim].key_slot) ?
            rx_checked[n][node_cfg[victim].key_slot] : 0;
    end
    show_rate_guardian(victim, $sformatf("cycle %0d of the run", k), status, measured);
    host[victim].read_ok(RegPocStatus, poc);
    if (int'(status[2:0]) != GuardianSync || status[31:16] != 0)
      error($sformatf("node %0d guardian GD_STATUS %08h in cycle %0d of its run, expected SYNC without a violation",
                      victim, status, k));

    // Compare the length with the node's last two transmit starts, counted in its clk_i cycles
    last = txen_fall[victim][0].size() - 1;
    if (last >= 1 && $realtime - txen_fall[victim][0][last] < 100_000.0 &&
        txen_fall[victim][0][last] - txen_fall[victim][0][last-1] < 1.01 * cycle_actual_ns) begin
      real expected;
      expected = real'(txen_fall_clk[victim][0][last] - txen_fall_clk[victim][0][last-1]) *
          ticks_per_clock;
      compared++;
      if (real'(measured[20:0]) < expected - 8.0 || real'(measured[20:0]) > expected + 8.0)
        error($sformatf("node %0d GD_MEASURED %0d in cycle %0d of its run, its engine's cycle lasted %0.1f ticks",
                        victim, measured[20:0], k, expected));
    end else if (k >= 2 && (real'(measured[20:0]) < cluster_ticks - 40.0 ||
                            real'(measured[20:0]) > cluster_ticks + 40.0)) begin
      error($sformatf("node %0d GD_MEASURED %0d in cycle %0d of its run, the cluster's cycle is %0.1f ticks",
                      victim, measured[20:0], k, cluster_ticks));
    end
    if (k >= 5 && poc[3:0] != 4'(PocNormalActive))
      error($sformatf("node %0d POC_STATUS %08h in cycle %0d of its run, expected NORMAL_ACTIVE",
                      victim, poc, k));
  end
  end_ns = $realtime;
  rate_stop = 1'b1;
  own_watch_stop = 1'b1;
  stop_services();
  show_rate_guardian(victim, "end", status, measured);
  $display("guardian_rate_late: %0d lengths compared with the node's own cycle", compared);
  if (compared < LateRateCycles - 6) error($sformatf("only %0d lengths compared", compared));

  // Expect every faulty frame on the wire as sent, and the other guardians in SYNC
  foreach (rate_fall[k]) if (rate_fall[k] < end_ns - 100_000.0) check_rate_frame(k, liar, 1'b0);
  for (int n = 0; n < nodes; n++) begin
    if (n == victim || n == liar) continue;
    show_guardian(n, "end", status);
    if (int'(status[2:0]) != GuardianSync)
      error($sformatf("node %0d guardian in state %0d at the end, expected SYNC", n, status[2:0]));
  end

  // Expect every frame of the node whole on the wire and read by every good host
  check_own_frames("guardian_rate_late", victim, run_at, end_ns - 50_000.0, started, whole,
                   counted);
  if (started < 16 || counted < started / 2)
    error($sformatf("only %0d frames of node %0d to check, %0d compared", started, victim, counted));
  if (joined_at < 0) fail_now($sformatf("node %0d reached no normal operation", victim));
  check_slot_reads("guardian_rate_late", victim, reads_before, 6);
  for (int n = 0; n < nodes; n++)
    if (n != liar && normal_since[n] < 0) error($sformatf("node %0d left normal operation", n));
  check_wire(joined_at + real'(cycle_ns(0)), end_ns - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("guardian_rate_late: %0d faulty frames sent, %0d frames checked on the wire from one cycle after node %0d joined",
           rate_sent, frames, victim);
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask
