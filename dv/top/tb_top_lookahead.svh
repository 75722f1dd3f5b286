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
buffer_t hammer_queue[MaxNodes][$];
int hammer_rewrites;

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

    // Serve a queued rewrite between two transfers, so that it never meets them in the input
    // buffer, and wait for its end so that its content is settled before the slot
    if (hammer_queue[n].size() > 0) begin
      buffer_t d;
      byte unsigned content[$];
      logic [31:0] words[$];
      d = hammer_queue[n].pop_front();
      make_payload(n, d, model.next_seq(n, d.number), content);
      pack_words(content, words);
      foreach (words[i]) begin
        halves[host_half][i] = words[i];
        host[n].write_ok(RegIbfData + 16'(4 * i), words[i]);
      end
      do host[n].read_ok(RegIbfStatus, value); while (value[0]);
      if (last != null) last.done_ns = $realtime;
      last = null;
      issued = $realtime;
      host[n].write(RegIbfCmd, 32'(d.number) | (32'(1) << 9) | (32'(1) << 10), resp);
      if (resp != RespOkay) begin
        error($sformatf("node %0d: IBF_CMD for buffer %0d refused with the shadow half idle", n,
                        d.number));
      end else begin
        do host[n].read_ok(RegIbfStatus, value); while (value[0]);
        void'(model.commit(n, d.number, content, d.length, issued, $realtime));
        host_half = 1 - host_half;
        hammer_transfers++;
      end
      hammer_rewrites++;
      continue;
    end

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
