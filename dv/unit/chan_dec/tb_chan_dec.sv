// Channel decoder unit testbench

`timescale 1ns / 1ps

module tb_chan_dec;
  import stg_pkg::*;
  import chan_dec_model_pkg::*;

  localparam real ClkPeriod = 12.5;
  localparam real LineDelay = 20.0;
  localparam real GlitchHalf = 3.0;
  localparam int MaxErrors = 10;

  // Run settings
  string test_name;
  int seed;
  int rate_sel;
  int item_count;
  int stamp_conv;
  int noise_ppm;
  int clocks_per_sample;
  real sample_ns;
  real bit_ns;
  longint unsigned max_cycles;
  int debug_item = -1;

  Rng rng;
  Rng noise_rng;

  // Result counters
  int items_done = 0;
  int frames_sent = 0;
  int frames_good_sent = 0;
  int frames_accepted = 0;
  int faulty_sent = 0;
  int symbols_seen = 0;
  int stamp_hist[-3:3];
  int stamp_near_flip = 0;
  int beyond_bound = 0;
  int beyond_good = 0;
  int beyond_good_sent = 0;
  int restarts_inside = 0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClkPeriod / 2.0) clk = ~clk;

  // Time base model: utick every 1, 2 or 4 clocks, stamp counts uticks. The stamp steps at the
  // edge that ends a utick clock, or with +stamp_conv=1 at the edge that starts it, because the
  // decoder must meet its tolerance under either choice of the time base
  int unsigned edge_count = 0;
  logic utick = 1'b0;
  logic [StampW-1:0] stamp = '0;

  always @(posedge clk) begin
    edge_count = edge_count + 1;
    if (stamp_conv == 0 ? utick : (edge_count % clocks_per_sample == 0)) stamp <= stamp + 1'b1;
    utick <= (edge_count % clocks_per_sample == 0);
  end

  // Line, single-sample glitches and bursts
  logic line = 1'b1;
  logic glitch = 1'b0;
  logic burst_on = 1'b0;
  logic burst_value = 1'b1;
  logic rxd;

  assign rxd = burst_on ? burst_value : (line ^ glitch);

  // Device under test
  stg_cfg_t cfg;
  stg_dec_evt_t evt;

  stg_chan_dec dut (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .cfg_i  (cfg),
      .utick_i(utick),
      .stamp_i(stamp),
      .rxd_i  (rxd),
      .stretch_i(1'b0),
      .evt_o  (evt)
  );

  // Error count and end of test
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at %.1f ns: %s", $realtime, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  // Cycle watchdog
  longint unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (max_cycles != 0 && cycles > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // Flip one sample: glitch rxd around the clock edge whose capture feeds a utick sample
  real flip_picks[$];
  real flip_log[$];
  real noise_p = 0.0;
  int unsigned flips_done = 0;

  always @(negedge clk) begin
    int unsigned next_edge;
    real edge_time;
    bit flip;
    next_edge = edge_count + 1;
    if (next_edge % clocks_per_sample == clocks_per_sample - 1) begin
      edge_time = $realtime + ClkPeriod / 2.0;
      flip = 1'b0;
      while (flip_picks.size() > 0 && flip_picks[0] <= edge_time) begin
        flip = 1'b1;
        void'(flip_picks.pop_front());
      end
      if (noise_p > 0.0 && noise_rng.chance(noise_p)) flip = 1'b1;
      if (flip) begin
        if (items_done + 1 == debug_item)
          $display("%.3f flip at the edge of %.3f", $realtime, edge_time);
        flips_done++;
        flip_log.push_back(edge_time);
        #(ClkPeriod / 2.0 - GlitchHalf);
        glitch = 1'b1;
        #(2.0 * GlitchHalf);
        glitch = 1'b0;
      end
    end
  end

  // Collect decoder events into records, checking their order
  Record current;
  Record observed[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      current = null;
    end else begin
      if (evt.idle == evt.active) fail("idle and active equal");
      if (evt.frame_start) begin
        if (current != null) fail("frame_start inside a frame");
        if (!evt.active) fail("frame_start while idle");
        current = new();
        current.started = 1'b1;
        current.tstamp = evt.tstamp;
      end
      if (evt.header_valid) begin
        if (current == null || current.header_seen) begin
          fail("header_valid outside a frame or twice");
        end else begin
          current.header_seen = 1'b1;
          current.header_ok = evt.header_crc_ok;
          current.header = evt.header;
        end
      end
      if (evt.byte_valid) begin
        if (current == null || !current.header_ok) begin
          fail("byte_valid without a good header");
        end else begin
          current.data.push_back(evt.byte_data);
          current.vector_flag.push_back(evt.byte_vector);
        end
      end
      if (evt.frame_end) begin
        if (current == null) begin
          fail("frame_end without frame_start");
        end else begin
          current.ended = 1'b1;
          current.err   = evt.frame_err;
          observed.push_back(current);
          current = null;
        end
      end
      if (evt.symbol_cas || evt.symbol_wus) begin
        Record symbol;
        symbol = new();
        if (current != null) fail("symbol inside a frame");
        if (evt.symbol_cas && evt.symbol_wus) fail("CAS and WUS together");
        symbol.is_symbol = 1'b1;
        symbol.cas = evt.symbol_cas;
        symbol.wus = evt.symbol_wus;
        observed.push_back(symbol);
      end
    end
  end

  // Line conditions of one item
  typedef struct {
    real ppm;
    real asym;
    real jitter;
    real trunc;
    bit  flip_every_bit;
    bit  flip_once;
    bit  burst;
  } line_t;

  line_t nominal = '{
      ppm: 0.0,
      asym: 0.0,
      jitter: 0.0,
      trunc: 0.0,
      flip_every_bit: 0,
      flip_once: 0,
      burst: 0
  };

  function automatic real magnitude(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Move a transition off a clock edge, where the capture would race
  function automatic real off_edge(real t);
    real phase = t - ClkPeriod / 2.0;
    phase = phase - ClkPeriod * $floor(phase / ClkPeriod);
    if (phase < 0.005 || phase > ClkPeriod - 0.005) return t + 0.011;
    return t;
  endfunction

  // Drive one item onto the line in real time
  real burst_stop;
  real first_fall_time;
  logic [StampW-1:0] first_fall_stamp;
  bit first_fall_seen;

  task automatic drive(Item it, line_t cond);
    bit bits[$];
    int fall_bit;
    real cell_ns;
    real t0;
    real t;
    int total;
    bit level;
    bit first_low;
    it.wire_bits(bits, fall_bit);
    cell_ns = bit_ns * (1.0 + cond.ppm * 1.0e-6);
    t0 = $realtime + rng.between(1.0, bit_ns);
    total = bits.size() + it.high_after;
    first_fall_seen = 1'b0;

    // Schedule the sample flips
    if (cond.flip_every_bit) begin
      for (int k = 0; k < total; k++) begin
        flip_picks.push_back(t0 + k * cell_ns + LineDelay + rng.uniform() * (cell_ns - sample_ns));
      end
    end else if (cond.flip_once) begin
      flip_picks.push_back(t0 + LineDelay + rng.uniform() * (total * cell_ns - sample_ns));
    end

    // Schedule a burst somewhere in the item
    if (cond.burst) begin
      fork
        begin
          real start;
          real stop;
          start = t0 + rng.uniform() * bits.size() * cell_ns;
          stop = start + rng.between(50.0, 2000.0);
          burst_stop = stop;
          #(start - $realtime);
          burst_on = 1'b1;
          while ($realtime < stop) begin
            burst_value = rng.chance(0.5);
            #(rng.between(5.0, 40.0));
          end
          burst_on = 1'b0;
        end
      join_none
    end

    // Emit every transition, the first fall late by the star truncation
    level = 1'b1;
    first_low = 1'b1;
    for (int k = 0; k <= bits.size(); k++) begin
      bit value = (k == bits.size()) ? 1'b1 : bits[k];
      if (value != level) begin
        t = t0 + k * cell_ns + LineDelay + (value ? cond.asym : 0.0);
        t = t + cond.jitter * (2.0 * rng.uniform() - 1.0);
        if (!value && first_low) t = t + cond.trunc;
        t = off_edge(t);
        if (t > $realtime) #(t - $realtime);
        line  = value;
        level = value;
        if (items_done + 1 == debug_item) $display("%.3f line %0b", $realtime, value);
        if (!value) first_low = 1'b0;
        if (k == fall_bit) begin
          first_fall_time  = $realtime;
          first_fall_stamp = stamp;
          first_fall_seen  = 1'b1;
        end
      end
    end

    // Hold the line high for the rest of the item, and for 12 bits after a late burst
    t = t0 + total * cell_ns + LineDelay;
    if (t > $realtime) #(t - $realtime);
    if (cond.burst) begin
      wait (burst_on == 1'b0);
      t = burst_stop + 12.0 * bit_ns;
      if (t > $realtime) #(t - $realtime);
    end
  endtask

  // Check the stamp of a frame against the time base at the true edge
  function automatic void check_stamp(Record got);
    int diff;
    int tolerance = 1;
    bit near_flip = 1'b0;
    foreach (flip_log[i]) begin
      if (flip_log[i] > first_fall_time - 6.0 * sample_ns && flip_log[i] < first_fall_time + 6.0 * sample_ns) begin
        near_flip = 1'b1;
      end
    end
    if (near_flip) begin
      tolerance = 2;
      stamp_near_flip++;
    end
    diff = int'(signed'(got.tstamp - first_fall_stamp));
    if (diff >= -3 && diff <= 3) stamp_hist[diff]++;
    if (diff > tolerance || diff < -tolerance) begin
      fail($sformatf(
           "tstamp %0d, the edge was at stamp %0d (error %0d, tolerance %0d)",
           got.tstamp,
           first_fall_stamp,
           diff,
           tolerance
           ));
    end
  endfunction

  // Test plan: every item is queued first and sent from one place
  typedef enum int {
    ResetNone,
    ResetInside,  // reset pulse inside the frame, the rest of it must give no event
    ResetBefore,  // frame starts before 11 idle bits after a reset, never decoded
    ResetSettled  // reset, 12 idle bits, then a normal frame
  } reset_e;

  typedef struct {
    Item    it;
    line_t  cond;
    bit     exact;
    int     tss_len;
    reset_e reset_mode;
  } step_t;

  step_t plan[$];
  int plan_tss = 5;

  function automatic void add_step(Item it, line_t cond, bit exact, reset_e reset_mode = ResetNone);
    step_t step;
    step.it = it;
    step.cond = cond;
    step.exact = exact;
    step.tss_len = plan_tss;
    step.reset_mode = reset_mode;
    plan.push_back(step);
  endfunction

  // Reset pulse, asserted at any time and released on a falling clock edge
  real reset_delay;
  int  reset_clocks;

  task automatic pulse_reset(int clocks);
    rst_n   = 1'b0;
    current = null;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Send one item and check what the decoder made of it
  task automatic run_step(step_t step);
    Record expected;
    Record expected_list[$];
    string why;
    Item it = step.it;
    line_t cond = step.cond;
    bit exact = step.exact;
    bit beyond = 1'b0;
    cfg.tss_len = 4'(step.tss_len);

    // With a flip in every bit, exact decoding is owed only while the rising edges stay within
    // one sample of the byte-start grid; beyond that only a wrong frame reported good is an error
    if (cond.flip_every_bit && exact) begin
      beyond = (magnitude(cond.asym) + 2.0 * cond.jitter +
                10.0 * bit_ns * magnitude(cond.ppm) * 1.0e-6) >= sample_ns;
      if (beyond) begin
        exact = 1'b0;
        beyond_bound++;
        if (it.kind == ItemFrame && it.fault == FaultNone) beyond_good_sent++;
      end
    end

    // Resets around the item
    if (step.reset_mode == ResetInside) begin
      reset_delay  = rng.between(0.0, real'(step.tss_len) + 20.0);
      reset_delay  = reset_delay * bit_ns;
      reset_clocks = rng.range(1, 5);
      fork
        begin
          #(reset_delay);
          pulse_reset(reset_clocks);
        end
      join_none
    end else if (step.reset_mode != ResetNone) begin
      @(negedge clk);
      pulse_reset(rng.range(1, 5));
      if (evt.idle || !evt.active) fail("idle right after reset");
      if (step.reset_mode == ResetSettled)
        repeat (12 * SamplesPerBit * clocks_per_sample) @(negedge clk);
    end

    flip_log.delete();
    observed.delete();
    drive(it, cond);
    flip_picks.delete();
    items_done++;

    expected = predict(it, step.tss_len);
    if (step.reset_mode == ResetInside || step.reset_mode == ResetBefore) expected = null;
    if (expected != null) expected_list.push_back(expected);
    if (it.kind == ItemWakeup) expected_list.push_back(expected);
    if (it.kind == ItemFrame) begin
      frames_sent++;
      if (it.fault == FaultNone) frames_good_sent++;
      else faulty_sent++;
    end

    if (current != null) fail("frame still open after the idle gap");
    if (!burst_on && !evt.idle) fail("channel not idle after the gap");

    // Records after an error inside a frame that holds an idle stretch must not be good
    if (exact && it.kind == ItemFrame && it.idle_inside() && observed.size() > expected_list.size()) begin
      while (observed.size() > expected_list.size()) begin
        if (observed[observed.size()-1].good())
          fail("frame started inside a broken frame reported good");
        void'(observed.pop_back());
        restarts_inside++;
      end
    end

    if (exact) begin
      if (observed.size() != expected_list.size()) begin
        fail($sformatf(
             "item %0d (%s, fault %s, low %0d, reset %s): %0d records, expected %0d",
             items_done,
             it.kind.name(),
             it.fault.name(),
             it.low_bits,
             step.reset_mode.name(),
             observed.size(),
             expected_list.size()
             ));
        foreach (observed[i]) $display("  got %s", observed[i].show());
        foreach (expected_list[i]) $display("  exp %s", expected_list[i].show());
        $display("  line: %.0f ppm, asymmetry %.2f ns, truncation %.1f ns, tss_len %0d", cond.ppm,
                 cond.asym, cond.trunc, step.tss_len);
      end else begin
        foreach (expected_list[i]) begin
          why = compare(expected_list[i], observed[i]);
          if (why != "") begin
            fail($sformatf("item %0d (fault %s): %s", items_done, it.fault.name(), why));
            $display("  got %s", observed[i].show());
            $display("  exp %s", expected_list[i].show());
            $display("  line: %.0f ppm, asymmetry %.2f ns, truncation %.1f ns, tss_len %0d",
                     cond.ppm, cond.asym, cond.trunc, step.tss_len);
          end
        end
        if (expected != null && !expected.is_symbol && observed.size() > 0)
          check_stamp(observed[0]);
        if (expected != null && expected.good() && it.fault == FaultNone) frames_accepted++;
      end
    end else begin
      // Under noise only a correct frame may be reported good
      foreach (observed[i]) begin
        if (observed[i].is_symbol) begin
          symbols_seen++;
        end else if (observed[i].good()) begin
          if (expected == null || !expected.good()) begin
            fail($sformatf(
                 "item %0d (fault %s) reported good: %s",
                 items_done,
                 it.fault.name(),
                 observed[i].show()
                 ));
          end else begin
            why = compare(expected, observed[i]);
            if (why != "")
              fail($sformatf("item %0d reported good with wrong content: %s", items_done, why));
            else if (it.fault == FaultNone) frames_accepted++;
            check_stamp(observed[i]);
            if (why == "" && beyond) beyond_good++;
          end
        end
      end
    end
    if (items_done % 100 == 0) begin
      $display("[%.0f ns] %0d items, %0d frames (%0d accepted), %0d faulty, %0d flips", $realtime,
               items_done, frames_sent, frames_accepted, faulty_sent, flips_done);
    end
  endtask

  // Random header and payload
  function automatic int pick_length();
    int roll;
    roll = rng.range(0, 99);
    if (roll < 30) return rng.range(0, 4);
    if (roll < 85) return rng.range(5, 30);
    return rng.range(31, 127);
  endfunction

  function automatic Item new_frame(int length, bit membership);
    Item it = new();
    it.kind = ItemFrame;
    it.sync_flag = rng.chance(0.3);
    it.startup_flag = it.sync_flag && rng.chance(0.5);
    it.null_flag = rng.chance(0.1);
    it.membership = membership;
    it.slot_id = 11'(rng.range(1, 2047));
    it.cycle = 6'(rng.range(0, 63));
    it.length = 7'(length);
    it.node_id = 6'(rng.range(0, 63));
    it.vector = {rng.next32(), rng.next32()};
    repeat (2 * length) it.payload.push_back(8'(rng.range(0, 255)));
    it.low_bits   = plan_tss + 1;
    it.high_after = rng.range(13, 24);
    it.build();
    return it;
  endfunction

  function automatic Item random_frame();
    return new_frame(pick_length(), rng.chance(0.3));
  endfunction

  // Apply one fault to a built frame
  function automatic void add_fault(Item it, fault_e fault);
    int last = it.bytes.size() - 1;
    int index;
    int drop;
    it.fault = fault;
    case (fault)
      FaultCutBeforeEnd: it.tail = TailCut;
      FaultCutInByte: begin
        it.cut_byte = rng.range(0, last);
        it.cut_bits = rng.range(0, 7);
      end
      FaultCorruptPayload: begin
        index = (last - 4 >= 7) ? rng.range(7, last - 4) : rng.range(last - 3, last);
        it.bytes[index] ^= 8'(rng.range(1, 255));
      end
      FaultCorruptHeader: begin
        index = rng.range(0, 6);
        it.bytes[index] ^= 8'(rng.range(1, 255));
      end
      FaultCorruptCrc: begin
        index = rng.range(last - 3, last);
        it.bytes[index] ^= 8'(rng.range(1, 255));
      end
      FaultShort: begin
        if (it.payload.size() == 0) begin
          it.length = it.length + 7'd1;
        end else begin
          drop = rng.range(1, it.payload.size());
          repeat (drop) void'(it.payload.pop_back());
        end
        it.build();
      end
      FaultLong: begin
        repeat (rng.range(1, 6)) it.payload.push_back(8'(rng.range(0, 255)));
        it.build();
      end
      FaultBadEnd: it.tail = TailBadEnd;
      FaultBadByteStart: it.bad_start_byte = rng.range(1, last);
      default: ;
    endcase
  endfunction

  function automatic fault_e random_fault();
    case (rng.range(
        0, 8
    ))
      0: return FaultCutBeforeEnd;
      1: return FaultCutInByte;
      2: return FaultCorruptPayload;
      3: return FaultCorruptHeader;
      4: return FaultCorruptCrc;
      5: return FaultShort;
      6: return FaultLong;
      7: return FaultBadEnd;
      default: return FaultBadByteStart;
    endcase
  endfunction

  function automatic Item low_item(int low_bits, int high_after);
    Item it = new();
    it.kind = ItemLow;
    it.low_bits = low_bits;
    it.high_after = high_after;
    return it;
  endfunction

  function automatic Item wakeup_item();
    Item it = new();
    it.kind = ItemWakeup;
    it.high_after = 180;
    return it;
  endfunction

  // Line conditions of a receiver against a sender on another oscillator
  function automatic line_t drifting(Item it);
    line_t cond = nominal;
    int trunc_bits;
    cond.ppm = rng.between(-3000.0, 3000.0);
    cond.asym = rng.between(-10.0, 10.0);
    cond.jitter = 2.0;
    if (it.kind == ItemFrame && it.low_bits > 2) begin
      trunc_bits = (it.low_bits - 2 < 4) ? it.low_bits - 2 : 4;
      cond.trunc = rng.uniform() * real'(trunc_bits) * bit_ns;
    end
    return cond;
  endfunction

  // Directed cases, mostly at nominal timing
  function automatic void plan_directed();
    Item it;
    int lows[] = '{1, 5, 18, 25, 26, 30, 34, 35, 49, 50, 60, 70, 71, 100};
    int bad_starts[] = '{1, 7, 22};
    plan_tss = 5;
    add_step(new_frame(0, 0), nominal, 1);
    add_step(new_frame(0, 1), nominal, 1);
    add_step(new_frame(1, 0), nominal, 1);
    add_step(new_frame(1, 1), nominal, 1);
    add_step(new_frame(127, 0), nominal, 1);
    add_step(new_frame(127, 1), nominal, 1);
    it = new_frame(3, 1);
    it.sync_flag = 1;
    it.startup_flag = 1;
    it.null_flag = 1;
    it.slot_id = 11'h7FF;
    it.cycle = 6'h3F;
    it.node_id = 6'h3F;
    it.vector = '1;
    it.build();
    add_step(it, nominal, 1);
    it = new_frame(2, 0);
    it.payload = '{8'h00, 8'h00, 8'h00, 8'h00};
    it.build();
    add_step(it, nominal, 1);
    it = new_frame(2, 0);
    it.payload = '{8'hFF, 8'hFF, 8'hFF, 8'hFF};
    it.build();
    add_step(it, nominal, 1);

    // Low phases of frames around the TSS limits
    for (int tss = 3; tss <= 15; tss += 6) begin
      plan_tss = tss;
      for (int low = 1; low <= tss + 3; low++) begin
        it = new_frame(rng.range(0, 3), rng.chance(0.5));
        it.low_bits = low;
        if (low < 2 || low > tss + 2) it.fault = FaultBadLow;
        add_step(it, nominal, 1);
      end
    end
    plan_tss = 5;
    for (int extra = 1; extra <= 2; extra++) begin
      it = new_frame(1, 0);
      it.extra_high = extra;
      it.fault = FaultLongHigh;
      add_step(it, nominal, 1);
    end

    // Symbols and stray low phases
    foreach (lows[i]) add_step(low_item(lows[i], 20), nominal, 1);
    add_step(wakeup_item(), nominal, 1);

    // Cut frames
    it = new_frame(4, 0);
    add_fault(it, FaultCutBeforeEnd);
    add_step(it, nominal, 1);
    it = new_frame(0, 1);
    add_fault(it, FaultCutBeforeEnd);
    add_step(it, nominal, 1);
    for (int byte_index = 0; byte_index < 19; byte_index += 3) begin
      for (int b = 0; b < 8; b++) begin
        it = new_frame(2, 1);
        it.fault = FaultCutInByte;
        it.cut_byte = byte_index;
        it.cut_bits = b;
        add_step(it, nominal, 1);
      end
    end

    // Corrupted header, vector, payload and CRC bytes
    for (int index = 0; index < 17; index++) begin
      it = new_frame(1, 1);
      it.fault = (index < 7) ? FaultCorruptHeader : (index < 13 ? FaultCorruptPayload : FaultCorruptCrc);
      it.bytes[index] ^= 8'(1 << rng.range(0, 7));
      add_step(it, nominal, 1);
    end

    // Wrong byte counts, end sequences and byte starts
    for (int keep = 1; keep < 16; keep++) begin
      it = new_frame(2, 0);
      it.fault = FaultShort;
      while (it.bytes.size() > keep) void'(it.bytes.pop_back());
      add_step(it, nominal, 1);
    end
    for (int extra = 1; extra <= 3; extra++) begin
      it = new_frame(2, 0);
      it.fault = FaultLong;
      repeat (extra) it.payload.push_back(8'(rng.range(0, 255)));
      it.build();
      add_step(it, nominal, 1);
      it = new_frame(2, 0);
      it.fault = FaultShort;
      repeat (extra) void'(it.payload.pop_back());
      it.build();
      add_step(it, nominal, 1);
    end
    it = new_frame(2, 0);
    add_fault(it, FaultBadEnd);
    add_step(it, nominal, 1);
    foreach (bad_starts[i]) begin
      it = new_frame(2, 1);
      it.fault = FaultBadByteStart;
      it.bad_start_byte = bad_starts[i];
      add_step(it, nominal, 1);
    end

    // Senders on other oscillators
    repeat (40) begin
      it = random_frame();
      add_step(it, drifting(it), 1);
    end
  endfunction

  // Random mix of frames, faults and symbols
  function automatic void plan_random(bit flip_every_bit);
    Item it;
    line_t cond;
    int roll;
    for (int n = 0; n < item_count; n++) begin
      roll = rng.range(0, 99);
      plan_tss = rng.range(3, 15);
      if (roll < 4) begin
        it = low_item(rng.chance(0.5) ? rng.range(27, 33) : rng.range(52, 68), rng.range(13, 24));
      end else if (roll < 5) begin
        it = wakeup_item();
      end else begin
        it = random_frame();
        if (roll >= 75) add_fault(it, random_fault());
      end
      cond = drifting(it);
      cond.flip_every_bit = flip_every_bit;
      cond.flip_once = !flip_every_bit && rng.chance(0.5);
      add_step(it, cond, 1);
    end
  endfunction

  // Frames under random sample noise, or with bursts
  function automatic void plan_noise(bit bursts);
    Item   it;
    line_t cond;
    for (int n = 0; n < item_count; n++) begin
      plan_tss = rng.range(3, 15);
      it = random_frame();
      if (rng.chance(bursts ? 0.5 : 0.1)) add_fault(it, random_fault());
      cond = drifting(it);
      cond.burst = bursts && rng.chance(0.5);
      add_step(it, cond, (noise_ppm == 0) && !cond.burst);
    end
  endfunction

  // Resets inside frames, just before frames and well ahead of them
  function automatic void plan_reset();
    Item it;
    for (int n = 0; n < item_count; n++) begin
      plan_tss = rng.range(3, 15);
      it = random_frame();
      case (n % 3)
        0: add_step(it, nominal, 1, ResetInside);
        1: begin
          it.high_after = 20;
          add_step(it, nominal, 1, ResetBefore);
        end
        default: add_step(it, drifting(it), 1, ResetSettled);
      endcase
    end
  endfunction

  // Check the test model CRCs against their catalogue check values
  function automatic void check_model_crcs();
    byte unsigned check[$] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    if (crc16(check) != 16'h29B1) fail("model CRC-16 check value");
    if (crc32c(check) != 32'hE306_9283) fail("model CRC-32C check value");
  endfunction

  initial begin
    real acceptance;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate=%d", rate_sel)) rate_sel = 0;
    if (!$value$plusargs("items=%d", item_count)) item_count = 100;
    if (!$value$plusargs("stamp_conv=%d", stamp_conv)) stamp_conv = 0;
    if (!$value$plusargs("noise_ppm=%d", noise_ppm)) noise_ppm = 0;
    void'($value$plusargs("debug_item=%d", debug_item));
    clocks_per_sample = (rate_sel == 2) ? 4 : (rate_sel == 1 ? 2 : 1);
    sample_ns = ClkPeriod * clocks_per_sample;
    bit_ns = sample_ns * SamplesPerBit;
    rng = new(longint'(seed));
    noise_rng = new(longint'(seed) + 1000);
    foreach (stamp_hist[i]) stamp_hist[i] = 0;

    cfg = '0;
    cfg.rate = stg_rate_e'(rate_sel);
    cfg.tss_len = 4'd5;
    cfg.channels = 2'b11;
    $display("test %s seed %0d rate %0d items %0d stamp convention %0d noise %0d ppm", test_name,
             seed, rate_sel, item_count, stamp_conv, noise_ppm);
    check_model_crcs();

    // Plan the items
    case (test_name)
      "directed": plan_directed();
      "random": plan_random(0);
      "flip_bit": plan_random(1);
      "noise": plan_noise(0);
      "bursts": plan_noise(1);
      "reset": plan_reset();
      default: fail({"unknown test ", test_name});
    endcase
    // Budget of 2,900 bits per item, above the longest frame with its gap
    max_cycles = longint'(plan.size() + 10) * 2900 * SamplesPerBit * clocks_per_sample;
    $display("%0d items planned, watchdog at %0d cycles", plan.size(), max_cycles);

    // Release reset and let the channel settle to idle
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (12 * SamplesPerBit * clocks_per_sample) @(negedge clk);
    if (!evt.idle) fail("channel not idle after reset and 12 idle bits");

    noise_p = real'(noise_ppm) * 1.0e-6;
    foreach (plan[i]) run_step(plan[i]);
    noise_p = 0.0;

    $display("items %0d, frames %0d (good %0d, accepted %0d), faulty %0d, symbols under noise %0d",
             items_done, frames_sent, frames_good_sent, frames_accepted, faulty_sent, symbols_seen);
    $display(
        "sample flips %0d, stamp error histogram -3..3: %0d %0d %0d %0d %0d %0d %0d (near a flip %0d)",
        flips_done, stamp_hist[-3], stamp_hist[-2], stamp_hist[-1], stamp_hist[0], stamp_hist[1],
        stamp_hist[2], stamp_hist[3], stamp_near_flip);
    if (frames_good_sent > 0) begin
      acceptance = 100.0 * real'(frames_accepted) / real'(frames_good_sent);
      $display("good frames accepted %.3f%%", acceptance);
      if (noise_ppm > 0 && acceptance < 99.9) fail("acceptance under noise below 99.9%");
    end
    if (beyond_bound > 0) begin
      $display(
          "%0d items beyond the one-sample edge bound, %0d good frames among them, %0d decoded good",
          beyond_bound, beyond_good_sent, beyond_good);
    end
    if (restarts_inside > 0)
      $display("%0d restarts on an idle stretch inside a broken frame", restarts_inside);
    if (items_done == 0) fail("nothing was checked");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
