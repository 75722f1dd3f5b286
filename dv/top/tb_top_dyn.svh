// Dynamic segment tests

// Predicted dynamic frame with the content its buffer held
typedef struct {
  dyn_frame_t frame;
  byte unsigned payload[$];
} dyn_expect_t;

// Predictions of one cycle, as seen from node 0's cycle start
typedef struct {
  int cycle;
  realtime start_ns;
  dyn_expect_t frames[$];
  dyn_deferred_t deferred[$];
  dyn_slot_rec_t slots[$];
  dyn_disturb_t disturb;
  bit checked;
} dyn_cycle_t;

// Receiver excused on a channel for a time, after a disturbance it saw
typedef struct {
  int node;
  int ch;
  realtime from_ns;
  realtime to_ns;
} dyn_excuse_t;

// How the controller disturbs the checked cycles
typedef enum int {
  DynQuiet,
  DynNoise,
  DynCut
} dyn_mode_e;

localparam logic [15:0] DynStatusReg = 16'h042C;

stg_dv_dyn_model dyn;
int dyn_nodes;
int dyn_pending_pct;
dyn_cycle_t dyn_cycles[$];
dyn_excuse_t dyn_excuses[$];
bit dyn_stop;
bit dyn_running;
int dyn_delivered;
int dyn_empty_checked;
int dyn_status_checked;
int dyn_wire_checked;
int dyn_timing_checked;
int dyn_cut_checked;
int dyn_bursts_empty;
int dyn_bursts_frame;
int dyn_muted_seen;
int dyn_deferred_seen;
int dyn_length_seen[128];
realtime txen_rise[MaxNodes][2][$];

// Record transmit ends at every node's pins
for (genvar n = 0; n < MaxNodes; n++) begin : g_dyn_probe
  for (genvar ch = 0; ch < 2; ch++) begin : g_chan
    always @(posedge txen_n_all[n][ch]) begin
      if (rst_n[n] && !tx_block[n]) txen_rise[n][ch].push_back($realtime);
    end
  end
end

// Dynamic timing of a node configuration
function automatic dyn_timing_t dyn_timing_of(node_cfg_t c);
  dyn_timing_t t;
  t.static_slots = c.static_slots;
  t.minislots = c.minislots;
  t.minislot_len = c.minislot_len;
  t.minislot_ap = c.minislot_ap;
  t.rate = c.rate;
  t.tss_len = c.tss_len;
  t.rate_limit = c.rate_limit;
  return t;
endfunction

// Cluster with a short static segment of key-slot null frames and a dynamic segment
task automatic setup_dynamic(int count, int action_point, int minislot_len, int minislot_ap,
                             int minislots, int static_extra_mt, int tss_len);
  dyn_nodes = count;
  if (nodes != count) fail_now($sformatf("this test needs +nodes=%0d", count));
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, 0, count + 1, 0);
    c.tss_len = tss_len;
    c.action_point = action_point;
    c.static_payload = 0;
    c.static_slots = count + 1;
    c.slot_len = 2 * action_point + frame_mt(0, 1'b1, c.tss_len, rate) + static_extra_mt;
    c.minislots = minislots;
    c.minislot_len = minislot_len;
    c.minislot_ap = minislot_ap;
    c.symbol_window = 0;
    c.cycle_len = c.static_slots * c.slot_len + minislots * minislot_len + c.symbol_window +
        c.nit_len;
    c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
    c.listen_timeout = c.cycle_len * 11 / 10;
    c.noise_timeout = c.cycle_len * 2;
    node_cfg[n] = c;
    model.add_node(c);
  end
endtask

// Add one dynamic transmit buffer to the node's host model and to the dynamic model
function automatic void dyn_add_tx(int owner, int number, int slot_id, int length, bit on_a,
                                   bit on_b, int repetition, int base);
  buffer_t b;
  dyn_buffer_t d;
  b = make_buffer(number, 1'b1, slot_id, base, repetition, on_a, on_b, length);
  b.continuous = number % 2;
  model.add_buffer(owner, b);
  d.node = owner;
  d.number = number;
  d.slot_id = slot_id;
  d.cycle_base = base;
  d.repetition = repetition;
  d.channel_a = on_a;
  d.channel_b = on_b;
  d.length = length;
  dyn.add_buffer(d);
endfunction

// Every node that does not own a dynamic slot gets a receive buffer for it
function automatic void dyn_add_receivers();
  for (int n = 0; n < dyn_nodes; n++) begin
    int number;
    number = 0;
    foreach (model.buffers[n][i]) if (model.buffers[n][i].number >= number)
      number = model.buffers[n][i].number + 1;
    foreach (dyn.buffers[i]) begin
      bit mine;
      bit taken;
      buffer_t b;
      mine  = 1'b0;
      taken = 1'b0;
      foreach (dyn.buffers[k])
      if (dyn.buffers[k].slot_id == dyn.buffers[i].slot_id && dyn.buffers[k].node == n)
        mine = 1'b1;
      foreach (model.buffers[n][k])
      if (!model.buffers[n][k].transmit && model.buffers[n][k].slot_id == dyn.buffers[i].slot_id)
        taken = 1'b1;
      if (mine || taken) continue;
      b = make_buffer(number, 1'b0, dyn.buffers[i].slot_id, 0, 0, 1'b1, 1'b1, 127);
      model.add_buffer(n, b);
      number++;
    end
    if (number > 24) $fatal(1, "node %0d: %0d buffers do not fit the data section", n, number);
  end
endfunction

// Random dynamic buffers: every slot has one owner, lengths from 0 to 127 words
function automatic void dyn_random_buffers(int slots);
  int count[MaxNodes];
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  foreach (count[n]) count[n] = 0;
  for (int j = 0; j < slots; j++) begin
    int owner;
    int length;
    int channels;
    int repetition;
    owner = j % dyn_nodes;
    case (j % 6)
      0: length = 127;
      1: length = 0;
      2: length = 1 + random_below(8);
      default: length = random_below(128);
    endcase
    channels = (j % 4 == 2) ? 1 : (j % 4 == 3) ? 2 : 3;
    repetition = (j < 2) ? 0 : random_below(3);
    dyn_add_tx(owner, count[owner], node_cfg[0].static_slots + 1 + j, length, channels[0],
               channels[1], repetition, random_below(1 << repetition));
    count[owner]++;
  end
  dyn_add_receivers();
endfunction

function automatic void dyn_report_setup();
  foreach (dyn.buffers[i]) begin
    $display("dynamic slot %0d: node %0d buffer %0d, %0d words, channels %0d%0d, every %0d cycles from %0d",
             dyn.buffers[i].slot_id, dyn.buffers[i].node, dyn.buffers[i].number,
             dyn.buffers[i].length, dyn.buffers[i].channel_a, dyn.buffers[i].channel_b,
             1 << dyn.buffers[i].repetition, dyn.buffers[i].cycle_base);
  end
  $display(
      "dynamic: %0d minislots of %0d MT, action point %0d MT, D %0d MT, TSS %0d, static slot %0d MT, cycle %0d MT, rate limit %0d uT",
      node_cfg[0].minislots, node_cfg[0].minislot_len, node_cfg[0].minislot_ap,
      node_cfg[0].action_point, node_cfg[0].tss_len, node_cfg[0].slot_len,
      node_cfg[0].cycle_len, node_cfg[0].rate_limit);
endfunction

// Latest committed content of a buffer
function automatic void latest_payload(int n, int number, output byte unsigned payload[$]);
  stg_dv_content c;
  payload = {};
  if (!model.history.exists(model.key(n, number))) return;
  c = model.history[model.key(n, number)][model.history[model.key(n, number)].size()-1];
  payload = c.payload;
endfunction

function automatic bit dyn_excused(int n, int ch, realtime from_ns, realtime to_ns);
  foreach (dyn_excuses[i]) begin
    if (dyn_excuses[i].node == n && dyn_excuses[i].ch == ch && from_ns <= dyn_excuses[i].to_ns &&
        to_ns >= dyn_excuses[i].from_ns)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Set the pending bit of some dynamic buffers of one node, with new content
task automatic dyn_host_writes(int n, bit all);
  foreach (dyn.buffers[i]) begin
    dyn_buffer_t d;
    buffer_t b;
    bit ok;
    d = dyn.buffers[i];
    if (d.node != n) continue;
    if (!all && dyn.is_pending(n, d.number)) continue;
    if (!all && random_below(100) >= dyn_pending_pct &&
        d.slot_id > node_cfg[0].static_slots + 2)
      continue;
    void'(model.find_buffer(n, d.number, b));
    write_tx(n, b, 1'b0, 1'b1, ok);
    if (ok) dyn.set_pending(n, d.number);
  end
endtask

// Status a channel shows in one dynamic slot result
function automatic chan_status_t dyn_expected_status(dyn_cycle_t pc, dyn_slot_rec_t r, bit excused);
  chan_status_t st;
  node_cfg_t c;
  real slot_from;
  real slot_to;
  st = '{default: 1'b0};
  c = node_cfg[0];
  if (r.frame >= 0) begin
    st.valid_frame = !pc.frames[r.frame].frame.cut && !pc.frames[r.frame].frame.poisoned &&
        !excused;
    st.syntax_err = pc.frames[r.frame].frame.cut || pc.frames[r.frame].frame.poisoned;
  end

  // Activity lasts until the channel is idle, 11 bits after the rising edge
  slot_from = real'(r.start_ms * c.minislot_len);
  slot_to = real'(r.end_ms * c.minislot_len);
  foreach (pc.frames[k]) begin
    real from;
    real to;
    dyn_frame_t f;
    f = pc.frames[k].frame;
    if (f.ch != r.ch) continue;
    from = real'(f.start_ms * c.minislot_len + c.minislot_ap);
    to = real'(f.rise_ms * c.minislot_len + c.minislot_ap) + (11.5 * bit_ns(rate) + 300.0) / 1000.0;
    if (from < slot_to && to > slot_from) st.activity = 1'b1;
  end
  return st;
endfunction

// Read the dynamic receive buffers of one node after a cycle and check what it delivered. Each
// channel's slot with the buffer's ID gives a result, or one result covers both when both end
// on the same minislot. The last result with a valid frame writes the header and data, and the
// last result of all writes the status word.
task automatic dyn_host_reads(int n, dyn_cycle_t pc);
  logic [31:0] value;
  bit muted[2];
  bit deferred[2];
  int last_deferred;
  int last_ms;
  bit last_unique;
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    logic [31:0] header[4];
    logic [31:0] data[$];
    logic [31:0] want[$];
    slot_status_t s;
    rx_header_t h;
    dyn_slot_rec_t rec[2];
    bit has[2];
    bit excused[2];
    int order[$];
    int words;
    int delivered_by;
    int chosen;
    int last;
    bit combined;
    string where;
    bit ok;
    b = model.buffers[n][i];
    if (b.transmit || b.fifo || b.slot_id <= node_cfg[0].static_slots) continue;
    where = $sformatf("node %0d dynamic slot %0d cycle %0d", n, b.slot_id, pc.cycle);
    has = '{1'b0, 1'b0};
    foreach (pc.slots[k]) begin
      if (pc.slots[k].slot_id == b.slot_id) begin
        rec[pc.slots[k].ch] = pc.slots[k];
        has[pc.slots[k].ch] = 1'b1;
      end
    end
    for (int ch = 0; ch < 2; ch++)
    excused[ch] = dyn_excused(n, ch, pc.start_ns, pc.start_ns + real'(cycle_ns(0)));

    // Results in the order their slots end, and the one that delivers last
    combined = has[0] && has[1] && rec[0].end_ms == rec[1].end_ms;
    if (combined) order.push_back(2);
    else if (has[0] && has[1]) begin
      if (rec[0].end_ms < rec[1].end_ms) order = '{0, 1};
      else order = '{1, 0};
    end else if (has[0]) order.push_back(0);
    else if (has[1]) order.push_back(1);
    delivered_by = -1;
    chosen = -1;
    last = order.size() > 0 ? order[order.size()-1] : -1;
    foreach (order[k]) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (order[k] != 2 && order[k] != ch) continue;
        if (rec[ch].frame >= 0 && !pc.frames[rec[ch].frame].frame.cut &&
            !pc.frames[rec[ch].frame].frame.poisoned && !excused[ch]) begin
          delivered_by = k;
          chosen = ch;
          break;
        end
      end
    end
    words = chosen >= 0 ? (pc.frames[rec[chosen].frame].frame.length + 1) / 2 : 0;
    host[n].output_transfer(b.number, words, header, data, ok);
    if (!ok) begin
      error($sformatf("node %0d: output transfer of buffer %0d failed", n, b.number));
      continue;
    end
    s = decode_slot_status(header[3]);
    h = decode_rx_header(header[2]);

    // A cut frame is never valid
    for (int ch = 0; ch < 2; ch++) begin
      if (has[ch] && rec[ch].frame >= 0 && pc.frames[rec[ch].frame].frame.cut) begin
        dyn_cut_checked++;
        if (h.cycle == pc.cycle && h.node_id == node_cfg[pc.frames[rec[ch].frame].frame.sender].node_id &&
            s.new_data && chosen < 0)
          error($sformatf("%s: the frame cut on channel %s was delivered", where, ch ? "B" : "A"));
      end
    end

    // Delivery: header and data of the chosen frame, or nothing
    if (chosen < 0) begin
      bit maybe;
      maybe = (excused[0] && has[0] && rec[0].frame >= 0) || (excused[1] && has[1] && rec[1].frame >= 0);
      if (s.new_data && !maybe)
        error($sformatf("%s: delivered a frame (header %08h) where none was sent whole", where,
                        header[2]));
      if (!s.new_data) dyn_empty_checked++;
    end else if (!s.new_data) begin
      error($sformatf("%s: nothing delivered, node %0d sent a frame on channel %s (status %08h)",
                      where, pc.frames[rec[chosen].frame].frame.sender, chosen ? "B" : "A",
                      header[3]));
    end else begin
      dyn_expect_t e;
      e = pc.frames[rec[chosen].frame];
      if (h.slot_id != b.slot_id || h.cycle != pc.cycle || h.node_id !=
          node_cfg[e.frame.sender].node_id || h.length != e.frame.length || h.sync || h.startup)
        error($sformatf("%s: header %08h, expected node %0d length %0d without sync", where,
                        header[2], node_cfg[e.frame.sender].node_id, e.frame.length));
      pack_words(e.payload, want);
      for (int k = 0; k < want.size(); k++) begin
        if (k >= data.size() || data[k] !== want[k]) begin
          error($sformatf("%s: data word %0d reads %08h, sent %08h", where, k, data[k], want[k]));
          break;
        end
      end
      dyn_delivered++;
    end

    // After a cut the channel's slot edges depend on where the decoder saw the error and on the
    // rest of the stretched low, so only the absence of a valid frame is checked there
    for (int ch = 0; ch < 2; ch++) begin
      if (pc.disturb.cut_slot[ch] >= 0 && b.slot_id >= pc.disturb.cut_slot[ch]) begin
        if (s.cycle == pc.cycle && s.chan[ch].valid_frame)
          error($sformatf("%s: channel %s shows a valid frame after the cut", where,
                          ch ? "B" : "A"));
        excused[ch] = 1'b1;
      end
    end

    // Status word of the last result
    if (last >= 0 && !excused[0] && !excused[1]) begin
      chan_status_t want_st[2];
      int want_channel;
      for (int ch = 0; ch < 2; ch++) begin
        want_st[ch] = '{default: 1'b0};
        if (has[ch] && (last == 2 || last == ch)) want_st[ch] = dyn_expected_status(pc, rec[ch], 1'b0);
      end
      want_channel = want_st[0].valid_frame ? 0 : want_st[1].valid_frame ? 1 : 0;
      if (s.cycle != pc.cycle || s.channel != want_channel ||
          s.chan[0].valid_frame != want_st[0].valid_frame ||
          s.chan[1].valid_frame != want_st[1].valid_frame ||
          s.chan[0].activity != want_st[0].activity || s.chan[1].activity != want_st[1].activity ||
          s.chan[0].content_err || s.chan[1].content_err || s.chan[0].boundary_err ||
          s.chan[1].boundary_err || s.chan[0].tx_conflict || s.chan[1].tx_conflict ||
          s.chan[0].syntax_err != want_st[0].syntax_err ||
          s.chan[1].syntax_err != want_st[1].syntax_err)
        error($sformatf(
              "%s: status word %08h (A %s, B %s, channel %0d), expected A %s, B %s, channel %0d from the %s result",
              where, header[3], chan_status_str(s.chan[0]), chan_status_str(s.chan[1]), s.channel,
              chan_status_str(want_st[0]), chan_status_str(want_st[1]), want_channel,
              last == 2 ? "combined" : last == 0 ? "channel A" : "channel B"));
      dyn_status_checked++;
    end
  end

  // Muted and deferred flags of the cycle
  host[n].read_ok(DynStatusReg, value);
  host[n].write_ok(DynStatusReg, 32'h0000_0303);
  muted = '{1'b0, 1'b0};
  deferred = '{1'b0, 1'b0};
  last_deferred = -1;
  last_ms = -1;
  last_unique = 1'b1;
  for (int ch = 0; ch < 2; ch++) begin
    if (pc.disturb.muted_from[2*n+ch] >= 0) muted[ch] = 1'b1;
    if (pc.disturb.cut_slot[ch] >= 0) begin
      foreach (pc.frames[k]) if (pc.frames[k].frame.cut && pc.frames[k].frame.ch == ch)
        muted[ch] = 1'b1;
    end
  end
  foreach (pc.deferred[k]) begin
    if (pc.deferred[k].sender != n) continue;
    deferred[pc.deferred[k].ch] = 1'b1;
    if (pc.deferred[k].start_ms > last_ms) begin
      last_ms = pc.deferred[k].start_ms;
      last_deferred = pc.deferred[k].buffer;
      last_unique = 1'b1;
    end else if (pc.deferred[k].start_ms == last_ms && pc.deferred[k].buffer != last_deferred) begin
      last_unique = 1'b0;
    end
  end
  for (int ch = 0; ch < 2; ch++) begin
    if (value[8+ch] != muted[ch])
      error($sformatf(
            "node %0d cycle %0d: DYN_STATUS %08h, muted %s expected %0d",
            n,
            pc.cycle,
            value,
            ch ? "B" : "A",
            muted[ch]
            ));
    if (value[ch] != deferred[ch])
      error($sformatf(
            "node %0d cycle %0d: DYN_STATUS %08h, deferred %s expected %0d",
            n,
            pc.cycle,
            value,
            ch ? "B" : "A",
            deferred[ch]
            ));
    if (muted[ch]) dyn_muted_seen++;
    if (deferred[ch]) dyn_deferred_seen++;
  end
  if (last_deferred >= 0 && last_unique && int'(value[22:16]) != last_deferred)
    error($sformatf(
          "node %0d cycle %0d: DYN_STATUS %08h names deferred buffer %0d, expected %0d",
          n,
          pc.cycle,
          value,
          value[22:16],
          last_deferred
          ));
endtask

// Read every dynamic receive buffer and the flags once, unchecked
task automatic dyn_drain(int n);
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    logic [31:0] header[4];
    logic [31:0] data[$];
    bit ok;
    b = model.buffers[n][i];
    if (b.transmit || b.slot_id <= node_cfg[0].static_slots) continue;
    host[n].output_transfer(b.number, 1, header, data, ok);
  end
  host[n].write_ok(DynStatusReg, 32'h0000_0303);
endtask

// Start of the dynamic segment of the running cycle, from node 0's key slot frame
function automatic realtime dyn_segment_start(realtime cycle_start_ns);
  realtime fall;
  if (edge_after(txen_fall[0][0], cycle_start_ns - 5000.0, real'(node_cfg[0].slot_len) * 1000.0,
                 fall))
    return fall - clk_period_ns(0) - real'((node_cfg[0].key_slot - 1) * node_cfg[0].slot_len +
                                          node_cfg[0].action_point) * 1000.0 +
        real'(node_cfg[0].static_slots * node_cfg[0].slot_len) * 1000.0;
  return cycle_start_ns + real'(node_cfg[0].static_slots * node_cfg[0].slot_len) * 1000.0;
endfunction

// Choose a disturbance for a cycle from its undisturbed prediction
function automatic void dyn_pick_disturbance(dyn_mode_e mode, int index, dyn_expect_t frames[$],
                                             output dyn_disturb_t d, output int victim,
                                             output int ch, output int ms, output int slot);
  d = quiet();
  victim = -1;
  ch = index % 2;
  ms = -1;
  slot = -1;
  if (mode == DynCut) begin
    int choices[$];
    foreach (frames[k]) if (frames[k].frame.ch == ch) choices.push_back(k);
    if (choices.size() == 0) return;
    slot = frames[choices[random_below(choices.size())]].frame.slot_id;
    d.cut_slot[ch] = slot;
  end else if (mode == DynNoise) begin
    victim = index % dyn_nodes;
    if ((index / 2) % 2 == 0) begin
      // An empty minislot, two away from any frame on the channel
      int free[$];
      for (int m = 2; m < node_cfg[0].minislots - 2; m++) begin
        bit busy;
        busy = 1'b0;
        foreach (frames[k]) begin
          dyn_frame_t f;
          f = frames[k].frame;
          if (f.ch == ch && m >= f.start_ms - 2 && m <= f.next_ms + 1) busy = 1'b1;
        end
        if (!busy) free.push_back(m);
      end
      if (free.size() == 0) return;
      ms = free[random_below(free.size())];
      d.muted_from[2*victim+ch] = ms;
    end else begin
      // A frame of another node
      int choices[$];
      foreach (frames[k])
      if (frames[k].frame.ch == ch && frames[k].frame.sender != victim && frames[k].frame.length > 2)
        choices.push_back(k);
      if (choices.size() == 0) return;
      slot = frames[choices[random_below(choices.size())]].frame.slot_id;
      foreach (frames[k]) begin
        if (frames[k].frame.ch == ch && frames[k].frame.slot_id == slot) begin
          ms = frames[k].frame.start_ms;
          d.muted_from[2*victim+ch] = frames[k].frame.start_ms + 1;
        end
      end
    end
  end
endfunction

// Apply a disturbance in real time: a 1 us burst on one receiver, or a cut end sequence
task automatic dyn_disturb(dyn_mode_e mode, realtime segment_ns, dyn_expect_t frames[$], int victim,
                           int ch, int ms, int slot, realtime cycle_start_ns);
  real mt_ns;
  real bit_ns;
  mt_ns  = 1000.0;
  bit_ns = bit_ns_of(0);
  if (mode == DynNoise && slot < 0 && ms >= 0) begin
    realtime at;
    at = segment_ns + (real'(ms * node_cfg[0].minislot_len) + 0.3 * real'(node_cfg[0].minislot_len)) *
        mt_ns;
    dyn_excuses.push_back('{victim, ch, at, cycle_start_ns + real'(cycle_ns(0))});
    if (at > $realtime) #(at - $realtime);
    rx_force[victim][ch] = 2'd1;
    #(1000.0);
    rx_force[victim][ch] = 2'd0;
    dyn_bursts_empty++;
    $display("%t noise burst on node %0d channel %s in empty minislot %0d", $realtime, victim,
             ch ? "B" : "A", ms);
  end else if (mode == DynNoise && slot >= 0) begin
    realtime at;
    int length;
    foreach (frames[k]) if (frames[k].frame.ch == ch && frames[k].frame.slot_id == slot)
      length = frames[k].frame.length;
    at = segment_ns + (real'(ms * node_cfg[0].minislot_len + node_cfg[0].minislot_ap) * mt_ns) +
        0.4 * real'(frame_bits(length, 1'b0, node_cfg[0].tss_len)) * bit_ns;
    dyn_excuses.push_back('{victim, ch, at - 20_000.0, cycle_start_ns + real'(cycle_ns(0))});
    if (at > $realtime) #(at - $realtime);
    rx_force[victim][ch] = 2'd1;
    #(1000.0);
    rx_force[victim][ch] = 2'd0;
    dyn_bursts_frame++;
    $display("%t noise burst on node %0d channel %s on the frame of slot %0d", $realtime, victim,
             ch ? "B" : "A", slot);
  end else if (mode == DynCut && slot >= 0) begin
    realtime edge_ns;
    int length;
    int ms_start;
    foreach (frames[k]) begin
      if (frames[k].frame.ch == ch && frames[k].frame.slot_id == slot) begin
        length = frames[k].frame.length;
        ms_start = frames[k].frame.start_ms;
      end
    end
    if (segment_ns + real'(ms_start * node_cfg[0].minislot_len) * mt_ns > $realtime)
      #(segment_ns + real'(ms_start * node_cfg[0].minislot_len) * mt_ns - $realtime);
    wait_byte_start(ch, edge_ns);
    force_star(ch, 2'd2, edge_ns + (10.0 * real'(frame_bytes(length, 1'b0)) - 1.0 + 0.05) * bit_ns,
               2.0 * bit_ns);
    $display("%t end sequence of dynamic slot %0d cut on channel %s", $realtime, slot,
             ch ? "B" : "A");
  end
endtask

// Every cycle: set up the transmit buffers, predict the dynamic segment, disturb it, then check
// the deliveries of the cycle before
task automatic dyn_controller(dyn_mode_e mode);
  int last_cycle;
  int index;
  bit first;
  dyn_cycle_t previous;
  bit have_previous;
  last_cycle = -1;
  first = 1'b1;
  have_previous = 1'b0;
  index = 0;
  dyn_running = 1'b1;
  while (!dyn_stop) begin
    int cycle;
    int macrotick;
    int segment;
    int victim;
    int ch;
    int ms;
    int slot;
    dyn_cycle_t pc;
    dyn_frame_t frames[$];
    dyn_deferred_t deferred[$];
    dyn_slot_rec_t slot_recs[$];
    dyn_expect_t plain[$];
    realtime segment_ns;
    #(real'(poll_ns) / 3.0);
    host[0].cycle_position(cycle, macrotick, segment);
    if (cycle == last_cycle || segment != 0) continue;
    if (last_cycle >= 0 && cycle != (last_cycle + 1) % 64)
      error($sformatf("dynamic service missed a cycle: %0d follows %0d", cycle, last_cycle));
    last_cycle = cycle;
    pc.cycle = cycle;
    pc.start_ns = $realtime - real'(macrotick) * 1000.0;
    pc.checked = !first;
    pc.frames = {};

    // Host writes for this cycle, all done inside the static segment
    for (int n = 0; n < dyn_nodes; n++) begin
      fork
        automatic int node = n;
        dyn_host_writes(node, first);
      join_none
    end
    wait fork;
    host[0].cycle_position(cycle, macrotick, segment);
    if (segment != 0 || cycle != pc.cycle ||
        macrotick >= (node_cfg[0].static_slots - 1) * node_cfg[0].slot_len - 2)
      fail_now($sformatf(
               "host writes for cycle %0d ran into the last static slot, lengthen the slots",
               pc.cycle));

    // Predict both channels, then pick and predict a disturbance
    pc.disturb = quiet();
    dyn.predict(pc.cycle, pc.disturb, frames, deferred, slot_recs);
    foreach (frames[k]) begin
      dyn_expect_t e;
      e.frame = frames[k];
      latest_payload(frames[k].sender, frames[k].buffer, e.payload);
      plain.push_back(e);
    end
    victim = -1;
    slot = -1;
    ms = -1;
    ch = 0;
    if (mode != DynQuiet && !first) begin
      dyn_pick_disturbance(mode, index, plain, pc.disturb, victim, ch, ms, slot);
      dyn.predict(pc.cycle, pc.disturb, frames, deferred, slot_recs);
      index++;
    end
    foreach (frames[k]) begin
      dyn_expect_t e;
      e.frame = frames[k];
      latest_payload(frames[k].sender, frames[k].buffer, e.payload);
      pc.frames.push_back(e);
    end
    pc.deferred = deferred;
    pc.slots = slot_recs;
    dyn.mark_sent(frames);
    dyn_cycles.push_back(pc);
    segment_ns = dyn_segment_start(pc.start_ns);

    // Deliveries of the cycle before, during this static segment
    if (have_previous && previous.checked) begin
      for (int n = 0; n < dyn_nodes; n++) begin
        fork
          automatic int node = n;
          dyn_host_reads(node, previous);
        join_none
      end
      wait fork;
    end else if (have_previous) begin
      for (int n = 0; n < dyn_nodes; n++) begin
        fork
          automatic int node = n;
          dyn_drain(node);
        join_none
      end
      wait fork;
    end
    if (have_previous && $realtime > segment_ns)
      error($sformatf("reading the deliveries of cycle %0d ran into the next dynamic segment",
                      previous.cycle));
    if (mode != DynQuiet && !first) dyn_disturb(mode, segment_ns, pc.frames, victim, ch, ms, slot,
                                                pc.start_ns);
    previous = pc;
    have_previous = 1'b1;
    first = 1'b0;
    if (dyn_cycles.size() % 4 == 0) begin
      $display(
          "%t dynamic cycle %0d: %0d frames predicted, %0d deliveries and %0d empty slots checked, %0d errors",
          $realtime, dyn_cycles.size(), dyn.frames_predicted, dyn_delivered, dyn_empty_checked,
          errors + model.errors);
      $fflush;
    end
  end
  dyn_running = 1'b0;
endtask

function automatic real abs_real(real x);
  return x < 0.0 ? -x : x;
endfunction

// Transmit edge of a node at or before a time, within a window
function automatic bit edge_before(realtime edges[$], realtime at, realtime window,
                                   output realtime found);
  for (int i = edges.size() - 1; i >= 0; i--) begin
    if (edges[i] > at) continue;
    if (edges[i] < at - window) return 1'b0;
    found = edges[i];
    return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit edge_after(realtime edges[$], realtime at, realtime window,
                                  output realtime found);
  foreach (edges[i]) begin
    if (edges[i] < at) continue;
    if (edges[i] > at + window) return 1'b0;
    found = edges[i];
    return 1'b1;
  end
  return 1'b0;
endfunction

// Action point of a node's key slot in a cycle, from its own transmit enable on channel A
function automatic bit key_anchor(int n, int cycle, realtime near_ns, output realtime at);
  for (int i = wire_frames[0].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.start_ns > near_ns + 2.0 * real'(cycle_ns(0))) continue;
    if (f.start_ns < near_ns - 2.0 * real'(cycle_ns(0))) break;
    if (f.is_symbol || !f.header_crc_ok || f.bytes.size() < 7) continue;
    if (int'(f.header[35:25]) != node_cfg[n].key_slot ||
        int'(f.header[11:6]) != node_cfg[n].node_id || int'(f.header[24:19]) != cycle)
      continue;
    if (!edge_before(txen_fall[n][0], f.start_ns, 3000.0, at)) return 1'b0;
    at = at - clk_period_ns(n);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Macrotick length of a node, from the rate correction it had in use at a time
function automatic real macrotick_ns(int n, realtime at);
  int rate_correction;
  real ut_ns;
  rate_correction = 0;
  foreach (samples[n][i]) if (samples[n][i].at_ns < at) rate_correction = samples[n][i].rate;
  ut_ns = real'(clocks_per_ut(rate)) * clk_period_ns(n);
  return ut_ns * real'(node_cfg[n].cycle_len * ut_per_mt(rate) + rate_correction) /
      real'(node_cfg[n].cycle_len);
endfunction

// Macrotick of the cycle at a time, from the sender's key slot action point
function automatic real macrotick_at(int n, realtime anchor, realtime mt_ns, realtime at);
  node_cfg_t c;
  c = node_cfg[n];
  return (at - anchor) / mt_ns + real'((c.key_slot - 1) * c.slot_len + c.action_point);
endfunction

// Check one dynamic frame on the wire against its prediction, and its timing at the sender
task automatic dyn_check_wire_frame(dyn_cycle_t pc, dyn_expect_t e, wire_frame_t f);
  string where;
  realtime fall;
  realtime rise;
  realtime anchor;
  realtime mt_ns;
  real start_mt;
  real rise_mt;
  real want_start;
  real want_rise;
  int n;
  node_cfg_t c;
  n = e.frame.sender;
  c = node_cfg[n];
  where = $sformatf("channel %s cycle %0d dynamic slot %0d", e.frame.ch ? "B" : "A", pc.cycle,
                    e.frame.slot_id);
  if (int'(f.header[11:6]) != c.node_id || int'(f.header[18:12]) != e.frame.length ||
      f.header[39:36] != 4'b0000 || f.header[5:0] != 0)
    error($sformatf(
          "%s: header %010h, expected node %0d length %0d and no flags",
          where,
          f.header,
          c.node_id,
          e.frame.length
          ));
  if (!f.frame_crc_ok || f.bytes.size() != frame_bytes(e.frame.length, 1'b0))
    error($sformatf("%s: frame CRC %0d with %0d bytes", where, f.frame_crc_ok, f.bytes.size()));
  for (int k = 0; k < e.payload.size(); k++) begin
    if (7 + k >= f.bytes.size() || f.bytes[7+k] != e.payload[k]) begin
      error($sformatf("%s: payload byte %0d differs from the committed content", where, k));
      break;
    end
  end
  dyn_wire_checked++;
  dyn_length_seen[e.frame.length]++;

  // Start and rising edge at the sender's minislot action points
  if (!edge_before(txen_fall[n][e.frame.ch], f.start_ns, 3000.0, fall)) begin
    error($sformatf("%s: no transmit enable of node %0d before the frame", where, n));
    return;
  end
  if (!edge_after(txen_rise[n][e.frame.ch], f.end_ns - 2000.0, 2.0e6, rise)) begin
    error($sformatf("%s: no end of transmit enable of node %0d", where, n));
    return;
  end
  if (!key_anchor(n, pc.cycle, f.start_ns, anchor)) begin
    error($sformatf("%s: no key slot frame of node %0d in the cycle", where, n));
    return;
  end
  mt_ns = macrotick_ns(n, anchor);
  start_mt = macrotick_at(n, anchor, mt_ns, fall - clk_period_ns(n));
  rise_mt = macrotick_at(n, anchor, mt_ns, rise - clk_period_ns(n) - bit_ns_of(n));
  want_start = real'(c.static_slots * c.slot_len + e.frame.start_ms * c.minislot_len +
                     c.minislot_ap);
  want_rise = real'(c.static_slots * c.slot_len + e.frame.rise_ms * c.minislot_len +
                    c.minislot_ap);
  if (abs_real(start_mt - want_start) > 0.1)
    error($sformatf(
          "%s: node %0d started at macrotick %0.2f, expected %0.0f (action point of minislot %0d)",
          where,
          n,
          start_mt,
          want_start,
          e.frame.start_ms
          ));
  if (abs_real(rise_mt - want_rise) > 0.1)
    error($sformatf(
          "%s: node %0d ended its closing 0 at macrotick %0.2f, expected %0.0f (action point of minislot %0d)",
          where,
          n,
          rise_mt,
          want_rise,
          e.frame.rise_ms
          ));
  dyn_timing_checked++;
endtask

// Match the dynamic frames on the wire of every checked cycle with the predictions
task automatic dyn_check_wire();
  foreach (dyn_cycles[i]) begin
    dyn_cycle_t pc;
    realtime from_ns;
    realtime to_ns;
    pc = dyn_cycles[i];
    if (!pc.checked || i + 1 >= dyn_cycles.size()) continue;
    from_ns = pc.start_ns;
    to_ns = dyn_cycles[i+1].start_ns;
    for (int ch = 0; ch < 2; ch++) begin
      dyn_expect_t want[$];
      wire_frame_t seen[$];
      foreach (pc.frames[k])
      if (pc.frames[k].frame.ch == ch && !pc.frames[k].frame.cut) want.push_back(pc.frames[k]);
      foreach (wire_frames[ch][k]) begin
        wire_frame_t f;
        f = wire_frames[ch][k];
        if (f.start_ns < from_ns || f.start_ns >= to_ns) continue;
        if (injected(ch, f.start_ns, f.end_ns)) continue;
        if (f.is_symbol) begin
          error($sformatf("channel %s: symbol of %0d bits at %0t", ch ? "B" : "A", f.low_bits,
                          f.start_ns));
          continue;
        end
        if (f.bytes.size() < 7 || !f.header_crc_ok) begin
          error($sformatf("channel %s: frame without a good header at %0t", ch ? "B" : "A",
                          f.start_ns));
          continue;
        end
        if (int'(f.header[35:25]) <= node_cfg[0].static_slots) continue;
        seen.push_back(f);
      end
      for (int k = 0; k < want.size() || k < seen.size(); k++) begin
        if (k >= seen.size()) begin
          error($sformatf(
                "channel %s cycle %0d: dynamic slot %0d of node %0d (minislot %0d) is missing on the wire",
                ch ? "B" : "A",
                pc.cycle,
                want[k].frame.slot_id,
                want[k].frame.sender,
                want[k].frame.start_ms
                ));
        end else if (k >= want.size()) begin
          error($sformatf(
                "channel %s cycle %0d: unexpected dynamic frame of node %0d slot %0d at %0t",
                ch ? "B" : "A",
                pc.cycle,
                int'(seen[k].header[11:6]) - 1,
                seen[k].header[35:25],
                seen[k].start_ns
                ));
        end else if (int'(seen[k].header[35:25]) != want[k].frame.slot_id ||
                     int'(seen[k].header[24:19]) != pc.cycle) begin
          error($sformatf(
                "channel %s cycle %0d: dynamic frame %0d names slot %0d cycle %0d, expected slot %0d of node %0d",
                ch ? "B" : "A",
                pc.cycle,
                k,
                seen[k].header[35:25],
                seen[k].header[24:19],
                want[k].frame.slot_id,
                want[k].frame.sender
                ));
        end else begin
          dyn_check_wire_frame(pc, want[k], seen[k]);
        end
      end
    end
  end
endtask

// Wait until the nodes of a dynamic test are in normal operation
task automatic wait_dyn_normal(int max_cycles);
  realtime start;
  start = $realtime;
  forever begin
    bit all;
    all = 1'b1;
    for (int n = 0; n < dyn_nodes; n++) if (normal_since[n] < 0) all = 1'b0;
    if (all) break;
    if ($realtime - start > real'(max_cycles) * real'(cycle_ns(0))) begin
      for (int n = 0; n < dyn_nodes; n++) begin
        logic [31:0] poc;
        logic [31:0] flags;
        host[n].read_ok(RegPocStatus, poc);
        host[n].read_ok(RegErrorFlags, flags);
        $display("node %0d: POC_STATUS %08h ERROR_FLAGS %08h", n, poc, flags);
      end
      fail_now($sformatf("no normal operation within %0d cycles", max_cycles));
    end
    #(real'(poll_ns));
  end
  $display("%t all nodes in normal operation, startup took %0.2f ms", $realtime,
           ($realtime - run_start) / 1.0e6);
endtask

// Start the cluster for a dynamic test and wait for normal operation
task automatic dyn_start(bit powered = 1'b0);
  dyn_report_setup();
  if (!powered) power_up();
  for (int n = 0; n < nodes; n++) begin
    service_write[n] = 1'b0;
    service_read[n] = 1'b0;
    if (n >= dyn_nodes) tx_block[n] = 1'b1;
  end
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
  start_services();
  wait_dyn_normal(40);
endtask

// Run the controller for some checked cycles, then check the wire
task automatic dyn_run(int cycles, dyn_mode_e mode);
  dyn_stop = 1'b0;
  check_drivers = 1'b1;
  fork
    dyn_controller(mode);
  join_none
  while (dyn_cycles.size() < cycles + 3) #(real'(cycle_ns(0)) / 4.0);
  dyn_stop = 1'b1;
  wait (!dyn_running);
  stop_services();
  dyn_check_wire();

  // Check that no match answer came after its action point
  for (int n = 0; n < dyn_nodes; n++) begin
    logic [31:0] flags;
    host[n].read_ok(RegErrorFlags, flags);
    if (flags[6]) error($sformatf("node %0d: transmit-lock-late flag ERROR_FLAGS[6] set", n));
  end
  $display(
      "dynamic: %0d frames predicted, %0d on the wire checked (%0d with timing), %0d deliveries, %0d empty slots, %0d status words, %0d cut frames checked, %0d deferred",
      dyn.frames_predicted, dyn_wire_checked, dyn_timing_checked, dyn_delivered,
      dyn_empty_checked, dyn_status_checked, dyn_cut_checked, dyn.frames_deferred);
endtask

// Random dynamic traffic at one rate, payloads from 0 to 254 bytes
task automatic test_dyn_random();
  int cycles;
  int lengths;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 8;
  dyn_pending_pct = 60;
  setup_dynamic(3, 4, 8, 4, (rate == 0) ? 125 : (rate == 1) ? 170 : 190, 40, 5);
  dyn_random_buffers(12);
  watchdog_cycles = longint'(cycles + 40) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();
  dyn_run(cycles, DynQuiet);
  lengths = 0;
  foreach (dyn_length_seen[i]) if (dyn_length_seen[i] > 0) lengths++;
  $display("dynamic: %0d distinct payload lengths on the wire", lengths);
  if (dyn_delivered < 2 * cycles)
    error($sformatf("only %0d dynamic deliveries checked", dyn_delivered));
  if (dyn_timing_checked < 2 * cycles) error("too few dynamic frames had their timing checked");
  if (dyn_length_seen[0] == 0 || dyn_length_seen[127] == 0)
    error("dynamic payloads of 0 and 254 bytes were not both sent");
endtask

// Frames whose unstretched end falls on a minislot boundary, on an action point and just after
// one, sent by nodes at opposite clock extremes
task automatic test_dyn_sr4();
  int cycles;
  int tss;
  int lengths[3][$];
  int ml_ut;
  int slot;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 8;
  dyn_pending_pct = 100;

  // Find a TSS length that gives payloads of all three kinds
  for (tss = 3; tss <= 15; tss++) begin
    foreach (lengths[k]) lengths[k] = {};
    ml_ut = 8 * ut_per_mt(rate);
    for (int p = 1; p < 128; p++) begin
      int low_end;
      low_end = 8 * (tss + 3 + 10 * (11 + 2 * p));
      if ((low_end + 4 * ut_per_mt(rate)) % ml_ut == 0) lengths[0].push_back(p);
      if (low_end % ml_ut == 0) lengths[1].push_back(p);
      if (low_end % ml_ut > 0 && low_end % ml_ut <= 2 * ut_per_mt(rate)) lengths[2].push_back(p);
    end
    if (lengths[0].size() > 1 && lengths[1].size() > 1 && lengths[2].size() > 0) break;
  end
  if (tss > 15) fail_now("no TSS length gives frames ending on a minislot boundary");
  $display("TSS %0d bits: %0d lengths end on a minislot boundary, %0d on an action point",
           tss, lengths[0].size(), lengths[1].size());
  setup_dynamic(3, 4, 8, 4, (rate == 0) ? 110 : (rate == 1) ? 200 : 380, 40, tss);

  // Opposite clock extremes on the two coldstart senders, and the third in the middle
  clk_ppb[0] = 1_500_000;
  clk_ppb[1] = -1_500_000;
  clk_ppb[2] = 0;
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  slot = node_cfg[0].static_slots + 1;
  for (int j = 0; j < 9; j++) begin
    int kind;
    int length;
    kind = j % 3;
    length = lengths[kind][(j / 3) % lengths[kind].size()];
    if (length > 60) length = lengths[kind][0];
    dyn_add_tx(j % 3, j / 3, slot + j, length, 1'b1, 1'b1, 0, 0);
  end
  dyn_add_receivers();
  watchdog_cycles = longint'(cycles + 60) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();

  // Let the rate correction settle before the checked cycles
  #(6.0 * real'(cycle_ns(0)));
  dyn_run(cycles, DynQuiet);
  if (dyn_delivered < 6 * cycles)
    error($sformatf("only %0d dynamic deliveries checked", dyn_delivered));
  if (dyn_timing_checked < 9 * cycles) error("too few dynamic frames had their timing checked");
endtask

// Noise bursts on one receiver in empty minislots and on frames of other nodes
task automatic test_dyn_noise();
  int cycles;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 8;
  dyn_pending_pct = 100;
  setup_dynamic(3, 4, 8, 4, 130, 40, 5);
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  for (int j = 0; j < 12; j++) begin
    int length;
    length = (j % 4 == 0) ? 30 + 7 * j : 4 + 3 * j;
    if (length > 127) length = 127;
    dyn_add_tx(j % 3, j / 3, node_cfg[0].static_slots + 1 + 2 * j, length, 1'b1, 1'b1, 0, 0);
  end
  dyn_add_receivers();
  watchdog_cycles = longint'(cycles + 40) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();
  dyn_run(cycles, DynNoise);
  $display("noise: %0d bursts in empty minislots, %0d on frames, %0d muted flags seen",
           dyn_bursts_empty, dyn_bursts_frame, dyn_muted_seen);
  if (dyn_bursts_empty == 0 || dyn_bursts_frame == 0)
    error("bursts in empty minislots and on frames were not both applied");
  if (dyn_delivered < 2 * cycles)
    error($sformatf("only %0d dynamic deliveries checked", dyn_delivered));
endtask

// A frame cut before its end sequence in every checked cycle
task automatic test_dyn_cut();
  int cycles;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 8;
  dyn_pending_pct = 100;
  setup_dynamic(3, 4, 8, 4, 110, 40, 5);
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  for (int j = 0; j < 9; j++) begin
    int length;
    length = 6 + 9 * j;
    dyn_add_tx(j % 3, j / 3, node_cfg[0].static_slots + 1 + j, length, 1'b1, j % 3 != 2, 0, 0);
  end
  dyn_add_receivers();
  watchdog_cycles = longint'(cycles + 40) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();
  dyn_run(cycles, DynCut);
  if (dyn_cut_checked < cycles) error($sformatf("only %0d cut frames checked", dyn_cut_checked));
endtask

// The latest-transmit check at its limit: +margin=0 sends, +margin=1 defers
task automatic test_dyn_latest();
  int cycles;
  int margin;
  int start_ms;
  int length;
  int bits;
  int rhs;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 6;
  if (!$value$plusargs("margin=%d", margin)) margin = 0;
  dyn_pending_pct = 100;
  start_ms = 3;
  length = 20;
  setup_dynamic(3, 4, 8, 4, 12, 40, 5);

  // Rate limit that makes the check hold exactly, or fail by one microtick
  bits = 5 + 3 + 10 * (11 + 2 * length);
  rhs = (node_cfg[0].minislots - start_ms - 2) * node_cfg[0].minislot_len * ut_per_mt(rate);
  for (int n = 0; n < nodes; n++) node_cfg[n].rate_limit = rhs - 8 * bits - 1 + margin;
  model.cfg = {};
  for (int n = 0; n < nodes; n++) model.add_node(node_cfg[n]);
  $display("latest transmit: frame of %0d bits from minislot %0d, %0d uT available, rate limit %0d",
           bits, start_ms, rhs, node_cfg[0].rate_limit);
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  dyn_add_tx(1, 0, node_cfg[0].static_slots + 1 + start_ms, length, 1'b1, 1'b1, 0, 0);
  dyn_add_receivers();
  watchdog_cycles = longint'(cycles + 40) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();
  dyn_run(cycles, DynQuiet);
  if (margin == 0 && dyn_wire_checked < 2 * cycles)
    error("the frame at the latest-transmit limit was not sent");
  if (margin > 0 && dyn_deferred_seen < cycles)
    error("the frame one microtick past the limit was not reported deferred");
endtask

// Dynamic look-ahead near its bound: minislots of 2 MT with D of 1 MT, mostly empty dynamic
// slots, dense noise bursts that put the slot counts of the two channels apart, and a host
// transfer on every node that keeps the RAM port and a buffer lock busy. A late answer trips the
// message handler's latency assertion or sets the transmit-lock-late flag. The hosts rewrite their
// dynamic buffers in every static segment, and the dynamic model predicts each segment from the
// bursts that were placed in it, since a burst mutes its victim on that channel.
task automatic test_dyn_lookahead();
  int cycles;
  int bursts_per_cycle;
  int bursts;
  int last_cycle;
  int spare_number;
  int rewrites;
  int skipped;
  bit first;
  buffer_t spare[MaxNodes];
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 12;
  if (!$value$plusargs("bursts=%d", bursts_per_cycle)) bursts_per_cycle = 12;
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
  hammer_rewrites = 0;
  for (int n = 0; n < dyn_nodes; n++) begin
    fork
      automatic int node = n;
      hammer_buffer(node, spare[node]);
    join_none
  end

  // One unchecked cycle, the checked cycles, and one that closes the last checked one
  bursts = 0;
  skipped = 0;
  last_cycle = -1;
  rewrites = 0;
  first = 1'b1;
  while (dyn_cycles.size() < cycles + 2) begin
    int cycle;
    int macrotick;
    int segment;
    int minislots[$];
    realtime segment_ns;
    dyn_cycle_t pc;
    dyn_disturb_t disturb;
    dyn_frame_t frames[$];
    dyn_deferred_t deferred[$];
    dyn_slot_rec_t slot_recs[$];
    minislots = {};
    #(real'(poll_ns) / 3.0);
    host[0].cycle_position(cycle, macrotick, segment);
    if (cycle == last_cycle || segment != 0) continue;
    if (last_cycle >= 0 && cycle != (last_cycle + 1) % 64)
      error($sformatf("dynamic look-ahead missed a cycle: %0d follows %0d", cycle, last_cycle));
    last_cycle = cycle;
    pc.cycle = cycle;
    pc.start_ns = $realtime - real'(macrotick) * 1000.0;
    pc.checked = !first;
    pc.frames = {};

    // Rewrite every dynamic buffer with its pending bit, before slot N asks for slot N + 1
    foreach (dyn.buffers[i]) begin
      buffer_t b;
      void'(model.find_buffer(dyn.buffers[i].node, dyn.buffers[i].number, b));
      hammer_queue[dyn.buffers[i].node].push_back(b);
      rewrites++;
    end
    wait (hammer_rewrites == rewrites);
    host[0].cycle_position(cycle, macrotick, segment);
    if (segment != 0 || cycle != pc.cycle ||
        macrotick >= (node_cfg[0].static_slots - 1) * node_cfg[0].slot_len - 2)
      fail_now($sformatf(
               "dynamic rewrites for cycle %0d ran into the last static slot, lengthen the slots",
               pc.cycle));
    foreach (dyn.buffers[i]) dyn.set_pending(dyn.buffers[i].node, dyn.buffers[i].number);

    // Place the bursts at random minislots, each muting its victim's channel from there on
    disturb = quiet();
    segment_ns = dyn_segment_start(pc.start_ns);
    for (int k = 0; k < bursts_per_cycle; k++) minislots.push_back(1 + random_below(118));
    minislots.sort();
    foreach (minislots[k]) begin
      realtime at;
      int victim;
      int ch;
      int predicted;
      int held;
      bit ambiguous;
      victim = random_below(dyn_nodes);
      ch = random_below(2);
      at = segment_ns + (real'(minislots[k] * node_cfg[0].minislot_len) + 0.3) * 1000.0;
      if (at <= $realtime) continue;

      // Skip a burst that could merge into a frame's TSS or touch only its last bits, its end
      // sequence or the idle after it. There the victim may see a good frame, or a frame CRC
      // error alone, and need not mute, so the prediction would not be certain.
      predicted = dyn.frames_predicted;
      held = dyn.frames_deferred;
      dyn.predict(pc.cycle, disturb, frames, deferred, slot_recs);
      dyn.frames_predicted = predicted;
      dyn.frames_deferred = held;
      ambiguous = 1'b0;
      foreach (frames[f]) begin
        if (frames[f].ch != ch) continue;
        if (minislots[k] >= frames[f].start_ms - 1 && minislots[k] <= frames[f].start_ms)
          ambiguous = 1'b1;
        if (minislots[k] >= frames[f].rise_ms - 1 && minislots[k] <= frames[f].rise_ms + 1)
          ambiguous = 1'b1;
      end
      if (ambiguous) begin
        skipped++;
        continue;
      end
      #(at - $realtime);
      rx_force[victim][ch] = 2'd1;
      #(1000.0);
      rx_force[victim][ch] = 2'd0;
      if (disturb.muted_from[2*victim+ch] < 0) disturb.muted_from[2*victim+ch] = minislots[k];
      bursts++;
    end

    // Predict the segment from the bursts it got
    pc.disturb = disturb;
    dyn.predict(pc.cycle, disturb, frames, deferred, slot_recs);
    foreach (frames[k]) begin
      dyn_expect_t e;
      e.frame = frames[k];
      latest_payload(frames[k].sender, frames[k].buffer, e.payload);
      pc.frames.push_back(e);
    end
    pc.deferred = deferred;
    pc.slots = slot_recs;
    dyn.mark_sent(frames);
    dyn_cycles.push_back(pc);
    first = 1'b0;
    if (dyn_cycles.size() % 4 == 0) begin
      $display("%t dynamic look-ahead cycle %0d: %0d bursts, %0d frames predicted, %0d host transfers",
               $realtime, dyn_cycles.size(), bursts, dyn.frames_predicted, hammer_transfers);
      $fflush;
    end
  end
  hammer_stop = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  stop_services();

  // Every predicted dynamic frame went out whole, no answer was late and every node stayed in
  // normal operation
  dyn_check_wire();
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
      "dynamic look-ahead: %0d bursts in %0d cycles (%0d skipped next to a frame start or end), %0d dynamic frames predicted, %0d checked on the wire (%0d with timing), %0d host transfers, %0d of them rewrites",
      bursts, cycles, skipped, dyn.frames_predicted, dyn_wire_checked, dyn_timing_checked,
      hammer_transfers, hammer_rewrites);
  if (dyn_wire_checked < 2 * cycles)
    error($sformatf("only %0d dynamic frames checked on the wire", dyn_wire_checked));
  if (hammer_transfers < 2 * cycles)
    error($sformatf("only %0d host transfers, the RAM port was rarely busy", hammer_transfers));
endtask

// A legal configuration in which node 1 sends a dynamic frame from the first minislot on channel
// A alone, so that channel B ends empty dynamic slots while node 0 receives the frame on A. Node
// 0 (node ID 39, key slot 6) has a receive buffer for every dynamic slot ID. ERROR_FLAGS[6] to
// [9] must never be set. The flags are sticky, so the first check also covers the startup.

int dyn_flag_checks;
bit dyn_flag_stop;
int dyn_skew_base_ps[2];
int dyn_skew_step_ps;
int dyn_skew_span_ps;

// Line from node 1 to node 0 whose delay matches node 0's delay compensation
function automatic int dyn_matched_skew_ps(int ch, int comp);
  int line_ps;
  line_ps = int'((12.5 * real'(comp) - 12.5) * 1000.0);
  return line_ps - tx_fall_ps[1][ch] - star_delay_ps[ch] - rx_fall_ps[0][ch];
endfunction

// Read the flags of both nodes once a cycle in the symbol window or NIT, clear any of 6 to 9
// that rose, and move the line from node 1 to node 0 by one step while no frame is on it
task automatic dyn_watch_flags();
  int step;
  int last_cycle;
  step = 0;
  last_cycle = -1;
  while (!dyn_flag_stop) begin
    int cycle;
    int macrotick;
    int segment;
    host[0].cycle_position(cycle, macrotick, segment);
    if (segment < 2 || cycle == last_cycle) begin
      #(2000.0);
      continue;
    end
    last_cycle = cycle;
    if (dyn_skew_step_ps > 0) begin
      step++;
      for (int ch = 0; ch < 2; ch++)
        star_skew_ps[ch][0] = dyn_skew_base_ps[ch] + (step * dyn_skew_step_ps) % dyn_skew_span_ps;
    end
    for (int n = 0; n < nodes; n++) begin
      logic [31:0] flags;
      host[n].read_ok(RegErrorFlags, flags);
      dyn_flag_checks++;
      if (flags[9:6] == 0) continue;
      error($sformatf("node %0d: ERROR_FLAGS %08h by the end of cycle %0d (%s%s%s%s), line skew %0d ps",
                      n, flags, cycle, flags[6] ? "tx_lock_late " : "",
                      flags[7] ? "fetch_underrun_a " : "", flags[8] ? "fetch_underrun_b " : "",
                      flags[9] ? "transient_overrun" : "", star_skew_ps[0][0]));
      host[n].write_ok(RegErrorFlags, flags & 32'h0000_03C0);
    end
  end
endtask

task automatic test_dyn_one_channel();
  int cycles;
  int lengths[4] = '{6, 11, 16, 21};
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 12;
  if (!$value$plusargs("skew_step_ps=%d", dyn_skew_step_ps)) dyn_skew_step_ps = 0;
  if (!$value$plusargs("skew_span_ps=%d", dyn_skew_span_ps)) dyn_skew_span_ps = 1_000_000;
  if (nodes != 2) fail_now("this test needs +nodes=2");
  if (rate != 0) fail_now("this test runs at 10 Mbit/s");
  dyn_nodes = 2;
  dyn_pending_pct = 100;

  // Lengthen the line from node 1 to node 0 to what node 0's delay compensation gives
  for (int ch = 0; ch < 2; ch++) begin
    star_skew_input[ch] = 1;
    dyn_skew_base_ps[ch] = dyn_matched_skew_ps(ch, ch == 0 ? 57 : 44);
    star_skew_ps[ch][0] = dyn_skew_base_ps[ch];
  end
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, 0, 6, 0);
    c.node_id = n == 0 ? 39 : 12;
    c.key_slot = n == 0 ? 6 : 1;
    c.tss_len = 12;
    c.action_point = 2;
    c.static_payload = 0;
    c.slot_len = 33;
    c.minislots = 14;
    c.minislot_len = 5;
    c.minislot_ap = 2;
    c.symbol_window = 8;
    c.nit_len = 10;
    c.cycle_len = c.static_slots * c.slot_len + c.minislots * c.minislot_len + c.symbol_window +
        c.nit_len;
    c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
    if (c.offset_limit > rule3_offset_limit(c)) c.offset_limit = rule3_offset_limit(c);
    c.listen_timeout = c.cycle_len * 11 / 10;
    c.noise_timeout = c.cycle_len * 2;
    node_cfg[n] = c;
    model.add_node(c);
  end
  if (node_cfg[0].cycle_len != 286 || node_cfg[0].delay_comp_a != 57 ||
      node_cfg[0].delay_comp_b != 44)
    fail_now($sformatf("cycle of %0d MT and delay compensation %0d and %0d, 286, 57 and 44 planned",
                       node_cfg[0].cycle_len, node_cfg[0].delay_comp_a, node_cfg[0].delay_comp_b));
  $display("dyn_one_channel: line from node 1 to node 0 lengthened by %0d and %0d ps, moved by %0d ps a cycle within %0d ps",
           dyn_skew_base_ps[0], dyn_skew_base_ps[1], dyn_skew_step_ps, dyn_skew_span_ps);

  // One frame in the first dynamic slot on channel A, its length changing with the cycle
  dyn = new(dyn_timing_of(node_cfg[0]), dyn_nodes);
  foreach (lengths[k]) dyn_add_tx(1, k, node_cfg[0].static_slots + 1, lengths[k], 1'b1, 1'b0, 2, k);
  for (int j = 0; j < node_cfg[0].minislots; j++)
    model.add_buffer(0, make_buffer(j, 1'b0, node_cfg[0].static_slots + 1 + j, 0, 0, 1'b1, 1'b1,
                                    24));
  watchdog_cycles = longint'(cycles + 60) * longint'(node_cfg[0].cycle_len) * 80;
  dyn_start();

  // Watch the flags from normal operation on
  dyn_flag_checks = 0;
  dyn_flag_stop = 1'b0;
  fork
    dyn_watch_flags();
  join_none
  dyn_run(cycles, DynQuiet);
  dyn_flag_stop = 1'b1;
  #(real'(cycle_ns(0)) + 1000.0);
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] flags;
    host[n].read_ok(RegErrorFlags, flags);
    if (flags[9:6] != 0) error($sformatf("node %0d: ERROR_FLAGS %08h at the end", n, flags));
  end
  $display("dyn_one_channel: %0d flag checks, %0d dynamic deliveries, %0d empty slots checked",
           dyn_flag_checks, dyn_delivered, dyn_empty_checked);
  if (dyn_flag_checks < 2 * cycles) error($sformatf("only %0d flag checks", dyn_flag_checks));
  if (dyn_delivered < cycles) error($sformatf("only %0d dynamic deliveries checked", dyn_delivered));
endtask
