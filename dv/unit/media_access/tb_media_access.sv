// Media access unit testbench

`timescale 1ns / 1ps

module tb_media_access;
  import stg_pkg::*;

  localparam int unsigned ClocksPerMt = 80;

  // Requested slot as the testbench expects it
  typedef struct {
    int unsigned  slot;
    int unsigned  cycle;
    int unsigned  epoch;
    longint       trigger;
    longint       ap_at;
    longint       due;
    longint       answered;
    bit           is_accepted;
    bit           is_answered;
    bit           late;
    stg_tx_desc_t desc[NumChannels];
    bit           prepared[NumChannels];
    bit           key_null[NumChannels];
    stg_header_t  header[NumChannels];
    bit           dynamic;
    bit           at_cas;
    logic [1:0]   skip;
  } token_t;

  // Transmit lock held by the modelled message handler
  typedef struct {
    int unsigned ch;
    int unsigned buffer;
    int          token;
    bit          went;
    longint      deadline;
  } lock_t;

  logic                  clk;
  logic                  rst_n;

  stg_cfg_t              cfg;
  stg_tb_t               tb;
  stg_poc_ctrl_t         poc;
  stg_match_req_t        match_req;
  logic                  match_ready;
  stg_match_rsp_t        match_rsp;
  stg_tx_release_t       tx_release  [NumChannels];
  stg_tx_req_t           tx_req      [NumChannels];
  logic            [1:0] tx_go;
  logic            [1:0] cas_go;
  logic            [1:0] wus_go;
  logic            [1:0] enc_busy;
  logic            [1:0] enc_done;
  logic            [1:0] enc_fetch;
  logic            [1:0] own_tx;
  logic                  sync_started;
  logic                  lock_late;
  stg_dec_evt_t          dec_evt     [NumChannels];
  logic                  minislot_ap;
  logic                  minislot_off;
  stg_dyn_slot_t         dyn_slot    [NumChannels];
  stg_dyn_evt_t          dyn_evt;
  logic            [1:0] mts_pending;
  logic            [1:0] mts_sent;
  logic                  cfg_ready;

  // Encoder side of the DUT: the encoder model, or the real encoders in the freeze tests
  bit                    freeze_mode;
  logic            [1:0] enc_busy_in;
  logic            [1:0] enc_done_in;
  logic            [1:0] enc_fetch_in;
  stg_fetch_req_t        real_fetch_req [NumChannels];
  stg_fetch_rsp_t        real_fetch_rsp [NumChannels];
  int unsigned           real_fetch_wait[NumChannels];
  int unsigned           real_fetch_count[NumChannels];
  logic            [1:0] real_txd;
  logic            [1:0] real_txen_n;
  logic            [1:0] real_busy;
  logic            [1:0] real_done;
  logic            [1:0] real_underrun;
  logic            [1:0] real_crc_inverted;

  assign enc_busy_in  = freeze_mode ? real_busy : enc_busy;
  assign enc_done_in  = freeze_mode ? real_done : enc_done;
  assign enc_fetch_in = freeze_mode ? {real_fetch_req[ChB].valid, real_fetch_req[ChA].valid} :
      enc_fetch;

  stg_media_access dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .cfg_i        (cfg),
      .tb_i         (tb),
      .poc_i        (poc),
      .dec_evt_i    (dec_evt),
      .mem_flag_i   (1'b0),
      .match_req_o  (match_req),
      .match_ready_i(match_ready),
      .match_rsp_i  (match_rsp),
      .tx_release_o (tx_release),
      .tx_req_o     (tx_req),
      .tx_go_o      (tx_go),
      .cas_go_o     (cas_go),
      .wus_go_o     (wus_go),
      .minislot_ap_o(minislot_ap),
      .minislot_off_o(minislot_off),
      .enc_busy_i   (enc_busy_in),
      .enc_done_i   (enc_done_in),
      .enc_fetch_i  (enc_fetch_in),
      .own_tx_o     (own_tx),
      .sync_started_o(sync_started),
      .lock_late_o  (lock_late),
      .dyn_slot_o   (dyn_slot),
      .dyn_evt_o    (dyn_evt),
      .mts_pending_i(mts_pending),
      .mts_sent_o   (mts_sent),
      .cfg_ready_o  (cfg_ready)
  );

  // Send with the real encoders in the freeze tests, and keep them quiet otherwise
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_enc
    stg_chan_enc u_enc (
        .clk_i         (clk),
        .rst_n_i       (rst_n),
        .cfg_i         (cfg),
        .utick_i       (tb.utick),
        .tx_req_i      (tx_req[ch]),
        .tx_go_i       (freeze_mode && tx_go[ch]),
        .cas_go_i      (freeze_mode && cas_go[ch]),
        .wus_go_i      (1'b0),
        .wus_stop_i    (1'b0),
        .minislot_ap_i (minislot_ap),
        .minislot_off_i(minislot_off),
        .vector_i      (64'd0),
        .fetch_req_o   (real_fetch_req[ch]),
        .fetch_rsp_i   (real_fetch_rsp[ch]),
        .txd_o         (real_txd[ch]),
        .txen_n_o      (real_txen_n[ch]),
        .busy_o        (real_busy[ch]),
        .done_o        (real_done[ch]),
        .underrun_o    (real_underrun[ch]),
        .crc_inverted_o(real_crc_inverted[ch])
    );

    // Answer each payload fetch after 1 to 6 clocks, as the message RAM does
    // The latency and data come from the request and a count, not from $urandom, so that the
    // random stream of the other tests stays as it was.
    always @(posedge clk) begin
      if (!rst_n) begin
        real_fetch_rsp[ch]  <= '0;
        real_fetch_wait[ch] <= 0;
        real_fetch_count[ch] <= 0;
      end else begin
        real_fetch_rsp[ch] <= '0;
        if (real_fetch_req[ch].valid && !real_fetch_rsp[ch].valid) begin
          if (real_fetch_wait[ch] == 0) begin
            real_fetch_rsp[ch].valid <= 1'b1;
            real_fetch_rsp[ch].data  <= {2'b10, real_fetch_req[ch].buffer, 17'(real_fetch_count[ch]),
                                         real_fetch_req[ch].word};
            real_fetch_wait[ch]      <= (real_fetch_count[ch] * 7 + ch) % 6;
            real_fetch_count[ch]     <= real_fetch_count[ch] + 1;
          end else begin
            real_fetch_wait[ch] <= real_fetch_wait[ch] - 1;
          end
        end
      end
    end
  end

  // Test knobs
  int unsigned seed;
  int unsigned cycles_to_run;
  int unsigned late_pct;
  int unsigned stop_pct;
  int unsigned restart_pct;
  int unsigned ready_pct;
  int unsigned allowed_pct;
  int unsigned key_hit_pct;
  int unsigned rate_sel;
  int unsigned start_mode;
  int unsigned resets_left;
  int unsigned fetch_pct;
  int unsigned nit_stop_pct;
  int unsigned shadow_stop_pct;
  int unsigned shadow_halt_pct;
  int unsigned underrun_pct;
  bit          shadow_end;
  bit          need_shadow_edges;
  bit          need_underrun_holds;
  bit          need_late;
  bit          need_null;
  bit          need_stops;
  bit          need_restarts;
  bit          need_fetch_holds;

  // Schedule as configured
  int unsigned static_slots;
  int unsigned slot_len;
  int unsigned ap;
  int unsigned dyn_len;
  int unsigned symbol_len;
  int unsigned nit_len;
  int unsigned cycle_len;

  // Testbench time base state
  longint      now;
  int unsigned ut_div;
  int unsigned mt_div;
  int unsigned mt_pos;
  int unsigned cycle_count;
  int unsigned epoch;
  int          idle_left;
  longint      cas_start_at;
  bit          cas_due;
  int unsigned cycles_done;
  longint      stop_at;
  longint      halt_at;
  longint      reset_at;
  longint      last_due;
  bit          ending;
  bit          quick_restart;

  // Message handler and encoder model state
  token_t      tokens             [          $];
  int          pending_rsp        [          $];
  lock_t       locks              [          $];
  int unsigned enc_left           [NumChannels];
  bit          own_model          [NumChannels];
  bit          lock_late_expected;
  bit          sync_started_expected;
  stg_tx_req_t tx_req_prev        [NumChannels];
  longint      shadow_due         [NumChannels];
  int          shadow_token       [NumChannels];
  int unsigned fetch_left         [NumChannels];
  int unsigned fetch_buffer       [NumChannels];
  bit          fetch_done         [NumChannels];
  int unsigned fetch_words        [NumChannels];
  bit          released           [NumChannels];
  int unsigned released_buffer    [NumChannels];
  bit          low_since_slot     [NumChannels];

  // Counters for the summary
  int unsigned n_requests;
  int unsigned n_go;
  int unsigned n_late;
  int unsigned n_release_sent;
  int unsigned n_release_unsent;
  int unsigned n_null;
  int unsigned n_sync_go;
  int unsigned n_cas;
  int unsigned n_stops;
  int unsigned n_shadow_halts;
  int unsigned n_restarts;
  int unsigned n_resets;
  int unsigned n_fetches;
  int unsigned n_fetch_holds;
  int unsigned n_shadow_edges;
  int unsigned n_underruns;
  int unsigned n_underrun_holds;
  int unsigned n_errors;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  // Report a mismatch and stop after a few
  function automatic void fail(input string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    n_errors++;
    if (n_errors >= 5) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1);
    end
  endfunction

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Draw the buffer a slot matches on a channel, with noise in the fields of a miss
  function automatic stg_tx_desc_t make_desc(input int unsigned slot);
    stg_tx_desc_t d;
    int unsigned  hit_pct;
    hit_pct   = (slot == int'(cfg.key_slot)) ? key_hit_pct : 70;
    d         = '0;
    d.hit     = ($urandom % 100) < hit_pct && !freeze_mode;
    d.buffer  = BufW'($urandom % NumBuffers);
    d.pending = ($urandom % 100) < 80;
    d.length  = LengthW'($urandom % 128);
    d.shadow  = dyn_shadow && slot != int'(cfg.key_slot) && ($urandom % 100) < 40;
    return d;
  endfunction

  // Header a prepared frame must carry
  function automatic stg_header_t expected_header(input int unsigned slot, input int unsigned cycle,
                                                  input stg_tx_desc_t d, input stg_poc_ctrl_t p);
    stg_header_t h;
    bit key;
    key          = slot == int'(cfg.key_slot);
    h            = '0;
    h.sync       = key && !d.shadow && (p.tx_sync || p.tx_startup);
    h.startup    = key && !d.shadow && p.tx_startup;
    h.null_frame = !d.hit || !d.pending;
    h.slot_id    = SlotW'(slot);
    h.cycle      = CycleW'(cycle);
    h.length     = d.hit ? d.length : '0;
    h.node_id    = cfg.node_id;
    return h;
  endfunction

  // Position of a macrotick count within the cycle
  function automatic stg_tb_t position(input int unsigned m, input stg_tb_t base);
    stg_tb_t t;
    t             = base;
    t.mt_in_cycle = MtCycleW'(m);
    if (m < static_slots * slot_len) begin
      t.segment    = SEG_STATIC;
      t.slot       = StaticSlotW'(m / slot_len + 1);
      t.mt_in_slot = SlotLenW'(m % slot_len);
    end else begin
      t.slot       = '0;
      t.mt_in_slot = '0;
      if (m < static_slots * slot_len + dyn_len) begin
        t.segment = SEG_DYNAMIC;
      end else if (m < static_slots * slot_len + dyn_len + symbol_len) begin
        t.segment = SEG_SYMBOL;
      end else begin
        t.segment = SEG_NIT;
      end
    end
    return t;
  endfunction

  // Find the token of a slot in the current schedule epoch
  function automatic int find_token(input int unsigned slot, input int unsigned cycle);
    for (int i = tokens.size() - 1; i >= 0; i--) begin
      if (tokens[i].slot == slot && tokens[i].cycle == cycle && tokens[i].epoch == epoch) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Record a request the DUT owes, triggered in the next clock
  function automatic void expect_request(input int unsigned slot, input int unsigned cycle,
                                         input longint ap_at);
    token_t t;
    t.slot        = slot;
    t.cycle       = cycle % 64;
    t.epoch       = epoch;
    t.trigger     = now + 1;
    t.ap_at       = ap_at;
    t.due         = 0;
    t.answered    = 0;
    t.is_accepted = 1'b0;
    t.is_answered = 1'b0;
    t.late        = 1'b0;
    t.dynamic     = 1'b0;
    t.at_cas      = 1'b0;
    t.skip        = 2'b00;
    for (int ch = 0; ch < NumChannels; ch++) begin
      t.desc[ch]     = make_desc(slot);
      t.prepared[ch] = 1'b0;
      t.key_null[ch] = 1'b0;
      t.header[ch]   = '0;
    end
    tokens.push_back(t);
  endfunction

  // Pick the configuration
  task automatic setup();
    static_slots        = rand_range(3, 8);
    slot_len            = rand_range(8, 20);
    ap                  = rand_range(1, 3);
    dyn_len             = 0;
    symbol_len          = rand_range(0, 3);
    nit_len             = rand_range(2, 6);
    cycle_len           = static_slots * slot_len + dyn_len + symbol_len + nit_len;

    cfg                 = '0;
    cfg.node_id         = NodeW'(rand_range(0, 63));
    cfg.coldstart       = 1'b1;
    cfg.sync_node       = 1'b1;
    cfg.key_slot        = StaticSlotW'(start_mode == 1 ? 1 : rand_range(1, static_slots));
    cfg.rate            = stg_rate_e'(rate_sel);
    cfg.tss_len         = 4'd5;
    cfg.channels        = 2'(rand_range(1, 3));
    cfg.cycle_len       = MtCycleW'(cycle_len);
    cfg.static_slots    = StaticSlotW'(static_slots);
    cfg.static_slot_len = SlotLenW'(slot_len);
    cfg.action_point    = 6'(ap);
    cfg.minislots       = '0;
    cfg.minislot_len    = 6'(2);
    cfg.symbol_window   = 8'(symbol_len);
    cfg.nit_len         = 10'(nit_len);
    cfg.shadow_delay    = 8'(dyn_shadow ? ap * int'(ut_per_mt(cfg.rate)) / 8 : 0);

    // Let the takeover delay reach the slot end exactly
    if (shadow_end) cfg.shadow_delay = 8'((slot_len - ap) * int'(ut_per_mt(cfg.rate)) / 8);
    $display(
        "config: %0d slots of %0d MT, D %0d, dynamic %0d, symbol %0d, NIT %0d, key %0d, channels %b, rate %0d",
        static_slots, slot_len, ap, dyn_len, symbol_len, nit_len, cfg.key_slot, cfg.channels,
        rate_sel);
  endtask

  // Start the schedule as leader after its CAS, at integration or at any static position
  task automatic start_schedule(input int unsigned mode);
    int unsigned m;
    stg_tb_t t;
    if (mode != 1) epoch++;
    quick_restart = 1'b0;
    if (mode == 1) begin
      m = 0;
      cycle_count = 0;
    end else if (mode == 2) begin
      m = rand_range(0, static_slots - 1) * slot_len + ap + rand_range(1, slot_len - ap - 1);
      cycle_count = rand_range(0, 63);
    end else begin
      m = rand_range(0, static_slots * slot_len - 1);
      cycle_count = rand_range(0, 63);
    end
    mt_pos = m;
    t = '0;
    t.stamp = tb.stamp;
    t.ap_stamp = tb.ap_stamp;
    t.utick = tb.utick;
    t.running = 1'b1;
    t = position(m, t);
    t.cycle = CycleW'(cycle_count);
    t.cycle_start = m == 0;
    t.slot_start = t.mt_in_slot == 0;
    mt_div = 0;

    // Slot 1 of cycle 0 was asked for at the CAS, and a start inside a slot asks for nothing
    if (mode == 1) begin
      int ti;
      ti = find_token(1, 0);
      if (ti >= 0) tokens[ti].ap_at = now + 1 + longint'(ap) * ClocksPerMt;
    end
    if (t.slot_start && t.slot < static_slots) begin
      expect_request(t.slot + 1, cycle_count,
                     now + 1 + longint'(slot_len - t.mt_in_slot + ap) * ClocksPerMt);
    end
    tb <= t;
    $display("[%0t] schedule start mode %0d: cycle %0d slot %0d mt_in_slot %0d", $time, mode,
             cycle_count, t.slot, t.mt_in_slot);
  endtask

  // Advance the testbench time base by one clock
  task automatic advance_time_base();
    stg_tb_t t;
    int unsigned m;
    t = tb;
    t.cycle_start = 1'b0;
    t.slot_start = 1'b0;
    t.action_point = 1'b0;
    t.slot_end = 1'b0;
    t.static_end = 1'b0;
    t.nit_start = 1'b0;
    t.cycle_end = 1'b0;
    t.utick = 1'b0;
    t.mtick = 1'b0;

    ut_div++;
    if (ut_div >= clocks_per_ut(cfg.rate)) begin
      ut_div  = 0;
      t.utick = 1'b1;
      t.stamp = t.stamp + 1;
      mt_div++;
      if (mt_div >= ut_per_mt(cfg.rate)) begin
        mt_div  = 0;
        t.mtick = 1'b1;
      end
    end

    if (!tb.running) begin
      tb <= t;
      if (idle_left > 0) begin
        idle_left--;
      end else if (t.mtick && !ending && cas_start_at < 0) begin
        int unsigned mode;
        mode = (start_mode == 0) ? rand_range(1, 3) : start_mode;
        if (quick_restart) mode = rand_range(2, 3);
        if (mode == 1) begin
          cas_start_at = now + longint'(48 * 8 * clocks_per_ut(cfg.rate));
          cas_due = 1'b1;
        end else begin
          start_schedule(mode);
        end
      end else if (t.mtick && cas_start_at >= 0 && now >= cas_start_at) begin
        cas_start_at = -1;
        start_schedule(1);
      end
      return;
    end

    if (stop_at == now + 1) begin
      t.running = 1'b0;
      t.segment = SEG_STATIC;
      t.slot = '0;
      t.mt_in_slot = '0;
      n_stops++;
      idle_left = rand_range(50, 3000);

      // Come back from a halt only after any frame has ended, as a restart through CONFIG and a
      // listen on the channel takes longer than a frame
      if (halt_at >= 0) idle_left = rand_range(slot_len * ClocksPerMt, slot_len * ClocksPerMt + 3000);

      // Stay stopped after a freeze until the testbench resets the node
      if (freeze_mode) idle_left = 1 << 30;

      // Integrate again at once now and then, with the run request held high through the stop
      if (!ending && ($urandom % 100) < restart_pct) begin
        quick_restart = 1'b1;
        idle_left = 0;
        n_restarts++;
      end
      $display("[%0t] schedule stop%s", $time, quick_restart ? ", quick restart" : "");
      tb <= t;
      return;
    end

    if (t.mtick) begin
      m = mt_pos + 1;
      if (m >= cycle_len) begin
        m = 0;
        cycle_count = (cycle_count + 1) % 64;
        t.cycle_start = 1'b1;
        t.cycle_end = 1'b1;
        cycles_done++;
        if (cycles_done % 10 == 0) begin
          $display("[%0t] cycle %0d: %0d requests, %0d frames, %0d late, %0d null, %0d stops",
                   $time, cycles_done, n_requests, n_go, n_late, n_null, n_stops);
        end
        if (($urandom % 100) < stop_pct) begin
          stop_at = now + 1 + longint'(rand_range(1, cycle_len * ClocksPerMt));
        end
      end
      mt_pos = m;
      t = position(m, t);
      t.cycle = CycleW'(cycle_count);
      t.slot_start = t.segment == SEG_STATIC && t.mt_in_slot == 0;
      t.slot_end = tb.segment == SEG_STATIC && tb.slot != 0 &&
          (t.slot_start || t.segment != SEG_STATIC);
      t.static_end = m == static_slots * slot_len;
      t.nit_start = m == static_slots * slot_len + dyn_len + symbol_len;
      if (t.segment == SEG_STATIC && t.mt_in_slot == SlotLenW'(ap)) begin
        t.action_point = 1'b1;
        t.ap_stamp = t.stamp;
      end

      // Look ahead one slot, and from the NIT to slot 1
      if (t.slot_start && t.slot < static_slots) begin
        expect_request(t.slot + 1, cycle_count, now + 1 + longint'(slot_len + ap) * ClocksPerMt);
      end
      if (t.nit_start) begin
        expect_request(1, cycle_count + 1, now + 1 + longint'(nit_len + ap) * ClocksPerMt);

        // Stop in the NIT, as at a halt, often after slot 1 is prepared
        if (!ending && stop_at < now && ($urandom % 100) < nit_stop_pct) begin
          stop_at = now + 1 + longint'(rand_range(2, 40));
        end
      end
    end
    tb <= t;
  endtask

  // Check the DUT outputs of this clock against the model
  task automatic check_outputs();
    int unsigned k;
    int          ti;
    bit          permit;

    // Requests in order, held, and out one clock after their trigger
    k = 0;
    while (k < tokens.size() && tokens[k].is_accepted) k++;
    if (k < tokens.size() && tokens[k].trigger < now && !match_req.valid) begin
      fail($sformatf("no match request for slot %0d cycle %0d", tokens[k].slot, tokens[k].cycle));
    end
    if (match_req.valid && dyn_mode && int'(match_req.slot_id) > static_slots) begin
      if (match_ready) dyn_accept_request();
    end else if (match_req.valid) begin
      if (k >= tokens.size() || tokens[k].trigger >= now) begin
        fail($sformatf(
             "unexpected match request slot %0d cycle %0d", match_req.slot_id, match_req.cycle));
      end else if (match_req.slot_id != SlotW'(tokens[k].slot) ||
                   match_req.cycle != CycleW'(tokens[k].cycle)) begin
        fail($sformatf(
             "match request slot %0d cycle %0d, expected slot %0d cycle %0d",
             match_req.slot_id,
             match_req.cycle,
             tokens[k].slot,
             tokens[k].cycle
             ));
      end else if (match_ready) begin
        tokens[k].is_accepted = 1'b1;
        n_requests++;
        // Draw the latency, some of them landing around or after the action point
        if (($urandom % 100) < late_pct) begin
          tokens[k].due = tokens[k].ap_at + longint'(rand_range(0, 60)) - 3;
        end else begin
          tokens[k].due = now + longint'(rand_range(1, 30));
        end
        if (tokens[k].due <= last_due) tokens[k].due = last_due + 1;
        if (tokens[k].due <= now) tokens[k].due = now + 1;
        last_due = tokens[k].due;
        pending_rsp.push_back(k);
      end
    end

    // CAS and wakeup go to the configured channels
    // A media test symbol goes to the encoder as a CAS on its channel
    if (cas_go != ((poc.cas_req ? cfg.channels : 2'b00) | mts_sent)) begin
      fail("cas_go does not follow cas_req and mts_sent");
    end
    if (wus_go != (poc.wus_req ? cfg.channels : 2'b00)) begin
      fail("wus_go does not follow wus_req");
    end
    if (poc.cas_req) n_cas++;

    // Lock late one clock after the action point
    if (lock_late != lock_late_expected) begin
      fail($sformatf("lock_late %0b, expected %0b", lock_late, lock_late_expected));
    end
    lock_late_expected = 1'b0;

    // Started sync frame one clock after the action point
    if (sync_started != sync_started_expected) begin
      fail($sformatf("sync_started %0b, expected %0b", sync_started, sync_started_expected));
    end
    sync_started_expected = 1'b0;

    // Own transmission from go to slot end
    for (int ch = 0; ch < NumChannels; ch++) begin
      // The freeze clock ends a dynamic frame's own transmission, which the model leaves out
      if (dyn_mode && (tb.segment != SEG_STATIC || (freeze_mode && now == freeze_stop_at))) continue;
      if (own_tx[ch] != own_model[ch]) begin
        fail($sformatf("own_tx[%0d] %0b, expected %0b", ch, own_tx[ch], own_model[ch]));
      end
    end

    // Request to the encoder stays stable while valid
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (tx_req_prev[ch].valid && tx_req[ch].valid && (tx_req_prev[ch] != tx_req[ch])) begin
        fail($sformatf("tx_req[%0d] changed while valid", ch));
      end
      tx_req_prev[ch] = tx_req[ch];
    end

    // Go only on the action point clock, a shadow's delayed clock or in the dynamic segment
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (tx_go[ch] && dyn_mode && tb.segment == SEG_DYNAMIC) begin
        dyn_on_go(ch);
      end else if (shadow_due[ch] == now) begin
        int si;
        bit want;
        si = shadow_token[ch];
        want = !low_since_slot[ch] && poc.tx_allowed && !enc_busy_in[ch];

        // The slot end or a stop on the takeover microtick leaves the slot to the next owner
        if (!tb.running || tb.slot_end || tb.static_end) begin
          want = 1'b0;
          n_shadow_edges++;
        end
        if (halt_at == now && tb.running) n_shadow_halts++;
        if (tx_go[ch] != want)
          fail($sformatf("slot %0d ch %0d: shadow tx_go %0b, expected %0b (line low since the slot start %0b)",
                         tokens[si].slot, ch, tx_go[ch], want, low_since_slot[ch]));
        if (want) dyn_n_shadow_go++;
        else dyn_n_shadow_quiet++;
        if (tx_go[ch]) begin
          n_go++;
          enc_left[ch] = rand_range(20, (slot_len - 2 * ap) * ClocksPerMt / 2);
          if (tx_req[ch].header != tokens[si].header[ch])
            fail($sformatf("slot %0d ch %0d: shadow header %h, expected %h", tokens[si].slot, ch,
                           tx_req[ch].header, tokens[si].header[ch]));
          foreach (locks[i]) begin
            if (locks[i].token == si && locks[i].ch == ch) begin
              locks[i].went = 1'b1;
              locks[i].deadline = -1;
            end
          end
        end
        shadow_due[ch] = -1;
      end else if (tx_go[ch] && !(tb.running && tb.action_point)) begin
        fail($sformatf("tx_go[%0d] off the action point", ch));
      end
    end

    // Action point: prepared frames, go and lock late
    if (tb.running && tb.action_point) begin
      ti = find_token(tb.slot, tb.cycle);
      permit = poc.tx_allowed || (tb.slot == cfg.key_slot && (poc.tx_startup || poc.tx_sync));
      if (ti >= 0 && !tokens[ti].is_answered) begin
        tokens[ti].late = 1'b1;
        lock_late_expected = 1'b1;
        n_late++;
      end
      for (int ch = 0; ch < NumChannels; ch++) begin
        bit prepared;
        bit go_expected;
        prepared = ti >= 0 && tokens[ti].is_answered && tokens[ti].prepared[ch];
        go_expected = prepared && permit && !enc_busy_in[ch] && !tokens[ti].desc[ch].shadow;
        if (prepared && tokens[ti].desc[ch].shadow && poc.tx_allowed) begin
          shadow_due[ch] = now + longint'(8 * int'(cfg.shadow_delay) * int'(clocks_per_ut(cfg.rate)));
          shadow_token[ch] = ti;

          // Stop the schedule on the takeover microtick now and then
          if (shadow_stop_pct > 0 && !ending && stop_at < now &&
              ($urandom % 100) < shadow_stop_pct) begin
            stop_at = shadow_due[ch];
          end

          // Or halt the POC on it, with the time base running on for a few clocks, as a FREEZE does
          if (shadow_halt_pct > 0 && !ending && stop_at < now && halt_at < now &&
              ($urandom % 100) < shadow_halt_pct) begin
            halt_at = shadow_due[ch];
            stop_at = halt_at + longint'(rand_range(1, 3));
          end
        end
        if (prepared) begin
          if (!tx_req[ch].valid || tx_req[ch].header != tokens[ti].header[ch] ||
              tx_req[ch].buffer != (tokens[ti].desc[ch].hit ? tokens[ti].desc[ch].buffer : '0)) begin
            fail($sformatf(
                 "slot %0d ch %0d: tx_req %0b header %h buffer %0d, expected %h %0d",
                 tb.slot,
                 ch,
                 tx_req[ch].valid,
                 tx_req[ch].header,
                 tx_req[ch].buffer,
                 tokens[ti].header[ch],
                 tokens[ti].desc[ch].hit ? tokens[ti].desc[ch].buffer : 0
                 ));
          end
        end
        if (tx_go[ch] != go_expected) begin
          fail($sformatf(
               "slot %0d cycle %0d ch %0d: tx_go %0b, expected %0b",
               tb.slot,
               tb.cycle,
               ch,
               tx_go[ch],
               go_expected
               ));
        end
        if (go_expected) begin
          n_go++;
          if (tokens[ti].key_null[ch]) n_null++;
          if (tokens[ti].header[ch].sync) sync_started_expected = 1'b1;
          enc_left[ch] = rand_range(20, (slot_len - 2 * ap) * ClocksPerMt);
        end
        foreach (locks[i]) begin
          if (locks[i].token == ti && locks[i].ch == ch) begin
            locks[i].went = go_expected;
            locks[i].deadline = go_expected ? -1 : now + longint'(slot_len - ap) * ClocksPerMt + 3;
          end
        end
      end
      if (sync_started_expected) n_sync_go++;
    end

    // Response of this clock: prepare or discard
    if (match_rsp.valid) begin
      ti = pending_rsp.pop_front();
      tokens[ti].is_answered = 1'b1;
      tokens[ti].answered = now;
      if (tokens[ti].epoch != epoch || (!tb.running && !tokens[ti].at_cas)) begin
        tokens[ti].late = 1'b1;
      end
      for (int ch = 0; ch < NumChannels; ch++) begin
        lock_t l;
        stg_poc_ctrl_t as_sent;

        // The request made at the CAS counts as sending startup frames
        as_sent = poc;
        if (tokens[ti].at_cas) begin
          as_sent.tx_startup = 1'b1;
          as_sent.tx_sync = 1'b1;
        end
        tokens[ti].key_null[ch] = !tokens[ti].desc[ch].hit && tokens[ti].slot == int'(cfg.key_slot) &&
            (as_sent.tx_startup || as_sent.tx_sync) && cfg.channels[ch];
        tokens[ti].prepared[ch] = !tokens[ti].late &&
            (tokens[ti].desc[ch].hit || tokens[ti].key_null[ch]);
        tokens[ti].header[ch] =
            expected_header(tokens[ti].slot, tokens[ti].cycle, tokens[ti].desc[ch], as_sent);
        if (tokens[ti].desc[ch].hit) begin
          l.ch = ch;
          l.buffer = tokens[ti].desc[ch].buffer;
          l.token = ti;
          l.went = 1'b0;
          l.deadline = tokens[ti].late ? now + 4 : -1;
          locks.push_back(l);
        end
      end
    end

    // Frames that can no longer start are released when the schedule stops
    if (!tb.running && cas_start_at < 0) begin
      foreach (locks[i]) begin
        if (!locks[i].went && locks[i].deadline < 0) begin
          locks[i].deadline = now + 4;
        end
      end
    end

    // Encoder done: release with sent in the next clock
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (enc_done_in[ch]) begin
        foreach (locks[i]) begin
          if (locks[i].ch == ch && locks[i].went && locks[i].deadline < 0) begin
            locks[i].deadline = now + 2;
            break;
          end
        end
      end
    end

    // Release once per lock, with the right sent flag
    for (int ch = 0; ch < NumChannels; ch++) begin
      released[ch] = 1'b0;
      if (tx_release[ch].valid) begin
        int found;
        found = -1;
        foreach (locks[i]) begin
          if (found < 0 && locks[i].ch == ch && locks[i].buffer == tx_release[ch].buffer &&
              locks[i].deadline >= 0) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("release of buffer %0d on ch %0d not due", tx_release[ch].buffer, ch));
        end else begin
          if (tx_release[ch].sent != locks[found].went) begin
            fail($sformatf(
                 "release of buffer %0d ch %0d sent %0b, expected %0b",
                 tx_release[ch].buffer,
                 ch,
                 tx_release[ch].sent,
                 locks[found].went
                 ));
          end
          // The dynamic flag matters only for a sent frame, whose pending bit it clears
          if (tx_release[ch].sent && tx_release[ch].dynamic != tokens[locks[found].token].dynamic)
            fail($sformatf("release of buffer %0d ch %0d dynamic %0b", tx_release[ch].buffer, ch,
                           tx_release[ch].dynamic));
          dyn_release(ch, tx_release[ch]);
          if (tx_release[ch].sent) n_release_sent++;
          else n_release_unsent++;
          locks.delete(found);
          released[ch] = 1'b1;
          released_buffer[ch] = tx_release[ch].buffer;
          foreach (locks[i]) begin
            if (locks[i].ch == ch && locks[i].buffer == tx_release[ch].buffer) released[ch] = 1'b0;
          end
        end
      end
    end

    // An unsent frame waits for the encoder's fetch or frame before its release
    foreach (locks[i]) begin
      if (locks[i].deadline >= 0 && !locks[i].went &&
          (fetch_left[locks[i].ch] > 0 || enc_busy_in[locks[i].ch] ||
           enc_fetch_in[locks[i].ch] && freeze_mode)) begin
        locks[i].deadline++;
        if (fetch_left[locks[i].ch] > 0 && fetch_buffer[locks[i].ch] == locks[i].buffer)
          n_fetch_holds++;
      end
    end

    // A sent frame cut by an underrun waits for the fetch still in flight
    foreach (locks[i]) begin
      if (locks[i].deadline >= 0 && locks[i].went && fetch_left[locks[i].ch] > 0 &&
          fetch_buffer[locks[i].ch] == locks[i].buffer) begin
        locks[i].deadline++;
        n_underrun_holds++;
      end
    end
    foreach (locks[i]) begin
      if (locks[i].deadline >= 0 && now > locks[i].deadline) begin
        fail($sformatf("buffer %0d on ch %0d (slot %0d cycle %0d) not released in time",
                       locks[i].buffer, locks[i].ch, tokens[locks[i].token].slot,
                       tokens[locks[i].token].cycle));
        locks[i].deadline = 64'h7fff_ffff_ffff;
      end
    end

    // Own transmission model for the next clock
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (tb.slot_end || tb.static_end || !tb.running || tb.segment != SEG_STATIC)
        own_model[ch] = 1'b0;
      if (tx_go[ch] && tb.segment == SEG_STATIC) own_model[ch] = 1'b1;
    end
  endtask

  // Drive the message handler, encoder and POC models for the next clock
  task automatic drive_models();
    stg_match_rsp_t       rsp;
    stg_poc_ctrl_t        p;
    logic           [1:0] busy;
    logic           [1:0] done;
    logic           [1:0] fetch;

    // Answer the oldest accepted request once its latency has passed
    rsp = '0;
    if (pending_rsp.size() > 0 && tokens[pending_rsp[0]].due <= now + 1) begin
      token_t t;
      t = tokens[pending_rsp[0]];
      rsp.valid = 1'b1;
      rsp.slot_id = SlotW'(t.slot);
      rsp.cycle = CycleW'(t.cycle);
      rsp.tx_a = t.desc[ChA];
      rsp.tx_b = t.desc[ChB];
    end
    match_rsp   <= rsp;
    match_ready <= ($urandom % 100) < ready_pct;

    // Encoder: busy from go to done
    for (int ch = 0; ch < NumChannels; ch++) begin
      busy[ch] = enc_left[ch] > 0;
      done[ch] = enc_left[ch] == 1;
      if (enc_left[ch] > 0) enc_left[ch]--;
    end
    enc_busy <= busy;
    enc_done <= done;

    // Encoder prefetch: one request at a time and two words ahead while the request is presented,
    // and a frame that starts has all of its words by its end
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (fetch_left[ch] > 0) fetch_left[ch]--;
      if (!tx_req[ch].valid) begin
        fetch_done[ch]  = 1'b0;
        fetch_words[ch] = 0;
      end
      if (tx_go[ch]) fetch_done[ch] = 1'b1;
      if (fetch_left[ch] == 0 && tx_req[ch].valid && !fetch_done[ch] && fetch_words[ch] < 2 &&
          ($urandom % 100) < fetch_pct) begin
        fetch_words[ch]++;
        fetch_left[ch] = rand_range(1, 12);
        fetch_buffer[ch] = tx_req[ch].buffer;
        n_fetches++;
      end

      // End a frame now and then by an underrun, its last fetch slow and still in flight
      if (done[ch] && underrun_pct > 0 && tx_req[ch].valid && !tx_req[ch].dynamic &&
          ($urandom % 100) < underrun_pct) begin
        fetch_left[ch] = rand_range(2, 40);
        fetch_buffer[ch] = tx_req[ch].buffer;
        n_underruns++;
      end
      fetch[ch] = fetch_left[ch] > 0;

      // The message handler drops a released lock in the next clock
      if (released[ch] && fetch[ch] && fetch_buffer[ch] == released_buffer[ch]) begin
        fail($sformatf("buffer %0d on ch %0d released with a fetch in flight", released_buffer[ch],
                       ch));
      end
    end
    enc_fetch <= fetch;

    // POC flags change for the next cycle at the NIT, now and then in mid-cycle
    p = poc;
    p.cas_req = 1'b0;
    p.wus_req = 1'b0;
    if (dyn_mode) begin
      p.state = POC_NORMAL_ACTIVE;
      p.tx_allowed = 1'b1;
    end else if (tb.nit_start || ($urandom % 4000) == 0) begin
      p.tx_allowed = ($urandom % 100) < allowed_pct;
      p.tx_startup = ($urandom % 100) < 50;
      p.tx_sync = ($urandom % 100) < 50;
      p.state = p.tx_allowed ? POC_NORMAL_ACTIVE : POC_STARTUP;
    end
    // The coldstart CAS asks for slot 1 of cycle 0 at once
    if (cas_due) begin
      cas_due = 1'b0;
      p.cas_req = 1'b1;
      p.state = POC_STARTUP;
      p.startup = SU_COLDSTART_CAS;
      p.tx_startup = 1'b1;
      p.tx_sync = 1'b1;
      epoch++;
      expect_request(1, 0, cas_start_at + 1 + longint'(ap) * ClocksPerMt);
      tokens[tokens.size()-1].at_cas = 1'b1;
    end
    if (!tb.running && cas_start_at < 0 && !freeze_mode && ($urandom % 3000) == 0) p.wus_req = 1'b1;

    // Collision resolution follows the CAS, and the POC runs the schedule from the CAS on
    if (!tb.running && cas_start_at >= 0 && now + 100 >= cas_start_at) p.startup = SU_COLLISION_RES;
    p.tb_run = tb.running || cas_start_at >= 0 || quick_restart;
    if (freeze_mode) freeze_poc(p);

    // Hold HALT from the takeover microtick until the time base has stopped, then draw the flags
    // afresh for the next start
    if (halt_at >= 0 && now + 1 >= halt_at && tb.running) begin
      p.state = POC_HALT;
      p.startup = SU_IDLE;
      p.tx_allowed = 1'b0;
      p.tx_startup = 1'b0;
      p.tx_sync = 1'b0;
      p.tb_run = 1'b0;
    end else if (halt_at >= 0 && now + 1 >= halt_at) begin
      halt_at = -1;
      p.tx_allowed = ($urandom % 100) < allowed_pct;
      p.state = p.tx_allowed ? POC_NORMAL_ACTIVE : POC_STARTUP;
    end
    poc <= p;
    for (int ch = 0; ch < NumChannels; ch++) begin
      dec_evt[ch] <= dyn_dec[ch];
      if (tb.slot_start) low_since_slot[ch] = 1'b0;
      if (dyn_dec[ch].low) low_since_slot[ch] = 1'b1;
    end
    if (dyn_mode && tb.mtick && tb.nit_start && mts_test) dyn_mts_pending = 2'(rand_range(1, 3));
    mts_pending <= dyn_mts_pending;
  endtask

  // Clear the models for a reset
  task automatic clear_models();
    tokens.delete();
    pending_rsp.delete();
    locks.delete();
    for (int ch = 0; ch < NumChannels; ch++) begin
      enc_left[ch] = 0;
      own_model[ch] = 1'b0;
      tx_req_prev[ch] = '0;
      fetch_left[ch] = 0;
      fetch_buffer[ch] = 0;
      fetch_done[ch] = 1'b0;
      fetch_words[ch] = 0;
      released[ch] = 1'b0;
      released_buffer[ch] = 0;
    end
    lock_late_expected = 1'b0;
    sync_started_expected = 1'b0;
    cas_start_at = -1;
    cas_due = 1'b0;
    for (int ch = 0; ch < NumChannels; ch++) begin
      shadow_due[ch] = -1;
      low_since_slot[ch] = 1'b0;
      dyn_dec[ch] = '0;
      dyn_dec[ch].idle = 1'b1;
      dec_evt[ch] = dyn_dec[ch];
    end
    dyn_mts_pending = 2'b00;
    mts_pending = 2'b00;
    last_due = 0;
    stop_at = -1;
    halt_at = -1;
    idle_left = 0;
    quick_restart = 1'b0;
    epoch++;
    tb = '0;
    poc = '0;
    match_rsp = '0;
    match_ready = 1'b0;
    enc_busy = '0;
    enc_done = '0;
    enc_fetch = '0;
  endtask

  `include "tb_media_access_dyn.svh"
  `include "tb_media_access_freeze.svh"

  // Run the clock-by-clock model
  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      if (freeze_mode) freeze_check();
      if (dyn_mode) dyn_record();
      dyn_decoders();
      drive_models();
      if (dyn_mode) begin
        dyn_step();
        for (int ch = 0; ch < NumChannels; ch++) dyn_other_traffic(ch);
        dyn_edges();
        dyn_mts_expect();
      end
      advance_time_base();
      now++;
    end
  end

  // Stop a hung simulation
  initial begin
    longint bound;
    bound = 64'd20_000_000;
    repeat (bound) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", bound);
    $fatal(1);
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_to_run)) cycles_to_run = 60;
    if (!$value$plusargs("late=%d", late_pct)) late_pct = 0;
    if (!$value$plusargs("stops=%d", stop_pct)) stop_pct = 0;
    if (!$value$plusargs("restarts=%d", restart_pct)) restart_pct = 0;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("allowed=%d", allowed_pct)) allowed_pct = 90;
    if (!$value$plusargs("key_hit=%d", key_hit_pct)) key_hit_pct = 70;
    if (!$value$plusargs("rate=%d", rate_sel)) rate_sel = 0;
    if (!$value$plusargs("start=%d", start_mode)) start_mode = 1;
    if (!$value$plusargs("resets=%d", resets_left)) resets_left = 0;
    if (!$value$plusargs("fetch=%d", fetch_pct)) fetch_pct = 0;
    if (!$value$plusargs("nit_stops=%d", nit_stop_pct)) nit_stop_pct = 0;
    if (!$value$plusargs("shadow_stops=%d", shadow_stop_pct)) shadow_stop_pct = 0;
    if (!$value$plusargs("shadow_halts=%d", shadow_halt_pct)) shadow_halt_pct = 0;
    if (!$value$plusargs("underrun=%d", underrun_pct)) underrun_pct = 0;
    shadow_end = $test$plusargs("shadow_end");
    need_shadow_edges = $test$plusargs("need_shadow_edges");
    need_underrun_holds = $test$plusargs("need_underrun_holds");
    need_late  = $test$plusargs("need_late");
    need_null  = $test$plusargs("need_null");
    need_stops = $test$plusargs("need_stops");
    need_restarts = $test$plusargs("need_restarts");
    need_fetch_holds = $test$plusargs("need_fetch_holds");
    dyn_mode   = $test$plusargs("dyn");
    freeze_mode = $value$plusargs("freeze=%d", freeze_point);
    if (!$value$plusargs("freezes=%d", freezes_to_run)) freezes_to_run = 6;
    dyn_shadow = $test$plusargs("shadow");
    mts_test   = $test$plusargs("mts");
    if (!$value$plusargs("noise=%d", dyn_noise_pct)) dyn_noise_pct = 0;
    if (!$value$plusargs("bad=%d", dyn_bad_pct)) dyn_bad_pct = 0;
    if (!$value$plusargs("other=%d", dyn_other_pct)) dyn_other_pct = 0;
    void'($urandom(seed));
    $display("tb_media_access: seed %0d, %0d cycles, late %0d%%, stops %0d%%, ready %0d%%", seed,
             cycles_to_run, late_pct, stop_pct, ready_pct);

    if (mts_test) dyn_mts_pending = 2'b01;
    if (dyn_mode) dyn_setup();
    else setup();
    clear_models();
    now = 0;
    reset_at = -1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    idle_left = rand_range(5, 100);
    rst_n <= 1'b1;

    while (freeze_mode ? n_freezes < freezes_to_run : cycles_done < cycles_to_run) begin
      @(posedge clk);

      // Reset the node once a freeze has been checked, and start again from a static slot
      if (freeze_mode && freeze_state == FreezeSettled) begin
        rst_n <= 1'b0;
        @(posedge clk);
        clear_models();
        freeze_clear();
        @(posedge clk);
        rst_n <= 1'b1;
        idle_left = rand_range(20, 200);
        tb.mtick  = 1'b1;
        continue;
      end

      // Reset in mid-traffic, then start the schedule in the first clock after it
      if (resets_left > 0 && cycles_done > 0 && cycles_done % 7 == 0 && tb.running &&
          ($urandom % 3000) == 0) begin
        resets_left--;
        n_resets++;
        $display("[%0t] reset in mid-traffic", $time);
        rst_n <= 1'b0;
        @(posedge clk);
        clear_models();
        @(posedge clk);
        rst_n <= 1'b1;
        idle_left = 0;
        tb.mtick  = 1'b1;
      end
    end

    // Let the last frames end and their locks go
    ending  = 1'b1;
    stop_at = now + 2;
    repeat (4 * slot_len * ClocksPerMt) @(posedge clk);
    if (locks.size() != 0) begin
      fail($sformatf("%0d locks never released", locks.size()));
    end
    if (pending_rsp.size() != 0) begin
      fail($sformatf("%0d requests never answered", pending_rsp.size()));
    end

    $display(
        "summary: %0d requests, %0d frames started, %0d lock late, %0d null frames, %0d released sent, %0d released unsent, %0d CAS, %0d stops, %0d quick restarts, %0d resets",
        n_requests, n_go, n_late, n_null, n_release_sent, n_release_unsent, n_cas, n_stops,
        n_restarts, n_resets);
    if (fetch_pct > 0)
      $display("fetch summary: %0d fetches, %0d clocks of releases held by a fetch", n_fetches,
               n_fetch_holds);
    if (n_go == 0 || n_release_sent == 0) fail("no frame was sent");
    $display("sync summary: %0d action points with a sync frame started", n_sync_go);
    if (need_null && n_sync_go == 0) fail("no sync frame was started");
    if (dyn_mode || dyn_shadow)
      $display(
          "dynamic summary: %0d segments, %0d dynamic frames, %0d deferred, %0d muted, %0d other frames, %0d shadow frames, %0d shadows kept quiet, %0d MTS",
          dyn_segments, dyn_n_go, dyn_n_deferred, dyn_n_muted, dyn_n_other, dyn_n_shadow_go,
          dyn_n_shadow_quiet, dyn_n_mts);
    if ((dyn_noise_pct > 0 || dyn_bad_pct > 0) && dyn_n_muted == 0) fail("no channel was muted");
    if (dyn_mode && dyn_n_go == 0) fail("no dynamic frame was sent");
    if (shadow_stop_pct > 0 || shadow_halt_pct > 0 || shadow_end || underrun_pct > 0)
      $display("edge summary: %0d takeovers on a slot end or stop, %0d on a POC halt, %0d underruns, %0d clocks of sent releases held by a fetch",
               n_shadow_edges, n_shadow_halts, n_underruns, n_underrun_holds);
    if (shadow_halt_pct > 0 && n_shadow_halts == 0)
      fail("no POC halt met a takeover microtick");
    if (need_shadow_edges && n_shadow_edges == 0) fail("no takeover met a slot end or a stop");
    if (need_underrun_holds && n_underrun_holds == 0)
      fail("no sent frame's release waited for a fetch");
    if (dyn_shadow && !shadow_end && (dyn_n_shadow_go == 0 || dyn_n_shadow_quiet == 0))
      fail("shadow frames sent and held back were not both exercised");
    if (mts_test && dyn_n_mts == 0) fail("no media test symbol was sent");
    if (freeze_mode) freeze_summary();
    if (need_late && n_late == 0) fail("no late lock was exercised");
    if (need_null && n_null == 0) fail("no key slot null frame was exercised");
    if (need_stops && n_stops == 0) fail("no schedule stop was exercised");
    if (need_restarts && n_restarts == 0) fail("no quick restart was exercised");
    if (need_fetch_holds && n_fetch_holds == 0) fail("no release waited for a fetch");
    if (n_errors != 0) begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
