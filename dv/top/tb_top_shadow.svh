// Shadow takeover, configuration check and media test symbol tests

localparam logic [15:0] MtsCtrlReg = 16'h0034;
localparam logic [15:0] ChanErrAReg = 16'h002C;
localparam logic [15:0] ChanErrBReg = 16'h0030;
localparam int ShadowBit = 26;
localparam int ShadowSlot = 3;

int shadow_delivered;
int shadow_payload = 127;
int shadow_checked_cycles;
int shadow_takeovers;

// Rule 11 of the configuration check: the shortest static slot for a shadow
function automatic int shadow_slot_len(node_cfg_t c);
  int bits;
  int ut;
  bits = frame_bits(c.static_payload, 1'b1, c.tss_len) + c.shadow_delay;
  ut = 8 * bits;
  return 2 * c.action_point + (ut + ut_per_mt(c.rate) - 1) / ut_per_mt(c.rate);
endfunction

// Rule 12: the shortest takeover delay in bit times
function automatic int shadow_min_delay(node_cfg_t c, int margin_ut);
  int ut;
  ut = c.action_point * ut_per_mt(c.rate) + 2 * margin_ut;
  return (ut + 7) / 8;
endfunction

// Schedule of one node: the shortest shadow slot for D and the margin
function automatic node_cfg_t shadow_cfg(int n, int action_point, int margin_ut);
  node_cfg_t c;
  c = make_cfg(n, shadow_payload, 4, 0);
  c.action_point = action_point;
  c.shadow_delay = shadow_min_delay(c, margin_ut);
  c.slot_len = shadow_slot_len(c);
  c.cycle_len = c.static_slots * c.slot_len + c.nit_len;
  c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
  c.listen_timeout = c.cycle_len * 11 / 10;
  c.noise_timeout = c.cycle_len * 2;
  if (n >= 2) begin
    c.coldstart = 1'b0;
    c.sync_node = 1'b0;
  end
  return c;
endfunction

// Two coldstart nodes and plain nodes. Node 2 owns slot 3 with node 1 as its shadow, and a
// fourth node sends in slot 4. Clique avoidance needs three correct senders to keep normal
// operation while the master is silent, so a takeover test runs four nodes.
task automatic setup_shadow(int action_point, int margin_ut, int min_nodes);
  dyn_nodes = nodes;
  if (nodes < min_nodes || nodes > 4)
    fail_now($sformatf("this test needs +nodes=%0d to 4", min_nodes));

  // Widen the takeover delay until it covers the armed guardian's margin, which grows with the
  // cycle that the delay lengthens
  if (arm_guardians) begin
    node_cfg_t c;
    int need;
    guardian_precision_ticks = 80;
    void'($value$plusargs("action_point=%d", action_point));
    guardian_shadow[1][ShadowSlot] = 1'b1;
    for (int pass = 0; pass < 8; pass++) begin
      c = shadow_cfg(0, action_point, margin_ut);
      need = (guardian_margin_ticks(c) + clocks_per_ut(rate) - 1) / clocks_per_ut(rate);
      if (need <= margin_ut) break;
      margin_ut = need;
    end
    c = shadow_cfg(0, action_point, margin_ut);
    if (guardian_margin_ticks(c) >= action_point * 80)
      fail_now($sformatf("guardian margin %0d ticks does not fit D = %0d MT, raise +action_point",
                         guardian_margin_ticks(c), action_point));
  end
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n] = shadow_cfg(n, action_point, margin_ut);
    model.add_node(node_cfg[n]);
  end
  for (int n = 0; n < dyn_nodes; n++) begin
    buffer_t b;
    if (n >= 2) begin
      b = make_buffer(0, 1'b1, node_cfg[n].key_slot, 0, 0, 1'b1, 1'b1, shadow_payload);
      b.continuous = 1'b1;
      model.add_buffer(n, b);
    end
    b = make_buffer(8, 1'b0, ShadowSlot, 0, 0, 1'b1, 1'b1, shadow_payload);
    model.add_buffer(n, b);
  end
  $display(
      "shadow: %0d nodes, D %0d MT, takeover delay %0d bits, margin %0d uT, slot %0d MT (the shortest rule 11 allows), cycle %0d MT, guardians %s",
      nodes, node_cfg[0].action_point, node_cfg[0].shadow_delay, margin_ut, node_cfg[0].slot_len,
      node_cfg[0].cycle_len, arm_guardians ? "armed" : "unarmed");
endtask

// Load node 1's shadow buffer for slot 3 with the shadow bit, after its other buffers
task automatic load_shadow_buffer();
  buffer_t b;
  byte unsigned payload[$];
  logic [31:0] words[$];
  realtime issued;
  bit ok;
  b = make_buffer(0, 1'b1, ShadowSlot, 0, 0, 1'b1, 1'b1, shadow_payload);
  b.continuous = 1'b1;
  model.add_buffer(1, b);
  make_payload(1, b, model.next_seq(1, 0), payload);
  pack_words(payload, words);
  host[1].wait_not_busy(RegIbfStatus, 200, ok);
  host[1].write_ok(RegIbfCfg, buf_cfg_word(b) | (32'h1 << ShadowBit));
  host[1].write_ok(RegIbfPtr, buf_ptr_word(b));
  foreach (words[i]) host[1].write_ok(RegIbfData + 16'(4 * i), words[i]);
  issued = $realtime;
  host[1].write_ok(RegIbfCmd, 32'(b.number) | (32'h7 << 8));
  host[1].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) error("node 1: the shadow buffer did not load");
  void'(model.commit(1, 0, payload, shadow_payload, issued, $realtime));
endtask

// Start the shadow cluster
task automatic shadow_start();
  power_up();
  for (int n = 0; n < nodes; n++) if (n >= dyn_nodes) tx_block[n] = 1'b1;
  fork
    begin
      for (int n = 0; n < dyn_nodes; n++) begin
        fork
          automatic int node = n;
          bring_up(node, node_cfg[node].coldstart);
        join_none
      end
      wait fork;
    end
  join
  load_shadow_buffer();
  start_services();
  wait_dyn_normal(40);
endtask

// Read one node's receive buffer of slot 3 and check the sender of the cycle
task automatic shadow_read(int n, int cycle, int sender, bit check);
  buffer_t b;
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] want[$];
  byte unsigned payload[$];
  slot_status_t s;
  rx_header_t h;
  string where;
  bit ok;
  void'(model.find_buffer(n, 8, b));
  host[n].output_transfer(8, 64, header, data, ok);
  if (!ok || !check) return;
  where = $sformatf("node %0d slot %0d cycle %0d", n, ShadowSlot, cycle);
  s = decode_slot_status(header[3]);
  h = decode_rx_header(header[2]);
  if (!s.new_data || h.cycle != cycle) begin
    error($sformatf("%s: no frame delivered (header %08h, status %08h), node %0d sent one", where,
                    header[2], header[3], sender));
    return;
  end
  if (h.node_id != node_cfg[sender].node_id || h.length != shadow_payload || h.sync ||
      h.startup || h.slot_id != ShadowSlot)
    error($sformatf("%s: header %08h, expected node %0d, %0d words, no sync", where, header[2],
                    node_cfg[sender].node_id, shadow_payload));
  for (int ch = 0; ch < 2; ch++) begin
    if (!s.chan[ch].valid_frame || s.chan[ch].syntax_err || s.chan[ch].content_err ||
        s.chan[ch].boundary_err)
      error($sformatf("%s: channel %s status %s", where, ch ? "B" : "A", chan_status_str(s.chan[ch]
                      )));
  end
  latest_payload(sender, 0, payload);
  pack_words(payload, want);
  foreach (want[k]) begin
    if (data[k] !== want[k]) begin
      error($sformatf("%s: data word %0d reads %08h, node %0d sent %08h", where, k, data[k],
                      sender, want[k]));
      break;
    end
  end
  shadow_delivered++;
endtask

// Slot 3 on the wire in one cycle: one whole frame per channel from the expected sender, and the
// shadow's own transmit enable only when it takes over, exactly at its takeover delay
task automatic shadow_check_wire(int cycle, realtime near_ns, int sender);
  realtime anchor;
  realtime slot_start;
  realtime mt_ns;
  node_cfg_t c;
  c = node_cfg[1];
  if (!key_anchor(1, cycle, near_ns, anchor)) begin
    error($sformatf("cycle %0d: no key slot frame of node 1", cycle));
    return;
  end
  mt_ns = macrotick_ns(1, anchor + 50_000.0);
  slot_start = anchor + real'((ShadowSlot - c.key_slot) * c.slot_len - c.action_point) * mt_ns;
  for (int ch = 0; ch < 2; ch++) begin
    int count;
    realtime fall;
    count = 0;
    foreach (wire_frames[ch][k]) begin
      wire_frame_t f;
      f = wire_frames[ch][k];
      if (f.start_ns < slot_start || f.start_ns > slot_start + real'(c.slot_len) * mt_ns) continue;
      count++;
      if (f.is_symbol || !f.complete || !f.coding_ok || !f.header_crc_ok || !f.frame_crc_ok ||
          int'(f.header[35:25]) != ShadowSlot || int'(f.header[11:6]) != node_cfg[sender].node_id ||
          f.header[39:37] != 3'b000 || int'(f.header[18:12]) != shadow_payload)
        error($sformatf(
              "channel %s cycle %0d slot %0d: frame at %0t with header %010h, expected a whole frame of node %0d",
              ch ? "B" : "A",
              cycle,
              ShadowSlot,
              f.start_ns,
              f.header,
              node_cfg[sender].node_id
              ));
    end
    if (count != 1)
      error($sformatf("channel %s cycle %0d slot %0d: %0d frames on the wire, expected 1",
                      ch ? "B" : "A", cycle, ShadowSlot, count));
    if (edge_after(txen_fall[1][ch], slot_start, real'(c.slot_len) * mt_ns, fall)) begin
      real position;
      real want;
      position = (fall - clk_period_ns(1) - slot_start) / mt_ns;
      want = real'(c.action_point) + 8.0 * real'(c.shadow_delay) / real'(ut_per_mt(rate));
      if (sender != 1)
        error($sformatf("channel %s cycle %0d: the shadow sent at %0.2f MT into slot %0d while the master sent",
                        ch ? "B" : "A", cycle, position, ShadowSlot));
      else if (abs_real(position - want) > 0.1)
        error($sformatf("channel %s cycle %0d: the shadow started at %0.2f MT into the slot, expected %0.2f",
                        ch ? "B" : "A", cycle, position, want));
      else shadow_takeovers++;
    end else if (sender == 1) begin
      error($sformatf("channel %s cycle %0d: the shadow did not start in slot %0d", ch ? "B" : "A",
                      cycle, ShadowSlot));
    end
  end
endtask

// Report the protocol state of every node once per checked cycle, and clear the error flags
task automatic shadow_report(int cycle);
  string line;
  line = $sformatf("%t cycle %0d:", $realtime, cycle);
  for (int n = 0; n < dyn_nodes; n++) begin
    logic [31:0] poc;
    logic [31:0] flags;
    logic [31:0] count;
    logic [31:0] members;
    host[n].read_ok(RegPocStatus, poc);
    host[n].read_ok(RegErrorFlags, flags);
    host[n].read_ok(RegErrorCount, count);
    host[n].read_ok(RegMembershipLo, members);
    host[n].write_ok(RegErrorFlags, flags);
    if (flags[6]) error($sformatf("node %0d: transmit-lock-late flag ERROR_FLAGS[6] set", n));
    line = {
      line,
      $sformatf(
          " node %0d POC %0d flags %04h failed %0d M %02h;", n, poc[3:0], flags[15:0], count[7:0],
          members[7:0]
      )
    };
  end
  $display("%s", line);
  $fflush;
endtask

// Run cycles with one expected sender of slot 3, checking every cycle after the first
task automatic shadow_phase(string name, int cycles, int sender, bit crashed);
  int last_cycle;
  int done;
  realtime last_new;
  realtime starts[$];
  int counts[$];
  $display("%t phase %s: %0d cycles, node %0d sends slot %0d", $realtime, name, cycles, sender,
           ShadowSlot);
  $fflush;
  last_cycle = -1;
  last_new = $realtime;
  done = 0;
  while (done <= cycles) begin
    int cycle;
    int macrotick;
    int segment;
    #(real'(poll_ns));

    // Stop at once when node 0 no longer counts cycles
    if ($realtime - last_new > 3.0 * real'(cycle_ns(0))) begin
      shadow_report(last_cycle);
      fail_now($sformatf("phase %s: node 0 has shown no new cycle for 3 cycles", name));
    end
    host[0].cycle_position(cycle, macrotick, segment);
    if (cycle == last_cycle || macrotick < ShadowSlot * node_cfg[0].slot_len + 4) continue;
    last_cycle = cycle;
    last_new = $realtime;
    if (done > 0) begin
      fork
        begin
          for (int n = 0; n < dyn_nodes; n++) begin
            if (n == sender) continue;
            fork
              automatic int node = n;
              shadow_read(node, cycle, sender, 1'b1);
            join_none
          end
          wait fork;
        end
      join
      starts.push_back($realtime);
      counts.push_back(cycle);
      shadow_checked_cycles++;
      shadow_report(cycle);
    end else begin
      fork
        begin
          for (int n = 0; n < dyn_nodes; n++) begin
            fork
              automatic int node = n;
              shadow_read(node, cycle, sender, 1'b0);
            join_none
          end
          wait fork;
        end
      join
    end
    done++;
  end
  foreach (starts[i]) shadow_check_wire(counts[i], starts[i], sender);
endtask

// The master falls silent, by a disabled buffer and by a crash, and the shadow's full-length
// frame in the shortest slot reaches every node
task automatic test_shadow_takeover();
  int cycles;
  buffer_t master;
  logic [31:0] no_words[$];
  bit ok;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 4;
  setup_shadow(4, 40, 4);
  watchdog_cycles = longint'(4 * cycles + 50) * longint'(node_cfg[0].cycle_len) * 80;
  shadow_start();
  check_drivers = 1'b1;
  void'(model.find_buffer(2, 0, master));
  shadow_phase("master sends", cycles, 2, 1'b0);

  // Disable the master's buffer
  master.enable = 1'b0;
  host[2].input_transfer(master, no_words, 1'b1, 1'b0, 1'b0, ok);
  if (!ok) error("node 2: disabling its buffer failed");
  shadow_phase("master buffer disabled", cycles, 1, 1'b0);

  // Enable it again and crash the master's line driver instead
  master.enable = 1'b1;
  write_tx(2, master, 1'b1, 1'b1, ok);
  tx_block[2] = 1'b1;
  shadow_phase("master crashed", cycles, 1, 1'b1);
  tx_block[2] = 1'b0;
  shadow_phase("master back", cycles, 2, 1'b0);
  stop_services();
  $display("shadow: %0d cycles checked, %0d deliveries, %0d takeovers on the wire",
           shadow_checked_cycles, shadow_delivered, shadow_takeovers);
  if (shadow_takeovers < 4 * cycles - 4) error("too few takeovers were seen");
endtask

// A master lagging by the precision keeps its slot against a shadow with the shortest delay
task automatic test_shadow_lag();
  int cycles;
  int lag_ps;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 8;
  if (!$value$plusargs("lag_ps=%d", lag_ps)) lag_ps = 900_000;
  for (int ch = 0; ch < 2; ch++) star_delay_ps[ch] = 500_000;
  setup_shadow(3, 0, 3);
  for (int ch = 0; ch < 2; ch++) begin
    tx_fall_ps[2][ch] += lag_ps;
    tx_rise_ps[2][ch] += lag_ps;
  end
  $display("shadow: master lags by %0d ns behind a %0d ns line", lag_ps / 1000,
           int'(line_delay_ns(0, 1, 0)));
  watchdog_cycles = longint'(cycles + 60) * longint'(node_cfg[0].cycle_len) * 80;
  shadow_start();
  check_drivers = 1'b1;
  shadow_phase("lagging master", cycles, 2, 1'b0);
  stop_services();
  $display("shadow: %0d cycles checked, %0d deliveries", shadow_checked_cycles, shadow_delivered);
  if (shadow_delivered < 2 * cycles) error("too few deliveries of the lagging master's frame");
endtask

// One configuration through the check: READY must be taken or refused
task automatic check_case(string name, node_cfg_t c, int margin_ut, bit accept);
  poc_state_e state;
  bit running;
  logic [31:0] flags;
  int errors_before;
  errors_before = errors;
  c.cycle_len = c.static_slots * c.slot_len + c.minislots * c.minislot_len + c.symbol_window +
      c.nit_len;
  host[0].configure(c, errors);
  host[0].write_ok(RegMaCfg, 32'(c.shadow_delay & 'hff) | (32'(margin_ut & 'h1fff) << 8));
  host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  host[0].poc_command(CmdReady);
  host[0].poc_state(state, running);
  host[0].read_ok(RegErrorFlags, flags);
  if (accept && state != PocReady)
    error($sformatf("%s: refused (state %0d, ERROR_FLAGS %08h), expected taken", name, state, flags));
  if (!accept && (state != PocConfig || !flags[1]))
    error($sformatf("%s: state %0d, ERROR_FLAGS %08h, expected refused", name, state, flags));
  $display("%t check case %s: %s, %s", $realtime, name, accept ? "taken" : "refused",
           errors == errors_before ? "as expected" : "WRONG");
  if (state == PocReady) host[0].poc_command(CmdConfig);
endtask

// Rules 9 to 12 at their limits and one step past them
task automatic test_dyn_cfg_check();
  node_cfg_t base;
  node_cfg_t c;
  int margin;
  rate = 0;
  power_up();
  host[0].reset_signals();
  ecc_wait_init(0);
  base = make_cfg(0, 127, 4, 0);
  base.action_point = 4;
  base.minislots = 20;
  base.minislot_len = 8;
  base.minislot_ap = 4;
  margin = 40;
  base.shadow_delay = shadow_min_delay(base, margin);
  base.slot_len = shadow_slot_len(base);
  check_case("base", base, margin, 1'b1);

  // Rule 9, both ends of the minislot
  c = base;
  c.minislot_ap = 3;
  check_case("rule 9, action point D - 1", c, margin, 1'b0);
  c = base;
  c.minislot_len = 7;
  check_case("rule 9, D - 1 after the action point", c, margin, 1'b0);
  c = base;
  c.minislot_len = 9;
  c.minislot_ap = 5;
  check_case("rule 9, D after the action point", c, margin, 1'b1);

  // Rule 10 at 2.5 Mbit/s with D of 1 MT
  c = base;
  c.rate = 2;
  c.action_point = 1;
  c.offset_limit = 4 * ut_per_mt(2);
  c.shadow_delay = 0;
  c.slot_len = 1 + (8 * (frame_bits(127, 1'b1, c.tss_len) + 11) + 19) / 20;
  c.minislot_len = 4;
  c.minislot_ap = 1;
  check_case("rule 10, 120 uT between frames", c, margin, 1'b1);
  c.minislot_len = 3;
  check_case("rule 10, 80 uT between frames", c, margin, 1'b0);

  // Rule 11: the shortest shadow slot, one macrotick less, and the same without shadows
  c = base;
  check_case("rule 11 at its limit", c, margin, 1'b1);
  c.slot_len = base.slot_len - 1;
  check_case("rule 11, one macrotick short", c, margin, 1'b0);
  c.shadow_delay = 0;
  check_case("rule 11 without shadows", c, margin, 1'b1);

  // Rule 12: the shortest takeover delay and one bit less
  c = base;
  c.shadow_delay = base.shadow_delay - 1;
  check_case("rule 12, one bit short", c, margin, 1'b0);
  check_case("rule 12 with a smaller margin", c, margin - 4, 1'b1);
endtask

// Media test symbols requested through MTS_CTRL and seen by every node
task automatic mts_round(int sender, logic [1:0] channels, bit window_ok);
  logic [31:0] value;
  realtime issued;
  int symbols_before[2];
  int waited;
  for (int ch = 0; ch < 2; ch++) begin
    symbols_before[ch] = 0;
    foreach (wire_frames[ch][k]) if (wire_frames[ch][k].is_symbol) symbols_before[ch]++;
  end
  for (int n = 0; n < dyn_nodes; n++) host[n].write_ok(MtsCtrlReg, 32'h0000_0304);
  issued = $realtime;
  host[sender].write_ok(MtsCtrlReg, 32'(channels));
  host[sender].read_ok(MtsCtrlReg, value);
  if (value[1:0] != channels)
    error($sformatf("node %0d: MTS_CTRL %08h after requesting channels %b", sender, value, channels));

  // Wait two cycles for the request to clear
  waited = 0;
  do begin
    #(real'(cycle_ns(0)) / 4.0);
    host[sender].read_ok(MtsCtrlReg, value);
    waited++;
  end while ((value[1:0] & channels) != 0 && waited < 8);
  if (window_ok && (value[1:0] & channels) != 0)
    error($sformatf("node %0d: MTS request still pending after two cycles, MTS_CTRL %08h", sender,
                    value));
  if (!window_ok && (value[1:0] & channels) != channels)
    error($sformatf("node %0d: MTS request dropped with a short window, MTS_CTRL %08h", sender,
                    value));
  #(real'(cycle_ns(0)) / 2.0);

  // Flags at every node, and symbols on the wire
  for (int n = 0; n < dyn_nodes; n++) begin
    host[n].read_ok(MtsCtrlReg, value);
    for (int ch = 0; ch < 2; ch++) begin
      if (value[8+ch] != (window_ok && channels[ch]))
        error($sformatf("node %0d: MTS_CTRL %08h, received-MTS %s expected %0d", n, value,
                        ch ? "B" : "A", window_ok && channels[ch]));
    end
  end
  for (int ch = 0; ch < 2; ch++) begin
    int count;
    count = 0;
    foreach (wire_frames[ch][k]) begin
      wire_frame_t f;
      f = wire_frames[ch][k];
      if (!f.is_symbol) continue;
      count++;
      if (count <= symbols_before[ch]) continue;
      if (f.low_bits < 26 || f.low_bits > 31)
        error($sformatf("channel %s: symbol of %0d bits at %0t", ch ? "B" : "A", f.low_bits,
                        f.start_ns));
      mts_check_timing(sender, ch, f);
    end
    if (count - symbols_before[ch] != int'(window_ok && channels[ch]))
      error($sformatf("channel %s: %0d symbols after a request for channels %b", ch ? "B" : "A",
                      count - symbols_before[ch], channels));
  end
endtask

// The MTS starts at the sender's symbol window action point and lasts 30 bits
task automatic mts_check_timing(int n, int ch, wire_frame_t f);
  realtime fall;
  realtime rise;
  realtime anchor;
  real mt_ns;
  real position;
  real want;
  int cycle;
  node_cfg_t c;
  c = node_cfg[n];
  if (!edge_before(txen_fall[n][ch], f.start_ns, 3000.0, fall) ||
      !edge_after(txen_rise[n][ch], fall, 40.0 * bit_ns_of(n), rise)) begin
    error($sformatf("channel %s: no transmit enable of node %0d around the MTS at %0t",
                    ch ? "B" : "A", n, f.start_ns));
    return;
  end
  if (abs_real((rise - fall) / bit_ns_of(n) - 30.0) > 0.05)
    error($sformatf("channel %s: MTS of node %0d lasts %0.2f bits", ch ? "B" : "A", n,
                    (rise - fall) / bit_ns_of(n)));
  for (cycle = 0; cycle < 64; cycle++) if (key_anchor(n, cycle, f.start_ns - real'(cycle_ns(0)) / 2.0,
                                                    anchor) && anchor < fall && fall - anchor < real'(cycle_ns(0)))
    break;
  if (cycle == 64) begin
    error($sformatf("channel %s: no key slot frame of node %0d before the MTS", ch ? "B" : "A", n));
    return;
  end
  mt_ns = macrotick_ns(n, anchor + 50_000.0);
  position = macrotick_at(n, anchor, mt_ns, fall - clk_period_ns(n));
  want = real'(c.static_slots * c.slot_len + c.minislots * c.minislot_len + c.action_point);
  if (abs_real(position - want) > 0.1)
    error($sformatf("channel %s: MTS of node %0d started at macrotick %0.2f, expected %0.0f",
                    ch ? "B" : "A", n, position, want));
endtask

task automatic test_mts();
  logic [31:0] value;
  logic [31:0] errors_a;
  logic [31:0] errors_b;
  bit short_window;
  bit ok;
  int action_point;
  short_window = $test$plusargs("short_window");

  // Open the symbol window in every armed guardian, with D widened to hold its margin and the
  // minislots widened to keep their action point D from both ends (rule 9)
  action_point = 4;
  if (arm_guardians) begin
    guardian_symbol_permit = 1'b1;
    guardian_precision_ticks = 80;
    void'($value$plusargs("action_point=%d", action_point));
  end
  setup_dynamic(3, action_point, action_point > 4 ? 2 * action_point : 8,
                action_point > 4 ? action_point : 4, 10, 40, 5);
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n].symbol_window = 2 * node_cfg[n].action_point + (240 + ut_per_mt(rate) - 1) /
        ut_per_mt(rate) - int'(short_window);
    node_cfg[n].cycle_len += node_cfg[n].symbol_window;
    node_cfg[n].listen_timeout = node_cfg[n].cycle_len * 11 / 10;
    node_cfg[n].noise_timeout = node_cfg[n].cycle_len * 2;
  end
  model.cfg = {};
  for (int n = 0; n < nodes; n++) model.add_node(node_cfg[n]);
  $display("mts: symbol window %0d MT, D %0d MT", node_cfg[0].symbol_window,
           node_cfg[0].action_point);
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80;
  power_up();

  // Refused outside normal operation
  host[1].reset_signals();
  host[1].write_ok(MtsCtrlReg, 32'h1);
  host[1].read_ok(MtsCtrlReg, value);
  if (value[0] || !value[2])
    error($sformatf("node 1: MTS_CTRL %08h after a request in CONFIG, expected refused", value));
  host[1].write_ok(MtsCtrlReg, 32'h4);
  dyn_start(1'b1);
  check_drivers = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  for (int n = 0; n < dyn_nodes; n++) begin
    host[n].write_ok(ChanErrAReg, 32'hFFFF_FFFF);
    host[n].write_ok(ChanErrBReg, 32'hFFFF_FFFF);
  end

  mts_round(1, 2'b01, !short_window);
  if (!short_window) begin
    mts_round(0, 2'b10, 1'b1);
    mts_round(2, 2'b11, 1'b1);
  end else begin
    // A pending request is dropped when the node leaves normal operation
    halt_commanded[1] = 1'b1;
    host[1].poc_command(CmdHalt);
    host[1].wait_poc_state(PocHalt, 2 * cycle_ns(0) / 1000, ok);
    if (!ok) error("node 1: not in HALT after the HALT command");
    host[1].read_ok(MtsCtrlReg, value);
    if (value[0]) error($sformatf("node 1: MTS_CTRL %08h after HALT, request kept", value));
    host[1].write_ok(MtsCtrlReg, 32'h2);
    host[1].read_ok(MtsCtrlReg, value);
    if (value[1] || !value[2])
      error($sformatf("node 1: MTS_CTRL %08h after a request in HALT, expected refused", value));
  end

  // The symbols never count as errors in a slot
  for (int n = 0; n < dyn_nodes; n++) begin
    if (short_window && n == 1) continue;
    host[n].read_ok(ChanErrAReg, errors_a);
    host[n].read_ok(ChanErrBReg, errors_b);
    if (errors_a[7:0] != 0 || errors_b[7:0] != 0)
      error($sformatf("node %0d: syntax errors counted in slots, CHAN_ERR_A %08h CHAN_ERR_B %08h",
                      n, errors_a, errors_b));
  end
  stop_services();
endtask
