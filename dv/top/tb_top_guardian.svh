// Guardian tests in the cluster

localparam int GuardianUnarmed = 0;
localparam int GuardianSync = 3;

// Read every live node's guardian status
task automatic read_guardians(output logic [31:0] status[MaxNodes]);
  for (int n = 0; n < nodes; n++) begin
    status[n] = '0;
    if (crashed[n]) continue;
    host[n].read_ok(GdStatus, status[n]);
  end
endtask

// Expect every live guardian in SYNC, with the given stuck flags and no babble flag
task automatic check_guardians(string step, bit [1:0] stuck_expected, int skip = -1);
  logic [31:0] status[MaxNodes];
  read_guardians(status);
  for (int n = 0; n < nodes; n++) begin
    if (crashed[n] || n == skip) continue;
    $display("%t %s: node %0d GD_STATUS %08h (state %0d, stuck %b, babble %b, violations %0d)",
             $realtime, step, n, status[n], status[n][2:0], status[n][9:8], status[n][11:10],
             status[n][31:16]);
    if (int'(status[n][2:0]) != GuardianSync)
      error($sformatf("%s: node %0d guardian in state %0d, expected SYNC", step, n,
                      status[n][2:0]));
    if (status[n][9:8] != stuck_expected)
      error($sformatf("%s: node %0d stuck flags %b, expected %b", step, n, status[n][9:8],
                      stuck_expected));
    if (status[n][11:10] != 2'b00)
      error($sformatf("%s: node %0d babble flags %b, expected none", step, n, status[n][11:10]));
  end
endtask

// A channel held low in normal operation is flagged stuck by every guardian, traffic goes on
task automatic test_guardian_stuck();
  int frames;
  int lengths;
  int ch;
  realtime all_at;
  ch = 1;
  set_roles("ccsp");
  spread_oscillators(500, 40);
  setup_cluster(4, 250, 8, 1'b1);
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;

  // Check the guardians in normal operation
  #(4.0 * real'(cycle_ns(0)));
  check_guardians("before the fault", 2'b00);

  // Hold channel B low for 8 cycles
  $display("%t guardian_stuck: channel B held low for 8 cycles", $realtime);
  stick_channel(ch, $realtime, 8.0 * real'(cycle_ns(0)));
  #(7.0 * real'(cycle_ns(0)));
  check_guardians("channel B low", 2'b10);
  #(1.0 * real'(cycle_ns(0)));
  $display("%t guardian_stuck: channel B released", $realtime);

  // Clear the stuck flags once the channel is free again
  #(2.0 * real'(cycle_ns(0)));
  for (int n = 0; n < nodes; n++) host[n].write_ok(GdCtrl, 32'h0000_0C00);
  #(4.0 * real'(cycle_ns(0)));
  check_guardians("after the clear", 2'b00);
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("guardian_stuck: %0d frames on the wire, %0d slots read while channel B was low", frames,
           stuck_reads);
  if (stuck_reads == 0) error("no slot was read while the channel was held low");
  if (model.channel_seen[1-ch] == 0) error("no frame was delivered from the free channel");
endtask

// A reset of one node's bg_clk_i domain alone in normal operation
task automatic test_guardian_reset_bg();
  int frames;
  int lengths;
  int victim;
  int driven;
  logic [1:0] resp;
  logic [31:0] value;
  realtime all_at;
  realtime reset_at;
  realtime rearmed_at;
  realtime resync_at;
  victim = 2;
  set_roles("ccsp");
  spread_oscillators(200, 40);
  setup_cluster(4, 250, 8, 1'b1);
  watchdog_cycles = longint'(360) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  #(4.0 * real'(cycle_ns(0)));
  check_guardians("before the reset", 2'b00);

  // Reset the bg_clk_i domain in the middle of a cycle
  #(real'(random_below(cycle_ns(0))));
  reset_at = $realtime;
  $display("%t guardian_reset_bg: node %0d bg_clk_i domain in reset", $realtime, victim);
  bg_rst_n[victim] = 1'b0;

  // Accept any status of the slots received while the guardian is down
  for (int ch = 0; ch < 2; ch++) begin
    dont_care_from[ch].push_back(reset_at);
    dont_care_to[ch].push_back(reset_at + 1.0e9);
  end
  #(2000.0);

  // Expect SLVERR from the guardian registers and OKAY from the rest of the port
  host[victim].read(GdStatus, value, resp);
  if (resp != RespSlverr) error($sformatf("GD_STATUS read in reset answered %0d, expected SLVERR", resp));
  host[victim].write(GdWindowCfg, 32'h0000_0001, resp);
  if (resp != RespSlverr)
    error($sformatf("GD_WINDOW_CFG write in reset answered %0d, expected SLVERR", resp));
  host[victim].read(RegPocStatus, value, resp);
  if (resp != RespOkay) error("POC_STATUS read during the guardian reset answered SLVERR");
  driven = 0;
  for (int i = 0; i < 100; i++) begin
    if (driving[victim] != 2'b00) driven++;
    #(100.0);
  end
  if (driven != 0) error($sformatf("node %0d drove the bus %0d times with its guardian in reset",
                                   victim, driven));

  // Release and access in the first cycle after the reset ends
  @(posedge bg_clk[victim]);
  bg_rst_n[victim] = 1'b1;
  @(posedge clk[victim]);
  host[victim].read(GdStatus, value, resp);
  $display("%t guardian_reset_bg: first GD_STATUS read after the release answered %0d, %08h",
           $realtime, resp, value);
  if (resp == RespOkay && value[2:0] != 3'(GuardianUnarmed))
    error($sformatf("GD_STATUS %08h after the reset, expected UNARMED", value));

  // Wait for the synchronized release, then reprogram and re-arm
  for (int i = 0; i < 64; i++) begin
    host[victim].read(GdStatus, value, resp);
    if (resp == RespOkay) break;
  end
  if (resp != RespOkay) fail_now("guardian registers still answer SLVERR after the reset");
  if (value != 32'h0) error($sformatf("GD_STATUS %08h after the reset, expected 0", value));
  arm_guardian(victim);
  rearmed_at = $realtime;
  wait_guardian_rate(victim);

  // Wait for the guardian to resynchronize to the bus
  resync_at = -1;
  for (int i = 0; i < 400; i++) begin
    host[victim].read_ok(GdStatus, value);
    if (int'(value[2:0]) == GuardianSync) begin
      resync_at = $realtime;
      break;
    end
    #(real'(cycle_ns(0)) / 4.0);
  end
  if (resync_at < 0) fail_now("the guardian did not return to SYNC after the re-arm");
  for (int ch = 0; ch < 2; ch++) dont_care_to[ch][$] = resync_at + real'(cycle_ns(0));
  $display("%t guardian_reset_bg: guardian down %0.3f ms, re-armed after %0.3f ms, SYNC again",
           $realtime, (resync_at - reset_at) / 1.0e6, (rearmed_at - reset_at) / 1.0e6);

  // Check the wire before the reset and after the resynchronization
  #(8.0 * real'(cycle_ns(0)));
  check_guardians("after the reset", 2'b00);
  if (!$test$plusargs("reset_pair")) stop_services();
  check_wire(all_at + real'(cycle_ns(0)), reset_at - real'(cycle_ns(0)), frames);
  $display("guardian_reset_bg: %0d frames before the reset", frames);
  check_wire(resync_at + 2.0 * real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  $display("guardian_reset_bg: %0d frames after the resynchronization", frames);

  // Reset both domains of the victim, clk_i while the guardian holds an access in its table clear
  if ($test$plusargs("reset_pair")) begin
    guardian_reset_pair(victim, reset_at);
    check_guardians("after both resets", 2'b00);
    stop_services();
    check_wire(dont_care_to[0][$] + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
    $display("guardian_reset_bg: %0d frames after the node rejoined", frames);
  end
  report_model(lengths);
endtask

// Present a write on a node's port and wait for its response, or leave it presented
task automatic present_write(int n, logic [15:0] addr, logic [31:0] value, int limit,
                             output bit answered, output logic [1:0] resp);
  virtual stg_dv_axi_if bus;
  int waited;
  bus = axi_vif[n];
  answered = 1'b0;
  resp = RespOkay;
  @(negedge clk[n]);
  bus.req.awvalid = 1'b1;
  bus.req.awaddr  = addr;
  bus.req.wvalid  = 1'b1;
  bus.req.wdata   = value;
  bus.req.wstrb   = 4'hF;
  bus.req.bready  = 1'b1;
  for (waited = 0; waited < limit; waited++) begin
    bit aw_take;
    bit w_take;
    aw_take = bus.req.awvalid && bus.awready;
    w_take  = bus.req.wvalid && bus.wready;
    if (bus.bvalid) begin
      answered = 1'b1;
      resp = bus.bresp;
    end
    @(posedge clk[n]);
    #0.001;
    if (aw_take) bus.req.awvalid = 1'b0;
    if (w_take) bus.req.wvalid = 1'b0;
    if (answered) begin
      bus.req.bready = 1'b0;
      break;
    end
    @(negedge clk[n]);
  end
endtask

// Reset a node's bg_clk_i domain, hold a guardian access through the table clear that follows,
// reset clk_i with it in flight, release clk_i before the clear ends and access at once
task automatic guardian_reset_pair(int n, output realtime reset_at);
  logic [31:0] value;
  logic [31:0] rate_value;
  logic [1:0] resp;
  bit answered;
  bit held;
  realtime clear_end;
  realtime all_at;
  realtime resync_at;
  stop_services();
  reset_at = $realtime;
  normal_since[n] = -1;
  model.normal[n] = 1'b0;

  // End the node's live interval here, because the stopped service does not see the reset, and
  // the node sends its vector again only from its second full cycle after it rejoins
  model.set_live(n, 1'b0, reset_at, real'(cycle_ns(0)));
  for (int ch = 0; ch < 2; ch++) begin
    dont_care_from[ch].push_back(reset_at);
    dont_care_to[ch].push_back(reset_at + 1.0e9);
  end

  // Reset bg_clk_i, and write in the first clk_i cycle after its release until one is held
  $display("%t guardian_reset_bg: node %0d bg_clk_i domain in reset again", $realtime, n);
  bg_rst_n[n] = 1'b0;
  #(1000.0);
  @(negedge bg_clk[n]);
  bg_rst_n[n] = 1'b1;
  clear_end = $realtime + 130.0 * 12.5;
  held = 1'b0;
  for (int i = 0; i < 20 && !held; i++) begin
    present_write(n, GdStatus, 32'h1, 40, answered, resp);
    if (!answered) held = 1'b1;
    else if (resp != RespSlverr) error("GD_STATUS write after the bg_clk_i reset answered OKAY");
  end
  if (!held) fail_now("no guardian access was held through the table clear");
  $display("%t guardian_reset_bg: access held %0.0f ns before the table clear ends", $realtime,
           clear_end - $realtime);

  // Reset clk_i with the access in flight, and release it well inside the clear
  rst_n[n] = 1'b0;
  host[n].reset_signals();
  if (clear_end - 600.0 > $realtime) #(clear_end - 600.0 - $realtime);
  rate_value = 32'h0000_0BB8;
  access_at_release(n, GdStatus, RespOkay, 32'h0, GdRateCfg, rate_value, RespOkay, 1'b0);
  host[n].reset_signals();
  host[n].read_ok(GdRateCfg, value);
  if (value !== rate_value)
    error($sformatf("GD_RATE_CFG %08h after the write at the clk_i release, expected %08h", value,
                    rate_value));
  host[n].read_ok(RegPocStatus, value);
  if (value[3:0] != 4'(PocConfig)) error($sformatf("POC_STATUS %08h after the clk_i reset", value));

  // Reconfigure the node and its guardian, and let it rejoin
  service_stop = 1'b0;
  for (int m = 0; m < nodes; m++) begin
    if (m == n) continue;
    fork
      automatic int node = m;
      node_service(node);
    join_none
  end
  bring_up(n, node_cfg[n].coldstart);
  fork
    node_service(n);
  join_none
  model.normal[n] = 1'b1;
  wait_live_normal(60.0 * real'(cycle_ns(0)), all_at);
  resync_at = -1;
  for (int i = 0; i < 400; i++) begin
    host[n].read_ok(GdStatus, value);
    if (int'(value[2:0]) == GuardianSync) begin
      resync_at = $realtime;
      break;
    end
    #(real'(cycle_ns(0)) / 4.0);
  end
  if (resync_at < 0) fail_now("the guardian did not return to SYNC after both resets");
  for (int ch = 0; ch < 2; ch++) dont_care_to[ch][$] = resync_at + real'(cycle_ns(0));
  $display("%t guardian_reset_bg: node %0d back in normal operation and SYNC %0.3f ms after the resets",
           $realtime, n, (resync_at - reset_at) / 1.0e6);
  #(8.0 * real'(cycle_ns(0)));
endtask

// An engine that holds its transmit enable low is cut off by its own guardian
task automatic test_guardian_babble();
  int frames;
  int lengths;
  int victim;
  logic [31:0] status[MaxNodes];
  realtime all_at;
  realtime fault_at;
  victim = 3;
  set_roles("ccsp");
  spread_oscillators(500, 40);
  setup_cluster(4, 250, 8, 1'b1);
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  #(4.0 * real'(cycle_ns(0)));
  check_guardians("before the fault", 2'b00);

  // Force the engine enable of the plain node low for 6 cycles
  #(real'(random_below(cycle_ns(0))));
  fault_at = $realtime;

  // Check the wire before the fault, while the victim still counts as a good node
  check_wire(all_at + real'(cycle_ns(0)), fault_at, frames);
  $display("guardian_babble: %0d frames before the fault", frames);
  for (int ch = 0; ch < 2; ch++) begin
    dont_care_from[ch].push_back(fault_at - real'(cycle_ns(0)));
    dont_care_to[ch].push_back(fault_at + real'(cycle_ns(0)));
  end
  faulty[victim] = 1'b1;
  model.normal[victim] = 1'b0;
  $display("%t guardian_babble: node %0d engine enable held low for 6 cycles", $realtime, victim);
  engine_babble[victim] = 1'b1;
  #(6.0 * real'(cycle_ns(0)));
  engine_babble[victim] = 1'b0;
  $display("%t guardian_babble: node %0d engine enable released", $realtime, victim);

  // Expect babble on both channels of the victim alone
  #(2.0 * real'(cycle_ns(0)));
  read_guardians(status);
  $display("%t guardian_babble: node %0d GD_STATUS %08h", $realtime, victim, status[victim]);
  if (status[victim][11:10] != 2'b11)
    error($sformatf("node %0d babble flags %b, expected 11", victim, status[victim][11:10]));
  check_guardians("after the babble", 2'b00, victim);
  stop_services();
  check_wire(fault_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("guardian_babble: %0d frames after the fault, which came %0.3f ms after normal operation", frames,
           (fault_at - all_at) / 1.0e6);
  if (frames == 0) error("no frame was checked");
endtask

localparam int GuardianProvisional = 2;
localparam int GuardianBlocked = 4;

// Times at which a node's transceiver drove each channel
realtime drive_from[MaxNodes][2][$];
realtime drive_to[MaxNodes][2][$];

// Times at which a test drove a forged frame from a node's pads
realtime forged_from[$];
realtime forged_to[$];

// Record every interval in which a node drives a channel, for the rest of the test
task automatic record_drives(int n);
  fork
    begin
      logic [1:0] was;
      was = 2'b00;
      forever begin
        @(driving_flat);
        for (int ch = 0; ch < 2; ch++) begin
          if (driving_flat[2*n+ch] && !was[ch]) begin
            drive_from[n][ch].push_back($realtime);
            drive_to[n][ch].push_back(1.0e18);
          end
          if (!driving_flat[2*n+ch] && was[ch])
            drive_to[n][ch][drive_to[n][ch].size()-1] = $realtime;
          was[ch] = driving_flat[2*n+ch];
        end
      end
    end
  join_none
endtask

// Read one node's guardian status and print it
task automatic show_guardian(int n, string step, output logic [31:0] status);
  host[n].read_ok(GdStatus, status);
  $display("%t %s: node %0d GD_STATUS %08h (state %0d, stuck %b, babble %b, violations %0d)",
           $realtime, step, n, status, status[2:0], status[9:8], status[11:10], status[31:16]);
endtask

// Start of static slot 1 of the cluster cycle that holds a time, from the transmit starts of the
// good nodes at their pins. Returns 0 when no good node sent within a cycle before.
function automatic bit cluster_slot_one(realtime at, output realtime start);
  realtime best;
  bit found;
  found = 1'b0;
  for (int n = 0; n < nodes; n++) begin
    if (faulty[n]) continue;
    for (int i = txen_fall[n][0].size() - 1; i >= 0; i--) begin
      realtime t;
      t = txen_fall[n][0][i];
      if (t > at) continue;
      if (at - t > real'(cycle_ns(0))) break;
      t = t - clk_period_ns(n) -
          real'((node_cfg[n].key_slot - 1) * node_cfg[n].slot_len + node_cfg[n].action_point) *
          1000.0;
      if (!found || t > best) best = t;
      found = 1'b1;
      break;
    end
  end
  start = best;
  return found;
endfunction

// SR-1: a node's engine runs its schedule late behind its armed guardian. Its clk_i oscillator
// is held for the shift while bg_clk_i runs on. The engine first withholds its cycle start and
// then resumes with its cycle start, its schedule and its transmissions all late by the shift,
// which is the faulty engine of SR-1 seen only at the ports. The cycle length is chosen so that
// the shifted key slot frame falls on another node's action point.
task automatic test_guardian_sr1();
  int frames;
  int lengths;
  int victim;
  int shift_mt;
  int cycle_mt;
  int margin_ticks;
  int attempts;
  int outside;
  int own_frames;
  int tx_before;
  logic [31:0] status;
  logic [31:0] poc;
  realtime all_at;
  realtime resume_at;
  victim = 3;
  if (!$value$plusargs("shift_mt=%d", shift_mt)) shift_mt = 250;
  if (!$value$plusargs("cycle_mt=%d", cycle_mt)) cycle_mt = 338;
  set_roles("ccsp");
  spread_oscillators(500, 40);
  guardian_precision_ticks = 80;
  setup_cluster(4, cycle_mt, 8, 1'b1);
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;
  for (int n = 0; n < nodes; n++) record_drives(n);
  start_nodes(1'b1, 1'b1);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  #(4.0 * real'(cycle_ns(0)));
  check_guardians("before the fault", 2'b00);

  // Stop the victim's clk_i just after its own frame, for the shift
  tx_before = txen_fall[victim][0].size();
  wait_tx_starts(victim, tx_before + 1);
  #(real'(frame_mt(node_cfg[victim].static_payload, 1'b1, 5, rate) + 2) * 1000.0);
  faulty[victim] = 1'b1;
  crashed[victim] = 1'b1;
  checked_apart[victim] = 1'b1;
  model.normal[victim] = 1'b0;
  // Accept the victim's last frame before the hold, which a late read places after the hold
  for (int ch = 0; ch < 2; ch++) begin
    dont_care_from[ch].push_back($realtime - 40_000.0);
    dont_care_to[ch].push_back($realtime + 0.6 * real'(cycle_ns(0)));
  end
  tx_before = txen_fall[victim][0].size();
  $display("%t guardian_sr1: node %0d clk_i held for %0d MT, bg_clk_i running", $realtime, victim,
           shift_mt);
  clk_hold[victim] = 1'b1;
  #(real'(shift_mt) * 1000.0);
  clk_hold[victim] = 1'b0;
  resume_at = $realtime;
  $display("%t guardian_sr1: node %0d clk_i running again, its schedule %0d MT late", $realtime,
           victim, shift_mt);

  // Read the victim's guardian once its first late frame is due, and again later
  #(2.0 * real'(cycle_ns(0)));
  show_guardian(victim, "after the first late frame", status);
  host[victim].read_ok(RegPocStatus, poc);
  $display("%t guardian_sr1: node %0d POC_STATUS %08h", $realtime, victim, poc);
  #(8.0 * real'(cycle_ns(0)));
  show_guardian(victim, "end of the test", status);
  host[victim].read_ok(RegPocStatus, poc);
  $display("%t guardian_sr1: node %0d POC_STATUS %08h", $realtime, victim, poc);
  if (int'(status[2:0]) == GuardianSync || int'(status[2:0]) == GuardianProvisional ||
      int'(status[2:0]) == GuardianUnarmed)
    error($sformatf("node %0d guardian in state %0d behind a late engine, expected UNSYNC",
                    victim, status[2:0]));
  if (status[31:16] == 0) error("the late cycle starts counted no guardian violation");
  check_guardians("end of the test", 2'b00, victim);
  stop_services();

  // The victim's engine must have tried to send late
  attempts = 0;
  for (int ch = 0; ch < 2; ch++)
    foreach (txen_fall[victim][ch][i]) if (txen_fall[victim][ch][i] > resume_at) attempts++;
  if (attempts == 0) error("the late engine never tried to send, SR-1 was not exercised");

  // Every drive of the victim lies inside its key slot window of the cluster schedule
  margin_ticks = 5 + node_cfg[victim].offset_limit + guardian_precision_ticks + 2 +
      int'(longint'(node_cfg[victim].cycle_len) * 80 * guardian_rate_bound() / 1_000_000) + 1;
  outside = 0;
  own_frames = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (drive_from[victim][ch][i]) begin
      realtime slot_one;
      realtime open_ns;
      realtime close_ns;
      if (drive_from[victim][ch][i] < all_at) continue;
      if (!cluster_slot_one(drive_from[victim][ch][i], slot_one)) begin
        error($sformatf("no cluster cycle found for a drive of node %0d at %0t", victim,
                        drive_from[victim][ch][i]));
        continue;
      end
      open_ns = slot_one + real'((node_cfg[victim].key_slot - 1) * node_cfg[victim].slot_len +
                                 node_cfg[victim].action_point) * 1000.0 -
          real'(margin_ticks) * 12.5 - 1000.0;
      close_ns = slot_one + real'(node_cfg[victim].key_slot * node_cfg[victim].slot_len -
                                  node_cfg[victim].action_point) * 1000.0 +
          real'(margin_ticks) * 12.5 + 1000.0;
      if (drive_from[victim][ch][i] >= open_ns && drive_to[victim][ch][i] <= close_ns) begin
        own_frames++;
        continue;
      end
      outside++;
      error($sformatf("node %0d drove channel %s from %0t to %0t, outside its window %0t to %0t",
                      victim, ch ? "B" : "A", drive_from[victim][ch][i], drive_to[victim][ch][i],
                      open_ns, close_ns));
    end
  end

  // Every frame on the wire from the victim is its own key slot frame from before the fault
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (f.is_symbol || f.start_ns < resume_at || !f.header_crc_ok) continue;
      if (int'(f.header[11:6]) == node_cfg[victim].node_id)
        error($sformatf("frame of node %0d on channel %s at %0t after its engine went late",
                        victim, ch ? "B" : "A", f.start_ns));
    end
  end
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display(
      "guardian_sr1: %0d late transmit attempts of node %0d, %0d drives inside its window, %0d outside, %0d frames of the others checked on the wire",
      attempts, victim, own_frames, outside, frames);
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask

// Drive a frame from a node's pads, behind its guardian, as a faulty engine does
task automatic forge_from_pads(int n, header_t h, int payload_words);
  byte unsigned payload[$];
  byte unsigned bytes[$];
  bit bits[$];
  realtime start;
  for (int i = 0; i < 2 * payload_words; i++) payload.push_back(8'(random_below(256)));
  frame_byte_list(h, 64'h0, payload, bytes);
  frame_wire_bits(bytes, node_cfg[n].tss_len, bits);
  start = $realtime;
  babble_txd[n] = 2'b11;
  babble[n] = 1'b1;
  foreach (bits[i]) begin
    babble_txd[n] = {2{bits[i]}};
    #(start + real'(i + 1) * bit_ns(rate) - $realtime);
  end
  babble_txd[n] = 2'b11;
  babble[n] = 1'b0;
endtask

// TR-2: the engine of a node that the cluster plans as a plain node is configured as a coldstart
// node with a short listen timeout, while its guardian holds the cluster's configuration. It is
// started alone, before the others, and sends a frame in its spare slot after every key slot
// frame from its pads. The good nodes are started once it has had its provisional run. The
// spare slot is open in its guardian's table through a transmit buffer of the engine, which
// +no_spare_buffer leaves out.
task automatic test_guardian_tr2();
  int frames;
  int lengths;
  int victim;
  int spare_slot;
  int alone_cycles;
  int forged;
  int forged_driven;
  int alone_frames;
  int early;
  bit spare_buffer;
  bit others_started;
  logic [31:0] status;
  realtime all_at;
  realtime run_at;
  realtime others_at;
  realtime formed_at;
  victim = 3;
  if (!$value$plusargs("alone_cycles=%d", alone_cycles)) alone_cycles = 5;
  spare_buffer = !$test$plusargs("no_spare_buffer");
  set_roles("ccsp");
  spread_oscillators(500, 40);
  guardian_precision_ticks = 80;
  setup_cluster(4, 250, 8, 1'b1);
  spare_slot = nodes + 1;
  if (spare_slot > node_cfg[0].static_slots) fail_now("no spare static slot for the faulty node");
  if (spare_buffer) model.add_buffer(victim, make_buffer(4, 1'b1, spare_slot, 0, 0, 1'b1, 1'b1, 4));
  faulty[victim] = 1'b1;
  checked_apart[victim] = 1'b1;
  model.normal[victim] = 1'b0;
  unchecked_slot[node_cfg[victim].key_slot] = 1'b1;
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;
  for (int n = 0; n < nodes; n++) record_drives(n);

  // Configure every node, the victim's guardian with the cluster's listen timeout first
  power_up();
  for (int n = 0; n < nodes; n++) begin
    service_write[n] = n != victim;
    service_read[n]  = n != victim;
  end
  arm_guardian(victim);
  node_cfg[victim].coldstart = 1'b1;
  node_cfg[victim].sync_node = 1'b1;
  node_cfg[victim].listen_timeout = node_cfg[victim].cycle_len * 3 / 10;
  $display("%t node %0d: engine configured as coldstart node, listen timeout %0d MT, its guardian %0d MT",
           $realtime, victim, node_cfg[victim].listen_timeout, node_cfg[0].listen_timeout);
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

  // Forge a frame in the spare slot after every key slot frame of the victim while it is alone
  others_started = 1'b0;
  forged = 0;
  fork
    begin
      int seen;
      seen = 0;
      while (!others_started) begin
        realtime fall;
        realtime rise;
        header_t h;
        if (txen_fall[victim][0].size() <= seen) begin
          #(500.0);
          continue;
        end
        fall = txen_fall[victim][0][seen];
        seen++;
        while (txen_n_all[victim][0] == 1'b0) #(100.0);
        rise = $realtime;
        if (rise - fall < 10_000.0 || others_started) continue;
        h.sync = 1'b0;
        h.startup = 1'b0;
        h.null_frame = 1'b0;
        h.membership = 1'b0;
        h.slot_id = spare_slot;
        h.cycle = forged % 64;
        h.length = 4;
        h.node_id = node_cfg[victim].node_id;
        #(fall + real'((spare_slot - node_cfg[victim].key_slot) * node_cfg[victim].slot_len) *
          1000.0 - $realtime);
        forged_from.push_back($realtime);
        forge_from_pads(victim, h, 4);
        forged_to.push_back($realtime);
        forged++;
      end
    end
  join_none

  // Run the victim alone, then the good nodes together
  run_node(victim);
  run_at = $realtime;
  #(real'(alone_cycles) * real'(cycle_ns(0)));
  others_started = 1'b1;
  show_guardian(victim, "end of the lone run", status);
  if (int'(status[2:0]) != GuardianBlocked)
    error($sformatf("node %0d guardian in state %0d after its lone provisional run, expected BLOCKED",
                    victim, status[2:0]));
  alone_frames = 0;
  foreach (wire_frames[0][i]) if (!wire_frames[0][i].is_symbol) alone_frames++;
  $display("%t guardian_tr2: %0d frames on the wire and %0d forged spare slot frames in the lone run",
           $realtime, alone_frames, forged);
  others_at = $realtime;
  for (int n = 0; n < nodes; n++) if (n != victim) run_node(n);
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    fork
      automatic int node = n;
      node_service(node);
    join_none
  end
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  $display("guardian_tr2: the good nodes in normal operation %0.3f ms after they were started",
           (all_at - others_at) / 1.0e6);
  check_drivers = 1'b1;
  #(8.0 * real'(cycle_ns(0)));
  show_guardian(victim, "end of the test", status);
  check_guardians("end of the test", 2'b00, victim);
  stop_services();

  // The cluster is formed once good nodes sent startup frames in two consecutive cycles
  formed_at = -1;
  begin
    int last_cycle;
    realtime last_at;
    last_cycle = -1;
    last_at = 0;
    foreach (wire_frames[0][i]) begin
      wire_frame_t f;
      int sender;
      f = wire_frames[0][i];
      if (f.is_symbol || !f.header_crc_ok || !f.header[38]) continue;
      sender = int'(f.header[11:6]) - 1;
      if (sender < 0 || sender >= nodes || faulty[sender]) continue;
      if (last_cycle >= 0 && int'(f.header[24:19]) == (last_cycle + 1) % 64 &&
          f.start_ns - last_at < 1.5 * real'(cycle_ns(0))) begin
        formed_at = f.start_ns;
        break;
      end
      if (int'(f.header[24:19]) != last_cycle) begin
        last_cycle = int'(f.header[24:19]);
        last_at = f.start_ns;
      end
    end
  end
  if (formed_at < 0) fail_now("no two consecutive cycles with startup frames of good nodes");
  $display("guardian_tr2: cluster formed at %0t, %0.3f ms after the good nodes were started",
           formed_at, (formed_at - others_at) / 1.0e6);

  // No forged frame and no frame of the victim outside its key slot reached the wire before that
  forged_driven = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (drive_from[victim][ch][i]) begin
      foreach (forged_from[k]) begin
        if (drive_from[victim][ch][i] < forged_to[k] && drive_to[victim][ch][i] > forged_from[k]) begin
          forged_driven++;
          error($sformatf("forged spare slot frame of node %0d drove channel %s at %0t", victim,
                          ch ? "B" : "A", drive_from[victim][ch][i]));
        end
      end
    end
  end
  early = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (f.start_ns >= formed_at) break;
      if (f.is_symbol || !f.header_crc_ok) continue;
      if (int'(f.header[11:6]) != node_cfg[victim].node_id) continue;
      if (int'(f.header[35:25]) == node_cfg[victim].key_slot) continue;
      early++;
      error($sformatf("node %0d frame in slot %0d on channel %s at %0t, before the cluster formed",
                      victim, f.header[35:25], ch ? "B" : "A", f.start_ns));
    end
  end
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display(
      "guardian_tr2: %0d forged spare slot frames, %0d of them driven, %0d frames of node %0d outside its key slot before the cluster formed, %0d frames checked on the wire",
      forged, forged_driven, early, victim, frames);
  if (forged < 2) error($sformatf("only %0d forged frames, the lone run was not exercised", forged));
  if (alone_frames == 0) error("the victim sent nothing in its lone run");
  if (alone_frames > 4)
    error($sformatf("%0d frames of the victim on channel A in its lone run, at most 4 cycles open",
                    alone_frames));
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask

// Idle time after which a guardian opens its startup window, as its registers give it
function automatic int guardian_listen_open(int listen_mt, int rate_bound);
  longint scaled;
  int cut;
  scaled = longint'(listen_mt) * longint'(rate_bound) * 64'd1074;
  cut = int'(scaled >> 30) + 1 + (rate == 1 ? 5 : rate == 2 ? 7 : 4);
  return listen_mt > cut ? listen_mt - cut : 0;
endfunction

// Shortest listen timeout that a guardian accepts for the cluster's cycle
function automatic int guardian_listen_min(int rate_bound);
  int listen_mt;
  listen_mt = node_cfg[0].cycle_len;
  while (guardian_listen_open(listen_mt, rate_bound) < node_cfg[0].cycle_len) listen_mt++;
  return listen_mt;
endfunction

// Node that leads the coldstart in guardian_listen_bound
localparam int ListenLeader = 0;

// Times at which the leader's guardian enable fell and rose at its pins
realtime leader_enable_fall[2][$];
realtime leader_enable_rise[2][$];

task automatic record_leader_enables();
  fork
    begin
      logic [1:0] was;
      was = g_node[ListenLeader].bgen_n;
      forever begin
        @(g_node[ListenLeader].bgen_n);
        for (int ch = 0; ch < 2; ch++) begin
          if (was[ch] && !g_node[ListenLeader].bgen_n[ch])
            leader_enable_fall[ch].push_back($realtime);
          if (!was[ch] && g_node[ListenLeader].bgen_n[ch])
            leader_enable_rise[ch].push_back($realtime);
        end
        was = g_node[ListenLeader].bgen_n;
      end
    end
  join_none
endtask

// Time since which the leader's guardian has held a channel enabled at a given time, or -1
function automatic realtime leader_enabled_since(int ch, realtime at);
  realtime since;
  since = -1.0;
  foreach (leader_enable_fall[ch][i]) if (leader_enable_fall[ch][i] <= at) since = leader_enable_fall[ch][i];
  if (since < 0.0) return -1.0;
  foreach (leader_enable_rise[ch][i])
    if (leader_enable_rise[ch][i] > since && leader_enable_rise[ch][i] <= at) return -1.0;
  return since;
endfunction

// The leader's engine 1,500 ppm fast and its guardian 1,500 ppm slow, every listen timeout at
// the shortest that arming accepts. A CAS-long pulse after RUN starts the listen of every node
// and the idle time of every guardian together, and the leader's CAS must pass its guardian
// whole. The star swallows the first bit of every transmission after idle, so a whole CAS is
// checked twice: the leader's bgen_n_o must be low from before its txen_n_o falls to the end of
// the CAS, and the low phase at the star must last the 30 bits of the leader's clock less the
// swallowed bit plus the transceiver's edge asymmetry.
task automatic test_guardian_listen_bound();
  int frames;
  int lengths;
  int listen_mt;
  int leader;
  int cas_symbols;
  realtime pulse_at;
  realtime cas_at;
  realtime all_at;
  leader = ListenLeader;
  set_roles("ccsp");
  spread_oscillators(500, 40);
  clk_ppb[leader] = 1_500_000;
  bg_ppb[leader] = -1_500_000;
  setup_cluster(4, 250, 8, 1'b1);
  listen_mt = guardian_listen_min(guardian_rate_bound());
  for (int n = 0; n < nodes; n++) node_cfg[n].listen_timeout = listen_mt;
  $display("%t guardian_listen_bound: listen timeout %0d MT, window after %0d MT idle, cycle %0d MT",
           $realtime, listen_mt, guardian_listen_open(listen_mt, guardian_rate_bound()),
           node_cfg[0].cycle_len);
  watchdog_cycles = longint'(120) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);

  // Restart every listen with a CAS-long pulse on channel A
  #(20_000.0);
  pulse_at = $realtime;
  record_leader_enables();
  $display("%t guardian_listen_bound: 3 us pulse on channel A", $realtime);
  stick_channel(0, pulse_at, 3000.0);
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);

  // The leader's first CAS after the pulse must be whole on every channel it uses
  cas_symbols = 0;
  for (int ch = 0; ch < 2; ch++) begin
    realtime cas_ns;
    realtime since;
    realtime wire_ns;
    real expect_ns;
    int symbols;
    cas_at = -1.0;
    foreach (txen_fall[leader][ch][i]) begin
      if (txen_fall[leader][ch][i] > pulse_at + 3000.0) begin
        cas_at = txen_fall[leader][ch][i];
        break;
      end
    end
    if (cas_at < 0.0) begin
      if (ch == 0) error("the leader sent nothing on channel A after the pulse");
      continue;
    end
    cas_ns = real'(30 * 8 * clocks_per_ut(rate)) * clk_period_ns(leader);
    since = leader_enabled_since(ch, cas_at);
    $display("%t guardian_listen_bound: leader's CAS on %s %0.3f us after the pulse ended, enabled %0.3f us before",
             $realtime, ch ? "B" : "A", (cas_at - pulse_at - 3000.0) / 1000.0,
             since < 0.0 ? -1.0 : (cas_at - since) / 1000.0);
    if (since < 0.0 || leader_enabled_since(ch, cas_at + cas_ns) != since)
      error($sformatf("the leader's guardian did not enable channel %s over its whole CAS",
                      ch ? "B" : "A"));

    // Expect the low phase of the whole CAS at the star output
    expect_ns = cas_ns - real'(star_truncate_bits[ch] * star_bit_ps) / 1000.0 +
        real'(tx_rise_ps[leader][ch] - tx_fall_ps[leader][ch]) / 1000.0;
    symbols = 0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (!f.is_symbol || f.start_ns < cas_at || f.start_ns > cas_at + 2000.0) continue;
      symbols++;
      wire_ns = f.end_ns - f.start_ns;
      $display("guardian_listen_bound: symbol on %s at %0t, %0.1f ns low (%0d bits), a whole CAS gives %0.1f ns",
               ch ? "B" : "A", f.start_ns, wire_ns, f.low_bits, expect_ns);
      if (magnitude(wire_ns - expect_ns) > 1.0)
        error($sformatf("the leader's CAS reached channel %s %0.1f ns low, a whole one is %0.1f ns",
                        ch ? "B" : "A", wire_ns, expect_ns));
    end
    if (symbols != 1)
      error($sformatf("%0d symbols on %s at the leader's CAS, expected 1", symbols,
                      ch ? "B" : "A"));
    cas_symbols += symbols;
  end
  if (cas_symbols == 0) error("no CAS of the leader on the wire");
  check_drivers = 1'b1;
  #(6.0 * real'(cycle_ns(0)));
  check_guardians("normal operation", 2'b00);
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
endtask

// Arming refused with the listen timeout one short of the bound, accepted at the bound
task automatic test_guardian_listen_past();
  int listen_mt;
  int rate_bound;
  int arm_errors;
  int owner_slots[$];
  int shadow_slots[$];
  logic [31:0] status;
  set_roles("ccsp");
  spread_oscillators(500, 40);
  setup_cluster(4, 250, 8, 1'b1);
  rate_bound = guardian_rate_bound();
  listen_mt = guardian_listen_min(rate_bound);
  watchdog_cycles = longint'(40) * longint'(node_cfg[0].cycle_len) * 80;
  power_up();
  owner_slots.push_back(node_cfg[0].key_slot);
  for (int step = 0; step < 2; step++) begin
    node_cfg[0].listen_timeout = listen_mt - 1 + step;
    arm_errors = 0;
    host[0].configure_guardian(node_cfg[0], owner_slots, shadow_slots, 100, 300, rate_bound,
                               node_cfg[0].slot_len, node_cfg[0].slot_len, 1'b0, 1'b0,
                               arm_errors);
    host[0].read_ok(GdStatus, status);
    $display("%t guardian_listen_past: listen timeout %0d MT, window after %0d MT idle, cycle %0d MT, state %0d",
             $realtime, node_cfg[0].listen_timeout,
             guardian_listen_open(node_cfg[0].listen_timeout, rate_bound), node_cfg[0].cycle_len,
             status[2:0]);
    if (step == 0 && (arm_errors != 1 || status[2:0] != 3'(GuardianUnarmed)))
      error("arming accepted with the listen timeout one short of the bound");
    if (step == 1 && (arm_errors != 0 || status[2:0] == 3'(GuardianUnarmed)))
      error("arming refused with the listen timeout at the bound");
  end
endtask

// Node whose engine forges headers in guardian_own_cut. It is node 1, which the two-node build
// also has, so that the forces below elaborate in both builds.
localparam int ForgedNode = 1;
logic [5:0] forged_cycle;
logic [10:0] forged_slot;
wire_frame_t forged_wire[2][$];

// Force a wrong cycle count on one channel and a foreign slot ID on the other at the encoder
// inputs of the forging node, so that its encoders send whole frames with correct CRCs
task automatic force_forged_headers(bit cycle_on_b);
`ifdef STG_NETLIST
  fail_now("guardian_own_cut forces the encoder requests, which a netlist does not keep");
`else
  if (!cycle_on_b) begin
    force g_node[ForgedNode].u_dut.tx_req[0].header.cycle = forged_cycle;
    force g_node[ForgedNode].u_dut.tx_req[1].header.slot_id = forged_slot;
  end else begin
    force g_node[ForgedNode].u_dut.tx_req[0].header.slot_id = forged_slot;
    force g_node[ForgedNode].u_dut.tx_req[1].header.cycle = forged_cycle;
  end
`endif
endtask

task automatic release_forged_headers();
`ifndef STG_NETLIST
  release g_node[ForgedNode].u_dut.tx_req[0].header.cycle;
  release g_node[ForgedNode].u_dut.tx_req[0].header.slot_id;
  release g_node[ForgedNode].u_dut.tx_req[1].header.cycle;
  release g_node[ForgedNode].u_dut.tx_req[1].header.slot_id;
`endif
endtask

// The last frame of a node on channel A that the wire monitor has decoded, or -1
function automatic int last_wire_cycle(int n);
  for (int i = wire_frames[0].size() - 1; i >= 0; i--) begin
    if (wire_frames[0][i].is_symbol || !wire_frames[0][i].header_crc_ok) continue;
    if (int'(wire_frames[0][i].header[11:6]) == node_cfg[n].node_id)
      return int'(wire_frames[0][i].header[24:19]);
  end
  return -1;
endfunction

// A faulty engine behind a synchronized guardian. In two cycles of normal operation the plain
// node's engine sends its key slot frame with the cycle count two ahead on one channel and with
// the key slot of another node as its slot ID on the other. Its guardian must stay in SYNC, cut
// each of these frames after the header CRC and count one violation per frame. No good node may
// take one as a valid frame, every good node stays in NORMAL_ACTIVE, and the good nodes hold the
// same M, which loses the forging node.
task automatic test_guardian_own_cut();
  int frames;
  int lengths;
  int victim;
  int tx_before;
  int last_cycle;
  int cycle_of[2];
  int checked;
  int compared;
  int member_checks;
  logic [31:0] status;
  logic [31:0] status_before;
  logic [63:0] good_set;
  realtime all_at;
  realtime fault_at;
  realtime sent_at[2];
  victim = ForgedNode;
  set_roles("cpcs");
  spread_oscillators(500, 40);
  setup_cluster(4, 250, 8, 1'b1);
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;
  start_nodes(1'b1, 1'b1);
  start_member_watch();
  wait_live_normal(40.0 * real'(cycle_ns(0)), all_at);
  check_drivers = 1'b1;
  #(3.0 * real'(cycle_ns(0)));
  check_guardians("before the fault", 2'b00);
  show_guardian(victim, "before the fault", status_before);

  // Take the cycle count from the victim's frame of this cycle
  tx_before = txen_fall[victim][0].size();
  wait_tx_starts(victim, tx_before + 1);
  #(real'(frame_mt(node_cfg[victim].static_payload, 1'b1, 5, rate) + 2) * 1000.0);
  last_cycle = last_wire_cycle(victim);
  if (last_cycle < 0) fail_now("no frame of the forging node on the wire before the fault");

  // From here the victim is faulty, and the receive checks leave its slot to this test
  fault_at = $realtime;
  faulty[victim] = 1'b1;
  checked_apart[victim] = 1'b1;
  model.normal[victim] = 1'b0;
  model.set_live(victim, 1'b0, fault_at, real'(cycle_ns(victim)));
  unchecked_slot[node_cfg[victim].key_slot] = 1'b1;
  good_set = '0;
  for (int n = 0; n < nodes; n++) if (n != victim) good_set[node_cfg[n].node_id] = 1'b1;

  // Forge the headers of the next two key slot frames
  forged_slot = 11'(node_cfg[0].key_slot);
  for (int k = 0; k < 2; k++) begin
    realtime slot_end;
    cycle_of[k] = (last_cycle + 1 + k) % 64;
    forged_cycle = 6'((cycle_of[k] + 2) % 64);
    force_forged_headers(k == 1);
    $display("%t guardian_own_cut: node %0d sends cycle %0d as cycle %0d on %s and as slot %0d on %s",
             $realtime, victim, cycle_of[k], forged_cycle, k ? "B" : "A", forged_slot,
             k ? "A" : "B");
    tx_before = txen_fall[victim][0].size();
    wait_tx_starts(victim, tx_before + 1);
    sent_at[k] = txen_fall[victim][0][tx_before];

    // Read the result of the victim's slot at every good node in the middle of the next slot
    slot_end = sent_at[k] +
        real'(node_cfg[victim].slot_len - node_cfg[victim].action_point) * 1000.0;
    #(slot_end + 0.5 * real'(node_cfg[victim].slot_len) * 1000.0 - $realtime);
    release_forged_headers();
    for (int n = 0; n < nodes; n++) begin
      logic [31:0] value;
      int slot_id;
      slot_status_t s;
      if (n == victim) continue;
      host[n].read_ok(RegSlotStatus, value);
      s = decode_slot_status_reg(value, slot_id);
      $display("%t guardian_own_cut: node %0d SLOT_STATUS %08h (slot %0d, cycle %0d, A %s, B %s)",
               $realtime, n, value, slot_id, s.cycle, chan_status_str(s.chan[0]),
               chan_status_str(s.chan[1]));
      if (slot_id != node_cfg[victim].key_slot || s.cycle != cycle_of[k]) begin
        error($sformatf("node %0d: SLOT_STATUS names slot %0d cycle %0d, expected slot %0d cycle %0d",
                        n, slot_id, s.cycle, node_cfg[victim].key_slot, cycle_of[k]));
        continue;
      end
      if (s.delivered) error($sformatf("node %0d delivered a forged frame of cycle %0d", n, s.cycle));
      for (int ch = 0; ch < 2; ch++) begin
        if (s.chan[ch].valid_frame)
          error($sformatf("node %0d: forged frame on channel %s taken as valid", n,
                          ch ? "B" : "A"));
        if (!s.chan[ch].activity || !s.chan[ch].syntax_err)
          error($sformatf("node %0d: channel %s status %s, expected activity and a syntax error",
                          n, ch ? "B" : "A", chan_status_str(s.chan[ch])));
      end
    end

    // Move the forged frames out of the wire record before the receive checks of this cycle,
    // because the model looks up the frame of a slot by the slot ID in its header
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = wire_frames[ch].size() - 1; i >= 0; i--) begin
        if (wire_frames[ch][i].start_ns < sent_at[k] - 1000.0) break;
        if (wire_frames[ch][i].start_ns > sent_at[k] + 5000.0) continue;
        forged_wire[ch].push_back(wire_frames[ch][i]);
        wire_frames[ch].delete(i);
      end
    end
  end

  // Let the membership settle on the good nodes
  #(4.0 * real'(cycle_ns(0)));
  show_guardian(victim, "after the forged frames", status);
  if (int'(status[2:0]) != GuardianSync)
    error($sformatf("node %0d guardian in state %0d behind the forging engine, expected SYNC",
                    victim, status[2:0]));
  if (status[11:10] != 2'b00) error("the forging node's guardian flagged babble");
  if (status[31:16] - status_before[31:16] != 16'd4)
    error($sformatf("%0d guardian violations for the 4 forged frames",
                    status[31:16] - status_before[31:16]));
  check_guardians("after the forged frames", 2'b00, victim);
  member_watch_stop = 1'b1;
  stop_services();

  // Every forged frame reaches the wire cut after its header CRC
  checked = 0;
  for (int k = 0; k < 2; k++) begin
    for (int ch = 0; ch < 2; ch++) begin
      int found;
      bit forged_cycle_here;
      found = 0;
      forged_cycle_here = (ch == k);
      foreach (forged_wire[ch][i]) begin
        wire_frame_t f;
        f = forged_wire[ch][i];
        if (f.is_symbol || f.start_ns < sent_at[k] - 1000.0 || f.start_ns > sent_at[k] + 5000.0)
          continue;
        found++;
        $display("guardian_own_cut: channel %s at %0t, header %010h, %0d bytes, complete %0d",
                 ch ? "B" : "A", f.start_ns, f.header, f.bytes.size(), f.complete);
        if (!f.header_crc_ok || int'(f.header[11:6]) != node_cfg[victim].node_id) begin
          error($sformatf("channel %s at %0t: not the forged header of node %0d", ch ? "B" : "A",
                          f.start_ns, victim));
          continue;
        end
        if (forged_cycle_here && (int'(f.header[24:19]) != (cycle_of[k] + 2) % 64 ||
                                  int'(f.header[35:25]) != node_cfg[victim].key_slot))
          error($sformatf("channel %s at %0t: header %010h, expected cycle %0d in slot %0d",
                          ch ? "B" : "A", f.start_ns, f.header, (cycle_of[k] + 2) % 64,
                          node_cfg[victim].key_slot));
        if (!forged_cycle_here && (int'(f.header[24:19]) != cycle_of[k] ||
                                   int'(f.header[35:25]) != forged_slot))
          error($sformatf("channel %s at %0t: header %010h, expected cycle %0d in slot %0d",
                          ch ? "B" : "A", f.start_ns, f.header, cycle_of[k], forged_slot));
        if (f.complete || f.bytes.size() > 8)
          error($sformatf("channel %s at %0t: forged frame not cut after its header (%0d bytes, complete %0d)",
                          ch ? "B" : "A", f.start_ns, f.bytes.size(), f.complete));
        checked++;
      end
      if (found != 1)
        error($sformatf("%0d frames on channel %s at the forged frame of %0t, expected 1", found,
                        ch ? "B" : "A", sent_at[k]));
    end
  end

  // Check that the good nodes stay active and agree on M, and that M of the second forged cycle
  // and of the cycle after it holds exactly the good nodes
  compared = 0;
  member_checks = 0;
  for (int n = 0; n < nodes; n++) begin
    if (n == victim) continue;
    if (normal_since[n] < 0) error($sformatf("node %0d left normal operation", n));
    foreach (member_reads[n][i]) begin
      member_read_t a;
      a = member_reads[n][i];
      if (a.at_ns < fault_at || !a.has_members) continue;
      if (a.state != PocNormalActive)
        error($sformatf("node %0d in POC state %s after the fault", n, a.state.name()));
      if (a.cycle == cycle_of[1] || a.cycle == (cycle_of[1] + 1) % 64) begin
        member_checks++;
        if (a.members !== good_set)
          error($sformatf("node %0d: M of cycle %0d is %h, expected %h", n, a.cycle, a.members,
                          good_set));
      end
      for (int m = n + 1; m < nodes; m++) begin
        if (m == victim) continue;
        foreach (member_reads[m][j]) begin
          member_read_t b;
          b = member_reads[m][j];
          if (b.cycle != a.cycle || !b.has_members || b.at_ns < fault_at) continue;
          if (magnitude(b.at_ns - a.at_ns) > 0.5 * real'(cycle_ns(0))) continue;
          compared++;
          if (a.members !== b.members)
            error($sformatf("cycle %0d: node %0d holds M %h, node %0d holds %h", a.cycle, n,
                            a.members, m, b.members));
        end
      end
    end
  end
  require_member_registers();
  check_wire(all_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display(
      "guardian_own_cut: %0d forged frames cut on the wire, %0d pairs of M compared, %0d reads of M checked against the good nodes, %0d frames checked on the wire",
      checked, compared, member_checks, frames);
  if (checked != 4) error($sformatf("%0d forged frames found cut, expected 4", checked));
  if (compared < 6) error($sformatf("only %0d pairs of M compared", compared));
  if (member_checks < 6) error($sformatf("only %0d reads of M checked", member_checks));
  if (model.frames_checked == 0) error("no delivered frame was checked");
endtask
