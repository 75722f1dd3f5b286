// Static look-ahead at its worst case

// Tightest legal timing: D of 1 MT and a NIT of 3 MT with the largest offset limit that rule 3
// allows once the rate limit has shortened the NIT
// With +nit_min the NIT is the 2 MT minimum, which leaves no room for an offset correction. Every
// nonzero offset is then clamped and counts as a failed correction, so the error limits are off.
task automatic setup_lookahead(int payload_words);
  bit nit_min;
  nit_min = $test$plusargs("nit_min");
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, payload_words, 2 * nodes, 2);
    c.action_point = 1;
    c.nit_len = nit_min ? 2 : 3;
    if (nit_min) begin
      c.passive_limit = 0;
      c.halt_limit = 0;
    end
    c.slot_len = 2 * c.action_point + frame_mt(payload_words, 1'b1, c.tss_len, rate) + 2;
    c.cycle_len = c.static_slots * c.slot_len + c.nit_len;
    c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
    c.offset_limit = rule3_offset_limit(c);
    c.listen_timeout = c.cycle_len * 11 / 10;
    c.noise_timeout = c.cycle_len * 2;
    node_cfg[n] = c;
    model.add_node(c);
  end

  // Node 0 sends a full buffer in slot 1 every cycle, every other node receives it
  for (int n = 0; n < nodes; n++) begin
    buffer_t b;
    if (n == 0) begin
      b = make_buffer(0, 1'b1, 1, 0, 0, 1'b1, 1'b1, payload_words);
      b.continuous = 1'b1;
      model.add_buffer(n, b);
    end else begin
      b = make_buffer(8, 1'b0, 1, 0, 1, 1'b1, 1'b1, payload_words);
      model.add_buffer(n, b);
      b = make_buffer(9, 1'b0, 1, 1, 1, 1'b1, 1'b1, payload_words);
      model.add_buffer(n, b);
    end
    b = make_buffer(1, 1'b1, n + 1 + nodes, 0, 0, 1'b1, 1'b1, 2);
    b.continuous = 1'b1;
    model.add_buffer(n, b);
  end
  $display("look-ahead: D %0d MT, NIT %0d MT, offset limit %0d uT, slot %0d MT, cycle %0d MT",
           node_cfg[0].action_point, node_cfg[0].nit_len, node_cfg[0].offset_limit,
           node_cfg[0].slot_len, node_cfg[0].cycle_len);
endtask

bit hammer_stop;
int hammer_transfers;

// Rewrite a transmit buffer back to back, so that a transfer holds its lock most of the time
task automatic hammer_buffer(int n, buffer_t b);
  logic [31:0] halves[2][64];
  logic [1:0] resp;
  logic [31:0] value;
  realtime issued;
  stg_dv_content last;
  int host_half;
  int seq;
  hammer_transfers = 0;
  host_half = 0;
  last = null;
  while (!hammer_stop) begin
    byte unsigned payload[$];
    logic [31:0] cmd;

    // Fill the host half, wholly for the first two transfers and two words after that
    seq = model.next_seq(n, b.number);
    for (int i = 0; i < 64; i++) begin
      if (hammer_transfers < 2 || i < 2) begin
        halves[host_half][i] = {8'(i), 8'(seq), 8'(seq >> 8), 8'(n + 1)};
        host[n].write_ok(RegIbfData + 16'(4 * i), halves[host_half][i]);
      end
    end

    // Wait for the last transfer to end, then issue the next at once
    do host[n].read_ok(RegIbfStatus, value); while (value[0] && !hammer_stop);
    if (last != null) last.done_ns = $realtime;
    if (hammer_stop) break;
    cmd = 32'(b.number) | (32'(1) << 9) | (32'(1) << 10);
    issued = $realtime;
    host[n].write(RegIbfCmd, cmd, resp);
    if (resp != RespOkay) begin
      error($sformatf("node %0d: IBF_CMD refused with the shadow half idle", n));
      continue;
    end
    for (int i = 0; i < 2 * b.length; i++) payload.push_back(halves[host_half][i/4][8*(i%4)+:8]);

    // Count the transfer done only when the next one starts, which is late but safe
    last = model.commit(n, b.number, payload, b.length, issued, issued + 1.0e9);
    host_half = 1 - host_half;
    hammer_transfers++;
  end
  if (last != null) begin
    do host[n].read_ok(RegIbfStatus, value); while (value[0]);
    last.done_ns = $realtime;
  end
endtask

// Node 0's frames in slot 1 on one channel, every cycle from cycle 0 on
function automatic void check_slot1_every_cycle(int ch, int payload_words, realtime to_ns,
                                                output int cycle0_frames, output int frames);
  realtime previous;
  int previous_cycle;
  cycle0_frames = 0;
  frames = 0;
  previous_cycle = -1;
  previous = 0;
  foreach (wire_frames[ch][i]) begin
    wire_frame_t f;
    int cycle;
    f = wire_frames[ch][i];
    if (f.start_ns > to_ns) break;
    if (f.is_symbol || f.bytes.size() < 7 || !f.header_crc_ok) continue;
    if (int'(f.header[35:25]) != 1 || int'(f.header[11:6]) != node_cfg[0].node_id) continue;
    cycle = int'(f.header[24:19]);
    frames++;
    if (cycle == 0) cycle0_frames++;
    if (!(f.complete && f.coding_ok && f.frame_crc_ok) || f.header[37] ||
        int'(f.header[18:12]) != payload_words)
      error($sformatf(
            "channel %s: slot 1 frame of cycle %0d at %0t is not a whole data frame (null %0d, length %0d)",
            ch ? "B" : "A",
            cycle,
            f.start_ns,
            f.header[37],
            f.header[18:12]
            ));
    if (previous_cycle < 0 && cycle != 0)
      error($sformatf(
            "channel %s: the first slot 1 frame is in cycle %0d, not cycle 0", ch ? "B" : "A", cycle
            ));
    if (previous_cycle >= 0 && cycle != 0) begin
      if (cycle != (previous_cycle + 1) % 64 ||
          f.start_ns - previous > 1.5 * real'(cycle_ns(0)))
        error($sformatf(
              "channel %s: slot 1 frame of cycle %0d at %0t follows cycle %0d at %0t, a cycle went without one",
              ch ? "B" : "A",
              cycle,
              f.start_ns,
              previous_cycle,
              previous
              ));
    end
    previous_cycle = cycle;
    previous = f.start_ns;
  end
  if (previous_cycle >= 0 && to_ns - previous > 1.5 * real'(cycle_ns(0)))
    error($sformatf(
          "channel %s: no slot 1 frame after cycle %0d at %0t", ch ? "B" : "A", previous_cycle, previous
          ));
endfunction

task automatic test_lookahead();
  int cycles;
  int payload_words;
  int frames[2];
  int cycle0[2];
  int lengths;
  buffer_t target;
  realtime check_from;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 40;
  payload_words = 127;
  setup_lookahead(payload_words);
  void'(model.find_buffer(0, 0, target));
  watchdog_cycles = longint'(cycles + 60) * longint'(node_cfg[0].cycle_len) * 80;
  power_up();
  for (int n = 0; n < nodes; n++) service_read[n] = 1'b1;

  // Start hammering as soon as node 0 runs, so that cycle 0 meets a busy lock too
  hammer_stop = 1'b0;
  for (int n = 1; n < nodes; n++) begin
    fork
      automatic int node = n;
      bring_up(node, 1'b1);
    join_none
  end
  bring_up(0, 1'b1);
  fork
    hammer_buffer(0, target);
  join_none
  start_services();
  wait_all_normal(40);
  check_drivers = 1'b1;
  check_from = $realtime;
  for (int c = 0; c < cycles; c++) begin
    #(real'(cycle_ns(0)));
    if (c % 10 == 9) begin
      logic [31:0] flags;
      host[0].read_ok(RegErrorFlags, flags);
      $display("%t cycle %0d of %0d, %0d transfers so far, %0d frames checked, ERROR_FLAGS %08h",
               $realtime, c + 1, cycles, model.next_seq(0, 0), model.frames_checked, flags);
      $fflush;
    end
  end
  hammer_stop = 1'b1;
  #(real'(cycle_ns(0)));
  stop_services();

  // Every cycle from cycle 0 carries the frame, and no lock was late
  for (int ch = 0; ch < 2; ch++) begin
    check_slot1_every_cycle(ch, payload_words, $realtime - real'(cycle_ns(0)), cycle0[ch],
                            frames[ch]);
    $display("channel %s: %0d slot 1 frames, %0d of them in cycle 0", ch ? "B" : "A", frames[ch],
             cycle0[ch]);
    if (cycle0[ch] == 0) error($sformatf("channel %s: no slot 1 frame in cycle 0", ch ? "B" : "A"));
  end
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] flags;
    host[n].read_ok(RegErrorFlags, flags);
    $display("node %0d: ERROR_FLAGS %08h", n, flags);
    if (flags[6]) error($sformatf("node %0d: transmit-lock-late flag ERROR_FLAGS[6] set", n));
    if (flags[7] || flags[8]) error($sformatf("node %0d: fetch underrun flag set", n));
  end
  report_model(lengths);
  $display("host: %0d back-to-back transfers on buffer %0d of node 0", hammer_transfers,
           target.number);
  if (hammer_transfers < 4 * cycles)
    error($sformatf("only %0d transfers, the lock was rarely busy", hammer_transfers));
  if (model.frames_checked < (nodes - 1) * cycles / 2)
    error($sformatf("only %0d delivered frames checked", model.frames_checked));
endtask

// Dynamic look-ahead near its bound: minislots of 2 MT with D of 1 MT, mostly empty dynamic
// slots, dense noise bursts that put the slot counts of the two channels apart, and a host
// transfer on every node that keeps the RAM port and a buffer lock busy. A late answer trips the message handler's
// latency assertion or sets the transmit-lock-late flag.
task automatic test_dyn_lookahead();
  int cycles;
  int bursts_per_cycle;
  int bursts;
  int last_cycle;
  int dynamic_frames[2];
  int spare_number;
  buffer_t spare[MaxNodes];
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 12;
  if (!$value$plusargs("bursts=%d", bursts_per_cycle)) bursts_per_cycle = 12;
  dyn_pending_pct = 100;
  setup_dynamic(3, 1, 2, 1, 120, 40, 5);
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);

  // Send three short frames early in the segment and leave the other slots empty
  for (int j = 0; j < 3; j++)
    dyn_add_tx(j, 1, node_cfg[0].static_slots + 1 + 3 * j, 2 + j, 1'b1, 1'b1, 0, 0);
  dyn_add_receivers();

  // Add a transmit buffer on a slot that no cycle reaches, for the hosts to rewrite
  for (int n = 0; n < dyn_nodes; n++) begin
    spare_number = 0;
    foreach (model.buffers[n][i]) if (model.buffers[n][i].number >= spare_number)
      spare_number = model.buffers[n][i].number + 1;
    spare[n] = make_buffer(spare_number, 1'b1, 2000, 0, 0, 1'b1, 1'b1, 64);
    model.add_buffer(n, spare[n]);
  end
  watchdog_cycles = longint'(cycles + 50) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();
  check_drivers = 1'b1;

  // Rewrite the spare buffers back to back for the whole run
  hammer_stop = 1'b0;
  for (int n = 0; n < dyn_nodes; n++) begin
    fork
      automatic int node = n;
      hammer_buffer(node, spare[node]);
    join_none
  end

  // Place the bursts of every dynamic segment at random empty-minislot positions
  bursts = 0;
  last_cycle = -1;
  while (bursts < cycles * bursts_per_cycle) begin
    int cycle;
    int macrotick;
    int segment;
    int minislots[$];
    realtime segment_ns;
    #(real'(poll_ns) / 3.0);
    host[0].cycle_position(cycle, macrotick, segment);
    if (cycle == last_cycle || segment != 0) continue;
    last_cycle = cycle;
    segment_ns = dyn_segment_start($realtime - real'(macrotick) * 1000.0);
    for (int k = 0; k < bursts_per_cycle; k++) minislots.push_back(1 + random_below(118));
    minislots.sort();
    foreach (minislots[k]) begin
      realtime at;
      int victim;
      int ch;
      victim = random_below(dyn_nodes);
      ch = random_below(2);
      at = segment_ns + (real'(minislots[k] * node_cfg[0].minislot_len) + 0.3) * 1000.0;
      if (at <= $realtime) continue;
      #(at - $realtime);
      rx_force[victim][ch] = 2'd1;
      #(1000.0);
      rx_force[victim][ch] = 2'd0;
      bursts++;
    end
  end
  hammer_stop = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  stop_services();

  // Dynamic frames went out, no answer was late and every node stayed in normal operation
  for (int ch = 0; ch < 2; ch++) begin
    dynamic_frames[ch] = 0;
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      f = wire_frames[ch][i];
      if (f.is_symbol || f.bytes.size() < 7 || !f.header_crc_ok) continue;
      if (int'(f.header[35:25]) > node_cfg[0].static_slots) dynamic_frames[ch]++;
    end
    if (dynamic_frames[ch] < cycles)
      error($sformatf("channel %s: only %0d dynamic frames on the wire", ch ? "B" : "A",
                      dynamic_frames[ch]));
  end
  for (int n = 0; n < dyn_nodes; n++) begin
    logic [31:0] flags;
    poc_state_e state;
    bit running;
    host[n].read_ok(RegErrorFlags, flags);
    if (flags[6]) error($sformatf("node %0d: transmit-lock-late flag ERROR_FLAGS[6] set", n));
    if (flags[7] || flags[8]) error($sformatf("node %0d: fetch underrun flag set", n));
    host[n].poc_state(state, running);
    if (state != PocNormalActive)
      error($sformatf("node %0d: left normal operation, POC state %s", n, state.name()));
  end
  $display(
      "dynamic look-ahead: %0d bursts in %0d cycles, %0d and %0d dynamic frames on A and B, %0d host transfers",
      bursts, cycles, dynamic_frames[0], dynamic_frames[1], hammer_transfers);
  if (hammer_transfers < 2 * cycles)
    error($sformatf("only %0d host transfers, the RAM port was rarely busy", hammer_transfers));
endtask
