// Host buffer handoff tests

// Schedule with one rewritten transmit buffer (node 0, slot 3) received by node 1
task automatic setup_handoff(int payload_words, int extra_mt);
  buffer_t b;
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n] = make_cfg(n, payload_words, 2 * nodes, extra_mt);
    model.add_node(node_cfg[n]);
  end
  for (int n = 0; n < nodes; n++) begin
    b = make_buffer(0, 1'b1, n + 1, 0, 0, 1'b1, 1'b1, 4);
    b.continuous = 1'b1;
    model.add_buffer(n, b);
    b = make_buffer(1, 1'b1, n + 3, 0, 0, 1'b1, 1'b1, n == 0 ? payload_words : 4);
    b.continuous = 1'b1;
    model.add_buffer(n, b);
    b = make_buffer(8, 1'b0, (n + 1) % nodes + 3, 0, 0, 1'b1, 1'b1, payload_words);
    model.add_buffer(n, b);
  end
  $display("slot %0d MT, cycle %0d MT", node_cfg[0].slot_len, node_cfg[0].cycle_len);
endtask

// Latest start of a node's frame in a slot, and the cycle period measured before it
function automatic bit last_frame(int ch, int slot, int node_id, output realtime start,
                                  output realtime period, output int cycle);
  int found;
  realtime previous;
  found = 0;
  for (int i = wire_frames[ch].size() - 1; i >= 0 && found < 2; i--) begin
    wire_frame_t f;
    f = wire_frames[ch][i];
    if (f.is_symbol || !f.header_crc_ok || f.bytes.size() < 7) continue;
    if (int'(f.header[35:25]) != slot || int'(f.header[11:6]) != node_id) continue;
    if (injected(ch, f.start_ns, f.start_ns + 1.0)) continue;
    if (found == 0) begin
      start = f.byte_start_ns;
      cycle = int'(f.header[24:19]);
    end else begin
      previous = f.byte_start_ns;
    end
    found++;
  end
  if (found < 2) return 1'b0;
  period = start - previous;
  return 1'b1;
endfunction

// Fill the input buffer ahead of time, then issue the command at an exact time
task automatic timed_rewrite(int n, buffer_t b, realtime at_ns, output stg_dv_content c);
  byte unsigned payload[$];
  logic [31:0] words[$];
  logic [1:0] resp;
  realtime issued;
  bit ok;
  int seq;
  seq = model.next_seq(n, b.number);
  make_payload(n, b, seq, payload);
  pack_words(payload, words);
  host[n].wait_not_busy(RegIbfStatus, 200, ok);
  foreach (words[i]) host[n].write_ok(RegIbfData + 16'(4 * i), words[i]);
  if (at_ns > $realtime) #(at_ns - $realtime);
  issued = $realtime;
  for (int attempt = 0; attempt < 100; attempt++) begin
    host[n].write(RegIbfCmd, 32'(b.number) | (32'(1) << 9) | (32'(1) << 10), resp);
    if (resp == RespOkay) break;
  end
  if (resp != RespOkay) error($sformatf("node %0d: IBF_CMD refused 100 times", n));
  host[n].wait_not_busy(RegIbfStatus, 400, ok);
  if (!ok) error($sformatf("node %0d: input transfer of buffer %0d never completed", n, b.number));
  c = model.commit(n, b.number, payload, b.length, issued, $realtime);
endtask

// Sweep the issue time of a transmit buffer rewrite across the lock and the frame
task automatic test_host_rewrite();
  realtime offsets[$];
  real slot_us;
  real frame_us;
  buffer_t target;
  buffer_t rx;
  int cycles;
  int old_count;
  int new_count;
  setup_handoff(32, 4);
  void'(model.find_buffer(0, 1, target));
  void'(model.find_buffer(1, 8, rx));
  slot_us  = real'(node_cfg[0].slot_len);
  frame_us = real'(frame_mt(32, 1'b0, node_cfg[0].tss_len, rate));

  // Sweep coarsely over the whole range and finely around the lock and the slot start
  for (real t = -(slot_us + 8.0 + 3.0); t <= frame_us; t += 4.0) offsets.push_back(t * 1000.0);
  for (real t = -2.0; t <= 2.0; t += 0.25) begin
    offsets.push_back((-(slot_us + 8.0) + t) * 1000.0);
    offsets.push_back((-8.0 + t) * 1000.0);
  end
  if ($value$plusargs("cycles=%d", cycles) && cycles < offsets.size())
    offsets = offsets[0:cycles-1];
  watchdog_cycles = longint'(offsets.size() + 40) * longint'(node_cfg[0].cycle_len) * 80 * 2;

  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  check_drivers = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  old_count = 0;
  new_count = 0;

  foreach (offsets[k]) begin
    realtime start;
    realtime period;
    realtime ap;
    realtime lock;
    int cycle;
    stg_dv_content c;
    logic [31:0] header[4];
    logic [31:0] data[$];
    wire_view_t seen[2];
    bit ok;

    // Predict the next action point of slot 3 from the last two frames
    if (!last_frame(0, 3, node_cfg[0].node_id, start, period, cycle))
      fail_now("no frames of node 0 in slot 3 on channel A");
    ap = start - real'(8 * (node_cfg[0].tss_len + 3) * clocks_per_ut(rate)) * 12.5;
    while (ap + offsets[k] < $realtime + 20_000.0) ap += period;
    lock = ap - (slot_us + 8.0) * 1000.0;
    timed_rewrite(0, target, ap + offsets[k], c);

    // Read the frame at the receiver after its slot has ended
    #(ap + (slot_us - 8.0 + 6.0) * 1000.0 - $realtime);
    host[1].output_transfer(rx.number, (rx.length + 1) / 2, header, data, ok);
    if (!ok) begin
      error("node 1: output transfer failed");
      continue;
    end
    cycle = int'(header[2][16:11]);
    for (int ch = 0; ch < 2; ch++)
    seen[ch] = wire_view(ch, rx.slot_id, cycle, $realtime, real'(cycle_ns(1)));
    model.check_receive(1, rx.number, cycle, header, data, seen, lookahead_ns(0, 3));

    // Before the lock only the new content may go out, after the frame start only the old one
    if (seen[0].found) begin
      logic [31:0] first;
      bit is_new;
      first  = data.size() > 0 ? data[0] : 0;
      is_new = first[15:0] == 16'(c.seq);
      if (is_new) new_count++;
      else old_count++;
      if (c.issued_ns < lock - 500.0 && !is_new)
        error($sformatf(
              "rewrite %0.2f us before the action point, done %0.2f us before the lock: the frame carried the old content",
              -offsets[k] / 1000.0,
              (lock - c.done_ns) / 1000.0
              ));
      if (c.issued_ns > lock + 500.0 && is_new)
        error($sformatf(
              "rewrite %0.2f us after the lock: the frame carried the new content",
              (c.issued_ns - lock) / 1000.0
              ));
      $display("%t rewrite at %0.2f us from the action point (%0.2f us from the lock): %s content",
               $realtime, offsets[k] / 1000.0, (c.issued_ns - lock) / 1000.0,
               is_new ? "new" : "old");
    end else begin
      error($sformatf("no frame of slot 3 cycle %0d on the wire", cycle));
    end
  end
  stop_services();
  $display("host_rewrite: %0d offsets, %0d frames with the new content, %0d with the old",
           offsets.size(), new_count, old_count);
  if (model.frames_checked < offsets.size())
    error($sformatf("only %0d frames checked", model.frames_checked));
endtask

// Read a receive buffer back to back while its slot delivers
task automatic test_host_read();
  buffer_t target;
  buffer_t rx;
  int cycles;
  int reads;
  int last_cycle;
  int frames;
  bit must_change;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20;
  setup_handoff(64, 4);
  void'(model.find_buffer(0, 1, target));
  void'(model.find_buffer(1, 8, rx));
  watchdog_cycles = longint'(cycles + 40) * longint'(node_cfg[0].cycle_len) * 80 * 2;
  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  check_drivers = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  reads = 0;
  last_cycle = -1;
  must_change = 1'b0;

  for (int k = 0; k < cycles; k++) begin
    realtime start;
    realtime period;
    realtime ap;
    realtime slot_end;
    int cycle;
    stg_dv_content c;

    // Rewrite the buffer after the frame, then read around the next commit
    if (!last_frame(0, 3, node_cfg[0].node_id, start, period, cycle))
      fail_now("no frames of node 0 in slot 3 on channel A");
    ap = start - real'(8 * (node_cfg[0].tss_len + 3) * clocks_per_ut(rate)) * 12.5;
    while (ap < $realtime) ap += period;
    timed_rewrite(0, target, ap - period / 2.0, c);
    slot_end = ap + real'(node_cfg[0].slot_len - 8) * 1000.0;
    if (slot_end - 30_000.0 > $realtime) #(slot_end - 30_000.0 - $realtime);
    while ($realtime < slot_end + 40_000.0) begin
      logic [31:0] header[4];
      logic [31:0] data[$];
      wire_view_t seen[2];
      logic [31:0] value;
      bit ok;
      host[1].output_transfer(rx.number, (rx.length + 1) / 2, header, data, ok);
      if (!ok) begin
        error("node 1: output transfer failed");
        break;
      end
      reads++;
      cycle = int'(header[2][16:11]);
      for (int ch = 0; ch < 2; ch++)
      seen[ch] = wire_view(ch, rx.slot_id, cycle, $realtime, 2.0 * real'(cycle_ns(1)));
      if (must_change && cycle == last_cycle)
        error(
            $sformatf(
            "NEW_DATA was set again after a read, but the next read returned cycle %0d again", cycle
            ));
      model.check_receive(1, rx.number, cycle, header, data, seen, lookahead_ns(0, 3));
      last_cycle = cycle;

      // A new-data bit set again after the read means a commit came after it
      host[1].read_ok(RegNewData, value);
      must_change = value[rx.number];
    end
    $display("%t cycle %0d: %0d reads so far, %0d errors", $realtime, k, reads,
             errors + model.errors);
  end
  stop_services();
  $display("host_read: %0d whole-buffer reads around %0d commits, %0d reads checked", reads,
           cycles, model.frames_checked);
  if (model.frames_checked < reads) error("not every read was checked");
endtask
