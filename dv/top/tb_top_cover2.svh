// Halt commands, message region responses, buffer interrupts and slot faults

localparam int Cover2Slots = 4;
localparam int Cover2Payload = 4;
localparam int Cover2FifoFirst = 2;
localparam int Cover2Holds = 4;
localparam int Cover2HoldClocks = 14;
localparam logic [15:0] Cover2WakeupStatus = 16'h0028;
localparam logic [15:0] Cover2ChanErrA = 16'h002C;
localparam logic [15:0] Cover2ChanErrB = 16'h0030;
localparam logic [15:0] Cover2MhGap = 16'h0430;
localparam logic [31:0] Cover2IrqEnable = 32'h0200_0000;

// Interrupt bits
localparam int IrqRxDone = 1;
localparam int IrqTxDone = 2;
localparam int IrqFifoNotEmpty = 3;
localparam int IrqBgViolation = 16;
localparam int IrqChanError = 20;

// Two nodes in slots 1 and 2 of four, so that slots 3 and 4 are free for injected frames
task automatic cover2_schedule();
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n] = make_cfg(n, Cover2Payload, Cover2Slots, 4);

    // Let only node 1's slot into node 0's FIFO
    node_cfg[n].fifo_channels = n == 0 ? 3 : 0;
    node_cfg[n].fifo_value = 2;
    node_cfg[n].fifo_mask = 'h7ff;
    model.add_node(node_cfg[n]);
  end
endtask

function automatic logic [31:0] cover2_word(int n, int i);
  return 32'hC0DE_0000 | (32'(n + 1) << 8) | 32'(i);
endfunction

// Load one buffer through the input buffer, with its interrupt enable bit as asked
task automatic cover2_load(int n, buffer_t b, bit irq_enable, bit set_pending);
  logic [31:0] cmd;
  bit ok;
  host[n].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) fail_now($sformatf("node %0d: IBF_STATUS stays busy", n));
  host[n].write_ok(RegIbfCfg, buf_cfg_word(b) | (irq_enable ? Cover2IrqEnable : 32'h0));
  host[n].write_ok(RegIbfPtr, buf_ptr_word(b));
  if (b.transmit) begin
    for (int i = 0; i < (b.length + 1) / 2; i++)
      host[n].write_ok(RegIbfData + 16'(4 * i), cover2_word(n, i));
  end
  cmd = 32'(b.number & 'h7f) | (32'h1 << 8) | (32'(b.transmit) << 9) | (32'(set_pending) << 10);
  host[n].write_ok(RegIbfCmd, cmd);
  host[n].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) fail_now($sformatf("node %0d: input transfer of buffer %0d did not complete", n,
                              b.number));
endtask

// Configure a node with its own transmit buffer, a receive buffer for the other node's slot on
// node 1, and two FIFO buffers on node 0, then start it
task automatic cover2_bring_up(int n);
  buffer_t b;
  host[n].reset_signals();
  prepare_guardian(n);
  host[n].configure(node_cfg[n], errors);
  b = make_buffer(0, 1'b1, n + 1, 0, 0, 1'b1, 1'b1, Cover2Payload);
  b.continuous = 1'b1;
  cover2_load(n, b, 1'b1, 1'b1);
  if (n == 1) begin
    b = make_buffer(1, 1'b0, 1, 0, 0, 1'b1, 1'b1, Cover2Payload);
    cover2_load(n, b, 1'b1, 1'b0);
  end else begin
    for (int k = 0; k < 2; k++) begin
      b = make_buffer(Cover2FifoFirst + k, 1'b0, 0, 0, 0, 1'b1, 1'b1, Cover2Payload);
      b.fifo = 1'b1;
      cover2_load(n, b, 1'b0, 1'b0);
    end
  end
  host[n].poc_command(CmdReady);
  cover2_expect_state(n, PocReady, "after READY");
  host[n].poc_command(CmdAllowColdstart);
  wait_guardian_rate(n);
  host[n].poc_command(CmdRun);
  $display("%t node %0d: running the startup", $realtime, n);
endtask

// Expect a response of the host port and, for a read, the data of an SLVERR
task automatic cover2_expect(int n, bit write, logic [15:0] addr, logic [31:0] data,
                             logic [1:0] want);
  logic [1:0] resp;
  logic [31:0] value;
  if (write) begin
    host[n].write(addr, data, resp);
  end else begin
    host[n].read(addr, value, resp);
    if (resp == RespSlverr && value != 0)
      error($sformatf("node %0d: read of %04h answered SLVERR with data %08h", n, addr, value));
  end
  $display("%t node %0d: %s %04h answered %0d", $realtime, n, write ? "write" : "read", addr,
           resp);
  if (resp != want)
    error($sformatf("node %0d: %s of %04h answered %0d, expected %0d", n,
                    write ? "write" : "read", addr, resp, want));
endtask

// Expect one state in POC_STATUS, with the running and coldstart allowed bits
task automatic cover2_expect_state(int n, poc_state_e want, string when);
  logic [31:0] value;
  host[n].read_ok(RegPocStatus, value);
  $display("%t node %0d: POC_STATUS %08h %s", $realtime, n, value, when);
  if (value[3:0] != 4'(want))
    error($sformatf("node %0d: state %0d %s, expected %0d", n, value[3:0], when, want));
  if (want == PocHalt && (value[8] || value[9]))
    error($sformatf("node %0d: running %0d, coldstart allowed %0d in HALT", n, value[8],
                    value[9]));
endtask

// Expect the command-refused flag as given, then clear every error flag
task automatic cover2_expect_refused(int n, bit want, string what);
  logic [31:0] flags;
  host[n].read_ok(RegErrorFlags, flags);
  if (flags[0] != want)
    error($sformatf("node %0d: cmd_refused %0d after %s, expected %0d", n, flags[0], what, want));
  host[n].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
endtask

// Refused accesses in the message handler's part of the map
task automatic cover2_message_slverr();
  buffer_t good;
  buffer_t low;
  buffer_t overlap;
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] flags;
  logic [31:0] value;
  logic [1:0] resp;
  bit ok;

  // Unmapped, unaligned and read-only addresses of the region
  cover2_expect(0, 1'b0, Cover2MhGap, 0, RespSlverr);
  cover2_expect(0, 1'b0, RegIbfCfg + 16'h1, 0, RespSlverr);
  cover2_expect(0, 1'b1, RegNewData, 32'h1, RespSlverr);
  cover2_expect(0, 1'b1, RegObfCfg, 32'h1, RespSlverr);
  cover2_expect(0, 1'b1, RegObfStatus, 32'h0, RespSlverr);
  cover2_expect(0, 1'b0, RegNewData, 0, RespOkay);

  // A buffer with a legal range, then commands whose range fails the check
  good = make_buffer(5, 1'b0, 3, 0, 0, 1'b1, 1'b1, Cover2Payload);
  cover2_load(0, good, 1'b0, 1'b0);
  host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  low = make_buffer(6, 1'b0, 4, 0, 0, 1'b1, 1'b1, Cover2Payload);
  low.data_ptr = 256;
  overlap = make_buffer(7, 1'b0, 4, 0, 0, 1'b1, 1'b1, Cover2Payload);
  overlap.data_ptr = good.data_ptr + 1;
  for (int k = 0; k < 2; k++) begin
    buffer_t b;
    b = k == 0 ? low : overlap;
    host[0].write_ok(RegIbfCfg, buf_cfg_word(b));
    host[0].write_ok(RegIbfPtr, buf_ptr_word(b));
    cover2_expect(0, 1'b1, RegIbfCmd, 32'(b.number) | (32'h1 << 8), RespSlverr);
    host[0].read_ok(RegIbfStatus, value);
    if (value[0]) error($sformatf("IBF_STATUS %08h busy after a refused command", value));
    host[0].read_ok(RegErrorFlags, flags);
    if (!flags[10]) error($sformatf("ERROR_FLAGS %08h without ibf_refused", flags));
    host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  end

  // A refused command that names the good buffer leaves its words as they were
  host[0].write_ok(RegIbfCfg, buf_cfg_word(good) | 32'h7ff);
  host[0].write_ok(RegIbfPtr, buf_ptr_word(low));
  cover2_expect(0, 1'b1, RegIbfCmd, 32'(good.number) | (32'h1 << 8), RespSlverr);
  host[0].output_transfer(good.number, 0, header, data, ok);
  if (!ok) error("output transfer of buffer 5 failed");
  if (header[0] != buf_cfg_word(good) || header[1] != buf_ptr_word(good))
    error($sformatf("buffer 5 words %08h %08h after a refused command, expected %08h %08h",
                    header[0], header[1], buf_cfg_word(good), buf_ptr_word(good)));

  // Configuration registers of the region refuse writes outside CONFIG
  host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  host[0].poc_command(CmdReady);
  cover2_expect_state(0, PocReady, "after READY");
  cover2_expect(0, 1'b1, RegFifoFilter, 32'h07FF_0005, RespSlverr);
  cover2_expect(0, 1'b1, RegFifoCfg, 32'h0, RespSlverr);
  host[0].read_ok(RegFifoFilter, value);
  if (value != fifo_filter_word(node_cfg[0]))
    error($sformatf("FIFO_FILTER %08h after a refused write, expected %08h", value,
                    fifo_filter_word(node_cfg[0])));
  host[0].read_ok(RegFifoCfg, value);
  if (value != fifo_cfg_word(node_cfg[0]))
    error($sformatf("FIFO_CFG %08h after a refused write, expected %08h", value,
                    fifo_cfg_word(node_cfg[0])));
  host[0].write(RegPocCmd, 32'(CmdConfig), resp);
  cover2_expect_state(0, PocConfig, "after CONFIG");
endtask

// READY written right behind a change of the dynamic segment, which READY must wait for
task automatic cover2_ready_held();
  node_cfg_t with_dyn;
  node_cfg_t without;
  without = node_cfg[0];
  with_dyn = node_cfg[0];
  with_dyn.minislots = 2;
  with_dyn.minislot_len = 2 * with_dyn.action_point;
  with_dyn.minislot_ap = with_dyn.action_point;
  with_dyn.nit_len = without.nit_len - with_dyn.minislots * with_dyn.minislot_len;
  host[0].delay_max = 0;
  for (int i = 0; i < Cover2Holds; i++) begin
    node_cfg_t c;
    longint unsigned written;
    logic [31:0] value;
    c = (i % 2 == 0) ? with_dyn : without;
    host[0].write_ok(RegSegCfg, seg_cfg_word(c));
    host[0].write_ok(RegDynCfg, dyn_cfg_word(c));
    written = clk_count[0];
    host[0].poc_command(CmdReady);
    while (clk_count[0] < written + Cover2HoldClocks) @(posedge clk[0]);
    host[0].read_ok(RegPocStatus, value);
    $display("%t READY behind DYN_CFG %08h: POC_STATUS %08h, %0d clocks after the write",
             $realtime, dyn_cfg_word(c), value, clk_count[0] - written);
    if (value[3:0] != 4'(PocReady))
      error($sformatf("state %0d %0d clocks after the DYN_CFG write, expected READY", value[3:0],
                      Cover2HoldClocks));
    cover2_expect_refused(0, 1'b0, "READY behind DYN_CFG");
    host[0].poc_command(CmdConfig);
    cover2_expect_state(0, PocConfig, "after CONFIG");
  end
  host[0].delay_max = 3;
endtask

// HALT is refused in READY, FREEZE halts from READY and WAKEUP, and HALT halts from STARTUP
// before the schedule runs
task automatic test_cover_halt();
  logic [31:0] value;
  int count;
  realtime freeze_at;
  bit reached;
  cover2_schedule();
  node_cfg[0].nit_len += 32;
  node_cfg[0].cycle_len += 32;
  node_cfg[0].listen_timeout = node_cfg[0].cycle_len * 11 / 10;
  watchdog_cycles = longint'(40) * longint'(node_cfg[0].cycle_len) * 80;
  power_up();
  host[0].configure(node_cfg[0], errors);
  cover2_message_slverr();
  cover2_ready_held();

  // FREEZE is refused in CONFIG
  host[0].poc_command(CmdFreeze);
  cover2_expect_state(0, PocConfig, "after FREEZE in CONFIG");
  cover2_expect_refused(0, 1'b1, "FREEZE in CONFIG");

  // HALT is refused in READY, and FREEZE halts at once
  host[0].poc_command(CmdReady);
  host[0].poc_command(CmdAllowColdstart);
  host[0].poc_command(CmdHalt);
  cover2_expect_state(0, PocReady, "after HALT in READY");
  cover2_expect_refused(0, 1'b1, "HALT in READY");
  host[0].poc_command(CmdFreeze);
  cover2_expect_state(0, PocHalt, "after FREEZE in READY");
  cover2_expect_refused(0, 1'b0, "FREEZE in READY");
  host[0].poc_command(CmdConfig);
  cover2_expect_state(0, PocConfig, "after CONFIG from HALT");

  // HALT in STARTUP before the first cycle halts at once
  count = txen_fall[0][0].size() + txen_fall[0][1].size();
  host[0].poc_command(CmdReady);
  host[0].poc_command(CmdAllowColdstart);
  host[0].poc_command(CmdRun);
  cover2_expect_state(0, PocStartup, "after RUN");
  #(20_000.0);
  host[0].poc_command(CmdHalt);
  cover2_expect_state(0, PocHalt, "after HALT in STARTUP");
  cover2_expect_refused(0, 1'b0, "HALT in STARTUP");
  #(real'(node_cfg[0].listen_timeout) * 1000.0);
  if (txen_fall[0][0].size() + txen_fall[0][1].size() != count)
    error("node 0 sent after HALT in STARTUP");
  host[0].poc_command(CmdConfig);
  cover2_expect_state(0, PocConfig, "after CONFIG from HALT");

  // FREEZE during the wakeup pattern stops it at once and reports no outcome
  host[0].poc_command(CmdReady);
  count = txen_fall[0][0].size();
  host[0].poc_command(CmdWakeup);
  cover2_expect_state(0, PocWakeup, "after WAKEUP");
  reached = 1'b0;
  for (int t = 0; t < node_cfg[0].listen_timeout + 20; t++) begin
    if (txen_fall[0][0].size() > count) begin
      reached = 1'b1;
      break;
    end
    #(1000.0);
  end
  if (!reached) fail_now("no wakeup pattern on channel A within the listen timeout");
  #(2.0 * bit_ns(rate) * 10.0);
  host[0].poc_command(CmdFreeze);
  freeze_at = $realtime;
  cover2_expect_state(0, PocHalt, "after FREEZE in WAKEUP");
  #(1000.0);
  for (int t = 0; t < 60; t++) begin
    if (txen_n_all[0][0] !== 1'b1) begin
      error($sformatf("channel A still driven %0.0f ns after FREEZE", $realtime - freeze_at));
      break;
    end
    #(bit_ns(rate) * 10.0);
  end
  host[0].read_ok(Cover2WakeupStatus, value);
  if (value[1:0] != 2'd0)
    error($sformatf("WAKEUP_STATUS %08h shows an outcome after FREEZE", value));
  host[0].poc_command(CmdConfig);
  cover2_expect_state(0, PocConfig, "after CONFIG from HALT");
endtask

// Wait for node 0's next frame in slot 1 and return the start of that slot
task automatic cover2_slot1_start(output realtime at, output int cycle);
  int count;
  int macrotick;
  int segment;
  count = txen_fall[0][0].size();
  while (txen_fall[0][0].size() <= count) #(100.0);
  at = txen_fall[0][0][$] - real'(node_cfg[0].action_point) * 1000.0;
  host[0].cycle_position(cycle, macrotick, segment);
endtask

task automatic cover2_wait_sync(int n);
  logic [31:0] status;
  for (int i = 0; i < 40; i++) begin
    host[n].read_ok(GdStatus, status);
    if (status[2:0] == 3'd3) return;
    #(real'(cycle_ns(0)) / 2.0);
  end
  fail_now($sformatf("node %0d: guardian not in SYNC (GD_STATUS %08h)", n, status));
endtask

// Receive, transmit and FIFO interrupts, then a frame in the wrong slot on channel A and a
// header CRC error on channel B
task automatic test_cover_irq();
  logic [31:0] value;
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] violations[MaxNodes];
  int rises[MaxNodes];
  realtime slot1_at;
  int cycle;
  bit normal;
  bit ok;
  cover2_schedule();
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;
  power_up();
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      cover2_bring_up(node);
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) begin
    host[n].wait_poc_state(PocNormalActive, 40 * node_cfg[0].cycle_len, normal);
    if (!normal) fail_now($sformatf("node %0d: no NORMAL_ACTIVE within 40 cycles", n));
  end
  $display("%t both nodes in NORMAL_ACTIVE, cycle %0d us", $realtime, node_cfg[0].cycle_len);
  if (arm_guardians) for (int n = 0; n < nodes; n++) cover2_wait_sync(n);

  // Empty node 0's FIFO, which has filled since startup, so that the next frames are stored
  for (int i = 0; i < 4; i++) begin
    host[0].write_ok(RegObfCmd, 32'h1 << 10);
    host[0].wait_not_busy(RegObfStatus, 200, ok);
    host[0].read_ok(RegObfStatus, value);
    if (value[15]) break;
  end
  if (!value[15]) error($sformatf("node 0: FIFO not empty after four pops (OBF_STATUS %08h)",
                                  value));
  host[0].write_ok(RegFifoStatus, 32'h100);

  // Route the buffer interrupts to line 1 and leave line 0 without an enabled bit
  for (int n = 0; n < nodes; n++) begin
    host[n].write_ok(RegIrqLine, 32'h0000_000E);
    host[n].write_ok(RegIrqEnable, 32'h0000_000E);
    host[n].write_ok(RegIrqStatus, 32'hFFFF_FFFF);
    rises[n] = irq_rises[n][0];
  end
  #(1.5 * real'(cycle_ns(0)));
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] want;
    host[n].read_ok(RegIrqStatus, value);
    want = n == 0 ? (32'h1 << IrqTxDone | 32'h1 << IrqFifoNotEmpty) :
        (32'h1 << IrqRxDone | 32'h1 << IrqTxDone);
    $display("%t node %0d: IRQ_STATUS %08h, lines %b", $realtime, n, value, irq_all[n]);
    if ((value & 32'hE) != want)
      error($sformatf("node %0d: IRQ_STATUS bits 3:1 = %0b, expected %0b", n, value[3:1],
                      want[3:1]));
    if (irq_all[n][1] !== 1'b1) error($sformatf("node %0d: irq_o[1] low with bits set", n));
    if (irq_all[n][0] !== 1'b0 || irq_rises[n][0] != rises[n])
      error($sformatf("node %0d: irq_o[0] rose with no bit routed to it", n));
    host[n].write_ok(RegIrqEnable, 32'h0);
    host[n].clocks(2);
    if (irq_all[n][1] !== 1'b0) error($sformatf("node %0d: irq_o[1] high with no enable", n));
  end

  // Node 1 got node 0's words in its receive buffer
  host[1].output_transfer(1, Cover2Payload / 2, header, data, ok);
  if (!ok) error("node 1: output transfer of buffer 1 failed");
  if (header[2][10:0] != 11'd1 || header[2][29:24] != 6'(node_cfg[0].node_id))
    error($sformatf("node 1: received header %08h, expected slot 1 from node %0d", header[2],
                    node_cfg[0].node_id));
  foreach (data[i])
    if (data[i] != cover2_word(0, i))
      error($sformatf("node 1: word %0d %08h, expected %08h", i, data[i], cover2_word(0, i)));

  // Node 0 keeps node 1's frames in its FIFO
  host[0].read_ok(RegFifoStatus, value);
  if (value[7:0] == 0) error($sformatf("node 0: FIFO_STATUS %08h shows no frame", value));
  host[0].write_ok(RegObfCmd, 32'h1 << 10);
  host[0].wait_not_busy(RegObfStatus, 200, ok);
  host[0].read_ok(RegObfStatus, value);
  if (value[15] || int'(value[14:8]) < Cover2FifoFirst || int'(value[14:8]) > Cover2FifoFirst + 1)
    error($sformatf("node 0: OBF_STATUS %08h after a FIFO pop", value));
  host[0].read_ok(RegObfHdr, value);
  if (value[10:0] != 11'd2 || value[29:24] != 6'(node_cfg[1].node_id) ||
      value[23:17] != 7'(Cover2Payload))
    error($sformatf("node 0: FIFO header %08h, expected slot 2 from node %0d", value,
                    node_cfg[1].node_id));
  for (int i = 0; i < Cover2Payload / 2; i++) begin
    host[0].read_ok(RegObfData + 16'(4 * i), value);
    if (value != cover2_word(1, i))
      error($sformatf("node 0: FIFO word %0d %08h, expected %08h", i, value, cover2_word(1, i)));
  end

  // Clear the counters and route violations and channel errors to line 0
  for (int n = 0; n < nodes; n++) begin
    host[n].write_ok(Cover2ChanErrA, 32'h0);
    host[n].write_ok(Cover2ChanErrB, 32'h0);
    host[n].write_ok(RegIrqLine, 32'h0);
    host[n].write_ok(RegIrqStatus, 32'hFFFF_FFFF);
    host[n].write_ok(RegIrqEnable, 32'h1 << IrqBgViolation | 32'h1 << IrqChanError);
    host[n].read_ok(GdStatus, violations[n]);
  end

  // Send a frame with the ID of slot 4 in slot 3 on channel A, and one with a broken header in
  // slot 4 on channel B
  cover2_slot1_start(slot1_at, cycle);
  for (int k = 0; k < 2; k++) begin
    header_t h;
    byte unsigned payload[$];
    realtime at;
    h.sync = 1'b0;
    h.startup = 1'b0;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = 4;
    h.cycle = cycle;
    h.length = Cover2Payload;
    h.node_id = 30 + k;
    payload = {};
    for (int i = 0; i < 2 * Cover2Payload; i++) payload.push_back(8'(16 * k + i));
    at = slot1_at + real'((2 + k) * node_cfg[0].slot_len + node_cfg[0].action_point) * 1000.0;
    #(at - $realtime);
    $display("%t inject into slot %0d of cycle %0d on channel %s", $realtime, 3 + k, cycle,
             k ? "B" : "A");
    inject_frame(k, h, payload, node_cfg[0].tss_len, bit_ns(rate),
                 k == 1 ? node_cfg[0].tss_len + 24 : -1, -1);
  end
  #(real'(cycle_ns(0)));

  for (int n = 0; n < nodes; n++) begin
    logic [31:0] count_a;
    logic [31:0] count_b;
    host[n].read_ok(Cover2ChanErrA, count_a);
    host[n].read_ok(Cover2ChanErrB, count_b);
    host[n].read_ok(RegIrqStatus, value);
    $display("%t node %0d: CHAN_ERR_A %06h, CHAN_ERR_B %06h, IRQ_STATUS %08h, lines %b",
             $realtime, n, count_a, count_b, value, irq_all[n]);
    if (count_a[23:0] != 24'h000100)
      error($sformatf("node %0d: CHAN_ERR_A %06h, expected one content error", n, count_a));
    if (count_b[23:0] != 24'h000001)
      error($sformatf("node %0d: CHAN_ERR_B %06h, expected one syntax error", n, count_b));
    if (!value[IrqChanError]) error($sformatf("node %0d: chan_error not set", n));
    if (arm_guardians) begin
      logic [31:0] status;
      host[n].read_ok(GdStatus, status);
      $display("%t node %0d: GD_STATUS %08h, %0d violations before", $realtime, n, status,
               violations[n][31:16]);
      if (status[31:16] != violations[n][31:16] + 16'd1)
        error($sformatf("node %0d: %0d guardian violations, expected %0d", n, status[31:16],
                        violations[n][31:16] + 16'd1));
      if (!value[IrqBgViolation]) error($sformatf("node %0d: bg_violation not set", n));
    end
    if (irq_all[n][0] !== 1'b1) error($sformatf("node %0d: irq_o[0] low with bits set", n));
  end
  for (int n = 0; n < nodes; n++) cover2_expect_state(n, PocNormalActive, "at the end");
endtask
