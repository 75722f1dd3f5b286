// Receive FIFO tests

// Node 0 sends data frames in static slots 3, 4 and 5 of the even cycles only, with payloads of
// 8, 5 and 2 words, and node 1 keeps them in its FIFO. The odd cycles are free for the host.
localparam int FifoNode = 1;
localparam int FifoSlots[3] = '{3, 4, 5};
localparam int FifoLengths[3] = '{8, 5, 2};
localparam int FifoBufferLength = 8;

int fifo_pops_checked;
int fifo_pops_empty;
int fifo_cycles_checked;
int fifo_drops_checked;
int fifo_last_drops;
bit fifo_popped[int];

// Receive buffer of node 1, a member of the FIFO or not, on a slot that never occurs
function automatic buffer_t fifo_buffer(int number, bit member);
  buffer_t b;
  b = make_buffer(number, 1'b0, 2000, 0, 0, 1'b1, 1'b1, FifoBufferLength);
  b.fifo = member;
  return b;
endfunction

task automatic fifo_setup(int members[$]);
  if (nodes != 2) fail_now("the FIFO tests need +nodes=2");
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, 8, 6, 4);

    // Let every slot ID in from both channels
    if (n == FifoNode) begin
      c.fifo_value = 0;
      c.fifo_mask = 0;
      c.fifo_channels = 3;
    end
    node_cfg[n] = c;
    model.add_node(c);
  end
  foreach (FifoSlots[k]) begin
    buffer_t b;
    b = make_buffer(k, 1'b1, FifoSlots[k], 0, 1, 1'b1, 1'b1, FifoLengths[k]);
    b.continuous = 1'b1;
    model.add_buffer(0, b);
  end
  foreach (members[i]) model.add_buffer(FifoNode, fifo_buffer(members[i], 1'b1));
  $display("FIFO test: slot %0d MT, cycle %0d MT, node 0 sends in slots 3, 4 and 5 of even cycles, members %p",
           node_cfg[0].slot_len, node_cfg[0].cycle_len, members);
endtask

// Start the cluster, mirror the loaded buffers into the message RAM models, let one even cycle
// of normal operation fill the FIFO and drain it, which gives the model the last buffer filled
task automatic fifo_start();
  int cycle;
  logic [31:0] value;
  watchdog_cycles = longint'(90) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b0, 1'b0);
  ecc_new_models();
  for (int n = 0; n < nodes; n++) begin
    foreach (model.buffers[n][i]) begin
      buffer_t b;
      byte unsigned payload[$];
      logic [31:0] words[$];
      b = model.buffers[n][i];
      latest_payload(n, b.number, payload);
      pack_words(payload, words);
      void'(ecc[n].input_transfer(b, words, 1'b1, b.transmit));

      // Receive buffers take frames during the startup, which the model does not follow
      if (!b.transmit) begin
        for (int k = 0; k < (b.length + 1) / 2; k++) ecc[n].write(b.data_ptr + k, 32'h0, 1'b0);
        ecc[n].write(4 * b.number + 2, 32'h0, 1'b0);
        ecc[n].write(4 * b.number + 3, 32'h0, 1'b0);
      end
    end
  end
  wait_all_normal(40);
  check_drivers = 1'b1;
  ecc_wait_cycle(1'b1, cycle);
  ecc_wait_cycle(1'b1, cycle);
  host[FifoNode].read_ok(RegFifoStatus, value);
  if (value[7:0] == 0)
    fail_now($sformatf("node %0d: FIFO_STATUS %08h, no frame stored in a cycle of normal operation",
                       FifoNode, value));
  ecc_fifo_drain(FifoNode);
  ecc_fifo_held[FifoNode].delete();
  for (int n = 0; n < nodes; n++) host[n].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  fifo_last_drops = ecc[FifoNode].fifo_drops;
  $display("%t FIFO test: cluster running in cycle %0d, FIFO drained", $realtime, cycle);
endtask

// Compare FIFO_STATUS, the new-data bits and the overflow flags with the model. The count must
// never pass the number of members.
task automatic fifo_check_state(string where);
  logic [31:0] value;
  logic [31:0] want;
  logic [31:0] flags;
  bit dropped;
  host[FifoNode].read_ok(RegFifoStatus, value);
  want = ecc[FifoNode].fifo_status_word();
  if (int'(value[7:0]) > ecc[FifoNode].fifo_members.size())
    error($sformatf("%s: FIFO_STATUS %08h counts more frames than the %0d members", where, value,
                    ecc[FifoNode].fifo_members.size()));
  if (value !== want) error($sformatf("%s: FIFO_STATUS %08h, expected %08h", where, value, want));
  for (int w = 0; w < 4; w++) begin
    logic [31:0] bits;
    host[FifoNode].read_ok(RegNewData + 16'(4 * w), bits);
    for (int j = 0; j < 32; j++) want[j] = ecc[FifoNode].fifo_holds(32 * w + j);
    if (bits !== want)
      error($sformatf("%s: NEW_DATA%0d %08h, expected %08h from the members that hold a frame",
                      where, w, bits, want));
  end

  // Clear the overflow flags, so that each check sees only the drops since the last one
  dropped = ecc[FifoNode].fifo_drops != fifo_last_drops;
  fifo_last_drops = ecc[FifoNode].fifo_drops;
  host[FifoNode].read_ok(RegErrorFlags, flags);
  if (flags[12] !== dropped)
    error($sformatf("%s: ERROR_FLAGS %08h, fifo_overflow expected %0d", where, flags, dropped));
  if (flags[9:6] != 0)
    error($sformatf("%s: ERROR_FLAGS %08h, lock late, underrun or overrun", where, flags));
  if (flags != 0) host[FifoNode].write_ok(RegErrorFlags, flags);
  if (ecc[FifoNode].fifo_overflow) begin
    host[FifoNode].write_ok(RegFifoStatus, 32'h100);
    ecc[FifoNode].fifo_clear_overflow();
  end
  if (dropped) fifo_drops_checked++;
  $display("%t %s: FIFO_STATUS %08h, %0d frames held in %p", $realtime, where, value,
           ecc[FifoNode].fifo_count(), ecc[FifoNode].fifo_frames);
  $fflush;
endtask

// Predict the commits of node 0's frames in an even cycle, in slot order
task automatic fifo_predict(int cycle);
  foreach (FifoSlots[k]) begin
    byte unsigned payload[$];
    int number;
    latest_payload(0, k, payload);
    number = ecc[FifoNode].fifo_commit(payload);
    if (number < -1) fail_now("a FIFO frame was dropped at a bad buffer, none was planted");
    if (number >= 0) begin
      ecc_fifo_frame_t f;
      f.slot = FifoSlots[k];
      f.cycle = cycle;
      f.sender = 0;
      f.payload = payload;
      ecc_fifo_held[FifoNode][number] = f;
    end
    $display("  cycle %0d slot %0d: %s", cycle, FifoSlots[k],
             number >= 0 ? $sformatf("stored in buffer %0d", number) : "dropped, the FIFO is full");
  end
endtask

// Let the frames of the next even cycle arrive and check the FIFO early in the odd cycle after
// it. Call it in an odd cycle, after the host work of that cycle.
task automatic fifo_run_cycle(string label);
  int odd;
  int cycle;
  int macrotick;
  int segment;
  host[0].cycle_position(odd, macrotick, segment);
  if (odd % 2 == 0)
    fail_now($sformatf("%s: the host work of the odd cycle ran into cycle %0d", label, odd));
  $display("%t %s", $realtime, label);

  // Forget pops of the frames that had this cycle count 64 cycles ago
  foreach (FifoSlots[k]) fifo_popped.delete(64 * FifoSlots[k] + (odd + 1) % 64);
  fifo_predict((odd + 1) % 64);
  ecc_wait_cycle(1'b0, cycle);
  if (cycle != (odd + 1) % 64)
    fail_now($sformatf("%s: the host work of cycle %0d ran into cycle %0d", label, odd, cycle));
  ecc_wait_cycle(1'b1, cycle);
  fifo_cycles_checked++;
  fifo_check_state($sformatf("after cycle %0d", (cycle + 63) % 64));
endtask

// One FIFO pop against the model: the buffer, the received header, the new-data bit of the status
// word and the data. A frame must never come out twice.
task automatic fifo_pop(string where);
  int number;
  bit ok;
  host[FifoNode].wait_not_busy(RegObfStatus, 200, ok);
  host[FifoNode].write_ok(RegObfCmd, 32'h1 << 10);
  fifo_pop_result(where, number);
endtask

// Wait for a pop issued already to end, take it from the model and check what it returned
task automatic fifo_pop_result(string where, output int number);
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] want_header[4];
  logic [31:0] want_data[$];
  logic [31:0] words[$];
  bit header_known[4];
  bit data_known[$];
  bit want_error;
  bit ok;
  int seen;
  ecc_fifo_frame_t f;
  rx_header_t h;
  slot_status_t s;
  host[FifoNode].wait_not_busy(RegObfStatus, 200, ok);
  if (!ok) fail_now($sformatf("%s: the FIFO pop did not end", where));
  number = ecc[FifoNode].fifo_pop(want_error, want_header, want_data, header_known, data_known);
  if (number >= 0) begin
    f = ecc_fifo_held[FifoNode][number];
    ecc_fifo_held[FifoNode].delete(number);
  end
  host[FifoNode].read_ok(RegObfStatus, status);

  // Empty FIFO
  if (status[15]) begin
    if (number >= 0)
      error($sformatf("%s: OBF_STATUS %08h, the pop finds the FIFO empty, expected buffer %0d with slot %0d cycle %0d",
                      where, status, number, f.slot, f.cycle));
    else $display("%t %s: pop finds the FIFO empty", $realtime, where);
    if (number < 0) fifo_pops_empty++;
    return;
  end

  // A frame, which must be new
  seen = int'(status[14:8]);
  host[FifoNode].read_ok(RegObfHdr, value);
  h = decode_rx_header(value);
  $display("%t %s: pop returns buffer %0d, slot %0d cycle %0d", $realtime, where, seen, h.slot_id,
           h.cycle);
  if (fifo_popped.exists(64 * h.slot_id + h.cycle))
    error($sformatf("%s: the frame of slot %0d cycle %0d comes out a second time, from buffer %0d",
                    where, h.slot_id, h.cycle, seen));
  fifo_popped[64*h.slot_id+h.cycle] = 1'b1;
  if (number < 0) begin
    error($sformatf("%s: OBF_STATUS %08h, the pop returns a frame, expected the FIFO empty", where,
                    status));
    return;
  end
  fifo_pops_checked++;
  if (seen != number || status[16])
    error($sformatf("%s: OBF_STATUS %08h after a pop, expected buffer %0d", where, status, number));
  if (h.slot_id != f.slot || h.cycle != f.cycle || h.node_id != node_cfg[f.sender].node_id ||
      h.length != f.payload.size() / 2)
    error($sformatf("%s: pop returns header %08h, expected the oldest frame, slot %0d cycle %0d",
                    where, value, f.slot, f.cycle));
  host[FifoNode].read_ok(RegObfSlotStatus, value);
  s = decode_slot_status(value);
  if (!s.new_data || s.cycle != f.cycle || !s.chan[0].valid_frame || !s.chan[1].valid_frame)
    error($sformatf("%s: pop returns status word %08h, expected new_data and valid frames of cycle %0d",
                    where, value, f.cycle));
  pack_words(f.payload, words);
  foreach (words[i]) begin
    host[FifoNode].read_ok(RegObfData + 16'(4 * i), value);
    if (value !== words[i])
      error($sformatf("%s: buffer %0d data word %0d %08h, sent %08h", where, seen, i, value,
                      words[i]));
  end
endtask

// Pops in an odd cycle, each 1,000 to 4,000 clocks after the one before
task automatic fifo_pops(int count, string where);
  for (int k = 0; k < count; k++) begin
    host[FifoNode].clocks(1000 + random_below(3000));
    fifo_pop(where);
  end
  fifo_check_state($sformatf("%s, after %0d pops", where, count));
endtask

// Pop until the model finds the FIFO empty, and once more
task automatic fifo_pop_all(string where);
  int count;
  count = ecc[FifoNode].fifo_frames.size() + 1;
  for (int k = 0; k < count; k++) fifo_pop(where);
  fifo_check_state($sformatf("%s, after popping every frame", where));
endtask

// Configuration write of a node 1 buffer through IBF_CMD, with the slot model kept alike
task automatic fifo_configure(buffer_t b, string where);
  logic [31:0] empty[$];
  bit found;
  bit wrote;
  found = 1'b0;
  foreach (model.buffers[FifoNode][i]) begin
    if (model.buffers[FifoNode][i].number == b.number) begin
      model.buffers[FifoNode][i] = b;
      found = 1'b1;
    end
  end
  if (!found) model.add_buffer(FifoNode, b);
  $display("%t %s: configuration write of buffer %0d, fifo bit %0d, %s", $realtime, where,
           b.number, b.fifo, ecc[FifoNode].fifo_holds(b.number) ? "holding a frame" : "holding no frame");
  ecc_write(FifoNode, b, empty, 1'b1, 1'b0, 1'b0, wrote);
  ecc_fifo_held[FifoNode].delete(b.number);
  if (ecc[FifoNode].fifo_frames.size() == 0) ecc_fifo_held[FifoNode].delete();
endtask

// Data read of a member through OBF_CMD, which is not a pop: it returns the frame the member
// holds with new_data set, and takes that frame out of the FIFO
task automatic fifo_data_read(int number, string where);
  logic [31:0] header[4];
  logic [31:0] data[$];
  slot_status_t s;
  rx_header_t h;
  bit held;
  ecc_fifo_frame_t f;
  held = ecc[FifoNode].fifo_holds(number);
  if (held) f = ecc_fifo_held[FifoNode][number];
  $display("%t %s: data read of buffer %0d, %s", $realtime, where, number,
           held ? $sformatf("holding slot %0d cycle %0d", f.slot, f.cycle) : "holding no frame");
  ecc_read(FifoNode, number, 1'b1, 1'b1, header, data);
  s = decode_slot_status(header[3]);
  h = decode_rx_header(header[2]);
  if (s.new_data !== held)
    error($sformatf("%s: buffer %0d status word %08h, new_data expected %0d", where, number,
                    header[3], held));
  if (held && (h.slot_id != f.slot || h.cycle != f.cycle))
    error($sformatf("%s: buffer %0d header %08h, expected slot %0d cycle %0d", where, number,
                    header[2], f.slot, f.cycle));
  ecc_fifo_held[FifoNode].delete(number);
endtask

task automatic fifo_finish(int min_pops, int min_drops);
  stop_services();
  $display("FIFO test: %0d cycles checked, %0d pops of a frame, %0d of the empty FIFO, %0d checks with drops, %0d frames taken out, %0d emptyings",
           fifo_cycles_checked, fifo_pops_checked, fifo_pops_empty, fifo_drops_checked,
           ecc[FifoNode].fifo_removed, ecc[FifoNode].fifo_emptied);
  if (fifo_pops_checked < min_pops)
    error($sformatf("only %0d pops of a frame checked", fifo_pops_checked));
  if (fifo_drops_checked < min_drops)
    error($sformatf("only %0d checks saw a full FIFO drop frames", fifo_drops_checked));
  if (fifo_pops_empty == 0) error("no pop found the FIFO empty");
  ecc_finish();
endtask

// Members change while members hold frames: buffer 20 joins the ring of 2, 5 and 8, and later
// buffer 5 leaves. Each change empties the FIFO and clears the members' new-data bits, the next
// frame goes to the lowest member, and pops over the following cycles return the frames oldest
// first.
task automatic test_fifo_members();
  fifo_setup('{2, 5, 8});
  fifo_start();

  // Fill the ring and pop one frame, so that two members hold frames
  fifo_run_cycle("fifo_members: three frames fill buffers 2, 5 and 8");
  fifo_pops(1, "fifo_members: before buffer 20 joins");
  if (ecc[FifoNode].fifo_count() != 2) fail_now("two members should hold frames here");

  // Buffer 20 joins, the FIFO is empty and the next frames go to buffers 2, 5 and 8
  fifo_configure(fifo_buffer(20, 1'b1), "fifo_members: buffer 20 joins");
  fifo_check_state("fifo_members: after buffer 20 joined");
  fifo_run_cycle("fifo_members: the first frame after the change goes to buffer 2");
  if (!ecc[FifoNode].fifo_holds(2) || ecc[FifoNode].fifo_frames[0] != 2)
    error("the model did not store the first frame after the change in buffer 2");

  // Pops over several cycles, with the ring wrapping and filling
  fifo_pops(2, "fifo_members: ring of four");
  fifo_run_cycle("fifo_members: buffers 20, 2 and 5 take the next frames");
  fifo_pops(1, "fifo_members: ring of four");
  fifo_run_cycle("fifo_members: the ring of four is full and drops");
  fifo_pops(2, "fifo_members: ring of four");
  fifo_run_cycle("fifo_members: two frames stored, one dropped");
  fifo_pop_all("fifo_members: ring of four");
  fifo_run_cycle("fifo_members: three frames in the ring of four");

  // Buffer 5 leaves while members hold frames
  fifo_configure(fifo_buffer(5, 1'b0), "fifo_members: buffer 5 leaves");
  fifo_check_state("fifo_members: after buffer 5 left");
  fifo_run_cycle("fifo_members: the ring of 2, 8 and 20 starts at buffer 2 again");
  if (!ecc[FifoNode].fifo_holds(2) || ecc[FifoNode].fifo_frames[0] != 2)
    error("the model did not store the first frame after the change in buffer 2");
  fifo_pops(1, "fifo_members: ring of three");
  fifo_run_cycle("fifo_members: one frame stored after the pop");
  fifo_pop_all("fifo_members: ring of three");
  fifo_finish(12, 2);
endtask

// Frames taken out of the FIFO by a configuration write and by a data read. With the FIFO full
// and overflowing, the configuration of the member that holds the oldest frame is written again
// with its own words, two cycles pass without a pop, and pops then empty the FIFO. The same with
// a member that holds a newer frame, whose place is filled again before the older frames are
// popped. Last, a data read of the member that holds the oldest frame returns that frame once.
task automatic test_fifo_frame_out();
  int number;
  fifo_setup('{2, 5, 8});
  fifo_start();

  // Configuration write of the member that holds the oldest frame
  fifo_run_cycle("fifo_frame_out: three frames fill the FIFO");
  fifo_run_cycle("fifo_frame_out: the full FIFO drops three frames");
  number = ecc[FifoNode].fifo_frames[0];
  fifo_configure(fifo_buffer(number, 1'b1), "fifo_frame_out: oldest frame");
  fifo_check_state("fifo_frame_out: after the configuration write of the oldest member");
  fifo_run_cycle("fifo_frame_out: its place takes the next frame, two are dropped");
  fifo_run_cycle("fifo_frame_out: no pop for a second cycle");
  fifo_pop_all("fifo_frame_out: after the write of the oldest member");

  // Configuration write of the member that holds the second frame
  fifo_run_cycle("fifo_frame_out: three frames fill the FIFO again");
  number = ecc[FifoNode].fifo_frames[1];
  fifo_configure(fifo_buffer(number, 1'b1), "fifo_frame_out: second frame");
  fifo_check_state("fifo_frame_out: after the configuration write of the second member");
  fifo_run_cycle("fifo_frame_out: the next member holds the oldest frame, three are dropped");
  fifo_pops(1, "fifo_frame_out: oldest frame");
  fifo_run_cycle("fifo_frame_out: two frames stored, the written member filled again");
  fifo_pop_all("fifo_frame_out: after the write of the second member");

  // Data read of the member that holds the oldest frame, then of the same member again
  fifo_run_cycle("fifo_frame_out: three frames fill the FIFO for the data read");
  number = ecc[FifoNode].fifo_frames[0];
  fifo_data_read(number, "fifo_frame_out: oldest frame");
  fifo_check_state("fifo_frame_out: after the data read of the oldest member");
  fifo_data_read(number, "fifo_frame_out: the same member again");
  fifo_check_state("fifo_frame_out: after the second data read");
  fifo_run_cycle("fifo_frame_out: the read member takes the next frame, two are dropped");
  fifo_pop_all("fifo_frame_out: after the data read");
  if (ecc[FifoNode].fifo_removed < 3) error("fewer than three frames were taken out of the FIFO");
  fifo_finish(9, 3);
endtask

// Pop and commit meeting on the full FIFO. Node 0 sends a frame of 127 words in each of static
// slots 3, 4 and 5 of every cycle, from buffers whose content changes with the cycle count
// modulo 4, and node 1 keeps them in a FIFO of three members of 127 words. Once a cycle the FIFO
// is full and a pop is accepted a given number of clk_i cycles before the end of one of these
// slots. The pop holds the lock of the oldest member when the commit asks for it, so the commit
// waits and stores the frame in that member: FIFO_STATUS reads 0x003 after the slot, without
// the overflow flag, and the frame comes out whole three pops later.
localparam int PopRaceMembers[3] = '{20, 21, 22};
localparam int PopRaceLength = 127;
localparam int PopRaceAfterClocks = 240;

int pop_race_points;
int pop_race_late;
int pop_race_offsets[$];

// Clock edge of a node that is running now, counted like txen_fall_clk
function automatic longint node_edge(int n);
  return longint'(clk_count[n]) + 1;
endfunction

// Wait until a node's clock has reached an edge, sleeping through most of a long wait
task automatic wait_node_edge(int n, longint target);
  longint left;
  left = target - node_edge(n);
  if (left > 64) #(real'(left - 48) * clk_period_ns(n));
  while (node_edge(n) < target) @(posedge clk[n]);
endtask

// Write a register of one node from the edge that is running, and return the edge of its last
// handshake, seen at the AXI port. The write takes effect one clock later.
task automatic timed_write(int n, logic [15:0] addr, logic [31:0] data, output longint called,
                           output longint last);
  bit aw_done;
  bit w_done;
  bit sent;
  called = node_edge(n);
  aw_done = 1'b0;
  w_done = 1'b0;
  sent = 1'b0;
  last = -1;
  fork
    begin
      host[n].write_ok(addr, data);
      sent = 1'b1;
    end
  join_none
  while (!aw_done || !w_done) begin
    @(posedge clk[n]);
    if (!aw_done && axi_vif[n].awvalid && axi_vif[n].awready) begin
      aw_done = 1'b1;
      last = node_edge(n);
    end
    if (!w_done && axi_vif[n].wvalid && axi_vif[n].wready) begin
      w_done = 1'b1;
      last = node_edge(n);
    end
  end
  wait (sent);
endtask

// Write a register so that its last handshake falls on a given edge. A NOP to POC_CMD first
// times the path from the call to the handshake with the host delays off.
task automatic aimed_write(int n, logic [15:0] addr, logic [31:0] data, longint target,
                           output longint last);
  longint called;
  longint handshake;
  longint latency;
  int saved;
  saved = host[n].delay_max;
  host[n].delay_max = 0;
  timed_write(n, RegPocCmd, 32'(CmdNop), called, handshake);
  latency = handshake - called;
  if (target - latency <= node_edge(n))
    fail_now($sformatf("node %0d: no time left to aim a write at edge %0d (now %0d, latency %0d)",
                       n, target, node_edge(n), latency));
  wait_node_edge(n, target - latency);
  timed_write(n, addr, data, called, last);
  host[n].delay_max = saved;
endtask

// Numbers of a plusarg list such as 100,69,40
function automatic void parse_int_list(string list, output int values[$]);
  int value;
  bit digits;
  values = {};
  value = 0;
  digits = 1'b0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list[i] == ",") begin
      if (!digits) begin
        values = {};
        return;
      end
      values.push_back(value);
      value = 0;
      digits = 1'b0;
    end else if (list[i] >= "0" && list[i] <= "9") begin
      value = 10 * value + int'(list[i] - "0");
      digits = 1'b1;
    end else begin
      values = {};
      return;
    end
  end
endfunction

function automatic int pop_race_buffer(int slot, int cycle);
  return 4 * (slot - FifoSlots[0]) + cycle % 4;
endfunction

task automatic pop_race_setup();
  if (nodes != 2) fail_now("this test needs +nodes=2");
  if (rate != 0) fail_now("this test runs at 10 Mbit/s, one microtick per clock");
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, PopRaceLength, 5, 4);
    if (n == FifoNode) c.fifo_channels = 3;
    node_cfg[n] = c;
    model.add_node(c);
  end

  // Four contents per slot, one for each cycle count modulo 4
  foreach (FifoSlots[k]) begin
    for (int base = 0; base < 4; base++) begin
      buffer_t b;
      b = make_buffer(4 * k + base, 1'b1, FifoSlots[k], base, 2, 1'b1, 1'b1, PopRaceLength);
      b.continuous = 1'b1;
      model.add_buffer(0, b);
    end
  end
  foreach (PopRaceMembers[i]) begin
    buffer_t b;
    b = fifo_buffer(PopRaceMembers[i], 1'b1);
    b.length = PopRaceLength;
    model.add_buffer(FifoNode, b);
  end
  $display("fifo_pop_commit: slot %0d MT, cycle %0d MT, node 0 sends 127 words in slots 3, 4 and 5, members %0d, %0d and %0d",
           node_cfg[0].slot_len, node_cfg[0].cycle_len, PopRaceMembers[0], PopRaceMembers[1],
           PopRaceMembers[2]);
endtask

// Commit of the frame of one slot into the FIFO model, in slot order
function automatic int pop_race_commit(int slot, int cycle);
  byte unsigned payload[$];
  int number;
  latest_payload(0, pop_race_buffer(slot, cycle), payload);
  number = ecc[FifoNode].fifo_commit(payload);
  if (number >= 0) begin
    ecc_fifo_frame_t f;
    f.slot = slot;
    f.cycle = cycle;
    f.sender = 0;
    f.payload = payload;
    ecc_fifo_held[FifoNode][number] = f;
  end
  $display("  cycle %0d slot %0d: %s", cycle, slot,
           number >= 0 ? $sformatf("stored in buffer %0d", number) : "dropped, the FIFO is full");
  return number;
endfunction

// Wait for node 1's key slot frame and take its cycle. The static slot grid of node 1 follows
// from it: its action point microtick is one clock before the transmit enable falls.
task automatic pop_race_anchor(output int cycle, output longint slot_start[6]);
  int seen;
  int macrotick;
  int segment;
  longint fall;
  node_cfg_t c;
  c = node_cfg[FifoNode];
  seen = txen_fall_clk[FifoNode][0].size();
  while (txen_fall_clk[FifoNode][0].size() == seen) #(1000.0);
  fall = longint'(txen_fall_clk[FifoNode][0][seen]);
  host[FifoNode].cycle_position(cycle, macrotick, segment);
  if (segment != 0 || macrotick >= c.key_slot * c.slot_len)
    fail_now($sformatf("node 1: key slot frame seen at macrotick %0d segment %0d", macrotick,
                       segment));
  for (int s = 1; s <= 5; s++)
    slot_start[s] = fall - 1 - longint'(c.action_point * ut_per_mt(0)) +
        longint'((s - c.key_slot) * c.slot_len * ut_per_mt(0));
endtask

// Follow a node that dropped the frame for a full FIFO after the pop emptied a member, so that
// the later aimed pops are checked on their own. The member stays empty and is the next one to
// fill, and the overflow flag is set.
function automatic void pop_race_resync(int number);
  int index[$];
  $display("  the frame was dropped, the model follows the node from here");
  ecc[FifoNode].fifo_new_data[number] = 1'b0;
  index = ecc[FifoNode].fifo_frames.find_first_index(x) with (x == number);
  if (index.size() != 0) ecc[FifoNode].fifo_frames.delete(index[0]);
  index = ecc[FifoNode].fifo_members.find_first_index(x) with (x == number);
  if (index.size() != 0)
    ecc[FifoNode].fifo_last = (index[0] + ecc[FifoNode].fifo_members.size() - 1) %
        ecc[FifoNode].fifo_members.size();
  ecc[FifoNode].fifo_overflow = 1'b1;
  ecc[FifoNode].fifo_drops++;
  ecc_fifo_held[FifoNode].delete(number);
endfunction

// One cycle with the pop aimed at the end of the target slot
task automatic pop_race_cycle(int offset, int target);
  longint slot_start[6];
  longint slot_end;
  longint handshake;
  logic [31:0] value;
  string where;
  int cycle;
  int popped;
  int stored;
  longint busy_from;
  longint done_by;
  pop_race_anchor(cycle, slot_start);
  slot_end = slot_start[target] + longint'(node_cfg[FifoNode].slot_len * ut_per_mt(0));
  where = $sformatf("cycle %0d slot %0d, pop %0d clocks before the slot end", cycle, target,
                    offset);
  $display("%t %s: node 1 slot %0d ends at clock %0d", $realtime, where, target, slot_end);

  // The commits of the cycle before, then the drops of the slots before the target. The FIFO
  // must then be full with the flags clear.
  fifo_check_state($sformatf("cycle %0d, node 1 key slot", cycle));
  for (int s = FifoSlots[0]; s < target; s++) void'(pop_race_commit(s, cycle));
  if (target > FifoSlots[0]) begin
    wait_node_edge(FifoNode, slot_start[target] + PopRaceAfterClocks);
    fifo_check_state($sformatf("%s, before the pop", where));
  end
  host[FifoNode].read_ok(RegFifoStatus, value);
  if (value !== 32'h003) begin
    error($sformatf("%s: FIFO_STATUS %08h before the pop, the test needs 0x003", where, value));
    for (int s = target; s <= FifoSlots[2]; s++) void'(pop_race_commit(s, cycle));
    return;
  end

  // Aim the pop and check where its last handshake landed
  aimed_write(FifoNode, RegObfCmd, 32'h1 << 10, slot_end - longint'(offset), handshake);
  $display("%t %s: OBF_CMD accepted at clock %0d, %0d clocks before the slot end", $realtime,
           where, handshake, slot_end - handshake);
  if (slot_end - handshake != longint'(offset))
    error($sformatf("%s: the pop was accepted %0d clocks before the slot end", where,
                    slot_end - handshake));
  pop_race_offsets.push_back(int'(slot_end - handshake));

  // Find when the pop ends. A read returns the status of its own handshake edge, which lies
  // between the call and the return, so the end is bounded by the edges around the last read
  // that still saw the shadow busy.
  busy_from = -1;
  do begin
    longint asked;
    asked = node_edge(FifoNode);
    host[FifoNode].read_ok(RegObfStatus, value);
    if (value[0]) busy_from = asked;
    if (node_edge(FifoNode) > slot_end + 1000)
      fail_now($sformatf("%s: the pop has not ended 1,000 clocks after the slot end", where));
  end while (value[0]);
  done_by = node_edge(FifoNode);
  $display("%t %s: the pop ended between clocks %0d and %0d, %0d to %0d after the slot end",
           $realtime, where, busy_from, done_by, busy_from - slot_end, done_by - slot_end);
  if (busy_from >= slot_end) pop_race_late++;

  // The pop takes the oldest frame, and the commit the member it emptied
  fifo_pop_result(where, popped);
  stored = pop_race_commit(target, cycle);
  if (popped < 0 || stored != popped)
    error($sformatf("%s: the FIFO model pops buffer %0d and stores in %0d", where, popped, stored));

  // FIFO_STATUS 0x003 and no overflow after the commit
  wait_node_edge(FifoNode, slot_end + PopRaceAfterClocks);
  host[FifoNode].read_ok(RegFifoStatus, value);
  if (value !== 32'h003) begin
    error($sformatf("%s: FIFO_STATUS %08h after the slot, expected 0x003 (the frame in buffer %0d)",
                    where, value, popped));
    if (value === 32'h102 && stored >= 0) pop_race_resync(stored);
  end
  fifo_check_state($sformatf("%s, after the slot", where));
  pop_race_points++;

  // The slots after the target drop their frames, checked in the next cycle
  for (int s = target + 1; s <= FifoSlots[2]; s++) void'(pop_race_commit(s, cycle));
endtask

task automatic test_fifo_pop_commit();
  string list;
  int offsets[$];
  int cycle;
  int macrotick;
  int segment;
  longint slot_start[6];
  int late_needed;
  string landed;
  if (!$value$plusargs("offsets=%s", list)) list = "100,90,80,75,72,71,70,69,68,65,60,55,50,45,40";
  if (!$value$plusargs("late_pops=%d", late_needed)) late_needed = 1;
  parse_int_list(list, offsets);
  if (offsets.size() == 0) fail_now($sformatf("bad +offsets list \"%s\"", list));
  pop_race_setup();
  fifo_start();
  stop_services();
  watchdog_cycles = clk_count[0] + longint'(offsets.size() + 10) * longint'(node_cfg[0].cycle_len) * 80;

  // Fill the FIFO with the three frames of this cycle, from before node 1's key slot
  host[FifoNode].cycle_position(cycle, macrotick, segment);
  if (segment != 0 || macrotick >= node_cfg[FifoNode].slot_len + node_cfg[FifoNode].action_point)
    fail_now($sformatf("the FIFO was drained only at macrotick %0d of cycle %0d", macrotick, cycle));
  pop_race_anchor(cycle, slot_start);
  $display("%t fifo_pop_commit: cycle %0d fills the FIFO", $realtime, cycle);
  foreach (FifoSlots[k]) void'(pop_race_commit(FifoSlots[k], cycle));

  // One aimed pop a cycle, the target slot turning through 3, 4 and 5
  foreach (offsets[i]) begin
    if (offsets[i] <= 0 || offsets[i] > 1000)
      fail_now($sformatf("offset %0d is outside 1 to 1,000 clocks", offsets[i]));
    pop_race_cycle(offsets[i], FifoSlots[i%3]);
  end

  // Stop node 0 before it sends again, then every stored frame must come out whole, oldest first
  pop_race_anchor(cycle, slot_start);
  halt_commanded[0] = 1'b1;
  host[0].poc_command(CmdFreeze);
  fifo_check_state($sformatf("cycle %0d, node 0 frozen", cycle));
  fifo_pop_all("fifo_pop_commit");
  landed = "";
  foreach (pop_race_offsets[i]) begin
    if (i > 0) landed = {landed, ", "};
    landed = {landed, $sformatf("%0d", pop_race_offsets[i])};
  end
  $display("fifo_pop_commit: %0d aimed pops at %s clocks before the slot end, %0d of them ended after it",
           pop_race_points, landed, pop_race_late);
  if (pop_race_points != offsets.size())
    error($sformatf("only %0d of %0d aimed pops reached their check", pop_race_points,
                    offsets.size()));
  if (pop_race_late < late_needed)
    error($sformatf("only %0d aimed pops ended after the slot end, %0d needed", pop_race_late,
                    late_needed));
  fifo_finish(offsets.size() + 3, 1);
endtask
