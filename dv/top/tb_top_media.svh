// Media access tests

int media_stop_hits;
int media_stop_attempts;

// Bring node 1 back from HALT with its configuration and buffers kept
task automatic media_restart_shadow();
  bit ok;
  host[1].poc_command(CmdConfig);
  host[1].poc_command(CmdReady);
  host[1].poc_command(CmdAllowColdstart);
  host[1].poc_command(CmdRun);
  halt_commanded[1] = 1'b0;
  host[1].wait_poc_state(PocNormalActive, 40 * cycle_ns(0) / 1000, ok);
  if (!ok) fail_now("node 1: not back in NORMAL_ACTIVE within 40 cycles");
  $display("%t node 1: back in normal operation", $realtime);
endtask

// Index of the clk_i edge of node 1 that is running now, counted like txen_fall_clk
function automatic longint media_edge();
  return longint'(clk_count[1]) + 1;
endfunction

// Write POC_CMD of node 1 from the edge that is running, and return the edge of its last
// handshake, seen at the AXI port
task automatic media_timed_command(poc_cmd_e cmd, output longint called, output longint last);
  bit aw_done;
  bit w_done;
  bit sent;
  called = media_edge();
  aw_done = 1'b0;
  w_done = 1'b0;
  sent = 1'b0;
  last = -1;
  fork
    begin
      host[1].write_ok(RegPocCmd, 32'(cmd));
      sent = 1'b1;
    end
  join_none
  while (!aw_done || !w_done) begin
    @(posedge clk[1]);
    if (!aw_done && axi_vif[1].awvalid && axi_vif[1].awready) begin
      aw_done = 1'b1;
      last = media_edge();
    end
    if (!w_done && axi_vif[1].wvalid && axi_vif[1].wready) begin
      w_done = 1'b1;
      last = media_edge();
    end
  end
  wait (sent);
endtask

// Stop node 1's schedule on the microtick of its channel A takeover in slot 3. The takeover
// microtick is its key slot action point plus one slot and the takeover delay, so the gap from
// the key slot transmit start to the takeover transmit start is measured in two cycles, and
// aimed at in the third once both agree. The FREEZE takes effect one clock after its last
// handshake, and the latency from the call to that handshake is measured with a NOP in the
// same cycle.
task automatic media_stop_attempt();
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
  int seen[2];
  int cycles;
  int drove;
  poc_state_e state;
  bit running;
  c = node_cfg[1];
  nominal = longint'(((ShadowSlot - c.key_slot) * c.slot_len) * ut_per_mt(0) + 8 * c.shadow_delay);
  media_stop_attempts++;

  // Measure the key slot to takeover gap on channel A until two cycles agree
  seen[0] = txen_fall_clk[1][0].size();
  previous = -1;
  cycles = 0;
  while (gaps.size() < 2 || gaps[gaps.size()-1] != gaps[gaps.size()-2]) begin
    @(posedge clk[1]);
    while (seen[0] < txen_fall_clk[1][0].size()) begin
      longint fall;
      fall = longint'(txen_fall_clk[1][0][seen[0]]);
      seen[0]++;
      if (previous >= 0 && fall - previous >= nominal - 16 && fall - previous <= nominal + 16) begin
        gaps.push_back(fall - previous);
        cycles++;
        $display("%t attempt %0d: takeover %0d clocks after the key slot start", $realtime,
                 media_stop_attempts, fall - previous);
      end
      previous = fall;
    end
    if (cycles > 8) begin
      error($sformatf("attempt %0d: the takeover gap did not settle in 8 cycles",
                      media_stop_attempts));
      return;
    end
  end

  // Catch the key slot transmit start of the next cycle
  host[1].delay_max = 0;
  key_fall = -1;
  while (key_fall < 0) begin
    @(posedge clk[1]);
    if (seen[0] < txen_fall_clk[1][0].size()) begin
      key_fall = longint'(txen_fall_clk[1][0][seen[0]]);
      seen[0]++;
    end
  end
  takeover = key_fall - 1 + gaps[gaps.size()-1];

  // Time the command path with a NOP, then aim the FREEZE at the takeover microtick
  media_timed_command(CmdNop, called, handshake);
  latency = handshake - called;
  if (takeover - 1 - latency <= media_edge()) begin
    error($sformatf("attempt %0d: no time left to aim at edge %0d", media_stop_attempts, takeover));
    host[1].delay_max = 3;
    return;
  end
  while (media_edge() < takeover - 1 - latency) @(posedge clk[1]);
  halt_commanded[1] = 1'b1;
  seen[1] = txen_fall_clk[1][1].size();
  media_timed_command(CmdFreeze, called, handshake);
  host[1].delay_max = 3;
  stop_edge = handshake + 1;
  $display(
      "%t attempt %0d: key slot start at clock %0d, takeover microtick at clock %0d, FREEZE handshake at clock %0d (call latency %0d), schedule stopped at clock %0d, %0d from the takeover microtick",
      $realtime, media_stop_attempts, key_fall, takeover, handshake, latency, stop_edge,
      stop_edge - takeover);
  if (stop_edge == takeover) media_stop_hits++;

  // Nothing may start on either channel after the stop, up to the end of the slot
  while (media_edge() < takeover + longint'(c.slot_len * ut_per_mt(0))) @(posedge clk[1]);
  drove = 0;
  for (int ch = 0; ch < 2; ch++) begin
    for (int k = ch ? seen[1] : seen[0]; k < txen_fall_clk[1][ch].size(); k++) begin
      if (longint'(txen_fall_clk[1][ch][k]) > key_fall + 16) begin
        error($sformatf("attempt %0d: node 1 started a transmission on channel %s at clock %0d, its schedule stopped at clock %0d",
                        media_stop_attempts, ch ? "B" : "A", txen_fall_clk[1][ch][k], stop_edge));
        drove++;
      end
    end
  end
  host[1].poc_state(state, running);
  if (state != PocHalt)
    error($sformatf("attempt %0d: node 1 in %s after FREEZE, expected HALT", media_stop_attempts,
                    state.name()));
  if (drove == 0)
    $display("%t attempt %0d: node 1 sent nothing after the stop", $realtime, media_stop_attempts);
endtask

// A shadow whose schedule stops on its takeover microtick must not send
task automatic test_media_shadow_stop();
  buffer_t master;
  logic [31:0] no_words[$];
  int hits_needed;
  bit ok;
  if (rate != 0) fail_now("this test needs +rate=0, one microtick per clock");
  if (!$value$plusargs("hits=%d", hits_needed)) hits_needed = 2;

  // Use short frames, which keep the cycle short, since only the takeover instant matters here
  shadow_payload = 8;
  setup_shadow(4, 40, 4);
  watchdog_cycles = longint'(40 + 20 * hits_needed) * longint'(node_cfg[0].cycle_len) * 80;
  shadow_start();
  stop_services();
  check_drivers = 1'b1;

  // Silence the master by disabling its buffer, so node 1 takes slot 3 over every cycle
  void'(model.find_buffer(2, 0, master));
  master.enable = 1'b0;
  host[2].input_transfer(master, no_words, 1'b1, 1'b0, 1'b0, ok);
  if (!ok) error("node 2: disabling its buffer failed");

  // Aim every attempt, and restart the shadow between attempts
  while (media_stop_hits < hits_needed && media_stop_attempts < hits_needed + 1) begin
    media_stop_attempt();
    if (media_stop_hits < hits_needed && media_stop_attempts < hits_needed + 1)
      media_restart_shadow();
  end
  $display("media: %0d attempts, %0d stops on the takeover microtick", media_stop_attempts,
           media_stop_hits);
  if (media_stop_hits < hits_needed) error("too few stops landed on the takeover microtick");
endtask
