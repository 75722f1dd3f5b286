// Data writes through a disabled buffer

// One command through the disabled buffer. A stored range of -1 leaves the buffer's words as
// the previous case left them.
typedef struct {
  string name;
  int stored_ptr;
  int stored_length;
  int data_ptr;
  int length;
  bit write_cfg;
  bit set_pending;
  bit accept;
} overlap_case_t;

localparam int OverlapBuffer = 20;
localparam int OverlapEmptyBuffer = 21;
localparam int OverlapFreePtr = 1792;
localparam int OverlapEmptyPtr = 1900;
localparam int OverlapNoSlot = 101;

buffer_t overlap_stored;
int overlap_seq;
int overlap_refused;
int overlap_accepted;

// Issue one input command at a given time and wait for the transfer that it starts
task automatic overlap_command(buffer_t b, bit write_cfg, bit write_data, bit set_pending,
                               realtime at_ns, output logic [1:0] resp);
  bit ok;
  host[0].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) error("node 0: input buffer still busy before a command");
  if (at_ns > $realtime) #(at_ns - $realtime);
  host[0].write(RegIbfCmd, 32'(b.number) | (32'(write_cfg) << 8) | (32'(write_data) << 9) |
                (32'(set_pending) << 10), resp);
  if (resp == RespOkay) begin
    host[0].wait_not_busy(RegIbfStatus, 200, ok);
    if (!ok) error($sformatf("node 0: input transfer of buffer %0d never completed", b.number));
  end
endtask

// Read a buffer of node 0 through the output buffer and compare its words and data
task automatic overlap_read_back(buffer_t b, logic [31:0] want[$], bit check_status,
                                 logic [31:0] status, string what);
  logic [31:0] header[4];
  logic [31:0] data[$];
  bit ok;
  host[0].output_transfer(b.number, want.size(), header, data, ok);
  if (!ok) begin
    error($sformatf("%s: output transfer of buffer %0d failed", what, b.number));
    return;
  end
  if (header[0] !== buf_cfg_word(b) || header[1] !== buf_ptr_word(b))
    error($sformatf("%s: buffer %0d reads words %08h %08h, expected %08h %08h", what, b.number,
                    header[0], header[1], buf_cfg_word(b), buf_ptr_word(b)));
  if (check_status && header[3] !== status)
    error($sformatf("%s: buffer %0d reads status word %08h, expected %08h", what, b.number,
                    header[3], status));
  foreach (want[i]) begin
    if (data[i] !== want[i]) begin
      error($sformatf("%s: buffer %0d data word %0d (RAM word %0d) reads %08h, expected %08h",
                      what, b.number, i, b.data_ptr + i, data[i], want[i]));
      break;
    end
  end
endtask

// Store a range in the disabled buffer with a configuration write, which is not checked
task automatic overlap_store(int data_ptr, int length, string what);
  buffer_t b;
  logic [1:0] resp;
  b = overlap_stored;
  b.data_ptr = data_ptr;
  b.length = length;
  host[0].write_ok(RegIbfCfg, buf_cfg_word(b));
  host[0].write_ok(RegIbfPtr, buf_ptr_word(b));
  overlap_command(b, 1'b1, 1'b0, 1'b0, 0.0, resp);
  if (resp != RespOkay)
    error($sformatf("%s: configuration write leaving buffer %0d disabled at word %0d answered %0d",
                    what, b.number, data_ptr, resp));
  else overlap_stored = b;
endtask

// Write a configuration alone, which keeps the data words
task automatic overlap_reconfigure(buffer_t b, string what);
  logic [1:0] resp;
  host[0].write_ok(RegIbfCfg, buf_cfg_word(b));
  host[0].write_ok(RegIbfPtr, buf_ptr_word(b));
  overlap_command(b, 1'b1, 1'b0, 1'b0, 0.0, resp);
  if (resp != RespOkay)
    error($sformatf("%s: configuration write of buffer %0d answered %0d, expected OKAY", what,
                    b.number, resp));
endtask

// Try one case and check the answer, the flags, both halves and the stored buffer
task automatic overlap_try(overlap_case_t t, realtime at_ns, realtime ap);
  buffer_t b;
  byte unsigned payload[$];
  logic [31:0] words[$];
  logic [31:0] none[$];
  logic [31:0] value;
  logic [31:0] status_before;
  logic [1:0] resp;
  string where;
  string answer;

  if (t.stored_ptr >= 0) overlap_store(t.stored_ptr, t.stored_length, t.name);

  // Fill the host half with the command's range and a payload of its own
  b = overlap_stored;
  if (t.write_cfg) begin
    b.data_ptr = t.data_ptr;
    b.length = t.length;
  end
  if (b.length == 0) where = $sformatf("%s (length 0 at word %0d", t.name, b.data_ptr);
  else
    where = $sformatf("%s (words %0d to %0d", t.name, b.data_ptr,
                      b.data_ptr + (b.length + 1) / 2 - 1);
  if (t.write_cfg) where = {where, ", with its configuration)"};
  else where = {where, ")"};
  payload = {};
  for (int i = 0; i < 2 * b.length; i++)
    payload.push_back(pattern_byte(1, b.number, 1000 + overlap_seq, i));
  overlap_seq++;
  pack_words(payload, words);
  if (t.write_cfg) begin
    host[0].write_ok(RegIbfCfg, buf_cfg_word(b));
    host[0].write_ok(RegIbfPtr, buf_ptr_word(b));
  end
  foreach (words[i]) host[0].write_ok(RegIbfData + 16'(4 * i), words[i]);

  // Clear ibf_refused and the error and ibf_done interrupts
  host[0].write_ok(RegErrorFlags, 32'(1) << 10);
  host[0].write_ok(RegIrqStatus, (32'(1) << 5) | (32'(1) << 6));
  host[0].read_ok(RegIbfStatus, status_before);

  overlap_command(b, t.write_cfg, 1'b1, t.set_pending, at_ns, resp);
  if (resp == RespOkay) answer = "OKAY";
  else if (resp == RespSlverr) answer = "SLVERR";
  else answer = $sformatf("%0d", resp);
  $display("%t overlap_write: %s issued %0.2f us from the action point, answered %s", $realtime,
           where, (at_ns - ap) / 1000.0, answer);

  if (!t.accept) begin
    if (resp == RespSlverr) overlap_refused++;
    else error($sformatf("%s: IBF_CMD answered %s, expected SLVERR", where, answer));

    // Expect ibf_refused until written with 1, and the error interrupt without ibf_done
    host[0].read_ok(RegErrorFlags, value);
    if (!value[10]) error($sformatf("%s: ERROR_FLAGS %08h without ibf_refused", where, value));
    host[0].write_ok(RegErrorFlags, 32'(1) << 10);
    host[0].read_ok(RegErrorFlags, value);
    if (value[10])
      error($sformatf("%s: ERROR_FLAGS %08h, ibf_refused still set after writing 1", where, value));
    host[0].read_ok(RegIrqStatus, value);
    if (!value[5] || value[6])
      error($sformatf("%s: IRQ_STATUS %08h, expected error set and ibf_done clear", where, value));
    host[0].read_ok(RegIbfStatus, value);
    if (value !== status_before)
      error($sformatf("%s: IBF_STATUS %08h after the refusal, %08h before", where, value,
                      status_before));

    // Expect the host half as filled, because the halves do not swap
    if (t.write_cfg) begin
      host[0].read_ok(RegIbfCfg, value);
      if (value !== buf_cfg_word(b))
        error($sformatf("%s: IBF_CFG reads %08h after the refusal, written %08h", where, value,
                        buf_cfg_word(b)));
      host[0].read_ok(RegIbfPtr, value);
      if (value !== buf_ptr_word(b))
        error($sformatf("%s: IBF_PTR reads %08h after the refusal, written %08h", where, value,
                        buf_ptr_word(b)));
    end
    foreach (words[i]) begin
      host[0].read_ok(RegIbfData + 16'(4 * i), value);
      if (value !== words[i]) begin
        error($sformatf("%s: IBF_DATA word %0d reads %08h after the refusal, written %08h", where,
                        i, value, words[i]));
        break;
      end
    end
    if (t.set_pending) begin
      host[0].read_ok(RegTxPending + 16'(4 * (b.number / 32)), value);
      if (value[b.number%32])
        error($sformatf("%s: transmit-pending bit of buffer %0d set by a refused command", where,
                        b.number));
    end

    // Expect the buffer's stored words unchanged
    overlap_read_back(overlap_stored, none, 1'b0, 0, where);
  end else begin
    if (resp == RespOkay) overlap_accepted++;
    else error($sformatf("%s: IBF_CMD answered %s, expected OKAY", where, answer));

    // Expect the transfer done, with the buffer named and no refusal
    host[0].read_ok(RegErrorFlags, value);
    if (value[10])
      error($sformatf("%s: ERROR_FLAGS %08h with ibf_refused after OKAY", where, value));
    host[0].read_ok(RegIrqStatus, value);
    if (!value[6]) error($sformatf("%s: IRQ_STATUS %08h without ibf_done", where, value));
    host[0].read_ok(RegIbfStatus, value);
    if (value[0] || int'(value[14:8]) != b.number)
      error($sformatf("%s: IBF_STATUS %08h, expected buffer %0d and not busy", where, value,
                      b.number));
    if (resp == RespOkay && t.write_cfg) overlap_stored = b;

    // Expect the payload in the buffer's own range. Data moves out only through an enabled
    // buffer, so enable it as a receive buffer of a slot that never occurs, read it and disable
    // it again.
    if (b.length != 0) begin
      buffer_t shown;
      shown = b;
      shown.enable = 1'b1;
      shown.transmit = 1'b0;
      shown.slot_id = OverlapNoSlot;
      overlap_reconfigure(shown, {where, ", enabled to read it back"});
      overlap_read_back(shown, words, 1'b0, 0, where);
      overlap_reconfigure(b, {where, ", disabled again"});
    end
  end
endtask

// Node 0's buffer of slot 3 is rewritten once a cycle and must reach node 1 whole, while a
// disabled buffer over its range refuses data writes issued before the lock, after it and in
// the frame
task automatic test_overlap_write();
  buffer_t target;
  buffer_t rx;
  buffer_t own_rx;
  buffer_t empty;
  overlap_case_t cases[$];
  real slot_us;
  real frame_us;
  realtime check_from;
  logic [1:0] resp;
  int first;
  int last;
  int refuse_cases;
  int frames;
  int lengths;
  setup_handoff(16, 4);
  void'(model.find_buffer(0, 1, target));
  void'(model.find_buffer(1, 8, rx));
  void'(model.find_buffer(0, 8, own_rx));
  slot_us = real'(node_cfg[0].slot_len);
  frame_us = real'(frame_mt(target.length, 1'b1, node_cfg[0].tss_len, rate));
  first = target.data_ptr;
  last = first + (target.length + 1) / 2 - 1;

  // List the ranges around the transmit buffer, then one over a receive buffer and one over an
  // enabled buffer of length 0
  cases = '{
      '{"data over the end", last - 1, 8, 0, 0, 1'b0, 1'b0, 1'b0},
      '{"data and pending over the start", first - 2, 8, 0, 0, 1'b0, 1'b1, 1'b0},
      '{"data on the last word", last, 1, 0, 0, 1'b0, 1'b0, 1'b0},
      '{"data on the word before", first - 1, 2, 0, 0, 1'b0, 1'b0, 1'b1},
      '{"data on the word after", last + 1, 2, 0, 0, 1'b0, 1'b0, 1'b1},
      '{"configuration and data on the same range", -1, 0, first, target.length, 1'b1, 1'b0, 1'b0},
      '{"configuration and data around it", -1, 0, first - 4, target.length + 16, 1'b1, 1'b0, 1'b0},
      '{"data of length 0 inside it", first + 2, 0, 0, 0, 1'b0, 1'b0, 1'b1},
      '{"data over node 0's receive buffer", own_rx.data_ptr + 4, 16, 0, 0, 1'b0, 1'b0, 1'b0},
      '{"configuration and data moving off it", first + 1, 4, OverlapFreePtr, 16, 1'b1, 1'b0, 1'b1},
      '{"data over an enabled buffer of length 0", OverlapEmptyPtr - 4, 16, 0, 0, 1'b0, 1'b0, 1'b1}
  };
  refuse_cases = 0;
  foreach (cases[i]) if (!cases[i].accept) refuse_cases++;
  overlap_seq = 0;
  overlap_refused = 0;
  overlap_accepted = 0;
  watchdog_cycles = longint'(cases.size() + 50) * longint'(node_cfg[0].cycle_len) * 80 * 2;

  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  check_drivers = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  check_from = $realtime;
  $display("%t overlap_write: transmit buffer %0d on words %0d to %0d, slot %0d MT", $realtime,
           target.number, first, last, node_cfg[0].slot_len);

  // Park the disabled buffer on a free range, and enable a receive buffer of length 0 in a slot
  // that never occurs
  overlap_stored = make_buffer(OverlapBuffer, 1'b1, 3, 0, 0, 1'b1, 1'b1, 2);
  overlap_stored.enable = 1'b0;
  overlap_store(OverlapFreePtr, 2, "parking the disabled buffer");
  empty = make_buffer(OverlapEmptyBuffer, 1'b0, 100, 0, 0, 1'b1, 1'b1, 0);
  empty.data_ptr = OverlapEmptyPtr;
  host[0].write_ok(RegIbfCfg, buf_cfg_word(empty));
  host[0].write_ok(RegIbfPtr, buf_ptr_word(empty));
  overlap_command(empty, 1'b1, 1'b0, 1'b0, 0.0, resp);
  if (resp != RespOkay)
    error($sformatf("enabling buffer %0d with length 0 answered %0d, expected OKAY", empty.number,
                    resp));

  // Run one cycle before the cases and one after them
  for (int k = 0; k < cases.size() + 2; k++) begin
    realtime start;
    realtime period;
    realtime ap;
    realtime at_ns;
    int cycle;
    stg_dv_content c;
    logic [31:0] header[4];
    logic [31:0] data[$];
    logic [31:0] want[$];
    wire_view_t seen[2];
    bit ok;

    // Predict the next action point of slot 3 and rewrite the buffer half a cycle ahead of it
    if (!last_frame(0, 3, node_cfg[0].node_id, start, period, cycle))
      fail_now("no frames of node 0 in slot 3 on channel A");
    ap = start - real'(8 * (node_cfg[0].tss_len + 3) * clocks_per_ut(rate)) * 12.5;
    while (ap - period / 2.0 < $realtime + 20_000.0) ap += period;
    timed_rewrite(0, target, ap - period / 2.0, c);
    pack_words(c.payload, want);

    // Try the case before the lock, between the lock and the frame, or in the frame
    if (k >= 1 && k <= cases.size()) begin
      case ((k - 1) % 3)
        0: at_ns = ap - (slot_us + 12.0) * 1000.0;
        1: at_ns = ap - 20_000.0;
        default: at_ns = ap + frame_us * 500.0;
      endcase
      overlap_try(cases[k-1], at_ns + real'(random_below(2000)), ap);
    end

    // Read the frame at node 1 after the slot, and check both channels against the rewrite
    if (ap + (slot_us - 8.0 + 6.0) * 1000.0 > $realtime)
      #(ap + (slot_us - 8.0 + 6.0) * 1000.0 - $realtime);
    host[1].output_transfer(rx.number, (rx.length + 1) / 2, header, data, ok);
    if (!ok) begin
      error("node 1: output transfer failed");
      continue;
    end
    cycle = int'(header[2][16:11]);
    for (int ch = 0; ch < 2; ch++) begin
      logic [31:0] got[$];
      seen[ch] = wire_view(ch, rx.slot_id, cycle, $realtime, real'(cycle_ns(1)));
      if (!seen[ch].found || seen[ch].start_ns < ap - 1000.0) begin
        error($sformatf("cycle step %0d: no frame of slot 3 in this cycle on channel %s", k,
                        ch ? "B" : "A"));
        continue;
      end
      pack_words(seen[ch].payload, got);
      if (got != want)
        error($sformatf("cycle %0d: the frame of slot 3 on channel %s is not rewrite %0d",
                        cycle, ch ? "B" : "A", c.seq));
    end
    model.check_receive(1, rx.number, cycle, header, data, seen, lookahead_ns(0, 3));

    // Read the transmit buffer back at node 0
    overlap_read_back(target, want, 1'b1, 32'h4000_0000,
                      $sformatf("cycle %0d read-back of rewrite %0d", cycle, c.seq));
    $display("%t overlap_write: step %0d of %0d, cycle %0d, %0d errors", $realtime, k + 1,
             cases.size() + 2, cycle, errors + model.errors);
    $fflush;
  end
  stop_services();
  check_wire(check_from + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("overlap_write: %0d of %0d commands refused, %0d of %0d accepted, %0d wire frames",
           overlap_refused, refuse_cases, overlap_accepted, cases.size() - refuse_cases, frames);
  if (overlap_refused != refuse_cases || overlap_accepted != cases.size() - refuse_cases)
    error("not every case answered as expected");
  if (model.frames_checked < cases.size() + 2)
    error($sformatf("only %0d frames checked", model.frames_checked));
endtask
