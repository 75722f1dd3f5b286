// Sync reading classes, clamps and error limits, and host port responses

// Slots of the testbench's sync senders follow the two nodes' key slots
localparam int CoverSenders = 7;
localparam int CoverFirstSlot = 3;
localparam int CoverOffsetLimit = 16;
localparam int CoverRateLimit = 8;
localparam int CoverLateUt = 64;
localparam logic [15:0] CoverDynStatus = 16'h042C;

// Two nodes in slots 1 and 2, each sending every cycle, with room for the testbench's senders
task automatic cover_schedule();
  for (int n = 0; n < nodes; n++) begin
    buffer_t b;
    node_cfg[n] = make_cfg(n, 4, CoverFirstSlot - 1 + CoverSenders, 4);
    node_cfg[n].offset_limit = CoverOffsetLimit;
    node_cfg[n].rate_limit = CoverRateLimit;
    node_cfg[n].passive_limit = 2;
    node_cfg[n].halt_limit = 6;
    node_cfg[n].active_return = 0;
    model.add_node(node_cfg[n]);
    b = make_buffer(0, 1'b1, n + 1, 0, 0, 1'b1, 1'b1, 4);
    b.continuous = 1'b1;
    model.add_buffer(n, b);
  end
endtask

// Wait for node 0's next cycle start and return its time and cycle count
task automatic cover_cycle_start(output realtime at, output int cycle);
  do @(posedge clk[0]); while (!g_node[0].u_dut.tb.cycle_start);
  at = $realtime;
  repeat (20) @(posedge clk[0]);
  cycle = int'(g_node[0].u_dut.tb.cycle);
endtask

// Send sync frames from the testbench in the first count sender slots of one cycle, each late by
// late_ut microticks against the action point of node 0's schedule. The other sender slots get
// frames without the sync flag on time, so that every sender stays in the membership and a
// change of the reading count never makes the nodes a minority clique.
task automatic cover_send_cycle(int count, int late_ut, realtime cycle_at, int cycle);
  real ut_ns;
  ut_ns = 1000.0 / real'(ut_per_mt(rate));
  for (int i = 0; i < CoverSenders; i++) begin
    header_t h;
    byte unsigned payload[$];
    realtime at;
    int slot;
    slot = CoverFirstSlot + i;
    at = cycle_at + real'((slot - 1) * node_cfg[0].slot_len + node_cfg[0].action_point) * 1000.0;
    if (i < count) at += real'(late_ut) * ut_ns;
    if (at > $realtime) #(at - $realtime);
    h.sync = i < count;
    h.startup = 1'b0;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = 11'(slot);
    h.cycle = 6'(cycle);
    h.length = 4;
    h.node_id = 6'(20 + i);
    payload = {};
    for (int k = 0; k < 8; k++) payload.push_back(8'(16 * i + k));
    fork
      inject_frame(0, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
      inject_frame(1, h, payload, node_cfg[0].tss_len, bit_ns(rate), -1, -1);
    join
  end
endtask

// Read the sync status of a node after the static segment of the current cycle
task automatic cover_read_sync(int n, output logic [31:0] flags, output int offset,
                               output logic [31:0] fails, output poc_state_e state);
  logic [31:0] status;
  bit running;
  host[n].read_ok(RegSyncFlags, flags);
  host[n].read_ok(RegSyncStatus, status);
  offset = int'($signed(status[15:0]));
  host[n].read_ok(RegErrorCount, fails);
  host[n].poc_state(state, running);
endtask

// Readings of 4 and 7 with no clamp, then late senders that clamp the offset in each reading
// class until the failed corrections reach the passive and then the halt limit
task automatic test_cover_sync();
  int counts[$];
  int late[$];
  realtime cycle_at;
  int cycle;
  int expect_fails;
  bit passive_seen[MaxNodes];
  bit normal;
  counts = '{2, 2, 2, 5, 5, 5, 1, 1, 4, 4, 7, 7};
  late = '{0, 0, 0, 0, 0, 0, CoverLateUt, CoverLateUt, CoverLateUt, CoverLateUt, CoverLateUt,
           CoverLateUt};
  cover_schedule();
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;
  jitter_ps = '{default: 0};
  power_up();
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      bring_up(node, 1'b1);
    join_none
  end
  wait fork;
  for (int n = 0; n < nodes; n++) begin
    host[n].wait_poc_state(PocNormalActive, 40 * node_cfg[0].cycle_len, normal);
    if (!normal) fail_now($sformatf("node %0d: no NORMAL_ACTIVE within 40 cycles", n));
  end
  $display("%t both nodes in NORMAL_ACTIVE, cycle %0d us, limits offset %0d uT rate %0d uT",
           $realtime, node_cfg[0].cycle_len, CoverOffsetLimit, CoverRateLimit);
  passive_seen = '{default: 0};
  expect_fails = 0;

  // Skip one cycle so that the first injected cycle starts clean
  cover_cycle_start(cycle_at, cycle);
  foreach (counts[step]) begin
    cover_cycle_start(cycle_at, cycle);
    cover_send_cycle(counts[step], late[step], cycle_at, cycle);

    // Read the result once the corrections of the static segment are ready
    #(cycle_at + real'(node_cfg[0].static_slots * node_cfg[0].slot_len) * 1000.0 + 3000.0 -
      $realtime);
    if (late[step] != 0) expect_fails++;
    for (int n = 0; n < nodes; n++) begin
      logic [31:0] flags;
      logic [31:0] fails;
      int offset;
      int readings;
      poc_state_e state;
      cover_read_sync(n, flags, offset, fails, state);
      readings = int'(flags[3:0]);
      $display("%t node %0d cycle %0d: %0d senders late %0d uT, readings %0d, flags %02h, offset %0d, fails %0d, state %0d",
               $realtime, n, cycle, counts[step], late[step], readings, flags[7:0], offset,
               fails[3:0], state);

      // Readings of the node itself, the other node and the senders, while both send
      if (late[step] == 0) begin
        if (readings != 2 + counts[step])
          error($sformatf("node %0d: %0d readings, expected %0d", n, readings, 2 + counts[step]));
        if (flags[6] || flags[7] || flags[5])
          error($sformatf("node %0d: SYNC_FLAGS %02h shows a clamp or no reading", n, flags));
        if (offset > CoverOffsetLimit / 2 || offset < -CoverOffsetLimit / 2)
          error($sformatf("node %0d: offset %0d uT with every sender on time", n, offset));
        if (fails[3:0] != 0) error($sformatf("node %0d: %0d failed corrections", n, fails[3:0]));
        continue;
      end

      // The late senders outvote the nodes in every class, so the offset is clamped to the limit
      if (readings < counts[step] || readings > counts[step] + 2)
        error($sformatf("node %0d: %0d readings with %0d senders", n, readings, counts[step]));
      if (flags[4] != (readings < 4))
        error($sformatf("node %0d: few_readings %0d with %0d readings", n, flags[4], readings));
      if (!flags[6]) error($sformatf("node %0d: offset not clamped, flags %02h", n, flags));
      if (offset != CoverOffsetLimit)
        error($sformatf("node %0d: offset %0d uT, expected the limit %0d", n, offset,
                        CoverOffsetLimit));
      if (int'(fails[3:0]) != expect_fails)
        error($sformatf("node %0d: %0d failed corrections, expected %0d", n, fails[3:0],
                        expect_fails));

      // Passive from the passive limit on, HALT at the halt limit
      if (expect_fails >= node_cfg[n].halt_limit) begin
        if (state != PocHalt) error($sformatf("node %0d: state %0d at the halt limit", n, state));
      end else if (expect_fails >= node_cfg[n].passive_limit) begin
        if (state != PocNormalPassive)
          error($sformatf("node %0d: state %0d past the passive limit", n, state));
        passive_seen[n] = 1'b1;
      end else if (state != PocNormalActive) begin
        error($sformatf("node %0d: state %0d before the passive limit", n, state));
      end
    end
  end

  // Leave HALT for CONFIG
  for (int n = 0; n < nodes; n++) begin
    poc_state_e state;
    bit running;
    if (!passive_seen[n]) error($sformatf("node %0d was never seen in NORMAL_PASSIVE", n));
    host[n].poc_command(CmdConfig);
    host[n].poc_state(state, running);
    if (state != PocConfig) error($sformatf("node %0d: state %0d after CONFIG from HALT", n, state));
  end
endtask

// Responses of the host port in each region of the register map
task automatic cover_expect(int n, bit write, logic [15:0] addr, logic [31:0] data,
                            logic [1:0] want);
  logic [1:0] resp;
  logic [31:0] value;
  if (write) begin
    host[n].write(addr, data, resp);
  end else begin
    host[n].read(addr, value, resp);
    if (resp != 2'b00 && value != 0)
      error($sformatf("node %0d: read of %04h answered SLVERR with data %08h", n, addr, value));
  end
  $display("%t node %0d: %s %04h answered %0d", $realtime, n, write ? "write" : "read", addr, resp);
  if (resp != want)
    error($sformatf("node %0d: %s of %04h answered %0d, expected %0d", n,
                    write ? "write" : "read", addr, resp, want));
endtask

task automatic test_cover_host();
  logic [31:0] value;
  logic [1:0] resp;
  bit ok;
  cover_schedule();
  watchdog_cycles = 4_000_000;
  power_up();
  host[0].configure(node_cfg[0], errors);
  ecc_wait_init(0);

  // Unmapped, unaligned and read-only addresses answer SLVERR in CONFIG
  cover_expect(0, 1'b0, 16'h0600, 0, 2'b10);
  cover_expect(0, 1'b1, 16'h0600, 32'h1, 2'b10);
  cover_expect(0, 1'b0, 16'h1402, 0, 2'b10);
  cover_expect(0, 1'b0, RegPocStatus + 16'h2, 0, 2'b10);
  cover_expect(0, 1'b1, RegId, 32'h0, 2'b10);
  cover_expect(0, 1'b1, RegSyncFlags, 32'h0, 2'b10);

  // The dynamic status reads 0 and takes W1C writes in every state
  host[0].read(CoverDynStatus, value, resp);
  if (resp != 2'b00 || value != 0)
    error($sformatf("DYN_STATUS reads %08h with response %0d, expected 0 and OKAY", value, resp));
  cover_expect(0, 1'b1, CoverDynStatus, 32'h0000_0303, 2'b00);
  host[0].write(CoverDynStatus, 32'h0000_0303, resp, 4'b0001);
  if (resp != 2'b00) error($sformatf("DYN_STATUS write of byte 0 answered %0d", resp));
  host[0].write(CoverDynStatus, 32'h0000_0303, resp, 4'b0010);
  if (resp != 2'b00) error($sformatf("DYN_STATUS write of byte 1 answered %0d", resp));

  // Configuration writes refused outside CONFIG
  host[0].poc_command(CmdReady);
  cover_expect(0, 1'b1, RegNodeCfg, node_cfg_word(node_cfg[0]), 2'b10);
  cover_expect(0, 1'b0, RegNodeCfg, 0, 2'b00);
  cover_expect(0, 1'b1, CoverDynStatus, 32'h0000_0303, 2'b00);

  // Guardian registers answer SLVERR while the bg_clk_i domain is in reset, OKAY after it
  cover_expect(0, 1'b0, GdStatus, 0, 2'b00);
  bg_rst_n[0] = 1'b0;
  #(200.0);
  cover_expect(0, 1'b0, GdStatus, 0, 2'b10);
  cover_expect(0, 1'b1, GdLineCfg, 32'h0, 2'b10);
  bg_rst_n[0] = 1'b1;
  #(2000.0);
  cover_expect(0, 1'b0, GdStatus, 0, 2'b00);
  cover_expect(0, 1'b1, 16'h0BFE, 32'h0, 2'b10);

  // The host's own transfers still run
  host[0].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) error("IBF_STATUS stays busy");
endtask
