// FREEZE during a dynamic frame

// Node 0 sends a dynamic frame of 27 words in the first dynamic slot, on channel A or on both
// channels, and its host writes FREEZE so that the schedule stops at one point of that frame.
// The frame of 664 bits up to its closing 0 is stretched to the next minislot action point,
// which a stopped schedule never raises.
localparam int FreezeLength = 27;
localparam int FreezeTss = 11;
localparam int FreezeActionPoint = 4;
localparam int FreezeMinislotLen = 8;
localparam int FreezeMinislotAp = 4;

// A transfer holds its lock for under 80 clk_i cycles, and the lock of a sent frame is released
// one clock after the frame ends. 128 clocks after the natural end leave room for the status read.
localparam int FreezeLockClocks = 128;

typedef enum int {
  FreezeStart,
  FreezeMiddle,
  FreezeClosingZero,
  FreezeBeforeActionPoint,
  FreezeClosingOne
} freeze_point_e;

int freeze_points_checked;
int freeze_deliveries;
int freeze_resets;
longint freeze_rise_clk[MaxNodes][2][$];

// Record transmit ends at every node's pins, as clock edges like txen_fall_clk
for (genvar n = 0; n < MaxNodes; n++) begin : g_freeze_probe
  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    always @(posedge txen_n_all[n][ch]) begin
      if (rst_n[n]) freeze_rise_clk[n][ch].push_back(longint'(clk_count[n]));
    end
  end
end

// Bits of the frame up to the end of the first bit of its closing 0
function automatic int freeze_bits();
  return FreezeTss + 3 + 10 * (11 + 2 * FreezeLength);
endfunction

// Fewest minislots that pass the latest-transmit check from minislot 0, with two to spare
function automatic int freeze_minislots();
  int static_len;
  int cycle;
  int rate_limit;
  static_len = 2 * FreezeActionPoint + frame_mt(0, 1'b1, FreezeTss, rate) + 8;
  for (int m = 3; m < 2048; m++) begin
    cycle = 3 * static_len + m * FreezeMinislotLen + 20;
    rate_limit = cycle * ut_per_mt(rate) * 4 / 1000 + 8;
    if (8 * freeze_bits() + rate_limit + 1 <= (m - 2) * FreezeMinislotLen * ut_per_mt(rate))
      return m + 2;
  end
  return 0;
endfunction

task automatic freeze_setup(bit both);
  buffer_t b;
  node_cfg_t c;
  string used;
  if (nodes != 2) fail_now("this test needs +nodes=2");
  setup_dynamic(2, FreezeActionPoint, FreezeMinislotLen, FreezeMinislotAp, freeze_minislots(), 8,
                FreezeTss);
  c = node_cfg[0];
  if (8 * freeze_bits() + c.rate_limit + 1 > (c.minislots - 2) * c.minislot_len * ut_per_mt(rate))
    fail_now("the frame does not pass the latest-transmit check");

  // Node 0 sends in the first dynamic slot, node 1 receives it on both channels
  b = make_buffer(0, 1'b1, c.static_slots + 1, 0, 0, 1'b1, both, FreezeLength);
  model.add_buffer(0, b);
  model.add_buffer(1, make_buffer(0, 1'b0, c.static_slots + 1, 0, 0, 1'b1, 1'b1, FreezeLength));
  used = both ? "A and B" : "A";
  $display("freeze_dyn: %0d Mbit/s, %0d static slots of %0d MT, %0d minislots of %0d MT, cycle %0d MT, frame of %0d bits up to its closing 0 on channel %s",
           10 >> rate, c.static_slots, c.slot_len, c.minislots, c.minislot_len, c.cycle_len,
           freeze_bits(), used);
endtask

// Natural end of the frame from its transmit start: the first bit of its closing 0 ends 8 x
// freeze_bits() microticks after the start, the closing 0 is held to the next minislot action
// point, and the closing 1 lasts one bit after the clock that follows that action point
task automatic freeze_frame_times(longint fall, output longint closing_end,
                                  output longint stretch_end, output longint natural_end);
  longint ut;
  longint minislot;
  longint count;
  ut = longint'(clocks_per_ut(rate));
  minislot = longint'(node_cfg[0].minislot_len * ut_per_mt(rate)) * ut;
  closing_end = fall + longint'(8 * freeze_bits()) * ut;
  count = (closing_end - fall + minislot) / minislot;
  stretch_end = fall - 1 + count * minislot;
  natural_end = stretch_end + 1 + 8 * ut;
endtask

// Wait for node 0's key slot frame in the static segment and return its transmit start
task automatic freeze_key_frame(output longint fall, output int cycle);
  int seen;
  int macrotick;
  int segment;
  forever begin
    seen = txen_fall_clk[0][0].size();
    while (txen_fall_clk[0][0].size() == seen) #(1000.0);
    fall = longint'(txen_fall_clk[0][0][seen]);
    host[0].cycle_position(cycle, macrotick, segment);
    if (segment == 0 && macrotick < node_cfg[0].slot_len) return;
  end
endtask

// First rise of a node's transmit enable at or after an edge, -1 when none
function automatic longint freeze_rise_after(int n, int ch, longint from);
  foreach (freeze_rise_clk[n][ch][i]) if (freeze_rise_clk[n][ch][i] >= from) return freeze_rise_clk[n][ch][i];
  return -1;
endfunction

// Whole frame of the cycle on a channel at the star: every byte, both CRCs, and the line high again
function automatic bit freeze_whole_on_wire(int ch, realtime from_ns, int cycle);
  foreach (wire_frames[ch][i]) begin
    wire_frame_t f;
    f = wire_frames[ch][i];
    if (f.is_symbol || f.start_ns < from_ns || f.start_ns > from_ns + 5000.0) continue;
    return f.bytes.size() == frame_bytes(FreezeLength, 1'b0) && f.header_crc_ok &&
        f.frame_crc_ok && int'(f.header[35:25]) == node_cfg[0].static_slots + 1 &&
        int'(f.header[24:19]) == cycle && star_out[ch] === 1'b1;
  end
  return 1'b0;
endfunction

// Bring node 0 back to normal operation, through CONFIG, or through a reset when its channel is
// still held
task automatic freeze_restart(bit hung);
  bit ok;
  if (hung) begin
    freeze_resets++;
    $display("%t node 0: reset to free the channel", $realtime);
    rst_n[0] = 1'b0;
    #(1000.0);
    rst_n[0] = 1'b1;
    #(200.0);
    bring_up(0, 1'b1);
  end else begin
    host[0].poc_command(CmdConfig);
    host[0].poc_command(CmdReady);
    host[0].poc_command(CmdAllowColdstart);
    host[0].poc_command(CmdRun);
  end
  host[0].wait_poc_state(PocNormalActive, 40 * cycle_ns(0) / 1000, ok);
  if (!ok) fail_now("node 0: not back in NORMAL_ACTIVE within 40 cycles");
  halt_commanded[0] = 1'b0;
  $display("%t node 0: back in normal operation", $realtime);
endtask

// One FREEZE aimed at a point of the frame, and every check that follows it
task automatic freeze_point(freeze_point_e point, bit both);
  node_cfg_t c;
  buffer_t b;
  logic [31:0] none[$];
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] words[$];
  logic [31:0] value;
  byte unsigned payload[$];
  string where;
  string line_state;
  string outcome;
  longint key_fall;
  longint ut;
  longint minislot;
  longint predicted;
  longint frame_fall;
  longint closing_end;
  longint stretch_end;
  longint natural_end;
  longint effect;
  longint handshake;
  longint tolerance;
  longint deadline;
  longint done_by;
  int falls[2];
  int channels;
  int cycle;
  int correction;
  realtime fall_ns;
  poc_state_e state;
  bit running;
  bit hung;
  bit whole;
  bit ok;
  rx_header_t h;
  slot_status_t s;
  c = node_cfg[0];
  void'(model.find_buffer(0, 0, b));
  channels = both ? 2 : 1;
  ut = longint'(clocks_per_ut(rate));
  minislot = longint'(c.minislot_len * ut_per_mt(rate)) * ut;
  where = $sformatf("FREEZE at %s", point.name());

  // Clear node 1's new-data bit after the frames of the cycles before, then give the buffer new
  // content, both after node 0's key slot frame
  freeze_key_frame(key_fall, cycle);
  host[1].output_transfer(0, (FreezeLength + 1) / 2, header, data, ok);
  write_tx(0, b, 1'b0, 1'b1, ok);
  if (!ok) fail_now($sformatf("%s: the buffer could not be made pending", where));
  latest_payload(0, 0, payload);
  for (int ch = 0; ch < 2; ch++) falls[ch] = txen_fall_clk[0][ch].size();

  // Allow one microtick, and the rate correction spread over the cycle, for the grid
  host[0].read_ok(RegSyncStatus, value);
  correction = int'($signed(value[31:16]));
  if (correction < 0) correction = -correction;
  tolerance = longint'(1 + correction) * ut + 1;

  // Predict the frame start from the key slot: minislot 0's action point plus one clock
  predicted = key_fall + longint'((c.static_slots * c.slot_len + c.minislot_ap - c.action_point) *
                                  ut_per_mt(rate)) * ut;
  freeze_frame_times(predicted, closing_end, stretch_end, natural_end);

  // Aim from the prediction at the start, and from the frame itself later on
  if (point != FreezeStart) begin
    wait_node_edge(0, predicted - tolerance - 16);
    while (txen_fall_clk[0][0].size() == falls[0] && node_edge(0) < predicted + tolerance + 64)
      @(posedge clk[0]);
    if (txen_fall_clk[0][0].size() == falls[0])
      fail_now($sformatf("%s: node 0 never started its frame, predicted at clock %0d", where,
                         predicted));
    freeze_frame_times(longint'(txen_fall_clk[0][0][falls[0]]), closing_end, stretch_end,
                       natural_end);
  end
  case (point)
    FreezeStart: effect = predicted + 10;
    FreezeMiddle: effect = closing_end - longint'(4 * freeze_bits()) * ut;
    FreezeClosingZero: effect = closing_end + (stretch_end - closing_end) / 2;
    FreezeBeforeActionPoint: effect = stretch_end - 1;
    default: effect = stretch_end + 1 + 4 * ut;
  endcase
  $display("%t %s, cycle %0d: frame start at clock %0d, closing 0 from clock %0d to the action point at %0d, natural end %0d, FREEZE to take effect at %0d",
           $realtime, where, cycle, predicted, closing_end, stretch_end, natural_end, effect);

  // Aim the FREEZE so that it takes effect one clock after its last handshake
  halt_commanded[0] = 1'b1;
  aimed_write(0, RegPocCmd, 32'(CmdFreeze), effect - 1, handshake);
  effect = handshake + 1;
  host[0].poc_state(state, running);
  if (state != PocHalt || running)
    error($sformatf("%s: POC_STATUS shows %s with running %0d after the FREEZE, expected HALT", where,
                    state.name(), running));

  // The frame must have started at minislot 0's action point, and its end follows from its start
  if (txen_fall_clk[0][0].size() == falls[0])
    fail_now($sformatf("%s: node 0 never started its frame, predicted at clock %0d", where, predicted));
  frame_fall = longint'(txen_fall_clk[0][0][falls[0]]);
  fall_ns = txen_fall[0][0][falls[0]];
  if (frame_fall < predicted - tolerance || frame_fall > predicted + tolerance)
    error($sformatf("%s: the frame started at clock %0d, predicted at %0d", where, frame_fall,
                    predicted));
  freeze_frame_times(frame_fall, closing_end, stretch_end, natural_end);
  $display("%t %s: frame start at clock %0d, FREEZE in effect at clock %0d, %0d clocks (%0.1f bits) into the frame, natural end %0d",
           $realtime, where, frame_fall, effect, effect - frame_fall,
           real'(effect - frame_fall) / real'(8 * ut), natural_end);

  // The configuration write of the buffer must get its lock once the frame has ended
  host[0].input_transfer(b, none, 1'b1, 1'b0, 1'b0, ok);
  if (!ok) fail_now($sformatf("%s: IBF_CMD refused", where));
  deadline = (node_edge(0) > natural_end ? node_edge(0) : natural_end) + FreezeLockClocks;
  done_by = -1;
  while (node_edge(0) < deadline + 4000) begin
    host[0].read_ok(RegIbfStatus, value);
    if (!value[0]) begin
      done_by = node_edge(0);
      break;
    end
  end
  if (done_by < 0)
    error($sformatf("%s: the configuration write of the buffer still waits for its lock %0d clocks after the natural end",
                    where, node_edge(0) - natural_end));
  else if (done_by > deadline)
    error($sformatf("%s: the configuration write of the buffer ended by clock %0d, %0d clocks after the natural end",
                    where, done_by, done_by - natural_end));
  else
    $display("%t %s: configuration write of the buffer done by clock %0d, %0d clocks after the natural end",
             $realtime, where, done_by, done_by - natural_end);

  // Every channel of the frame is released no later than its natural end
  wait_node_edge(0, natural_end + tolerance);
  hung = 1'b0;
  for (int ch = 0; ch < channels; ch++) begin
    longint rise;
    rise = freeze_rise_after(0, ch, frame_fall);
    if (txen_n_all[0][ch] !== 1'b1) begin
      hung = 1'b1;
      error($sformatf("%s: txen_n_o[%0d] still low at clock %0d, the frame would have ended at %0d",
                      where, ch, node_edge(0), natural_end));
    end else if (rise < 0 || rise > natural_end + tolerance) begin
      error($sformatf("%s: txen_n_o[%0d] rose at clock %0d, after the natural end %0d", where, ch,
                      rise, natural_end));
    end else begin
      $display("%t %s: txen_n_o[%0d] rose at clock %0d, %0d clocks before the natural end",
               $realtime, where, ch, rise, natural_end - rise);
    end
    if (g_node[0].txd[ch] !== 1'b1)
      error($sformatf("%s: txd_o[%0d] low after the natural end", where, ch));
  end

  // Node 1 delivers the whole frame when it is whole on the line, and nothing otherwise
  wait_node_edge(0, natural_end + 2 * minislot + 400);
  whole = 1'b0;
  for (int ch = 0; ch < channels; ch++) whole |= freeze_whole_on_wire(ch, fall_ns, cycle);
  host[1].output_transfer(0, (FreezeLength + 1) / 2, header, data, ok);
  if (!ok) fail_now($sformatf("%s: output transfer of node 1 failed", where));
  s = decode_slot_status(header[3]);
  h = decode_rx_header(header[2]);
  if (s.new_data) begin
    freeze_deliveries++;
    pack_words(payload, words);
    if (!whole)
      error($sformatf("%s: node 1 delivered a frame that is not whole on the line", where));
    if (h.slot_id != c.static_slots + 1 || h.cycle != cycle || h.length != FreezeLength ||
        h.node_id != c.node_id)
      error($sformatf("%s: node 1 delivered header %08h, expected slot %0d cycle %0d", where,
                      header[2], c.static_slots + 1, cycle));
    foreach (words[i]) begin
      if (data[i] !== words[i]) begin
        error($sformatf("%s: node 1 delivered data word %0d %08h, sent %08h", where, i, data[i],
                        words[i]));
        break;
      end
    end
  end else if (whole) begin
    error($sformatf("%s: the frame is whole on the line and node 1 delivered nothing (status word %08h)",
                    where, header[3]));
  end
  line_state = whole ? "whole" : "cut";
  outcome = s.new_data ? "delivered it" : "delivered nothing";
  $display("%t %s: frame %s on the line, node 1 %s", $realtime, where, line_state, outcome);

  // Node 0 starts nothing more
  wait_node_edge(0, natural_end + longint'(c.cycle_len * ut_per_mt(rate)) * ut);
  for (int ch = 0; ch < 2; ch++) begin
    int started;
    started = txen_fall_clk[0][ch].size() - falls[ch];
    if (started > ((ch < channels) ? 1 : 0))
      error($sformatf("%s: node 0 started %0d transmissions on channel %s in HALT", where,
                      started - ((ch < channels) ? 1 : 0), ch ? "B" : "A"));
    if (txen_n_all[0][ch] !== 1'b1) hung = 1'b1;
  end
  host[0].poc_state(state, running);
  if (state != PocHalt)
    error($sformatf("%s: node 0 in %s a cycle after the FREEZE", where, state.name()));
  freeze_points_checked++;
  freeze_restart(hung);
endtask

task automatic test_freeze_dyn();
  bit both;
  both = $test$plusargs("both");
  freeze_setup(both);
  watchdog_cycles = longint'(40 + 5 * 20) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  stop_services();
  check_drivers = 1'b1;
  for (int p = int'(FreezeStart); p <= int'(FreezeClosingOne); p++)
    freeze_point(freeze_point_e'(p), both);
  $display("freeze_dyn: %0d points checked, %0d frames delivered by node 1, %0d resets of node 0",
           freeze_points_checked, freeze_deliveries, freeze_resets);
  if (freeze_points_checked != 5) error($sformatf("only %0d of 5 points checked", freeze_points_checked));
endtask
