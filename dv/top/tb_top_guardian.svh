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
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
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
  stop_services();
  check_wire(all_at + real'(cycle_ns(0)), reset_at - real'(cycle_ns(0)), frames);
  $display("guardian_reset_bg: %0d frames before the reset", frames);
  check_wire(resync_at + 2.0 * real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  $display("guardian_reset_bg: %0d frames after the resynchronization", frames);
  report_model(lengths);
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
