// Cluster setup, host services and wire checks

typedef struct {
  realtime at_ns;
  int cycle;
  int offset;
  int rate;
  logic [31:0] flags;
  poc_state_e state;
} cycle_sample_t;

int rate;
int poll_ns;
bit service_stop;
bit service_write[MaxNodes];
bit service_read[MaxNodes];
bit check_new_data_reg;
realtime normal_since[MaxNodes];
realtime reset_release;

// Faulty nodes are left out of every expectation, crashed ones out of the host services too
bit faulty[MaxNodes];
bit crashed[MaxNodes];
realtime crash_at[MaxNodes];

// Nodes that their host sends to HALT on purpose
bit halt_commanded[MaxNodes];
bit run_issued[MaxNodes];
bit quick_bring_up;
bit arm_guardians;

// Cluster precision that the guardian margin covers, in ticks
int guardian_precision_ticks;

// Guardian margin and tolerance that a test sets itself, in ticks (0 derives them)
int guardian_margin_set;
int guardian_tolerance_set;

// Slots whose receive results are read but not checked, and senders whose frames a test checks
// on the wire itself
bit unchecked_slot[int];
bit checked_apart[MaxNodes];

// Static slots that a node's guardian opens as shadow
bit guardian_shadow[MaxNodes][int];
bit guardian_symbol_permit;
int stuck_reads;

// Per-channel windows around line faults, in which the receive checks accept any status
realtime dont_care_from[2][$];
realtime dont_care_to[2][$];

// Windows in which a channel is held low
realtime stuck_from[2][$];
realtime stuck_to[2][$];
int frames_read[MaxNodes];

// Receive buffer reads checked against the model, per receiving node and slot
int rx_checked[MaxNodes][int];
int service_loops;
cycle_sample_t samples[MaxNodes][$];
realtime inject_from[2][$];
realtime inject_to[2][$];
bit injected_frames[2][int];

// Set line, clock and star defaults
task automatic set_defaults();
  int ppm;
  if (!$value$plusargs("rate=%d", rate)) rate = 0;
  poll_ns = 3000;
  for (int n = 0; n < MaxNodes; n++) begin
    node_on[n] = n < nodes;
    clk_hold[n] = 1'b0;
    bg_clk_hold[n] = 1'b0;
    babble[n] = 1'b0;
    engine_babble[n] = 1'b0;
    babble_txd[n] = 2'b11;
    clk_ppb[n] = 0;
    bg_ppb[n] = 0;
    jitter_ps[n] = 20;
    tx_block[n] = !node_on[n];
    faulty[n] = 1'b0;
    crashed[n] = 1'b0;
    halt_commanded[n] = 1'b0;
    run_issued[n] = 1'b0;
    normal_since[n] = -1;
    frames_read[n] = 0;
    checked_apart[n] = 1'b0;
    service_write[n] = 1'b0;
    service_read[n] = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      tx_rise_ps[n][ch] = 30_000 + 1_000 * n;
      tx_fall_ps[n][ch] = 24_000 + 1_000 * ch;
      rx_rise_ps[n][ch] = 26_000;
      rx_fall_ps[n][ch] = 21_000 + 1_000 * n;
      noise_threshold[n][ch] = 0;
      rx_force[n][ch] = 2'd0;
    end
  end
  for (int ch = 0; ch < 2; ch++) begin
    star_delay_ps[ch] = 100_000;
    star_truncate_bits[ch] = 1;
    star_force[ch] = 2'd0;
    star_skew_input[ch] = -1;
    for (int n = 0; n < MaxNodes; n++) star_skew_ps[ch][n] = 0;
  end
  if ($value$plusargs("truncate=%d", star_truncate_bits[0]))
    star_truncate_bits[1] = star_truncate_bits[0];
  star_bit_ps = 100_000 << rate;
  inject = 2'b11;
  arm_guardians = $test$plusargs("arm_guardians");
  ignore_bgen = $test$plusargs("ignore_bgen") || !arm_guardians;
  service_stop = 1'b0;
  check_new_data_reg = 1'b0;
  service_loops = 0;
  quick_bring_up = 1'b0;
  stuck_reads = 0;
  guardian_precision_ticks = 0;
  guardian_margin_set = 0;
  guardian_tolerance_set = 0;
  guardian_symbol_permit = 1'b0;
  // The engine never uses bg_clk_i while the guardian is not built, and every oscillator edge
  // costs a full simulation step, so long runs may hold the guardian clocks
  if ($test$plusargs("bg_clk_idle")) bg_clk_hold = '1;
  if ($value$plusargs("ppm=%d", ppm)) begin
    clk_ppb[0] = ppm * 1000;
    clk_ppb[1] = -ppm * 1000;
    bg_ppb[0]  = -ppm * 1000;
    bg_ppb[1]  = ppm * 1000;
  end
endtask

// Falling-edge propagation from one node's pin to another's, in nanoseconds
function automatic real line_delay_ns(int from, int to, int ch);
  int skew;
  skew = (from == star_skew_input[ch]) ? star_skew_ps[ch][to] : 0;
  return real'(tx_fall_ps[from][ch] + star_delay_ps[ch] + skew + rx_fall_ps[to][ch]) / 1000.0;
endfunction

// Delay compensation covers the line and the sender's output register
function automatic int delay_comp_ut(int from, int to, int ch);
  real ut_ns;
  ut_ns = 12.5 * real'(clocks_per_ut(rate));
  return int'((line_delay_ns(from, to, ch) + 12.5) / ut_ns);
endfunction

// Configuration of one node for a static schedule
function automatic node_cfg_t make_cfg(int n, int payload_words, int slots, int extra_mt);
  node_cfg_t c;
  int other;
  c.node_id = n + 1;
  c.coldstart = 1'b1;
  c.sync_node = 1'b1;
  c.key_slot = n + 1;
  c.rate = rate;
  c.tss_len = 5;
  c.channels = 3;
  other = (n + 1) % nodes;
  if (other == star_skew_input[0]) other = (other + 1) % nodes;
  if (other == n) other = (other + 1) % nodes;
  c.delay_comp_a = delay_comp_ut(other, n, 0);
  c.delay_comp_b = delay_comp_ut(other, n, 1);
  c.action_point = 8;
  c.static_payload = payload_words;
  c.slot_len = 2 * c.action_point + frame_mt(payload_words, 1'b1, c.tss_len, rate) + extra_mt;
  c.static_slots = slots;
  c.minislots = 0;
  c.minislot_len = 2;
  c.minislot_ap = 1;
  c.symbol_window = 0;
  c.nit_len = 20;
  c.cycle_len = slots * c.slot_len + c.nit_len;
  c.offset_limit = 4 * ut_per_mt(rate);
  c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
  c.rate_damp = 0;
  c.listen_timeout = c.cycle_len * 11 / 10;
  c.noise_timeout = c.cycle_len * 2;
  c.passive_limit = 3;
  c.halt_limit = 6;
  c.active_return = 2;
  c.shadow_delay = 0;
  c.fifo_value = 0;
  c.fifo_mask = 0;
  c.fifo_channels = 0;
  c.fifo_reject_null = 1'b0;
  return c;
endfunction

function automatic buffer_t make_buffer(int number, bit transmit, int slot, int base,
                                        int repetition, bit channel_a, bit channel_b, int length);
  buffer_t b;
  b.number = number;
  b.enable = 1'b1;
  b.transmit = transmit;
  b.channel_a = channel_a;
  b.channel_b = channel_b;
  b.fifo = 1'b0;
  b.continuous = 1'b0;
  b.slot_id = slot;
  b.cycle_base = base;
  b.repetition = repetition;
  b.length = length;
  b.data_ptr = 512 + 64 * number;
  return b;
endfunction

function automatic int cycle_ns(int n);
  return node_cfg[n].cycle_len * 1000;
endfunction

function automatic bit class_matches(buffer_t b, int cycle);
  int mask;
  mask = (1 << b.repetition) - 1;
  return (cycle & mask) == (b.cycle_base & mask);
endfunction

// Payload of a content, tagged with node, buffer and sequence
function automatic void make_payload(int n, buffer_t b, int seq, output byte unsigned payload[$]);
  payload = {};
  for (int i = 0; i < 2 * b.length; i++) payload.push_back(pattern_byte(n + 1, b.number, seq, i));
endfunction

// Input transfer of a new content, recorded in the model
task automatic write_tx(int n, buffer_t b, bit write_cfg, bit set_pending, output bit ok);
  byte unsigned payload[$];
  logic [31:0] words[$];
  realtime issued;
  int seq;
  seq = model.next_seq(n, b.number);
  make_payload(n, b, seq, payload);
  pack_words(payload, words);
  issued = $realtime;
  host[n].input_transfer(b, words, write_cfg, 1'b1, set_pending, ok);
  if (ok) host[n].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) begin
    error($sformatf("node %0d: input transfer of buffer %0d did not complete", n, b.number));
    return;
  end
  void'(model.commit(n, b.number, payload, b.length, issued, $realtime));
endtask

// Read every loaded buffer back through the output buffer
task automatic read_back_buffers(int n);
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    logic [31:0] header[4];
    logic [31:0] data[$];
    logic [31:0] want[$];
    stg_dv_content c;
    bit ok;
    b = model.buffers[n][i];
    host[n].output_transfer(b.number, (b.length + 1) / 2, header, data, ok);
    if (!ok) begin
      error($sformatf("node %0d: output transfer of buffer %0d failed", n, b.number));
      continue;
    end
    if (header[0] !== buf_cfg_word(
            b
        ) || header[1] !== buf_ptr_word(
            b
        ) || header[3] !== (b.transmit ? 32'h4000_0000 : 32'h0))
      error($sformatf(
            "node %0d buffer %0d: header words %08h %08h %08h %08h after loading, expected %08h %08h x %08h",
            n,
            b.number,
            header[0],
            header[1],
            header[2],
            header[3],
            buf_cfg_word(
                b
            ),
            buf_ptr_word(
                b
            ),
            b.transmit ? 32'h4000_0000 : 32'h0
            ));
    if (!b.transmit) continue;
    c = model.history[model.key(n, b.number)][model.history[model.key(n, b.number)].size()-1];
    pack_words(c.payload, want);
    foreach (want[k]) begin
      if (data[k] !== want[k]) begin
        error($sformatf(
              "node %0d buffer %0d: data word %0d reads %08h after loading, written %08h",
              n,
              b.number,
              k,
              data[k],
              want[k]
              ));
        break;
      end
    end
  end
endtask

// Rate bound of the guardian: both oscillators of a node at the cluster's tolerance, plus jitter
function automatic int guardian_rate_bound();
  int worst_ppb;
  worst_ppb = 0;
  for (int n = 0; n < nodes; n++) begin
    if (clk_ppb[n] > worst_ppb) worst_ppb = clk_ppb[n];
    if (-clk_ppb[n] > worst_ppb) worst_ppb = -clk_ppb[n];
    if (bg_ppb[n] > worst_ppb) worst_ppb = bg_ppb[n];
    if (-bg_ppb[n] > worst_ppb) worst_ppb = -bg_ppb[n];
  end
  return 2 * worst_ppb / 1000 + 100;
endfunction

// Largest offset correction limit that rule 3 allows, with the NIT shortened by a rate
// correction at its limit
function automatic int rule3_offset_limit(node_cfg_t c);
  return (c.nit_len - 2) * (c.cycle_len * ut_per_mt(c.rate) - c.rate_limit) / (2 * c.cycle_len);
endfunction

// Guardian drift of one cycle at the rate bound, in bg_clk_i ticks
function automatic int guardian_drift_ticks(node_cfg_t c);
  return int'(longint'(c.cycle_len) * 80 * guardian_rate_bound() / 1_000_000) + 1;
endfunction

// Guardian margin in bg_clk_i ticks: CDC latency, offset limit, drift of a cycle, precision
function automatic int guardian_margin_ticks(node_cfg_t c);
  return 5 + c.offset_limit * clocks_per_ut(c.rate) + guardian_drift_ticks(c) +
      guardian_precision_ticks + 2;
endfunction

// Program and arm a node's guardian from its own configuration
task automatic arm_guardian(int n);
  node_cfg_t c;
  int owner_slots[$];
  int shadow_slots[$];
  bit shadows[int];
  int ticks_per_ut;
  int rate_bound;
  int drift;
  int line_ticks;
  int margin;
  int tolerance;
  int stuck_limit;
  int babble_limit;
  bit dynamic_permit;
  logic [31:0] status;
  c = node_cfg[n];
  ticks_per_ut = clocks_per_ut(c.rate);

  // Collect the owner, shadow and dynamic slots
  owner_slots.push_back(c.key_slot);
  dynamic_permit = 1'b0;
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    b = model.buffers[n][i];
    if (!b.transmit) continue;
    if (b.slot_id > c.static_slots) dynamic_permit = 1'b1;
    else if (guardian_shadow[n].exists(b.slot_id)) shadow_slots.push_back(b.slot_id);
    else owner_slots.push_back(b.slot_id);
  end

  // Add shadow slots whose buffer is loaded after arming
  shadows = guardian_shadow[n];
  foreach (shadows[slot]) begin
    if (slot inside {shadow_slots}) continue;
    shadow_slots.push_back(slot);
  end

  // Derive the margin and tolerance from the offset limit, drift and line delay
  rate_bound = guardian_rate_bound();
  drift = guardian_drift_ticks(c);
  line_ticks = 0;
  for (int m = 0; m < nodes; m++) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (int'(line_delay_ns(m, n, ch) / 12.5) + 1 > line_ticks)
        line_ticks = int'(line_delay_ns(m, n, ch) / 12.5) + 1;
    end
  end
  margin = guardian_margin_ticks(c);
  tolerance = 5 + c.offset_limit * ticks_per_ut + drift + 80 + line_ticks;
  if (guardian_margin_set > 0) margin = guardian_margin_set;
  if (guardian_tolerance_set > 0) tolerance = guardian_tolerance_set;
  if (margin >= c.action_point * 80)
    fail_now($sformatf("node %0d: guardian margin %0d ticks does not fit D x T = %0d ticks", n,
                       margin, c.action_point * 80));
  if (tolerance >= (c.cycle_len - c.static_slots * c.slot_len) * 80)
    fail_now($sformatf("node %0d: guardian tolerance %0d ticks does not fit behind the static segment",
                       n, tolerance));

  // Limit stuck and babble periods to what no legal transmission reaches
  stuck_limit = c.slot_len;
  babble_limit = c.slot_len;
  if (c.minislots * c.minislot_len > babble_limit) babble_limit = c.minislots * c.minislot_len;
  if (480 * (1 << c.rate) / 10 + 1 > babble_limit) babble_limit = 480 * (1 << c.rate) / 10 + 1;

  // Leave a guardian that is armed already, which only its own reset unlocks
  host[n].read_ok(GdStatus, status);
  if (status[2:0] != 3'd0) begin
    $display("%t node %0d: guardian armed already (state %0d)", $realtime, n, status[2:0]);
    return;
  end
  host[n].configure_guardian(c, owner_slots, shadow_slots, margin, tolerance, rate_bound,
                             stuck_limit, babble_limit, dynamic_permit, guardian_symbol_permit,
                             errors);
  host[n].read_ok(GdStatus, status);
  if (status[2:0] == 3'd0) error($sformatf("node %0d: guardian still UNARMED after arming", n));
  $display("%t node %0d: guardian armed, margin %0d, tolerance %0d, rate bound %0d ppm", $realtime,
           n, margin, tolerance, rate_bound);
endtask

// Wait until a node's guardian has learned the engine rate
task automatic wait_guardian_rate(int n);
  logic [31:0] status;
  realtime start;
  if (bg_clk_hold[n] || !arm_guardians) return;
  start = $realtime;
  forever begin
    host[n].read_ok(GdStatus, status);
    if (status[13]) break;
    if ($realtime - start > 4.0e6)
      fail_now($sformatf("node %0d: guardian learned no rate within 4 ms (GD_STATUS %08h)", n,
                         status));
    #(20_000.0);
  end
  $display("%t node %0d: guardian rate known", $realtime, n);
endtask

// Arm the guardian where the test asks for it. Without +arm_guardians the guardian stays
// unarmed and the transceivers ignore bgen_n_o, because most schedules here use a D that no
// guardian margin fits.
task automatic prepare_guardian(int n);
  if (!arm_guardians) return;
  if (bg_clk_hold[n]) begin
    if (!ignore_bgen)
      fail_now($sformatf("node %0d: bg_clk_i held without +ignore_bgen, so no frame can pass", n));
    return;
  end
  arm_guardian(n);
endtask

// Configure a node, load its buffers and start it
task automatic bring_up(int n, bit allow_coldstart);
  poc_state_e state;
  bit running;
  bit ok;
  $display("%t node %0d: configure", $realtime, n);
  host[n].reset_signals();
  prepare_guardian(n);
  host[n].configure(node_cfg[n], errors);
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    b = model.buffers[n][i];
    if (b.transmit) begin
      write_tx(n, b, 1'b1, 1'b1, ok);
    end else begin
      logic [31:0] none[$];
      host[n].input_transfer(b, none, 1'b1, 1'b0, 1'b0, ok);
      if (ok) host[n].wait_not_busy(RegIbfStatus, 200, ok);
      if (!ok) error($sformatf("node %0d: configuration of buffer %0d failed", n, b.number));
    end
  end
  read_back_buffers(n);
  host[n].poc_command(CmdReady);
  host[n].poc_state(state, running);
  if (state != PocReady) begin
    logic [31:0] flags;
    host[n].read_ok(RegErrorFlags, flags);
    fail_now(
        $sformatf(
        "node %0d: POC state %0d after READY, expected READY (error flags %08h)", n, state, flags));
  end
  if (allow_coldstart) host[n].poc_command(CmdAllowColdstart);
  wait_guardian_rate(n);
  host[n].poc_command(CmdRun);
  $display("%t node %0d: running the startup", $realtime, n);
  $fflush;
endtask

// Start the oscillators and release every reset
task automatic power_up();
  osc_start = 1'b1;
  rst_n = '0;
  bg_rst_n = '0;
  #(500.0);
  for (int n = 0; n < nodes; n++) begin
    host[n].reset_signals();
  end
  #(real'(random_below(100)));
  bg_rst_n = node_on;
  #(real'(random_below(100)));
  rst_n = node_on;
  reset_release = $realtime;
  #(200.0);
endtask

// Print the first frames and symbols seen on a channel
function automatic void dump_wire(int ch, int count);
  foreach (wire_frames[ch][i]) begin
    wire_frame_t f;
    if (i >= count) break;
    f = wire_frames[ch][i];
    if (f.is_symbol) begin
      $display("  %s %0t: symbol, low for %0d bits", ch ? "B" : "A", f.start_ns, f.low_bits);
    end else begin
      $display("  %s %0t: frame, low %0d bits, %0d bytes, header %010h", ch ? "B" : "A",
               f.start_ns, f.low_bits, f.bytes.size(), f.header);
      $display("    sync %0d startup %0d null %0d slot %0d cycle %0d length %0d node %0d",
               f.header[39], f.header[38], f.header[37], f.header[35:25], f.header[24:19],
               f.header[18:12], f.header[11:6]);
      $display("    complete %0d coding %0d header CRC %0d frame CRC %0d", f.complete, f.coding_ok,
               f.header_crc_ok, f.frame_crc_ok);
    end
  end
endfunction

// Wait until every node reports normal operation
task automatic wait_all_normal(int max_cycles);
  realtime start;
  start = $realtime;
  forever begin
    bit all;
    all = 1'b1;
    for (int n = 0; n < nodes; n++) if (normal_since[n] < 0) all = 1'b0;
    if (all) break;
    if ($realtime - start > real'(max_cycles) * real'(cycle_ns(0))) begin
      string states;
      states = "";
      for (int n = 0; n < nodes; n++) begin
        logic [31:0] poc;
        logic [31:0] channel;
        logic [31:0] flags;
        logic [31:0] position;
        host[n].read_ok(RegPocStatus, poc);
        host[n].read_ok(RegChannelStatus, channel);
        host[n].read_ok(RegErrorFlags, flags);
        host[n].read_ok(RegCycleStatus, position);
        states = {
          states,
          $sformatf(
              " node %0d POC_STATUS %08h CHANNEL_STATUS %08h ERROR_FLAGS %08h CYCLE_STATUS %08h, txen falls %0d;",
              n,
              poc,
              channel,
              flags,
              position,
              txen_fall[n][0].size()
          )
        };
      end
      states = {
        states,
        $sformatf(" on the wire: %0d on A, %0d on B", wire_frames[0].size(), wire_frames[1].size())
      };
      dump_wire(0, 40);
      fail_now($sformatf("no normal operation within %0d cycles:%s", max_cycles, states));
    end
    #(real'(poll_ns));
  end
  $display("%t all nodes in normal operation, startup took %0.2f ms", $realtime,
           ($realtime - run_start) / 1.0e6);
endtask

// Frames of one slot and cycle on one channel, latest first
function automatic wire_view_t wire_view(int ch, int slot, int cycle, realtime before_ns,
                                         realtime window_ns);
  wire_view_t v;
  v.found = 1'b0;
  for (int i = wire_frames[ch].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    int first;
    int length;
    f = wire_frames[ch][i];
    if (f.start_ns >= before_ns) continue;
    if (f.start_ns < before_ns - window_ns) break;
    if (f.is_symbol || f.bytes.size() < 7 || !f.header_crc_ok) continue;
    if (int'(f.header[35:25]) != slot || int'(f.header[24:19]) != cycle) continue;
    v.found = 1'b1;
    v.start_ns = f.start_ns;
    v.good = f.complete && f.coding_ok && f.frame_crc_ok;
    v.header = f.header;
    first = 7 + (f.header[36] ? 8 : 0);
    length = 2 * int'(f.header[18:12]);
    v.payload = {};
    for (int k = 0; k < length && first + k < f.bytes.size(); k++)
    v.payload.push_back(f.bytes[first+k]);
    break;
  end
  return v;
endfunction

// Longest time from the transmit lock to the frame start
function automatic realtime lookahead_ns(int n, int slot);
  node_cfg_t c;
  c = node_cfg[n];
  return real'(((slot == 1) ? c.nit_len : c.slot_len) + c.action_point + 2) * 1000.0;
endfunction

function automatic bit in_fault_window(realtime from_q[$], realtime to_q[$], realtime from_ns,
                                       realtime to_ns);
  foreach (from_q[i]) if (from_ns <= to_q[i] && to_ns >= from_q[i]) return 1'b1;
  return 1'b0;
endfunction

function automatic bit held_low(int ch, realtime from_ns, realtime to_ns);
  foreach (stuck_from[ch][i]) if (from_ns >= stuck_from[ch][i] && to_ns <= stuck_to[ch][i]) return 1'b1;
  return 1'b0;
endfunction

// Status of a slot on a channel held low: activity, and no frame
function automatic chan_expect_t stuck_status();
  chan_expect_t e;
  e.enabled = 1'b1;
  e.status.valid_frame = 1'b0;
  e.status.syntax_err = 1'b0;
  e.status.content_err = 1'b0;
  e.status.boundary_err = 1'b0;
  e.status.tx_conflict = 1'b0;
  e.status.activity = 1'b1;
  e.syntax_any = 1'b0;
  e.content_any = 1'b0;
  return e;
endfunction

// Read one receive buffer and check it against the model
task automatic read_rx(int n, buffer_t b, int cycle, bit check);
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] value;
  wire_view_t seen[2];
  bit ok;
  host[n].output_transfer(b.number, (b.length + 1) / 2, header, data, ok);
  if (!ok) begin
    error($sformatf("node %0d: output transfer of buffer %0d failed", n, b.number));
    return;
  end
  frames_read[n]++;
  if (!check || unchecked_slot.exists(b.slot_id)) return;
  for (int ch = 0; ch < 2; ch++) begin
    realtime slot_from;
    realtime slot_to;
    seen[ch] = wire_view(ch, b.slot_id, cycle, $realtime, 2.0 * real'(cycle_ns(n)));
    model.injected[ch] = injected_frames[ch].exists(64 * b.slot_id + cycle);

    // A slot inside a held channel shows activity alone, one near a fault edge may show anything
    slot_from = $realtime - real'(cycle_ns(n)) +
        real'((b.slot_id - 1) * node_cfg[n].slot_len) * 1000.0 - 40_000.0;
    slot_to = slot_from + real'(node_cfg[n].slot_len) * 1000.0 + 45_000.0;
    model.dont_care[ch] = in_fault_window(dont_care_from[ch], dont_care_to[ch], slot_from, slot_to);
    model.expect_chan[ch].enabled = 1'b0;
    if (!model.dont_care[ch] && held_low(ch, slot_from, slot_to)) begin
      model.expect_chan[ch] = stuck_status();
      stuck_reads++;
    end
  end
  model.check_receive(n, b.number, cycle, header, data, seen, lookahead_ns(n, b.slot_id));
  if (!rx_checked[n].exists(b.slot_id)) rx_checked[n][b.slot_id] = 0;
  rx_checked[n][b.slot_id]++;
  for (int ch = 0; ch < 2; ch++) begin
    if (injected_frames[ch].exists(64 * b.slot_id + cycle))
      injected_frames[ch].delete(64 * b.slot_id + cycle);
    model.injected[ch] = 1'b0;
    model.dont_care[ch] = 1'b0;
    model.expect_chan[ch].enabled = 1'b0;
  end
  if (check_new_data_reg) begin
    host[n].read_ok(RegNewData + 16'(4 * (b.number / 32)), value);
    if (value[b.number%32])
      error($sformatf(
            "node %0d: NEW_DATA bit of buffer %0d still set after its data was read", n, b.number));
  end
endtask

// Per node service at every cycle start
task automatic on_cycle(int n, int cycle, poc_state_e state);
  cycle_sample_t s;
  logic [31:0] value;
  bit ok;
  bit check;
  realtime latest_normal;

  // Sample the clock corrections of the cycle that ended
  host[n].read_ok(RegSyncStatus, value);
  s.at_ns  = $realtime;
  s.cycle  = cycle;
  s.offset = int'($signed(value[15:0]));
  s.rate   = int'($signed(value[31:16]));
  host[n].read_ok(RegSyncFlags, s.flags);
  s.state = state;
  samples[n].push_back(s);

  // Rewrite the transmit buffers used two cycles ahead
  if (service_write[n]) begin
    foreach (model.buffers[n][i]) begin
      buffer_t b;
      b = model.buffers[n][i];
      if (b.transmit && b.repetition > 0 && class_matches(b, (cycle + 2) % 64)) begin
        write_tx(n, b, 1'b0, 1'b1, ok);
      end
    end
  end

  // Read the receive buffers filled in the cycle that ended
  if (service_read[n]) begin
    latest_normal = 0;
    check = 1'b1;
    for (int m = 0; m < nodes; m++) begin
      if (faulty[m]) continue;
      if (normal_since[m] < 0) check = 1'b0;
      else if (normal_since[m] > latest_normal) latest_normal = normal_since[m];
    end
    if (check && $realtime - latest_normal < 1.3 * real'(cycle_ns(n))) check = 1'b0;
    foreach (model.buffers[n][i]) begin
      buffer_t b;
      b = model.buffers[n][i];
      if (!b.transmit && !b.fifo && b.repetition > 0 && class_matches(b, (cycle + 63) % 64)) begin
        read_rx(n, b, (cycle + 63) % 64, check);
      end
    end
  end
endtask

// Poll the node and run the cycle service at every new cycle
task automatic node_service(int n);
  bit was_reset;
  int last_cycle;
  int cycle;
  int macrotick;
  int segment;
  poc_state_e state;
  bit running;
  int unsigned lost_before;
  last_cycle = -1;
  was_reset = 1'b0;
  while (!service_stop) begin
    #(real'(poll_ns));
    if (crashed[n]) break;
    if (!rst_n[n]) begin
      last_cycle = -1;
      if (!was_reset) model.set_live(n, 1'b0, $realtime, real'(cycle_ns(n)));
      was_reset = 1'b1;
      continue;
    end
    lost_before = host[n].lost;
    host[n].poc_state(state, running, 1'b1);
    if (host[n].lost != lost_before) begin
      last_cycle = -1;
      continue;
    end
    if (state == PocNormalActive && was_reset) begin
      model.set_live(n, 1'b1, $realtime, real'(cycle_ns(n)));
      was_reset = 1'b0;
    end
    if (state == PocNormalActive && normal_since[n] < 0) begin
      normal_since[n] = $realtime;
      model.set_live(n, 1'b1, $realtime, real'(cycle_ns(n)));
      was_reset = 1'b0;
      $display("%t node %0d: normal active", $realtime, n);
    end
    if (state != PocNormalActive && state != PocNormalPassive && state != PocStartup &&
        normal_since[n] >= 0) begin
      if (state == PocHalt && halt_commanded[n])
        $display("%t node %0d: halted by its host", $realtime, n);
      else error($sformatf("node %0d: left normal operation, POC state %0d", n, state));
      normal_since[n] = -1;
    end
    if (!running) begin
      last_cycle = -1;
      continue;
    end
    host[n].cycle_position(cycle, macrotick, segment, 1'b1);
    if (host[n].lost != lost_before) begin
      last_cycle = -1;
      continue;
    end
    if (cycle == last_cycle) continue;
    if (last_cycle >= 0 && cycle != (last_cycle + 1) % 64)
      $display(
          "%t node %0d: warning, cycle %0d follows %0d (service too slow)",
          $realtime,
          n,
          cycle,
          last_cycle
      );
    last_cycle = cycle;
    service_loops++;
    on_cycle(n, cycle, state);
  end
endtask

task automatic start_services();
  service_stop = 1'b0;
  for (int n = 0; n < nodes; n++) begin
    fork
      automatic int node = n;
      node_service(node);
    join_none
  end
endtask

task automatic stop_services();
  service_stop = 1'b1;
  #(real'(3 * poll_ns) + 100_000.0);
endtask

function automatic bit injected(int ch, realtime from_ns, realtime to_ns);
  foreach (inject_from[ch][i])
  if (from_ns <= inject_to[ch][i] && to_ns >= inject_from[ch][i]) return 1'b1;
  return 1'b0;
endfunction

// Check every frame on the wire in a time range against the schedule
function automatic void check_wire(realtime from_ns, realtime to_ns, output int frames);
  frames = 0;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][i]) begin
      wire_frame_t f;
      int slot;
      int cycle;
      int sender;
      int membership;
      frame_plan_t p;
      f = wire_frames[ch][i];
      if (f.start_ns < from_ns || f.start_ns > to_ns) continue;
      if (injected(ch, f.start_ns, f.end_ns)) continue;
      if (f.is_symbol) begin
        error($sformatf(
              "channel %s: symbol of %0d bits at %0t in normal operation",
              ch ? "B" : "A",
              f.low_bits,
              f.start_ns
              ));
        continue;
      end
      if (!(f.complete && f.coding_ok && f.header_crc_ok && f.frame_crc_ok)) begin
        error($sformatf(
              "channel %s: bad frame at %0t (complete %0d coding %0d header CRC %0d frame CRC %0d, %0d bytes)",
              ch ? "B" : "A",
              f.start_ns,
              f.complete,
              f.coding_ok,
              f.header_crc_ok,
              f.frame_crc_ok,
              f.bytes.size()
              ));
        continue;
      end
      frames++;
      slot   = int'(f.header[35:25]);
      cycle  = int'(f.header[24:19]);
      sender = int'(f.header[11:6]) - 1;
      if (sender >= 0 && sender < nodes && checked_apart[sender]) continue;
      if (sender < 0 || sender >= nodes) begin
        error($sformatf(
              "channel %s: frame of unknown node %0d in slot %0d",
              ch ? "B" : "A",
              f.header[11:6],
              slot
              ));
        continue;
      end
      // A crashed node's frames from before its crash were scheduled
      p = model.plan(sender, slot, cycle, ch, crashed[sender] && f.start_ns < crash_at[sender]);
      if (!p.sent) begin
        error($sformatf(
              "channel %s: node %0d sent in slot %0d cycle %0d, not scheduled",
              ch ? "B" : "A",
              sender,
              slot,
              cycle
              ));
        continue;
      end
      // Predict the membership flag from the time the sender entered normal operation
      membership = model.flagged_in(sender, f.start_ns - real'((slot - 1) *
                                    node_cfg[sender].slot_len + node_cfg[sender].action_point) *
                                    1000.0, real'(cycle_ns(sender)));
      if (f.header[39] != p.header.sync || f.header[38] != p.header.startup ||
          f.header[37] != p.header.null_frame ||
          (membership != 2 && f.header[36] != membership[0]) ||
          int'(f.header[18:12]) != p.header.length || f.header[5:0] != 0)
        error($sformatf(
              "channel %s slot %0d cycle %0d: header %010h, expected flags %0d%0d%0d%0d length %0d",
              ch ? "B" : "A",
              slot,
              cycle,
              f.header,
              p.header.sync,
              p.header.startup,
              p.header.null_frame,
              membership,
              p.header.length
              ));
    end
  end
endfunction

// Report the model's coverage of lengths and channels
function automatic void report_model(output int lengths);
  lengths = 0;
  foreach (model.length_seen[i]) if (model.length_seen[i] > 0) lengths++;
  $display(
      "model: %0d frames checked (%0d words), %0d null, %0d distinct lengths, channel A %0d, B %0d",
      model.frames_checked, model.words_checked, model.frames_null, lengths, model.channel_seen[0],
      model.channel_seen[1]);
endfunction

// Drive a frame from the testbench onto the star, optionally inverting one wire bit
task automatic inject_frame(int ch, header_t h, byte unsigned payload[$], int tss_len, real bit_ns,
                            int invert_bit, int stop_after_bits);
  byte unsigned bytes[$];
  bit bits[$];
  realtime start;
  frame_byte_list(h, 64'h0, payload, bytes);
  frame_wire_bits(bytes, tss_len, bits);
  if (invert_bit >= 0 && invert_bit < bits.size()) bits[invert_bit] = !bits[invert_bit];
  start = $realtime;
  inject_from[ch].push_back(start);
  inject_to[ch].push_back(start + real'(bits.size() + 2) * bit_ns + 1000.0);
  foreach (bits[i]) begin
    if (stop_after_bits >= 0 && i >= stop_after_bits) break;
    inject[ch] = bits[i];
    #(start + real'(i + 1) * bit_ns - $realtime);
  end
  inject[ch] = 1'b1;
endtask

// Force a star output for a window
task automatic force_star(int ch, logic [1:0] mode, realtime at_ns, realtime length_ns);
  inject_from[ch].push_back(at_ns);
  inject_to[ch].push_back(at_ns + length_ns);
  fork
    begin
      if (at_ns > $realtime) #(at_ns - $realtime);
      star_force[ch] = mode;
      #(length_ns);
      star_force[ch] = 2'd0;
    end
  join_none
endtask
