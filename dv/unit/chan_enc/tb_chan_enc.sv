// Channel encoder testbench

module tb_chan_enc;
  import stg_pkg::*;

  localparam int unsigned Chans = 2;
  localparam int unsigned WordsPerBuffer = 64;
  localparam int unsigned WatchdogCycles = 40_000_000;
  localparam int unsigned CasBits = 30;
  localparam int unsigned WusLowBits = 60;
  localparam int unsigned WusHighBits = 180;

  typedef enum int {
    KindFrame,
    KindCas,
    KindWus
  } kind_e;

  typedef struct {
    kind_e             kind;
    stg_header_t       header;
    logic [63:0]       vector;
    int                buffer;
    int                tss_len;
    int                withhold_word;
    int                bad_word;
    logic [StampW-1:0] go_stamp;
  } expect_t;

  typedef byte unsigned byte_q_t[$];

  // Clock, reset and time base model
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic utick = 1'b0;
  int unsigned cyc = 0;
  logic [StampW-1:0] stamp = '0;
  int unsigned clocks_per_ut = 1;

  always #6.25ns clk = !clk;

  // Generate the microtick every 1, 2 or 4 clocks and count stamps
  always @(posedge clk) begin
    cyc   <= cyc + 1;
    utick <= ((cyc + 1) % clocks_per_ut) == 0;
    if (utick) begin
      stamp <= stamp + 1'b1;
    end
  end

  // Stimulus and DUT wires
  stg_cfg_t              cfg                  [Chans];
  stg_tx_req_t           tx_req               [Chans];
  logic           [ 1:0] tx_go;
  logic           [ 1:0] cas_go;
  logic           [ 1:0] wus_go;
  logic           [63:0] vector               [Chans];
  stg_fetch_req_t        fetch_req            [Chans];
  stg_fetch_rsp_t        fetch_rsp            [Chans];
  logic           [ 1:0] txd;
  logic           [ 1:0] txen_n;
  logic           [ 1:0] busy;
  logic           [ 1:0] done;
  logic           [ 1:0] underrun;
  logic           [ 1:0] crc_inverted;
  logic           [ 1:0] line;
  stg_dec_evt_t          dec_evt              [Chans];

  // Test controls
  bit                    loopback = 0;
  bit                    show_events = 0;
  int unsigned           seed = 1;
  int unsigned           rate = 0;
  int unsigned           frames = 20;
  int unsigned           latency_max = 20;
  string                 test_name = "random";
  int unsigned           errors = 0;
  int unsigned           frames_checked       [Chans];
  int unsigned           symbols_checked      [Chans];
  int unsigned           dec_frames_checked   [Chans];
  int unsigned           underruns_seen       [Chans];
  int unsigned           inverted_seen        [Chans];
  int unsigned           dec_rejected         [Chans];
  bit                    bad_words = 0;

  // Fetch responder state
  logic           [31:0] mem                  [Chans] [NumBuffers] [WordsPerBuffer];
  int                    rsp_state            [Chans];
  int                    rsp_count            [Chans];
  int                    rsp_buffer           [Chans];
  int                    rsp_word             [Chans];
  int                    exp_buffer           [Chans];
  int                    exp_next_word        [Chans];
  int                    exp_words            [Chans];
  int                    withhold             [Chans];
  int                    poison               [Chans];
  bit                    release_held         [Chans];

  // Monitor state
  expect_t               exp_q                [Chans] [         $];
  expect_t               dec_q                [Chans] [         $];
  bit                    mon_active           [Chans];
  expect_t               mon_exp              [Chans];
  bit                    mon_txd              [Chans] [         $];
  bit                    mon_txen_n           [Chans] [         $];
  bit                    mon_busy             [Chans] [         $];
  int unsigned           done_count           [Chans];
  int unsigned           reset_count = 0;
  int unsigned           resets_in_frame = 0;

  for (genvar ch = 0; ch < Chans; ch++) begin : g_dut
    stg_chan_enc u_enc (
        .clk_i      (clk),
        .rst_n_i    (rst_n),
        .cfg_i      (cfg[ch]),
        .utick_i    (utick),
        .tx_req_i   (tx_req[ch]),
        .tx_go_i    (tx_go[ch]),
        .cas_go_i   (cas_go[ch]),
        .wus_go_i   (wus_go[ch]),
        .wus_stop_i (1'b0),
        .minislot_ap_i(1'b0),
        .minislot_off_i(1'b0),
        .vector_i   (vector[ch]),
        .fetch_req_o(fetch_req[ch]),
        .fetch_rsp_i(fetch_rsp[ch]),
        .txd_o      (txd[ch]),
        .txen_n_o   (txen_n[ch]),
        .busy_o     (busy[ch]),
        .done_o     (done[ch]),
        .underrun_o (underrun[ch]),
        .crc_inverted_o(crc_inverted[ch])
    );

    // Loop the line back into the decoder
    assign line[ch] = txen_n[ch] ? 1'b1 : txd[ch];

    // Keep the decoder in reset outside the loop-back test
    stg_chan_dec u_dec (
        .clk_i  (clk),
        .rst_n_i(rst_n && loopback),
        .cfg_i  (cfg[ch]),
        .utick_i(utick),
        .stamp_i(stamp),
        .rxd_i  (line[ch]),
        .stretch_i(1'b0),
        .evt_o  (dec_evt[ch])
    );
  end

  // Report an error and count it
  function automatic void fail(input int ch, input string msg);
    $display("ERROR ch%0d cycle %0d: %s", ch, cyc, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  // Compute CRC-16/CCITT-FALSE bit by bit
  function automatic logic [15:0] ref_crc16(input byte_q_t data);
    logic [15:0] crc = 16'hFFFF;
    foreach (data[i]) begin
      for (int b = 7; b >= 0; b--) begin
        logic feedback = crc[15] ^ data[i][b];
        crc = crc << 1;
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  // Compute CRC-32C with the unreflected polynomial on bit-reversed data
  function automatic logic [31:0] ref_crc32c(input byte_q_t data);
    logic [31:0] crc = 32'hFFFF_FFFF;
    logic [31:0] result;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        logic feedback = crc[31] ^ data[i][b];
        crc = crc << 1;
        if (feedback) crc = crc ^ 32'h1EDC_6F41;
      end
    end
    for (int b = 0; b < 32; b++) result[b] = crc[31-b];
    return ~result;
  endfunction

  // Build the expected frame bytes from the request
  function automatic byte_q_t frame_bytes(input int ch, input expect_t e);
    byte_q_t bytes;
    logic [15:0] hcrc;
    logic [31:0] fcrc;
    for (int i = 4; i >= 0; i--) bytes.push_back(e.header[8*i+:8]);
    hcrc = ref_crc16(bytes);
    bytes.push_back(hcrc[15:8]);
    bytes.push_back(hcrc[7:0]);
    if (e.header.membership) begin
      for (int i = 7; i >= 0; i--) bytes.push_back(e.vector[8*i+:8]);
    end
    for (int i = 0; i < 2 * int'(e.header.length); i++) begin
      if (e.header.null_frame) bytes.push_back(8'h00);
      else bytes.push_back(mem[ch][e.buffer][i/4][8*(i%4)+:8]);
    end
    fcrc = ref_crc32c(bytes);

    // A frame with an uncorrectable payload word carries the bitwise inverse of its CRC
    if (e.bad_word >= 0) fcrc = ~fcrc;
    for (int i = 0; i < 4; i++) bytes.push_back(fcrc[8*i+:8]);
    return bytes;
  endfunction

  // Decode a captured bit stream and check it against the request
  function automatic void check_frame(input int ch, input expect_t e, input bit bits[$],
                                      input bit aborted);
    byte_q_t rx;
    byte_q_t expected;
    byte_q_t covered;
    int pos = 0;
    int zeros = 0;
    bit ended = 0;
    stg_header_t header;
    int n_expected;
    int cut_byte;

    while (pos < bits.size() && bits[pos] == 0) begin
      zeros++;
      pos++;
    end
    if (zeros != e.tss_len + 1) begin
      fail(ch, $sformatf("low phase of %0d bits, expected TSS %0d plus 1", zeros, e.tss_len));
      return;
    end
    if (pos >= bits.size() || bits[pos] != 1) begin
      fail(ch, "missing frame start high bit");
      return;
    end
    pos++;

    // Collect bytes until the frame end sequence
    while (pos < bits.size()) begin
      if (pos + 1 < bits.size() && bits[pos] == 1 && bits[pos+1] == 0) begin
        byte unsigned value = 0;
        if (pos + 10 > bits.size()) begin
          fail(ch, "byte cut short");
          return;
        end
        for (int b = 0; b < 8; b++) value = {value[6:0], 1'(bits[pos+2+b])};
        rx.push_back(value);
        pos += 10;
      end else if (pos + 2 == bits.size() && bits[pos] == 0 && bits[pos+1] == 1) begin
        ended = 1;
        pos += 2;
      end else begin
        fail(ch, $sformatf("bad byte start at bit %0d after %0d bytes", pos, rx.size()));
        return;
      end
    end

    expected = frame_bytes(ch, e);
    if (aborted) begin
      cut_byte = 7 + (e.header.membership ? 8 : 0) + 4 * e.withhold_word;
      if (ended) fail(ch, "aborted frame carries an end sequence");
      if (rx.size() != cut_byte) begin
        fail(ch, $sformatf("abort after %0d bytes, expected %0d", rx.size(), cut_byte));
        return;
      end
      foreach (rx[i]) begin
        if (rx[i] != expected[i]) fail(ch, $sformatf("aborted frame byte %0d differs", i));
      end
      return;
    end

    if (!ended) begin
      fail(ch, "no frame end sequence");
      return;
    end
    if (rx.size() < 11) begin
      fail(ch, $sformatf("frame of only %0d bytes", rx.size()));
      return;
    end

    // Check the decoded frame on its own terms
    header = {rx[0], rx[1], rx[2], rx[3], rx[4]};
    n_expected = 11 + (header.membership ? 8 : 0) + 2 * int'(header.length);
    if (rx.size() != n_expected) begin
      fail(ch, $sformatf("%0d bytes, header asks for %0d", rx.size(), n_expected));
      return;
    end
    covered = rx[0:4];
    if (ref_crc16(covered) != {rx[5], rx[6]}) fail(ch, "header CRC wrong");
    covered = rx[0:rx.size()-5];
    if ((ref_crc32c(covered) ^ {32{e.bad_word >= 0}}) !=
        {rx[rx.size()-1], rx[rx.size()-2], rx[rx.size()-3], rx[rx.size()-4]}) begin
      fail(ch, e.bad_word >= 0 ? "frame CRC not inverted" : "frame CRC wrong");
    end

    // Compare with what was requested
    if (header != e.header) begin
      fail(ch, $sformatf("header %h, requested %h", header, e.header));
    end
    if (rx.size() != expected.size()) begin
      fail(ch, "frame size differs from request");
      return;
    end
    foreach (rx[i]) begin
      if (rx[i] != expected[i]) begin
        fail(ch, $sformatf("byte %0d is %h, expected %h", i, rx[i], expected[i]));
        return;
      end
    end
    frames_checked[ch]++;
  endfunction

  // Split the captured line into bits and check the exact bit timing
  function automatic bit split_bits(input int ch, input int first, input int count,
                                    output bit bits[$]);
    int unsigned per_bit = 8 * clocks_per_ut;
    if (count % per_bit != 0) begin
      fail(ch, $sformatf("txen low for %0d clocks, not a whole number of bits", count));
      return 0;
    end
    for (int k = 0; k < count / per_bit; k++) begin
      bit value = mon_txd[ch][first+k*per_bit];
      for (int j = 1; j < per_bit; j++) begin
        if (mon_txd[ch][first+k*per_bit+j] != value) begin
          fail(ch, $sformatf("txd changed inside bit %0d", k));
          return 0;
        end
      end
      bits.push_back(value);
    end
    return 1;
  endfunction

  // Check a finished transmission once done_o was seen
  function automatic void finish_capture(input int ch, input bit aborted);
    expect_t e = mon_exp[ch];
    int n = mon_txd[ch].size();
    int unsigned per_bit = 8 * clocks_per_ut;
    bit bits[$];

    // Enable and busy over the whole transmission
    for (int i = 0; i < n; i++) begin
      if (!mon_busy[ch][i]) fail(ch, $sformatf("busy_o low %0d clocks after go", i + 1));
    end

    unique case (e.kind)
      KindFrame: begin
        foreach (mon_txen_n[ch][i]) begin
          if (mon_txen_n[ch][i]) begin
            fail(ch, $sformatf("txen_n_o high %0d clocks into the frame", i + 1));
            return;
          end
        end
        if (!split_bits(ch, 0, n, bits)) return;
        check_frame(ch, e, bits, aborted);
      end
      KindCas: begin
        if (n != CasBits * per_bit) fail(ch, $sformatf("CAS lasted %0d clocks", n));
        foreach (mon_txd[ch][i]) begin
          if (mon_txd[ch][i] || mon_txen_n[ch][i]) begin
            fail(ch, "CAS not low with txen asserted");
            return;
          end
        end
        symbols_checked[ch]++;
      end
      default: begin
        if (n != 2 * (WusLowBits + WusHighBits) * per_bit) begin
          fail(ch, $sformatf("wakeup pattern lasted %0d clocks", n));
          return;
        end
        for (int i = 0; i < n; i++) begin
          bit low = (i % ((WusLowBits + WusHighBits) * per_bit)) < WusLowBits * per_bit;
          if (mon_txd[ch][i] != !low || mon_txen_n[ch][i] != !low) begin
            fail(ch, $sformatf("wakeup pattern wrong %0d clocks after go", i + 1));
            return;
          end
        end
        symbols_checked[ch]++;
      end
    endcase
  endfunction

  // Capture and check each channel's line output
  for (genvar ch = 0; ch < Chans; ch++) begin : g_monitor
    always @(posedge clk) begin
      if (!rst_n && cyc > 2) begin
        if (txen_n[ch] !== 1'b1 || txd[ch] !== 1'b1 || busy[ch] || done[ch] || underrun[ch] ||
            crc_inverted[ch]) begin
          fail(ch, "line or status not idle in reset");
        end
        if (mon_active[ch]) resets_in_frame++;
        mon_active[ch] = 0;
        exp_q[ch].delete();
      end else if (rst_n) begin
        if (!mon_active[ch]) begin
          if (txen_n[ch] !== 1'b1 || txd[ch] !== 1'b1 || busy[ch] || done[ch] || underrun[ch] ||
              crc_inverted[ch]) begin
            fail(ch, "line or status not idle between transmissions");
          end
          if (tx_go[ch] || cas_go[ch] || wus_go[ch]) begin
            if (exp_q[ch].size() == 0) begin
              fail(ch, "start without an expectation");
            end else begin
              mon_exp[ch] = exp_q[ch].pop_front();
              mon_active[ch] = 1;
              mon_txd[ch].delete();
              mon_txen_n[ch].delete();
              mon_busy[ch].delete();
            end
          end
        end else if (done[ch]) begin
          bit expect_underrun;
          expect_underrun = mon_exp[ch].withhold_word >= 0;
          if (txen_n[ch] !== 1'b1 || txd[ch] !== 1'b1) fail(ch, "line not released with done_o");
          if (busy[ch]) fail(ch, "busy_o still high with done_o");
          if (underrun[ch] != expect_underrun) begin
            fail(ch, $sformatf("underrun_o is %0d, expected %0d", underrun[ch], expect_underrun));
          end
          if (underrun[ch]) underruns_seen[ch]++;
          if (crc_inverted[ch] != (mon_exp[ch].kind == KindFrame && mon_exp[ch].bad_word >= 0 &&
                                   !expect_underrun)) begin
            fail(ch, $sformatf("crc_inverted_o is %0d at the end of a frame with bad word %0d",
                               crc_inverted[ch], mon_exp[ch].bad_word));
          end
          if (crc_inverted[ch]) inverted_seen[ch]++;
          finish_capture(ch, underrun[ch]);
          mon_active[ch] = 0;
          done_count[ch]++;
        end else begin
          if (underrun[ch]) fail(ch, "underrun_o without done_o");
          if (crc_inverted[ch]) fail(ch, "crc_inverted_o without done_o");
          if (mon_txd[ch].size() == 0 && (txen_n[ch] !== 1'b0 || !busy[ch])) begin
            fail(ch, "txen_n_o or busy_o not asserted one clock after go");
          end
          mon_txd[ch].push_back(txd[ch]);
          mon_txen_n[ch].push_back(txen_n[ch]);
          mon_busy[ch].push_back(busy[ch]);
        end
      end
    end
  end

  // Answer payload fetches after a random latency, or hold one back
  for (genvar ch = 0; ch < Chans; ch++) begin : g_fetch
    // A request issued in the last clock of a pending frame is legal
    bit pending_prev[Chans];
    always @(posedge clk) pending_prev[ch] <= tx_req[ch].valid || busy[ch];

    always @(posedge clk) begin
      if (!rst_n) begin
        rsp_state[ch] = 0;
        exp_next_word[ch] = 0;
        withhold[ch] = -1;
      end else begin
        if (rsp_state[ch] == 2) begin
          rsp_state[ch] = 0;
        end else if (rsp_state[ch] == 1) begin
          if (!fetch_req[ch].valid || int'(fetch_req[ch].buffer) != rsp_buffer[ch]
              || int'(fetch_req[ch].word) != rsp_word[ch]) begin
            fail(ch, "fetch request changed before its response");
          end
        end else if (fetch_req[ch].valid) begin
          rsp_buffer[ch] = fetch_req[ch].buffer;
          rsp_word[ch]   = fetch_req[ch].word;
          if (!tx_req[ch].valid && !busy[ch] && !pending_prev[ch]) begin
            fail(ch, "fetch request without a pending frame");
          end
          if (rsp_buffer[ch] != exp_buffer[ch] || rsp_word[ch] != exp_next_word[ch]
              || exp_next_word[ch] >= exp_words[ch]) begin
            fail(ch, $sformatf(
                 "fetch of buffer %0d word %0d, expected buffer %0d word %0d of %0d",
                 rsp_buffer[ch],
                 rsp_word[ch],
                 exp_buffer[ch],
                 exp_next_word[ch],
                 exp_words[ch]
                 ));
          end
          exp_next_word[ch]++;
          rsp_state[ch] = 1;
          rsp_count[ch] = $urandom_range(latency_max, 0);
          if (rsp_word[ch] == withhold[ch]) begin
            rsp_count[ch] = -1;
          end
        end
      end
    end

    always @(negedge clk) begin
      fetch_rsp[ch] <= '0;
      if (rsp_state[ch] == 1) begin
        if (rsp_count[ch] == 0 || (rsp_count[ch] < 0 && release_held[ch])) begin
          fetch_rsp[ch].valid <= 1'b1;
          fetch_rsp[ch].data  <= mem[ch][rsp_buffer[ch]][rsp_word[ch]];
          fetch_rsp[ch].uncorrectable <= rsp_word[ch] == poison[ch];
          rsp_state[ch] = 2;
          if (rsp_count[ch] < 0) begin
            withhold[ch] = -1;
            release_held[ch] = 0;
          end
        end else if (rsp_count[ch] > 0) begin
          rsp_count[ch]--;
        end
      end
    end
  end

  // Check decoder events in loop-back runs
  int unsigned dec_state       [Chans];
  int unsigned dec_bytes       [Chans];
  int unsigned dec_wait        [Chans];
  byte_q_t     dec_expect_bytes[Chans];

  for (genvar ch = 0; ch < Chans; ch++) begin : g_decoder
    always @(posedge clk) begin
      if (rst_n && loopback) begin
        stg_dec_evt_t ev;
        ev = dec_evt[ch];
        if (show_events && (ev.frame_start || ev.header_valid || ev.frame_end || ev.symbol_cas
                      || ev.symbol_wus)) begin
          $display(
              "event ch%0d cycle %0d: decoder start %0d stamp %0d header %0d %h end %0d err %b",
              ch, cyc, ev.frame_start, ev.tstamp, ev.header_valid, ev.header, ev.frame_end,
              ev.frame_err);
        end
        if (ev.frame_start || ev.header_valid || ev.byte_valid || ev.frame_end
            || ev.symbol_cas || ev.symbol_wus) begin
          if (dec_q[ch].size() == 0) begin
            fail(ch, $sformatf("decoder event %h with nothing sent", ev));
          end else begin
            expect_t e;
            e = dec_q[ch][0];
            if (e.kind == KindCas) begin
              if (!ev.symbol_cas || ev.frame_start || ev.frame_end)
                fail(ch, "expected a CAS event");
              void'(dec_q[ch].pop_front());
              dec_frames_checked[ch]++;
            end else if (e.kind == KindWus) begin
              if (!ev.symbol_wus || ev.frame_start || ev.frame_end)
                fail(ch, "expected a WUS event");
              dec_state[ch]++;
              if (dec_state[ch] == 2) begin
                void'(dec_q[ch].pop_front());
                dec_state[ch] = 0;
                dec_frames_checked[ch]++;
              end
            end else begin
              automatic int offset = 8 * (e.tss_len + 3);
              if (ev.frame_start) begin
                automatic int diff = int'($signed(ev.tstamp - (e.go_stamp + StampW'(offset))));
                if (dec_state[ch] != 0) fail(ch, "frame start in the middle of a frame");
                if (diff < -1 || diff > 1) begin
                  fail(
                      ch, $sformatf(
                      "tstamp %0d, first edge at stamp %0d", ev.tstamp, e.go_stamp + StampW'(offset)
                      ));
                end
                dec_expect_bytes[ch] = frame_bytes(ch, e);
                dec_state[ch] = 1;
                dec_bytes[ch] = 0;
              end
              if (ev.header_valid) begin
                if (dec_state[ch] != 1) fail(ch, "header before frame start");
                if (!ev.header_crc_ok || ev.header != e.header) begin
                  fail(ch, $sformatf(
                       "decoded header %h ok %0d, sent %h", ev.header, ev.header_crc_ok, e.header));
                end
                dec_state[ch] = 2;
              end
              if (ev.byte_valid) begin
                int index;
                bit want_vector;
                index = 7 + dec_bytes[ch];
                want_vector = e.header.membership && dec_bytes[ch] < 8;
                if (dec_state[ch] != 2) begin
                  fail(ch, "byte before the header");
                end else if (ev.byte_vector != want_vector) begin
                  fail(ch, $sformatf("byte %0d has byte_vector %0d", dec_bytes[ch], ev.byte_vector
                       ));
                end else if (index >= dec_expect_bytes[ch].size() - 4
                             || ev.byte_data != dec_expect_bytes[ch][index]) begin
                  fail(ch, $sformatf("decoded byte %0d is %h", dec_bytes[ch], ev.byte_data));
                end
                dec_bytes[ch]++;
              end
              if (ev.frame_end) begin
                automatic int n = 2 * int'(e.header.length) + (e.header.membership ? 8 : 0);
                stg_frame_err_t want_err;
                want_err = '0;
                want_err.frame_crc = e.bad_word >= 0;
                if (ev.frame_err != want_err) begin
                  fail(ch, $sformatf("decoder frame_err %b, expected %b", ev.frame_err, want_err));
                end
                if (ev.frame_err.frame_crc) dec_rejected[ch]++;
                if (dec_bytes[ch] != n)
                  fail(ch, $sformatf("%0d bytes decoded of %0d", dec_bytes[ch], n));
                void'(dec_q[ch].pop_front());
                dec_state[ch] = 0;
                dec_frames_checked[ch]++;
              end
            end
          end
          dec_wait[ch] = 0;
        end else if (busy[ch]) begin
          dec_wait[ch] = 0;
        end else if (dec_q[ch].size() != 0) begin
          dec_wait[ch]++;
          if (dec_wait[ch] == 200 * clocks_per_ut) begin
            fail(ch, "decoder gave no event for a transmission");
            void'(dec_q[ch].pop_front());
            dec_state[ch] = 0;
          end
        end
      end
    end
  end

  // Pick a random header
  function automatic stg_header_t random_header(input bit allow_null);
    stg_header_t h;
    int pick = $urandom_range(9, 0);
    h = {$urandom(), $urandom()};
    h.null_frame = allow_null && ($urandom_range(9, 0) == 0);
    h.membership = $urandom_range(2, 0) == 0;
    if (pick == 0) h.length = 0;
    else if (pick == 1) h.length = 127;
    else if (pick == 2) h.length = 1;
    return h;
  endfunction

  // Wait for the negative edge of a microtick cycle
  task automatic wait_utick_cycle();
    do @(negedge clk); while (!utick);
  endtask

  // Send one frame, CAS or wakeup pattern on a channel
  task automatic send(input int ch, input kind_e kind, input stg_header_t header, input int lead,
                      input int withhold_word, input int bad_word = -1);
    expect_t e;
    int unsigned resets_at_start = reset_count;
    int unsigned resets_at_go;
    int unsigned done_at_go;
    e.kind = kind;
    e.header = header;
    e.vector = {$urandom(), $urandom()};
    e.buffer = $urandom_range(NumBuffers - 1, 0);
    e.tss_len = $urandom_range(15, 3);
    e.withhold_word = withhold_word;
    e.bad_word = kind == KindFrame && !header.null_frame ? bad_word : -1;

    @(negedge clk);
    cfg[ch].tss_len = 4'(e.tss_len);
    if (kind == KindFrame) begin
      exp_buffer[ch] = e.buffer;
      exp_next_word[ch] = 0;
      exp_words[ch] = header.null_frame ? 0 : (int'(header.length) + 1) / 2;
      withhold[ch] = withhold_word;
      poison[ch] = e.bad_word;
      tx_req[ch].header = header;
      tx_req[ch].buffer = BufW'(e.buffer);
      tx_req[ch].valid = 1'b1;
      vector[ch] = e.vector;
    end
    repeat (lead) @(negedge clk);
    wait_utick_cycle();

    // Words 0 and 1 are fetched as soon as the request rises
    if (kind == KindFrame && lead > 2 * (int'(latency_max) + 4) && withhold_word < 0
        && reset_count == resets_at_start) begin
      int words = header.null_frame ? 0 : (int'(header.length) + 1) / 2;
      if (exp_next_word[ch] != (words < 2 ? words : 2)) begin
        fail(
            ch, $sformatf(
            "%0d words prefetched before go, expected %0d", exp_next_word[ch], words < 2 ? words : 2
            ));
      end
    end
    e.go_stamp = stamp;
    if (show_events) begin
      $display("event ch%0d cycle %0d: go kind %0d stamp %0d tss %0d header %h", ch, cyc, kind,
               stamp, e.tss_len, header);
    end
    exp_q[ch].push_back(e);
    if (loopback) dec_q[ch].push_back(e);
    resets_at_go = reset_count;
    done_at_go   = done_count[ch];
    unique case (kind)
      KindFrame: tx_go[ch] = 1'b1;
      KindCas:   cas_go[ch] = 1'b1;
      default:   wus_go[ch] = 1'b1;
    endcase
    @(negedge clk);
    tx_go[ch]  = 1'b0;
    cas_go[ch] = 1'b0;
    wus_go[ch] = 1'b0;
    vector[ch] = {$urandom(), $urandom()};

    // Release a held word well after the abort so the late answer is dropped
    wait (done_count[ch] != done_at_go || reset_count != resets_at_go);
    if (reset_count != resets_at_go) begin
      tx_req[ch].valid = 1'b0;
      @(negedge clk);
      return;
    end
    if (withhold_word >= 0) begin
      repeat ($urandom_range(60, 5)) @(negedge clk);
      release_held[ch] = 1;
    end
    @(negedge clk);
    if (kind == KindFrame && withhold_word < 0 && exp_next_word[ch] != exp_words[ch]) begin
      fail(ch, $sformatf("%0d words fetched of %0d", exp_next_word[ch], exp_words[ch]));
    end
    tx_req[ch].valid = 1'b0;
    poison[ch] = -1;
    if (loopback) repeat ($urandom_range(40, 12) * 8 * clocks_per_ut) @(negedge clk);
    else repeat ($urandom_range(40, 2)) @(negedge clk);
  endtask

  // Raise a request and withdraw it before go
  task automatic cancel(input int ch);
    stg_header_t header = random_header(1'b0);
    @(negedge clk);
    exp_buffer[ch] = $urandom_range(NumBuffers - 1, 0);
    exp_next_word[ch] = 0;
    exp_words[ch] = (int'(header.length) + 1) / 2;
    tx_req[ch].header = header;
    tx_req[ch].buffer = BufW'(exp_buffer[ch]);
    tx_req[ch].valid = 1'b1;
    repeat ($urandom_range(30, 0)) @(negedge clk);
    tx_req[ch].valid = 1'b0;
    repeat ($urandom_range(5, 1)) @(negedge clk);
  endtask

  // Run one channel's share of a test
  task automatic run_channel(input int ch, input int count);
    for (int n = 0; n < count; n++) begin
      int pick = $urandom_range(99, 0);
      int lead = $urandom_range(400, 80);
      // Go right after the request rises now and then
      if (pick % 20 == 7) lead = 0;
      if (test_name == "underrun") begin
        stg_header_t h = random_header(1'b0);
        int words;
        h.null_frame = 1'b0;
        if (h.length < 2) h.length = 2 + $urandom_range(125, 0);
        words = (int'(h.length) + 1) / 2;
        send(ch, KindFrame, h, lead, (n % 2 == 0) ? $urandom_range(words - 1, 0) : -1);
      end else if (test_name == "symbols" && pick < 30) begin
        send(ch, (pick < 15) ? KindCas : KindWus, '0, lead, -1);
      end else if (test_name == "loopback" && pick < 10) begin
        send(ch, (pick < 6) ? KindCas : KindWus, '0, lead, -1);
      end else begin
        stg_header_t h = random_header(1'b1);
        int bad = -1;
        if (pick >= 90 && test_name != "loopback") cancel(ch);

        // Flag one payload word uncorrectable in every other frame with a payload
        if (bad_words && n % 2 == 0 && h.length != 0 && !h.null_frame) begin
          int words = (int'(h.length) + 1) / 2;
          bad = pick % 4 == 0 ? words - 1 : pick % 4 == 1 ? 0 : $urandom_range(words - 1, 0);
        end
        send(ch, KindFrame, h, lead, -1, bad);
      end
      if (n % 10 == 9) $display("ch%0d: %0d of %0d sent", ch, n + 1, count);
    end
  endtask

  // Pulse the reset a little after the clock edge, so drivers of that edge act first
  task automatic pulse_reset();
    #1ns;
    rst_n = 1'b0;
    reset_count++;
    repeat ($urandom_range(3, 1)) @(negedge clk);
    #1ns;
    rst_n = 1'b1;
  endtask

  // Reset at random points of the traffic, then send at once after a last reset
  task automatic run_resets(input int count);
    bit stop = 0;
    fork
      begin
        fork
          run_channel(0, count);
          run_channel(1, count);
        join
        stop = 1;
      end
      while (!stop) begin
        repeat ($urandom_range(25000, 200) * clocks_per_ut) @(negedge clk);
        if (!stop) pulse_reset();
      end
    join
    @(negedge clk);
    pulse_reset();
    fork
      send(0, KindFrame, random_header(1'b1), 0, -1);
      send(1, KindFrame, random_header(1'b1), 0, -1);
    join
    $display("%0d resets, %0d transmissions cut by one", reset_count, resets_in_frame);
    if (resets_in_frame == 0) fail(0, "no reset hit a transmission");
  endtask

  // Send on both channels with the same go clock
  task automatic run_both(input int count);
    for (int n = 0; n < count; n++) begin
      stg_header_t h = random_header(1'b1);
      int lead = $urandom_range(300, 80);
      fork
        send(0, KindFrame, h, lead, -1);
        send(1, KindFrame, h, lead, -1);
      join
      if (n % 10 == 9) $display("both: %0d of %0d sent", n + 1, count);
    end
  endtask

  // Stop a run that hangs
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // Main sequence
  initial begin
    byte_q_t check = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("lat=%d", latency_max));
    void'($value$plusargs("test=%s", test_name));
    bad_words = $test$plusargs("bad_words");
    void'($urandom(seed));
    loopback = test_name == "loopback";
    show_events = $test$plusargs("show_events");
    clocks_per_ut = (rate == 0) ? 1 : (rate == 1) ? 2 : 4;
    $display("tb_chan_enc: test %s seed %0d rate %0d frames %0d latency 0..%0d", test_name, seed,
             rate, frames, latency_max);

    // Check the reference CRCs against their catalogue values
    if (ref_crc16(check) != 16'h29B1 || ref_crc32c(check) != 32'hE306_9283) begin
      $display("TEST FAILED: reference CRC check values wrong");
      $fatal(1);
    end

    for (int ch = 0; ch < Chans; ch++) begin
      cfg[ch] = '0;
      cfg[ch].rate = stg_rate_e'(rate);
      cfg[ch].tss_len = 4'd5;
      tx_req[ch] = '0;
      vector[ch] = '0;
      fetch_rsp[ch] = '0;
      withhold[ch] = -1;
      poison[ch] = -1;
      for (int b = 0; b < NumBuffers; b++) begin
        for (int w = 0; w < WordsPerBuffer; w++) mem[ch][b][w] = $urandom();
      end
    end
    tx_go  = '0;
    cas_go = '0;
    wus_go = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (loopback ? 40 * 8 * clocks_per_ut : 10) @(negedge clk);

    // Independent channels, then lockstep
    if (test_name == "reset") begin
      run_resets(frames);
    end else begin
      fork
        run_channel(0, frames);
        run_channel(1, frames);
      join
    end
    if (test_name == "random" || test_name == "loopback") run_both(frames / 4 + 1);
    repeat (300 * clocks_per_ut) @(negedge clk);

    for (int ch = 0; ch < Chans; ch++) begin
      $display(
          "ch%0d: %0d frames and %0d symbols checked on the wire, %0d underruns, %0d by the decoder",
          ch, frames_checked[ch], symbols_checked[ch], underruns_seen[ch], dec_frames_checked[ch]);
      if (exp_q[ch].size() != 0) fail(ch, "transmissions never started");
      if (loopback && dec_q[ch].size() != 0) fail(ch, "transmissions the decoder never reported");
      if (frames_checked[ch] + symbols_checked[ch] + underruns_seen[ch] == 0)
        fail(ch, "nothing checked");
      if (bad_words) begin
        $display("ch%0d: %0d frames with the CRC inverted, %0d rejected by the decoder", ch,
                 inverted_seen[ch], dec_rejected[ch]);
        if (inverted_seen[ch] == 0) fail(ch, "no frame with an uncorrectable word");
        if (loopback && dec_rejected[ch] != inverted_seen[ch]) begin
          fail(ch, "decoder did not reject every frame with the CRC inverted");
        end
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
