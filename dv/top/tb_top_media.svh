// Media access tests

int media_stop_hits;
int media_stop_attempts;

// Tell whether node 1's channel A shadow frame is armed and not yet started
function automatic bit media_shadow_armed();
  return g_node[1].u_dut.u_media_access.act_q[0].valid &&
      g_node[1].u_dut.u_media_access.act_q[0].armed &&
      !g_node[1].u_dut.u_media_access.act_q[0].started;
endfunction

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

// Freeze node 1 so that its schedule stops on the microtick of its takeover, calibrating the
// command latency on a first attempt, and check that the node never drives a channel after
// the stop
task automatic media_stop_attempt(inout int latency);
  int takeover_at;
  longint issued;
  longint take_clk;
  longint stop_clk;
  bit drove;
  bit sent;
  takeover_at = 8 * node_cfg[1].shadow_delay;
  media_stop_attempts++;

  // Wait until the takeover is latency clocks ahead, at 10 Mbit/s one microtick per clock
  do @(posedge clk[1]);
  while (!(media_shadow_armed() &&
           int'(g_node[1].u_dut.u_media_access.takeover_q[0]) == takeover_at - 1 - latency));
  issued = longint'(clk_count[1]);
  halt_commanded[1] = 1'b1;
  sent = 1'b0;
  fork
    begin
      host[1].poc_command(CmdFreeze);
      sent = 1'b1;
    end
  join_none

  // Find the takeover clock and the first clock of the stopped schedule
  take_clk = -1;
  stop_clk = -1;
  drove = 1'b0;
  for (int k = 0; k < latency + 2000; k++) begin
    @(posedge clk[1]);
    if (take_clk < 0 && int'(g_node[1].u_dut.u_media_access.takeover_q[0]) == takeover_at - 1)
      take_clk = longint'(clk_count[1]);
    if (stop_clk < 0 && !g_node[1].u_dut.tb.running) stop_clk = longint'(clk_count[1]);
    if (stop_clk >= 0 && take_clk >= 0 && stop_clk <= take_clk && g_node[1].txen_n != 2'b11)
      drove = 1'b1;
  end
  wait (sent);
  if (stop_clk < 0 || take_clk < 0) begin
    error($sformatf("attempt %0d: no stop (%0d) or no takeover clock (%0d) seen",
                    media_stop_attempts, stop_clk, take_clk));
    return;
  end
  $display("%t attempt %0d: command at clock %0d, schedule stopped %0d clocks later, %0d clocks from the takeover",
           $realtime, media_stop_attempts, issued, stop_clk - issued, stop_clk - take_clk);
  if (stop_clk == take_clk) media_stop_hits++;
  if (drove)
    error($sformatf("attempt %0d: node 1 drove a channel after its schedule stopped",
                    media_stop_attempts));
  latency = int'(stop_clk - issued);
endtask

// A shadow whose schedule stops on its takeover microtick must not send. At the top level the
// POC withdraws transmit permission a clock before the time base stops, so this case guards
// that order as much as the media access.
task automatic test_media_shadow_stop();
  buffer_t master;
  logic [31:0] no_words[$];
  int latency;
  int hits_needed;
  bit ok;
  if (rate != 0) fail_now("this test needs +rate=0, one microtick per clock");
  if (!$value$plusargs("hits=%d", hits_needed)) hits_needed = 2;
  setup_shadow(4, 40, 4);
  watchdog_cycles = longint'(400) * longint'(node_cfg[0].cycle_len) * 80;
  shadow_start();
  stop_services();
  check_drivers = 1'b1;

  // Silence the master by disabling its buffer, so node 1 takes slot 3 over every cycle
  void'(model.find_buffer(2, 0, master));
  master.enable = 1'b0;
  host[2].input_transfer(master, no_words, 1'b1, 1'b0, 1'b0, ok);
  if (!ok) error("node 2: disabling its buffer failed");

  // Calibrate once, then aim at the takeover microtick
  latency = 16;
  while (media_stop_hits < hits_needed && media_stop_attempts < hits_needed + 4) begin
    media_stop_attempt(latency);
    media_restart_shadow();
  end
  $display("media: %0d attempts, %0d stops on the takeover microtick", media_stop_attempts,
           media_stop_hits);
  if (media_stop_hits < hits_needed) error("too few stops landed on the takeover microtick");
endtask
