// Clock synchronization checks

typedef struct {
  realtime tx_ns[2];
  longint unsigned tx_clk[2];
  bit seen[2];
} slot_tx_t;

// Tolerances in microticks. A time stamp is exact to 1 uT and an action point falls on a whole
// microtick, and the model places the local action point between the node's own frames.
localparam real OffsetTolerance = 1.5;
localparam real RateTolerance = 2.5;

// Transmit starts per absolute cycle and slot, from the wire and the pins
slot_tx_t cycle_tx[int][int];
int cycle_number[int];
int sync_cycles;
real precision_max_ns;
real offset_diff_max;
real rate_diff_max;
real applied_diff_max;

function automatic real magnitude(real x);
  return x < 0 ? -x : x;
endfunction

function automatic real clk_period_ns(int n);
  return 12.5 / (1.0 + real'(clk_ppb[n]) * 1.0e-9);
endfunction

function automatic real ut_ns_of(int n);
  return clk_period_ns(n) * real'(clocks_per_ut(rate));
endfunction

// Find a node's transmit start just before a frame reached the star output
function automatic bit find_tx(int n, int ch, realtime star_ns, output realtime at,
                               output longint unsigned clocks);
  for (int i = txen_fall[n][ch].size() - 1; i >= 0; i--) begin
    if (txen_fall[n][ch][i] > star_ns) continue;
    if (star_ns - txen_fall[n][ch][i] > 2000.0 * real'(1 << rate)) return 1'b0;
    at = txen_fall[n][ch][i];
    clocks = txen_fall_clk[n][ch][i];
    return 1'b1;
  end
  return 1'b0;
endfunction

// Number the cycles seen on the wire in time order, so the count may wrap
task automatic collect_transmissions(realtime from_ns, realtime to_ns);
  int index[2];
  int abs_cycle;
  int last_cycle;
  cycle_tx.delete();
  cycle_number.delete();
  index[0]   = 0;
  index[1]   = 0;
  abs_cycle  = 0;
  last_cycle = -1;
  forever begin
    int ch;
    wire_frame_t f;
    int slot;
    int cycle;
    int sender;
    realtime at;
    longint unsigned clocks;

    // Merge both channels in time order
    ch = -1;
    for (int c = 0; c < 2; c++) begin
      while (index[c] < wire_frames[c].size() && wire_frames[c][index[c]].start_ns < from_ns)
      index[c]++;
      if (index[c] < wire_frames[c].size() && wire_frames[c][index[c]].start_ns <= to_ns)
        if (ch < 0 || wire_frames[c][index[c]].start_ns < wire_frames[ch][index[ch]].start_ns)
          ch = c;
    end
    if (ch < 0) break;
    f = wire_frames[ch][index[ch]];
    index[ch]++;
    if (f.is_symbol || !f.header_crc_ok || f.bytes.size() < 7) continue;
    slot   = int'(f.header[35:25]);
    cycle  = int'(f.header[24:19]);
    sender = int'(f.header[11:6]) - 1;
    if (sender < 0 || sender >= nodes) continue;
    if (last_cycle >= 0 && cycle != last_cycle) abs_cycle += (cycle - last_cycle + 64) % 64;
    last_cycle = cycle;
    cycle_number[abs_cycle] = cycle;
    if (!find_tx(sender, ch, f.start_ns, at, clocks)) begin
      error($sformatf(
            "frame of node %0d slot %0d cycle %0d has no transmit start at its pins",
            sender,
            slot,
            cycle
            ));
      continue;
    end
    if (!cycle_tx[abs_cycle].exists(slot)) begin
      slot_tx_t t;
      t.seen[0] = 1'b0;
      t.seen[1] = 1'b0;
      cycle_tx[abs_cycle][slot] = t;
    end
    cycle_tx[abs_cycle][slot].tx_ns[ch]  = at;
    cycle_tx[abs_cycle][slot].tx_clk[ch] = clocks;
    cycle_tx[abs_cycle][slot].seen[ch]   = 1'b1;
  end
endtask

function automatic bit tx_time(int abs_cycle, int slot, output realtime at,
                               output longint unsigned clocks);
  if (!cycle_tx.exists(abs_cycle) || !cycle_tx[abs_cycle].exists(slot)) return 1'b0;
  for (int ch = 0; ch < 2; ch++) begin
    if (cycle_tx[abs_cycle][slot].seen[ch]) begin
      at = cycle_tx[abs_cycle][slot].tx_ns[ch];
      clocks = cycle_tx[abs_cycle][slot].tx_clk[ch];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Action point of a node in a slot, from its own transmissions in the same cycle
function automatic bit action_point(int n, int abs_cycle, int slot, output realtime at);
  int first;
  int second;
  realtime t1;
  realtime t2;
  longint unsigned c1;
  longint unsigned c2;
  first  = node_cfg[n].key_slot;
  second = first + nodes;
  if (!tx_time(abs_cycle, first, t1, c1) || !tx_time(abs_cycle, second, t2, c2)) return 1'b0;

  // The encoder starts one clock after the action point
  t1 -= clk_period_ns(n);
  t2 -= clk_period_ns(n);
  at = t1 + (t2 - t1) * real'(slot - first) / real'(second - first);
  return 1'b1;
endfunction

// Deviation that node n measures for the sync frame of node j, smaller of both channels
function automatic bit model_deviation(int n, int j, int abs_cycle, output real deviation);
  realtime local_ap;
  int slot;
  bit any;
  slot = node_cfg[j].key_slot;
  if (!action_point(n, abs_cycle, slot, local_ap)) return 1'b0;
  any = 1'b0;
  for (int ch = 0; ch < 2; ch++) begin
    real arrival;
    real d;
    if (!cycle_tx[abs_cycle][slot].seen[ch]) continue;
    arrival = cycle_tx[abs_cycle][slot].tx_ns[ch] +
        real'(8 * (node_cfg[j].tss_len + 3)) * ut_ns_of(j) + line_delay_ns(j, n, ch);
    d = (arrival - local_ap) / ut_ns_of(n) - real'(8 * (node_cfg[n].tss_len + 3)) -
        real'(ch ? node_cfg[n].delay_comp_b : node_cfg[n].delay_comp_a);
    if (!any || d < deviation) deviation = d;
    any = 1'b1;
  end
  return any;
endfunction

// Correction sample read at the start of the cycle after abs_cycle
function automatic bit sample_after(int n, int abs_cycle, output cycle_sample_t s);
  realtime start;
  realtime unused;
  longint unsigned clocks;
  if (!tx_time(abs_cycle, node_cfg[n].key_slot, start, clocks)) return 1'b0;
  foreach (samples[n][i]) begin
    if (samples[n][i].at_ns < start) continue;
    if (samples[n][i].at_ns > start + 2.0 * real'(cycle_ns(n))) break;
    if (samples[n][i].cycle == (cycle_number[abs_cycle] + 1) % 64) begin
      s = samples[n][i];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Compare corrections, their application and the precision with the model
task automatic check_sync(int first_abs, int last_abs);
  int compared;
  sync_cycles = 0;
  precision_max_ns = 0;
  offset_diff_max = 0;
  rate_diff_max = 0;
  applied_diff_max = 0;
  compared = 0;
  for (int c = first_abs; c <= last_abs; c++) begin
    realtime ap0;
    realtime ap1;
    if (!cycle_number.exists(c)) continue;

    // Precision between the nodes' slot 1 action points
    if (action_point(0, c, 1, ap0) && action_point(1, c, 1, ap1)) begin
      real diff;
      diff = ap0 > ap1 ? ap0 - ap1 : ap1 - ap0;
      if (diff > precision_max_ns) precision_max_ns = diff;
      if (diff > 1000.0)
        error($sformatf("cycle %0d: cycle starts %0.1f ns apart", cycle_number[c], diff));
      sync_cycles++;
    end

    for (int n = 0; n < nodes; n++) begin
      int j;
      real deviation;
      real deviation_even;
      cycle_sample_t now_sample;
      cycle_sample_t before_sample;
      cycle_sample_t start_sample;
      realtime t0;
      realtime t1;
      longint unsigned k0;
      longint unsigned k1;
      j = (n + 1) % nodes;
      if (!model_deviation(n, j, c, deviation)) continue;
      if (!sample_after(n, c, now_sample)) continue;
      compared++;

      // Offset is the midpoint of the own reading 0 and one other reading
      if (magnitude(real'(now_sample.offset) - deviation / 2.0) > offset_diff_max)
        offset_diff_max = magnitude(real'(now_sample.offset) - deviation / 2.0);
      if (magnitude(real'(now_sample.offset) - deviation / 2.0) > OffsetTolerance)
        error($sformatf(
              "node %0d cycle %0d: offset correction %0d uT, model %0.2f",
              n,
              cycle_number[c],
              now_sample.offset,
              deviation / 2.0
              ));
      if (now_sample.flags[3:0] != 4'd2 || !now_sample.flags[4] || now_sample.flags[7:5] != 0)
        error($sformatf(
              "node %0d cycle %0d: SYNC_FLAGS %02h, expected 2 readings with the few flag",
              n,
              cycle_number[c],
              now_sample.flags[7:0]
              ));

      // Rate moves at the end of an odd cycle by half the pair's rate reading
      if (cycle_number[c] % 2 == 1 && model_deviation(
              n, j, c - 1, deviation_even
          ) && sample_after(
              n, c - 1, before_sample
          )) begin
        real reading;
        real step;
        reading = deviation - deviation_even + real'($rtoi(deviation_even / 2.0));
        step = real'(now_sample.rate - before_sample.rate);
        if (now_sample.flags[7] == 1'b0) begin
          if (magnitude(step - reading / 2.0) > rate_diff_max)
            rate_diff_max = magnitude(step - reading / 2.0);
          if (magnitude(step - reading / 2.0) > RateTolerance)
            error($sformatf(
                  "node %0d cycle %0d: rate correction moved by %0d uT, model %0.2f",
                  n,
                  cycle_number[c],
                  now_sample.rate - before_sample.rate,
                  reading / 2.0
                  ));
        end
      end else if (cycle_number[c] % 2 == 0 && sample_after(n, c - 1, before_sample)) begin
        if (now_sample.rate != before_sample.rate)
          error($sformatf(
                "node %0d cycle %0d: rate correction changed in an even cycle", n, cycle_number[c]
                ));
      end

      // Length of this cycle in own microticks: nominal, rate in force and offset
      if (sample_after(
              n, c - 1, start_sample
          ) && tx_time(
              c, node_cfg[n].key_slot, t0, k0
          ) && tx_time(
              c + 1, node_cfg[n].key_slot, t1, k1
          )) begin
        real measured;
        real expected;
        measured = real'(k1 - k0) / real'(clocks_per_ut(rate));
        // The action point moves with a rate change by its share of the cycle
        expected = real'(node_cfg[n].cycle_len * ut_per_mt(rate) + start_sample.rate +
                         now_sample.offset) + real'(now_sample.rate - start_sample.rate) *
            real'((node_cfg[n].key_slot - 1) * node_cfg[n].slot_len + node_cfg[n].action_point) /
            real'(node_cfg[n].cycle_len);
        if (magnitude(measured - expected) > applied_diff_max)
          applied_diff_max = magnitude(measured - expected);
        if (magnitude(measured - expected) > 2.0)
          error($sformatf(
                "node %0d cycle %0d: cycle took %0.1f uT, expected %0.1f (rate %0d, offset %0d)",
                n,
                cycle_number[c],
                measured,
                expected,
                start_sample.rate,
                now_sample.offset
                ));
      end
    end
  end
  $display(
      "sync: %0d cycles, %0d node cycles compared, precision %0.1f ns, offset within %0.2f uT, rate step within %0.2f uT, cycle length within %0.2f uT of the corrections",
      sync_cycles, compared, precision_max_ns, offset_diff_max, rate_diff_max, applied_diff_max);
  if (compared < 2 * (last_abs - first_abs))
    error($sformatf("only %0d node cycles could be compared", compared));
endtask

// Final rate corrections against the oscillator offsets
task automatic check_rate_learned();
  real mean;
  mean = 0;
  for (int n = 0; n < nodes; n++) mean += (1.0 + real'(clk_ppb[n]) * 1.0e-9) / real'(nodes);
  for (int n = 0; n < nodes; n++) begin
    real expected;
    int  rate_now;
    expected = real'(node_cfg[n].cycle_len * ut_per_mt(rate)) *
        ((1.0 + real'(clk_ppb[n]) * 1.0e-9) / mean - 1.0);
    rate_now = samples[n][samples[n].size()-1].rate;
    $display("node %0d: rate correction %0d uT per cycle, oscillator offset calls for %0.1f", n,
             rate_now, expected);
    if (magnitude(real'(rate_now) - expected) > 4.0)
      error($sformatf(
            "node %0d: rate correction %0d uT, expected %0.1f from the oscillators",
            n,
            rate_now,
            expected
            ));
  end
endtask

task automatic run_sync_test(int cycles, int settle_cycles, output int first_abs,
                             output int last_abs);
  realtime normal_at;
  int frames;
  int lengths;
  setup_schedule(8, 4);
  watchdog_cycles = longint'(cycles + 80) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b1, 1'b1);
  wait_all_normal(60);
  check_drivers = 1'b1;
  normal_at = $realtime;
  for (int c = 0; c < cycles; c++) begin
    #(real'(cycle_ns(0)));
    if (c % 20 == 19) begin
      $display("%t cycle %0d of %0d in normal operation, %0d frames checked, %0d errors",
               $realtime, c + 1, cycles, model.frames_checked, errors + model.errors);
      $fflush;
    end
  end
  stop_services();
  check_wire(normal_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);

  // Number the cycles from the start and skip the settling ones
  collect_transmissions(run_start, $realtime);
  first_abs = -1;
  last_abs  = -1;
  foreach (cycle_number[c]) begin
    realtime at;
    longint unsigned clocks;
    if (tx_time(c, 1, at, clocks) && at > normal_at && first_abs < 0) first_abs = c + settle_cycles;
    last_abs = c - 2;
  end
  if (first_abs < 0 || last_abs <= first_abs) fail_now("too few cycles on the wire to check");
  $display("checking cycles %0d to %0d of %0d seen on the wire", first_abs, last_abs,
           cycle_number.size());
  check_sync(first_abs, last_abs);
endtask

task automatic test_drift();
  int cycles;
  int first_abs;
  int last_abs;
  int ppm;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 1500;
  clk_ppb[0] = ppm * 1000;
  clk_ppb[1] = -ppm * 1000;
  bg_ppb[0] = -ppm * 1000;
  bg_ppb[1] = ppm * 1000;
  jitter_ps[0] = 40;
  jitter_ps[1] = 40;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 60;
  run_sync_test(cycles, 6, first_abs, last_abs);
  check_rate_learned();
endtask

task automatic test_wrap();
  int cycles;
  int first_abs;
  int last_abs;
  int ppm;
  bit wrapped;
  if (!$value$plusargs("ppm=%d", ppm)) ppm = 500;
  clk_ppb[0] = ppm * 1000;
  clk_ppb[1] = -ppm * 1000;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 72;
  run_sync_test(cycles, 4, first_abs, last_abs);

  // The checked range must hold a wrap with a rate correction in force
  wrapped = 1'b0;
  for (int c = first_abs; c < last_abs; c++) begin
    cycle_sample_t s;
    if (cycle_number.exists(c) && cycle_number[c] == 63 && sample_after(0, c, s)) begin
      wrapped = 1'b1;
      $display("wrap: node 0 rate correction %0d uT in force from cycle 0", s.rate);
      if (s.rate == 0) error("no rate correction was pending at the wrap");
    end
  end
  if (!wrapped) error("the checked cycles hold no wrap from 63 to 0");
endtask
