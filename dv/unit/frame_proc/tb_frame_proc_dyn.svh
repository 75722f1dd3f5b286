// Dynamic slots and the symbol window of the frame processing testbench

localparam int DynMinislots = 60;
localparam int MinislotClocks = 80;
localparam int MinislotApClocks = 30;

// One dynamic slot of a channel: clocks start to stop, where stop is the next slot's start
typedef struct {
  int id;
  int k;
  int start;
  int stop;
} dslot_t;

bit     dyn_test = 1'b0;
dslot_t dslots[Chans][$];
int     exp_mts[Chans][$];
int     got_mts = 0;
int     dyn_results = 0;
int     dyn_combined = 0;
int     dyn_next[Chans];
int     low_map[Chans][int];
int     low_count[Chans];

// Media access as frame processing sees it. A slot's stop and the next slot's start come on
// the clock of their minislot boundary, and the new slot ID follows one clock later.
function automatic stg_dyn_slot_t dyn_slot_at(input int t, input int ch);
  stg_dyn_slot_t v;
  v = '0;
  if (!dyn_test) return v;
  while (dyn_next[ch] < dslots[ch].size() && dslots[ch][dyn_next[ch]].stop < t) dyn_next[ch]++;
  if (dyn_next[ch] >= dslots[ch].size()) return v;
  if (t == dslots[ch][dyn_next[ch]].stop) begin
    v.stop = 1'b1;
    v.open = 1'b1;
    v.slot_id = SlotW'(dslots[ch][dyn_next[ch]].id);
    if (dyn_next[ch] + 1 < dslots[ch].size() && dslots[ch][dyn_next[ch]+1].start == t)
      v.start = 1'b1;
  end else if (t >= dslots[ch][dyn_next[ch]].start) begin
    v.open = 1'b1;
    v.start = t == dslots[ch][dyn_next[ch]].start;
    v.slot_id = SlotW'(t == dslots[ch][dyn_next[ch]].start && dyn_next[ch] > 0 ?
                       dslots[ch][dyn_next[ch]-1].id : dslots[ch][dyn_next[ch]].id);
  end
  return v;
endfunction

// Minislots a transmission keeps its slot open: up to the end of the minislot after its end
function automatic int dyn_slot_minislots(input int seg, input int first_ms, input int end_clk);
  int ms;
  ms = (end_clk - seg) / MinislotClocks;
  if (ms < first_ms) ms = first_ms;
  return ms + 2 - first_ms;
endfunction

// Place one dynamic slot's traffic on a channel and return its length in minislots
function automatic int plan_dyn_slot(input int ch, input int k, input int seg, input int ms,
                                     input int id, input int pick);
  int cycle = (first_cycle + k) % 64;
  int at = seg + ms * MinislotClocks + MinislotApClocks;
  int len = $urandom_range(6, 0);
  stg_header_t h = make_header(id, cycle, len, other_node());
  stg_frame_err_t err = '0;
  h.sync = 1'b0;
  h.startup = 1'b0;
  h.membership = 1'b0;
  if (pick < 35) return 1;
  if (pick < 70) begin
    place(ch, at, h, -1, err, 24'($urandom()));
  end else if (pick < 76) begin
    h.slot_id = SlotW'(id + 1);
    place(ch, at, h, -1, err, 24'($urandom()));
  end else if (pick < 82) begin
    h.cycle = CycleW'(cycle + 1);
    place(ch, at, h, -1, err, 24'($urandom()));
  end else if (pick < 88) begin
    err.frame_crc = 1'b1;
    place(ch, at, h, -1, err, 24'($urandom()));
  end else if (pick < 92) begin
    place(ch, at, h, -3, err, 24'($urandom()));
  end else if (pick < 96) begin
    place(ch, at, h, $urandom_range(2 * len + 1, 0), err, 24'($urandom()));
  end else begin
    place_other(ch, KindCas, at, 30);
    return dyn_slot_minislots(seg, ms, frames[frames.size()-1].idle_at);
  end
  return dyn_slot_minislots(seg, ms, frames[frames.size()-1].fe);
endfunction

// Slots of both channels in one cycle, in step on both channels now and then
function automatic void plan_dynamic(input int k);
  int seg = run_start + k * cycle_len + slots * slot_len;
  bit twin = $urandom_range(1, 0);
  int ms[Chans];
  int id[Chans];
  for (int ch = 0; ch < Chans; ch++) begin
    ms[ch] = 0;
    id[ch] = slots + 1;
  end
  while (ms[0] < DynMinislots || ms[1] < DynMinislots) begin
    for (int ch = 0; ch < Chans; ch++) begin
      int pick;
      int n;
      if (ms[ch] >= DynMinislots) continue;
      if (twin && ch == 1) continue;
      pick = ms[ch] < DynMinislots - 12 ? $urandom_range(99, 0) : 0;
      n = plan_dyn_slot(ch, k, seg, ms[ch], id[ch], pick);
      if (ms[ch] + n > DynMinislots) n = DynMinislots - ms[ch];
      dslots[ch].push_back('{id[ch], k, seg + ms[ch] * MinislotClocks,
                             seg + (ms[ch] + n) * MinislotClocks});
      if (twin && ch == 0) begin
        // The same traffic on B, so both channels end the slot together
        if (pick >= 35 && pick < 96) begin
          frame_t f = frames[frames.size()-1];
          frame_t g = f;
          g.ch = 1;
          g.pay_base = pay_pool.size();
          for (int i = 0; i < 2 * int'(f.header.length); i++) pay_pool.push_back(8'($urandom()));
          add_frame(g, f.nbytes);
        end else if (pick >= 96) begin
          place_other(1, KindCas, seg + ms[ch] * MinislotClocks + MinislotApClocks, 30);
        end
        dslots[1].push_back('{id[ch], k, seg + ms[ch] * MinislotClocks,
                               seg + (ms[ch] + n) * MinislotClocks});
        ms[1] += n;
        id[1]++;
      end
      ms[ch] += n;
      id[ch]++;
    end
  end

  // A media test symbol in the symbol window now and then
  for (int ch = 0; ch < Chans; ch++) begin
    if ($urandom_range(2, 0) == 0) place_other(ch, KindCas, seg + dyn_len + 100, 30);
  end
endfunction

// Status of one channel in one dynamic slot, from the validity rules
function automatic stg_chan_status_t dyn_status(input int ch, input dslot_t d, output int sf);
  stg_chan_status_t st = '0;
  int cycle = (first_cycle + d.k) % 64;
  sf = -1;
  foreach (frames[i]) begin
    frame_t f = frames[i];
    if (f.ch != ch) continue;
    if (f.tss_start < d.stop && f.idle_at > d.start) st.activity = 1'b1;
    if (f.kind == KindCas || f.kind == KindWus) begin
      if (f.fe >= d.start && f.fe < d.stop) st.syntax_err = 1'b1;
      continue;
    end
    if (f.kind != KindFrame) continue;
    if (f.fe >= d.start && f.fe < d.stop && f.err != '0) st.syntax_err = 1'b1;
    if (f.fs < d.start && f.fe >= d.start) st.boundary_err = 1'b1;
    if (f.fs >= d.start && f.fs < d.stop && f.tss_start <= d.start) st.boundary_err = 1'b1;
    if (f.fs >= d.start && f.fs < d.stop && f.fe >= d.stop) st.boundary_err = 1'b1;
    if (f.fs >= d.start && f.fs < d.stop) begin
      if (sf >= 0) st.content_err = 1'b1;
      else if (f.hv >= 0 && f.hv < d.stop && f.hcrc_ok) sf = i;
    end
  end
  if (sf >= 0) begin
    frame_t f = frames[sf];
    bit match = int'(f.header.slot_id) == d.id && int'(f.header.cycle) == cycle;
    if (!match) st.content_err = 1'b1;
    st.valid_frame = match && f.fe < d.stop && f.err == '0 && f.tss_start > d.start;

    // Transient buffer words of the slot's frame
    begin
      logic [31:0] word = '0;
      int n = 0;
      for (int i = 0; i < f.nbytes; i++) begin
        if (f.hv + ByteClocks * (i + 1) >= d.stop) break;
        word[8*(n%4)+:8] = pay_pool[f.pay_base+i];
        n++;
        if (n % 4 == 0) begin
          exp_tbuf[ch].push_back('{addr: TbufAddrW'(n / 4 - 1), data: word});
          word = '0;
        end
      end
      if (f.fe < d.stop && n % 4 != 0) exp_tbuf[ch].push_back('{addr: TbufAddrW'(n / 4), data: word});
    end
  end
  return st;
endfunction

// Slot results of the dynamic segment of one cycle, in the order their slots end
function automatic void expect_dynamic(input int k);
  int idx[Chans];
  int cycle = (first_cycle + k) % 64;
  for (int ch = 0; ch < Chans; ch++) begin
    idx[ch] = 0;
    while (idx[ch] < dslots[ch].size() && dslots[ch][idx[ch]].k != k) idx[ch]++;
  end
  forever begin
    bit has[Chans];
    int stop_at[Chans];
    stg_chan_status_t st[Chans];
    int sf[Chans];
    bit both;
    for (int ch = 0; ch < Chans; ch++) begin
      has[ch] = idx[ch] < dslots[ch].size() && dslots[ch][idx[ch]].k == k;
      stop_at[ch] = has[ch] ? dslots[ch][idx[ch]].stop : 32'h7fff_ffff;
    end
    if (!has[0] && !has[1]) break;
    both = has[0] && has[1] && stop_at[0] == stop_at[1] &&
        dslots[0][idx[0]].id == dslots[1][idx[1]].id;
    for (int ch = 0; ch < Chans; ch++) begin
      st[ch] = '0;
      sf[ch] = -1;
    end
    if (both || stop_at[0] <= stop_at[1]) st[0] = dyn_status(0, dslots[0][idx[0]], sf[0]);
    if (both || stop_at[1] < stop_at[0]) st[1] = dyn_status(1, dslots[1][idx[1]], sf[1]);
    begin
      stg_slot_result_t r = '0;
      int first = (both || stop_at[0] <= stop_at[1]) ? 0 : 1;
      r.slot_id = SlotW'(dslots[first][idx[first]].id);
      r.cycle = CycleW'(cycle);
      r.status_a = st[0];
      r.status_b = st[1];
      if (st[0].valid_frame || st[1].valid_frame) begin
        int ch = st[0].valid_frame ? 0 : 1;
        r.channel = 1'(ch);
        r.header = frames[sf[ch]].header;
        r.delivered = !frames[sf[ch]].header.null_frame;
        seen["dynamic valid frame"]++;
      end
      if (st[0].content_err || st[1].content_err) seen["dynamic content error"]++;
      if (st[0].syntax_err || st[1].syntax_err) seen["dynamic syntax error"]++;
      exp_results.push_back(r);
      dyn_results++;
      if (both) dyn_combined++;
    end
    if (both || stop_at[0] <= stop_at[1]) idx[0]++;
    if (both || stop_at[1] < stop_at[0]) idx[1]++;
  end
endfunction

// Every symbol of the CAS class that ends in the symbol window is reported
function automatic void expect_mts();
  foreach (frames[i]) begin
    frame_t f = frames[i];
    int rel;
    if (f.kind != KindCas || f.fe < int'(run_start)) continue;
    rel = (f.fe - int'(run_start)) % int'(cycle_len);
    if (f.fe >= int'(run_start + cycles * cycle_len)) continue;
    if (rel >= int'(slots * slot_len + dyn_len) && rel < int'(slots * slot_len + dyn_len + sym_len))
      exp_mts[f.ch].push_back(f.fe);
  end
  for (int ch = 0; ch < Chans; ch++) exp_mts[ch].sort();
endfunction
