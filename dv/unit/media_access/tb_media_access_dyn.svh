// Dynamic segment, shadow and symbol window model of the media access testbench

// One transmission on a channel as the node's own decoder sees it, in clocks
typedef struct {
  int          ch;
  bit          own;
  bit          noise;
  longint      start;
  longint      low_end;
  longint      rise;
  longint      header_at;
  longint      end_at;
  longint      idle_at;
  stg_header_t header;
  bit          header_ok;
  stg_frame_err_t err;
} dyn_tx_t;

// Dynamic transmit buffer of the modelled message handler
typedef struct {
  int slot_id;
  int buffer;
  int length;
  bit on_a;
  bit on_b;
  bit pending;
} dyn_buf_t;

// Slot count of one channel in the reference model
typedef struct {
  int     slot_id;
  int     first_ms;
  longint begin_clk;
  bit     activity;
  longint activity_end;
  bit     ended_activity;
  bit     muted;
  bit     go_expected;
  int     go_ms;
  int     buffer;
  int     length;
} dyn_count_t;

// Event seen on a DUT output or expected by the model
typedef struct {
  longint at;
  int     ch;
  int     kind;
  int     value;
} dyn_evt_rec_t;

localparam int DynDecoderClocks = 20;
localparam int KindSlotStart = 0;
localparam int KindSlotStop = 1;
localparam int KindGo = 2;
localparam int KindDeferred = 3;
localparam int KindMuted = 4;
localparam int KindMts = 5;

bit           dyn_mode;
longint       dyn_buf_rise[int];
longint       dyn_start_seen[NumChannels] = '{-1, -1};
logic   [1:0] dyn_mts_sent_q = 2'b00;
int           dyn_req_expected[NumChannels][$];
int           dyn_req_seen[NumChannels][$];
int unsigned  dyn_noise_pct;
int unsigned  dyn_bad_pct;
int unsigned  dyn_other_pct;
bit           dyn_shadow;
dyn_buf_t     dyn_bufs[$];
dyn_tx_t      dyn_line[NumChannels][$];
dyn_count_t   dyn_count[NumChannels];
dyn_evt_rec_t dyn_expected[$];
dyn_evt_rec_t dyn_seen[$];
int           dyn_segments;
int           dyn_n_go;
int           dyn_n_deferred;
int           dyn_n_muted;
int           dyn_n_other;
int           dyn_n_shadow_go;
int           dyn_n_shadow_quiet;
int           dyn_n_mts;
longint       dyn_ap_clk[$];
longint       dyn_boundary_clk[$];
stg_dec_evt_t dyn_dec[NumChannels];
logic   [1:0] dyn_mts_pending;

// Microticks of the clocks since the segment start, and the reverse
function automatic int dyn_ut_per_mt();
  return int'(ut_per_mt(cfg.rate));
endfunction

function automatic int dyn_cpu();
  return int'(clocks_per_ut(cfg.rate));
endfunction

// Bits of a frame up to the end of the first bit of its closing 0
function automatic int dyn_bits_low_end(int length);
  return int'(cfg.tss_len) + 3 + 10 * (11 + 2 * length);
endfunction

// Latest-transmit check of a frame whose slot begins with minislot m
function automatic bit dyn_fits(int m, int length);
  longint r;
  r = cfg.rate_limit > 32767 ? 32767 : cfg.rate_limit;
  return 8 * longint'(dyn_bits_low_end(length)) + r + 1 <=
      longint'(int'(cfg.minislots) - m - 2) * longint'(cfg.minislot_len) *
      longint'(dyn_ut_per_mt());
endfunction

// Configuration of the dynamic tests: short static slots, many minislots
task automatic dyn_setup();
  static_slots = rand_range(2, 3);
  ap = 2;
  slot_len = 12;
  symbol_len = dyn_mts_pending != 0 ? 2 * ap + (240 + 79) / 80 : 0;
  nit_len = 4;
  cfg = '0;
  cfg.node_id = NodeW'(7);
  cfg.coldstart = 1'b1;
  cfg.sync_node = 1'b1;
  cfg.key_slot = StaticSlotW'(1);
  cfg.rate = stg_rate_e'(rate_sel);
  cfg.tss_len = 4'd5;
  cfg.channels = 2'b11;
  cfg.static_slots = StaticSlotW'(static_slots);
  cfg.static_slot_len = SlotLenW'(slot_len);
  cfg.action_point = 6'(ap);
  cfg.minislots = 11'(rate_sel == 0 ? 60 : 160);
  cfg.minislot_len = 6'(6);
  cfg.minislot_ap = 5'(3);
  cfg.rate_limit = 16'(40);
  cfg.shadow_delay = 8'(dyn_shadow ? 3 * ap * dyn_ut_per_mt() / 8 : 0);
  dyn_len = int'(cfg.minislots) * int'(cfg.minislot_len);
  symbol_len = dyn_mts_pending != 0 ? 2 * ap + (240 + dyn_ut_per_mt() - 1) / dyn_ut_per_mt() : 0;
  cfg.symbol_window = 8'(symbol_len);
  cfg.nit_len = 10'(nit_len);
  cycle_len = static_slots * slot_len + dyn_len + symbol_len + nit_len;
  cfg.cycle_len = MtCycleW'(cycle_len);

  // One buffer per dynamic slot for the first slots, lengths short enough for several frames
  dyn_bufs = {};
  for (int j = 0; j < 10; j++) begin
    dyn_buf_t b;
    b.slot_id = static_slots + 1 + j;
    b.buffer = 20 + j;
    b.length = (j % 3 == 0) ? rand_range(0, 3) : rand_range(4, rate_sel == 0 ? 24 : 12);
    b.on_a = (j % 4) != 3;
    b.on_b = (j % 4) != 2;
    b.pending = 1'b0;
    if (rand_range(0, 99) < 70) dyn_bufs.push_back(b);
  end
  $display("dynamic config: %0d static slots of %0d MT, %0d minislots of %0d MT, action point %0d, symbol %0d, rate %0d, %0d buffers",
           static_slots, slot_len, cfg.minislots, cfg.minislot_len, cfg.minislot_ap, symbol_len,
           rate_sel, dyn_bufs.size());
endtask

// Buffer of a dynamic slot on a channel
function automatic int dyn_find(int slot_id, int ch);
  foreach (dyn_bufs[i]) begin
    if (dyn_bufs[i].slot_id == slot_id && (ch == 0 ? dyn_bufs[i].on_a : dyn_bufs[i].on_b)) return i;
  end
  return -1;
endfunction

// Clock of a macrotick of the running cycle, from the time base state
function automatic longint dyn_mt_clock(int mt);
  return now + longint'(mt - int'(mt_pos)) * longint'(ClocksPerMt) - longint'(mt_div * dyn_cpu());
endfunction

// A transmission as the node's decoder reports it, for its own frame or another sender's
function automatic dyn_tx_t dyn_make_tx(int ch, bit own, longint ap_clk, int length, int slot_id,
                                        bit bad_header, longint rise_clk);
  dyn_tx_t t;
  int cpu;
  cpu = dyn_cpu();
  t.ch = ch;
  t.own = own;
  t.noise = 1'b0;
  t.start = ap_clk + 1 + DynDecoderClocks;
  t.low_end = ap_clk + 1 + longint'(8 * dyn_bits_low_end(length) * cpu) + DynDecoderClocks;
  t.rise = rise_clk + 1 + DynDecoderClocks;
  t.header_at = t.start + longint'(8 * (int'(cfg.tss_len) + 2 + 70) * cpu);
  t.end_at = t.rise + longint'(8 * cpu);
  t.idle_at = t.rise + longint'(88 * cpu);
  t.header = '0;
  t.header.slot_id = SlotW'(slot_id);
  t.header.cycle = CycleW'(cycle_count);
  t.header.length = LengthW'(length);
  t.header.node_id = own ? cfg.node_id : NodeW'(9);
  t.header_ok = !bad_header;
  t.err = '0;
  if (bad_header) t.err.header_crc = 1'b1;
  return t;
endfunction

// Action point clock at or after a clock, from the list of minislot action points
function automatic longint dyn_rise_after(longint low_end_clk);
  foreach (dyn_ap_clk[i]) if (dyn_ap_clk[i] >= low_end_clk) return dyn_ap_clk[i];
  return -1;
endfunction

// Decoder outputs of this clock from the transmissions on a channel
function automatic stg_dec_evt_t dyn_decode(int ch);
  stg_dec_evt_t e;
  bit busy;
  e = '0;
  e.idle = 1'b1;
  foreach (dyn_line[ch][i]) begin
    dyn_tx_t t;
    t = dyn_line[ch][i];
    if (now >= t.start && now < t.idle_at) begin
      e.idle = 1'b0;
      e.active = 1'b1;
    end
    if ((now >= t.start && now < t.start + 8 * dyn_cpu() * int'(cfg.tss_len)) ||
        (!t.noise && now >= t.low_end && now < t.rise))
      e.low = 1'b1;
    if (t.noise) continue;
    if (now == t.start + 8 * dyn_cpu() * (int'(cfg.tss_len) + 2)) begin
      e.frame_start = 1'b1;
      e.tstamp = tb.stamp;
    end
    if (now == t.header_at) begin
      e.header_valid = 1'b1;
      e.header_crc_ok = t.header_ok;
      e.header = t.header;
    end
    if (now == t.end_at) begin
      e.frame_end = 1'b1;
      e.frame_err = t.err;
    end
  end
  return e;
endfunction

// Reference slot counting of one channel at a minislot boundary
task automatic dyn_boundary(int ch, int ms, longint at);
  dyn_count_t c;
  bit ends;
  c = dyn_count[ch];
  if (c.slot_id > 2047) return;
  ends = 1'b0;
  if (ms > c.first_ms) begin
    if (!c.activity) ends = (ms == c.first_ms + 1);
    else if (c.ended_activity) ends = (at >= c.activity_end) && ms >= dyn_ms_of(c.activity_end) + 2;
  end
  if (!ends && ms != 0) return;
  if (ms != 0) begin
    dyn_expected.push_back('{at, ch, KindSlotStop, c.slot_id});
    dyn_release_unsent(ch, c.slot_id);
    c.slot_id++;
  end
  if (c.slot_id > 2047 || ms >= int'(cfg.minislots)) begin
    dyn_count[ch] = c;
    return;
  end
  c.first_ms = ms;
  c.begin_clk = at;
  c.activity = 1'b0;
  c.ended_activity = 1'b0;
  c.go_expected = 1'b0;
  c.buffer = -1;
  dyn_expected.push_back('{at, ch, KindSlotStart, c.slot_id});
  if (c.slot_id < 2047) dyn_req_expected[ch].push_back(c.slot_id + 1);
  begin
    int ti;
    ti = dyn_token(c.slot_id, ch);
    if (ti >= 0 && tokens[ti].desc[ch].hit && tokens[ti].desc[ch].pending && !c.muted &&
        poc.tx_allowed) begin
      c.go_expected = 1'b1;
      c.go_ms = ms;
      c.buffer = tokens[ti].desc[ch].buffer;
      c.length = int'(tokens[ti].desc[ch].length);
    end
  end
  dyn_count[ch] = c;
endtask

// Answered token of a dynamic slot on a channel in this cycle
function automatic int dyn_token(int slot_id, int ch);
  for (int i = tokens.size() - 1; i >= 0; i--) begin
    if (tokens[i].slot == slot_id && tokens[i].cycle == cycle_count && tokens[i].epoch == epoch &&
        tokens[i].dynamic && tokens[i].is_answered && !tokens[i].skip[ch])
      return i;
  end
  return -1;
endfunction

// Minislot that holds a clock of the running segment
function automatic int dyn_ms_of(longint at);
  for (int i = dyn_boundary_clk.size() - 1; i >= 0; i--) if (dyn_boundary_clk[i] <= at) return i;
  return 0;
endfunction

// Follow activity on each channel for the reference count, muting on a bad ending
task automatic dyn_follow(int ch, stg_dec_evt_t e, stg_dec_evt_t previous);
  dyn_count_t c;
  c = dyn_count[ch];
  if (tb.segment != SEG_DYNAMIC) return;
  if (e.low && !c.activity && now >= c.begin_clk) begin
    c.activity = 1'b1;
  end
  if (c.activity && !c.ended_activity) begin
    foreach (dyn_line[ch][i]) begin
      dyn_tx_t t;
      t = dyn_line[ch][i];
      if (t.start < c.begin_clk) continue;
      if (!t.noise && now == t.end_at) begin
        c.ended_activity = 1'b1;
        c.activity_end = now;
        if (!t.header_ok || t.err.coding || t.err.length || int'(t.header.slot_id) != c.slot_id) begin
          if (!c.muted) begin
            dyn_expected.push_back('{now, ch, KindMuted, 0});
            dyn_n_muted++;
          end
          c.muted = 1'b1;
        end
      end
      if (t.noise && now == t.idle_at) begin
        c.ended_activity = 1'b1;
        c.activity_end = now;
        if (!c.muted) begin
          dyn_expected.push_back('{now, ch, KindMuted, 0});
          dyn_n_muted++;
        end
        c.muted = 1'b1;
      end
    end
  end
  dyn_count[ch] = c;
endtask

// Drive the decoder and message handler models and follow the reference for one clock
task automatic dyn_step();
  stg_dec_evt_t previous[NumChannels];
  int mt;
  int dyn_start_mt;

  // Decoders
  for (int ch = 0; ch < NumChannels; ch++) begin
    previous[ch] = dyn_dec[ch];
    dyn_dec[ch] = dyn_decode(ch);
    dyn_follow(ch, dyn_dec[ch], previous[ch]);
  end

  // Minislot boundaries and action points of the running cycle, at their macrotick clocks
  dyn_start_mt = static_slots * slot_len;
  if (tb.running && tb.mtick) begin
    mt = int'(tb.mt_in_cycle);
    if (mt == dyn_start_mt) begin
      dyn_ap_clk = {};
      dyn_boundary_clk = {};
      for (int m = 0; m <= int'(cfg.minislots); m++) begin
        dyn_boundary_clk.push_back(now + longint'(m * int'(cfg.minislot_len) * ClocksPerMt));
        dyn_ap_clk.push_back(now + longint'((m * int'(cfg.minislot_len) + int'(cfg.minislot_ap)) *
                                            ClocksPerMt));
      end
      dyn_buf_rise.delete();
      for (int ch = 0; ch < NumChannels; ch++) begin
        dyn_count[ch].slot_id = static_slots + 1;
        dyn_count[ch].muted = 1'b0;
        dyn_count[ch].first_ms = 0;
      end
    end
    if (tb.segment == SEG_DYNAMIC && (mt - dyn_start_mt) % int'(cfg.minislot_len) == 0) begin
      for (int ch = 0; ch < NumChannels; ch++)
      dyn_boundary(ch, (mt - dyn_start_mt) / int'(cfg.minislot_len), now);
    end
    if (tb.segment == SEG_DYNAMIC &&
        (mt - dyn_start_mt) % int'(cfg.minislot_len) == int'(cfg.minislot_ap)) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (dyn_count[ch].go_expected && dyn_count[ch].go_ms ==
            (mt - dyn_start_mt) / int'(cfg.minislot_len)) begin
          int b;
          b = dyn_count[ch].buffer;

          // Pending at this action point, unless the other channel's frame of the buffer rose before
          if (dyn_count[ch].activity || (dyn_buf_rise.exists(b) && now > dyn_buf_rise[b])) begin
            dyn_count[ch].go_expected = 1'b0;
          end else if (!dyn_fits(dyn_count[ch].go_ms, dyn_count[ch].length)) begin
            dyn_count[ch].go_expected = 1'b0;
            dyn_expected.push_back('{now, ch, KindDeferred, b});
            dyn_n_deferred++;
          end else begin
            dyn_expected.push_back('{now, ch, KindGo, dyn_count[ch].slot_id});
          end
        end
      end
    end
    if (mt == dyn_start_mt + dyn_len) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (dyn_count[ch].slot_id <= 2047)
          dyn_expected.push_back('{now, ch, KindSlotStop, dyn_count[ch].slot_id});
      end
      dyn_segments++;
    end
  end
endtask

// A dynamic match request from the DUT: check it against the channel's count and answer it
task automatic dyn_accept_request();
  token_t t;
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (!match_req.skip[ch]) dyn_req_seen[ch].push_back(int'(match_req.slot_id));
  end
  if (match_req.skip == 2'b11) fail($sformatf("dynamic request for slot %0d skips both channels",
                                              match_req.slot_id));
  if (match_req.cycle != CycleW'(cycle_count))
    fail($sformatf("dynamic request for slot %0d names cycle %0d in cycle %0d", match_req.slot_id,
                   match_req.cycle, cycle_count));
  t.slot = int'(match_req.slot_id);
  t.cycle = cycle_count;
  t.epoch = epoch;
  t.trigger = now;
  t.ap_at = now + 1_000_000;
  t.due = now + longint'(rand_range(5, 30));
  if (t.due <= last_due) t.due = last_due + 1;
  last_due = t.due;
  t.answered = 0;
  t.is_accepted = 1'b1;
  t.is_answered = 1'b0;
  t.late = 1'b0;
  t.dynamic = 1'b1;
  t.at_cas = 1'b0;
  t.skip = match_req.skip;
  for (int ch = 0; ch < NumChannels; ch++) begin
    int b;
    t.desc[ch] = '0;
    t.prepared[ch] = 1'b0;
    t.key_null[ch] = 1'b0;
    t.header[ch] = '0;
    b = dyn_find(t.slot, ch);
    if (b >= 0 && !match_req.skip[ch]) begin
      t.desc[ch].hit = 1'b1;
      t.desc[ch].buffer = BufW'(dyn_bufs[b].buffer);
      t.desc[ch].pending = dyn_bufs[b].pending;
      t.desc[ch].length = LengthW'(dyn_bufs[b].length);
    end
  end
  tokens.push_back(t);
  pending_rsp.push_back(tokens.size() - 1);
  n_requests++;
endtask

// A dynamic frame started by the DUT: header, then the encoder and decoder models
task automatic dyn_on_go(int ch);
  int ti;
  int slot;
  longint rise;
  dyn_tx_t t;
  slot = int'(tx_req[ch].header.slot_id);
  dyn_seen.push_back('{now, ch, KindGo, slot});
  ti = dyn_token(slot, ch);
  if (ti < 0) begin
    fail($sformatf("dynamic frame on ch %0d for slot %0d without an answered request", ch, slot));
    return;
  end
  if (!tx_req[ch].valid || !tx_req[ch].dynamic || tx_req[ch].header.cycle != CycleW'(cycle_count) ||
      tx_req[ch].header.length != tokens[ti].desc[ch].length ||
      tx_req[ch].header.node_id != cfg.node_id || tx_req[ch].header.sync ||
      tx_req[ch].header.startup || tx_req[ch].header.null_frame || tx_req[ch].header.membership ||
      tx_req[ch].buffer != tokens[ti].desc[ch].buffer)
    fail($sformatf("dynamic slot %0d ch %0d: tx_req %0b dynamic %0b header %h buffer %0d", slot, ch,
                   tx_req[ch].valid, tx_req[ch].dynamic, tx_req[ch].header, tx_req[ch].buffer));
  rise = dyn_rise_after(now + 1 + longint'(8 * dyn_bits_low_end(int'(tx_req[ch].header.length)) *
                                          dyn_cpu()));
  if (rise < 0) begin
    fail($sformatf("dynamic slot %0d ch %0d: the frame cannot end in the segment", slot, ch));
    rise = now + 8000;
  end
  enc_left[ch] = int'(rise - now) + 1 + 8 * dyn_cpu();
  if (!dyn_buf_rise.exists(int'(tx_req[ch].buffer)) || dyn_buf_rise[int'(tx_req[ch].buffer)] > rise)
    dyn_buf_rise[int'(tx_req[ch].buffer)] = rise;
  t = dyn_make_tx(ch, 1'b1, now, int'(tx_req[ch].header.length), slot, 1'b0, rise);
  dyn_line[ch].push_back(t);
  foreach (locks[i]) begin
    if (locks[i].token == ti && locks[i].ch == ch) begin
      locks[i].went = 1'b1;
      locks[i].deadline = -1;
    end
  end
  dyn_n_go++;
  n_go++;
endtask

// Another sender's frame, or noise, in a slot where the node does not send
task automatic dyn_other_traffic(int ch);
  dyn_count_t c;
  c = dyn_count[ch];
  if (tb.segment != SEG_DYNAMIC || !tb.mtick) return;
  if (int'(tb.mt_in_cycle) != static_slots * slot_len + c.first_ms * int'(cfg.minislot_len) +
      int'(cfg.minislot_ap))
    return;
  if (c.go_expected || c.activity || c.first_ms >= int'(cfg.minislots) - 8) return;
  if (rand_range(0, 99) < dyn_other_pct) begin
    int length;
    bit bad;
    longint rise;
    length = rand_range(0, 6);
    bad = rand_range(0, 99) < dyn_bad_pct;
    rise = dyn_rise_after(now + 1 + longint'(8 * dyn_bits_low_end(length) * dyn_cpu()));
    if (rise < 0 || dyn_ms_of(rise) + 2 > int'(cfg.minislots)) return;
    dyn_line[ch].push_back(dyn_make_tx(ch, 1'b0, now, length, c.slot_id + (bad && rand_range(0, 1)),
                                       bad && rand_range(0, 1), rise));
    dyn_n_other++;
  end else if (rand_range(0, 99) < dyn_noise_pct) begin
    dyn_tx_t t;
    t = dyn_make_tx(ch, 1'b0, now + 200, 0, 0, 1'b1, now + 200);
    t.noise = 1'b1;
    t.start = now + 200;
    t.idle_at = t.start + 80 + 88 * dyn_cpu();
    t.low_end = t.start + 80;
    t.rise = t.start + 80;
    dyn_line[ch].push_back(t);
  end
endtask

// DUT outputs of the dynamic segment and the symbol window, recorded for the comparison
task automatic dyn_record();
  for (int ch = 0; ch < NumChannels; ch++) begin
    // The slot ID of a new slot is read while the slot is open, one clock after its start
    if (dyn_start_seen[ch] >= 0) begin
      dyn_seen.push_back('{dyn_start_seen[ch], ch, KindSlotStart, int'(dyn_slot[ch].slot_id)});
      dyn_start_seen[ch] = -1;
    end
    if (dyn_slot[ch].start) dyn_start_seen[ch] = now;
    if (dyn_slot[ch].stop) dyn_seen.push_back('{now, ch, KindSlotStop, int'(dyn_slot[ch].slot_id)});
    if (dyn_evt.deferred[ch]) dyn_seen.push_back('{now, ch, KindDeferred, int'(dyn_evt.buffer)});
    if (dyn_evt.muted[ch]) dyn_seen.push_back('{now, ch, KindMuted, 0});
    if (mts_sent[ch] && !dyn_mts_sent_q[ch]) dyn_seen.push_back('{now, ch, KindMts, 0});
    dyn_mts_sent_q[ch] = mts_sent[ch];
  end
  if (minislot_ap) begin
    bit found;
    found = 1'b0;
    foreach (dyn_ap_clk[i]) if (now >= dyn_ap_clk[i] && now <= dyn_ap_clk[i] + 2) found = 1'b1;
    if (!found) fail("minislot_ap_o off a minislot action point");
  end
endtask

// Compare what the DUT did in a segment with the reference, in order per channel and kind
task automatic dyn_compare();
  for (int kind = KindSlotStart; kind <= KindMts; kind++) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      dyn_evt_rec_t want[$];
      dyn_evt_rec_t got[$];
      longint tolerance;
      foreach (dyn_expected[i])
      if (dyn_expected[i].kind == kind && dyn_expected[i].ch == ch) want.push_back(dyn_expected[i]);
      foreach (dyn_seen[i])
      if (dyn_seen[i].kind == kind && dyn_seen[i].ch == ch) got.push_back(dyn_seen[i]);
      tolerance = (kind == KindGo || kind == KindMts) ? 1 :
          (kind == KindSlotStart || kind == KindSlotStop) ? 4 :
          longint'(cfg.minislot_len) * ClocksPerMt;
      for (int i = 0; i < want.size() || i < got.size(); i++) begin
        string name;
        name = kind == KindSlotStart ? "slot start" : kind == KindSlotStop ? "slot stop" :
            kind == KindGo ? "dynamic frame" : kind == KindDeferred ? "deferral" :
            kind == KindMuted ? "mute" : "media test symbol";
        if (i >= got.size()) begin
          fail($sformatf("ch %0d: %s %0d expected at clock %0d, missing", ch, name, want[i].value,
                         want[i].at));
          break;
        end
        if (i >= want.size()) begin
          fail($sformatf("ch %0d: unexpected %s %0d at clock %0d", ch, name, got[i].value,
                         got[i].at));
          break;
        end
        if (got[i].value != want[i].value || got[i].at < want[i].at ||
            got[i].at > want[i].at + tolerance) begin
          fail($sformatf("ch %0d: %s %0d at clock %0d, expected %0d at clock %0d", ch, name,
                         got[i].value, got[i].at, want[i].value, want[i].at));
          break;
        end
      end
    end
  end
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (dyn_req_seen[ch] != dyn_req_expected[ch]) begin
      string a;
      string b;
      a = "";
      b = "";
      foreach (dyn_req_seen[ch][i]) a = {a, $sformatf(" %0d", dyn_req_seen[ch][i])};
      foreach (dyn_req_expected[ch][i]) b = {b, $sformatf(" %0d", dyn_req_expected[ch][i])};
      fail($sformatf("ch %0d: dynamic requests%s, expected%s", ch, a, b));
    end
    dyn_req_seen[ch].delete();
    dyn_req_expected[ch].delete();
    dyn_line[ch].delete();
  end
  dyn_expected.delete();
  dyn_seen.delete();
endtask

// Segment edges: pending bits for the next segment, the first request, and the comparison
task automatic dyn_edges();
  int mt;
  if (!tb.running || !tb.mtick) return;
  mt = int'(tb.mt_in_cycle);

  // The host sets the pending bits in the static segment
  if (mt == 0) begin
    foreach (dyn_bufs[i]) if (rand_range(0, 99) < 70) dyn_bufs[i].pending = 1'b1;
  end
  if (mt == (static_slots - 1) * slot_len) begin
    for (int ch = 0; ch < NumChannels; ch++) dyn_req_expected[ch].push_back(static_slots + 1);
  end

  // Unsent dynamic locks go at the segment end
  if (mt == static_slots * slot_len + dyn_len) begin
    foreach (locks[i]) begin
      if (locks[i].deadline < 0 && !locks[i].went && tokens[locks[i].token].dynamic)
        locks[i].deadline = now + 8;
    end
  end
  // Compare in the NIT, after the symbol window's test symbols
  if (mt == static_slots * slot_len + dyn_len + symbol_len + 2) dyn_compare();
endtask

// Pending bits follow the releases of sent dynamic frames
function automatic void dyn_release(int ch, stg_tx_release_t r);
  if (!r.sent || !r.dynamic) return;
  foreach (dyn_bufs[i]) if (dyn_bufs[i].buffer == int'(r.buffer)) dyn_bufs[i].pending = 1'b0;
endfunction

bit mts_test;

// The MTS goes at the symbol window's action point on every requested channel
task automatic dyn_mts_expect();
  int mt;

  // The host interface clears a request once its symbol has started
  for (int ch = 0; ch < NumChannels; ch++) if (mts_sent[ch] && !tb.mtick) dyn_mts_pending[ch] = 1'b0;
  if (!tb.running || !tb.mtick || !mts_test) return;
  mt = int'(tb.mt_in_cycle);
  if (mt == static_slots * slot_len + dyn_len + ap && symbol_len > 0 &&
      (symbol_len - 2 * ap) * dyn_ut_per_mt() >= 240) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (dyn_mts_pending[ch]) begin
        dyn_expected.push_back('{now, ch, KindMts, 0});
        dyn_n_mts++;
      end
    end
  end
  for (int ch = 0; ch < NumChannels; ch++) if (mts_sent[ch]) dyn_mts_pending[ch] = 1'b0;
endtask

// Decoders of both channels, and a master's frame now and then in a slot the node shadows
task automatic dyn_decoders();
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (tb.running && tb.action_point && dyn_shadow) begin
      int ti;
      ti = find_token(tb.slot, tb.cycle);
      if (ti >= 0 && tokens[ti].desc[ch].shadow && rand_range(0, 1) == 0) begin
        dyn_tx_t t;
        // Keep the master's first low well clear of the shadow's decision clock
        t = dyn_make_tx(ch, 1'b0, now + longint'(rand_range(
                        0, 8 * int'(cfg.shadow_delay) * dyn_cpu() - 60)), 2, int'(tb.slot), 1'b0,
                        now + 2000);
        dyn_line[ch].push_back(t);
      end
    end
    if (tb.running && tb.slot_start) begin
      // Forget the static transmissions that have gone idle
      for (int i = dyn_line[ch].size() - 1; i >= 0; i--)
      if (dyn_line[ch][i].idle_at < now && tb.segment == SEG_STATIC) dyn_line[ch].delete(i);
    end
    if (!dyn_mode) dyn_dec[ch] = dyn_decode(ch);
  end
endtask

// A prepared dynamic frame that never started is released at its slot end
function automatic void dyn_release_unsent(int ch, int slot_id);
  foreach (locks[i]) begin
    if (locks[i].ch == ch && locks[i].deadline < 0 && !locks[i].went &&
        tokens[locks[i].token].dynamic && tokens[locks[i].token].slot == slot_id &&
        tokens[locks[i].token].epoch == epoch)
      locks[i].deadline = now + 8;
  end
endfunction
