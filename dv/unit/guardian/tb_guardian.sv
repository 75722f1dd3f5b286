// Bus guardian unit testbench

`timescale 1ns / 1ps

module tb_guardian;
  import stg_pkg::*;
  import grd_model_pkg::*;

  localparam int OwnNode = 1;
  localparam realtime LineNs = 100.0;
  localparam int NodeOffsetNs = 150;
  localparam int JitterNs = 10;
  localparam int TableClearTicks = 128;

  // Run control
  string test_name;
  int seed;
  int rate_sel;
  int cycles;
  int target_mt;
  int engine_ppm;
  int guardian_ppm;
  int cluster_ppm;
  int errors = 0;
  int checks = 0;
  realtime end_ns;

  task automatic fail(string msg);
    errors++;
    $display("[%0.3f us] ERROR: %s", $realtime / 1000.0, msg);
    if (errors > 100) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  // Clocks and resets
  int engine_ppb;
  int guardian_ppb;
  logic osc_start = 1'b0;
  logic clk;
  logic bg_clk;
  logic rst_n = 1'b1;
  logic bg_rst_n = 1'b1;

  // Give both resets a falling edge before the first clock edge
  initial begin
    #0.1;
    rst_n = 1'b0;
    bg_rst_n = 1'b0;
  end

  stg_dv_osc #(
      .Salt(31)
  ) engine_osc (
      .ppb_i      (engine_ppb),
      .jitter_ps_i(0),
      .seed_i     (seed),
      .start_i    (osc_start),
      .hold_i     (1'b0),
      .clk_o      (clk)
  );

  stg_dv_osc #(
      .Salt(57)
  ) guardian_osc (
      .ppb_i      (guardian_ppb),
      .jitter_ps_i(0),
      .seed_i     (seed),
      .start_i    (osc_start),
      .hold_i     (1'b0),
      .clk_o      (bg_clk)
  );

  // Device under test
  stg_rbus_req_t rbus_req;
  stg_rbus_rsp_t rbus_rsp;
  logic cycle_start;
  logic [5:0] engine_cycle;
  logic [1:0] txen_n;
  logic [1:0] rxd;
  logic [1:0] bgen_n;
  stg_bg_evt_t evt;

  stg_guardian dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .bg_clk_i     (bg_clk),
      .bg_rst_n_i   (bg_rst_n),
      .rbus_req_i   (rbus_req),
      .rbus_rsp_o   (rbus_rsp),
      .cycle_start_i(cycle_start),
      .cycle_i      (engine_cycle),
      .txen_n_i     (txen_n),
      .rxd_i        (rxd),
      .bgen_n_o     (bgen_n),
      .evt_o        (evt)
  );

  // Bus: remote senders, faults and the own driver behind the pad AND
  logic [1:0] remote_low = 2'b00;
  logic [1:0] stuck_low = 2'b00;
  logic [1:0] own_txd;
  logic [1:0] own_low;
  logic [1:0] own_echo;
  bit [1:0] remote_guarded = 2'b00;
  int remote_tag[2];

  assign own_low = ~own_txd & ~txen_n & ~bgen_n;

  // Drive each channel from its own variable, because the two channels' senders run as separate
  // processes and a nonblocking write to one bit of a shared vector can drop the other's write
  logic txen_n_ch[2] = '{1'b1, 1'b1};
  logic own_txd_ch[2] = '{1'b1, 1'b1};

  assign txen_n = {txen_n_ch[1], txen_n_ch[0]};
  assign own_txd = {own_txd_ch[1], own_txd_ch[0]};

  // Delay the own line by the same amount on both edges
  initial own_echo = 2'b11;
  for (genvar ch = 0; ch < 2; ch++) begin : g_echo
    always @(own_low[ch]) own_echo[ch] <= #(LineNs) ~own_low[ch];
  end

  assign rxd = ~(remote_low | stuck_low | ~own_echo);

  // Derived timing
  grd_cfg_t cfg;
  realtime engine_period;
  realtime guardian_period;
  realtime mt_ns;
  realtime cluster_bit_ns;
  realtime t0;
  bit schedule_known = 1'b0;
  int cpu;

  function automatic realtime cycle_ns();
    return real'(cfg.cycle_len) * mt_ns;
  endfunction

  function automatic realtime true_cycle_start(int k);
    return t0 + real'(k) * cycle_ns();
  endfunction

  function automatic realtime true_slot_start(int k, int s);
    return true_cycle_start(k) + real'((s - 1) * cfg.slot_len) * mt_ns;
  endfunction

  function automatic realtime true_ap(int k, int s);
    return true_slot_start(k, s) + real'(cfg.action_point) * mt_ns;
  endfunction

  function automatic realtime dyn_start(int k);
    return true_cycle_start(k) + real'(segment_static_len(cfg)) * mt_ns;
  endfunction

  function automatic realtime sym_start(int k);
    return dyn_start(k) + real'(cfg.dyn_len) * mt_ns;
  endfunction

  task automatic wait_until(realtime t);
    if (t > $realtime) #(t - $realtime);
  endtask

  // Register access through the rbus handshake, driven and sampled on the falling edge
  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err,
                            input logic [3:0] strobe = 4'hF);
    int waited;
    @(negedge clk);
    rbus_req.valid = 1'b1;
    rbus_req.write = write;
    rbus_req.addr  = addr;
    rbus_req.wdata = wdata;
    rbus_req.wstrb = strobe;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 4000) begin
        fail($sformatf("no rbus response to %s 0x%04h", write ? "write" : "read", addr));
        break;
      end
    end while (!rbus_rsp.valid);
    rdata = rbus_rsp.rdata;
    err = rbus_rsp.err;

    // Drop the request at the edge that samples the response, as a clocked master does
    @(posedge clk);
    rbus_req <= '0;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] value, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, addr, value, rdata, err);
    checks++;
    if (err != expect_err)
      fail($sformatf("write 0x%04h = 0x%08h answered %s", addr, value, err ? "SLVERR" : "OKAY"));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] value, input bit expect_err = 1'b0);
    bit err;
    reg_access(1'b0, addr, '0, value, err);
    checks++;
    if (err != expect_err)
      fail($sformatf("read 0x%04h answered %s", addr, err ? "SLVERR" : "OKAY"));
  endtask

  // Status fields
  function automatic int st_state(logic [31:0] w);
    return int'(w[2:0]);
  endfunction

  function automatic int st_violations(logic [31:0] w);
    return int'(w[31:16]);
  endfunction

  function automatic string state_name(int s);
    case (s)
      StUnarmed: return "UNARMED";
      StUnsync: return "UNSYNC";
      StProvisional: return "PROVISIONAL";
      StSync: return "SYNC";
      StBlocked: return "BLOCKED";
      default: return $sformatf("state %0d", s);
    endcase
  endfunction

  task automatic expect_state(int want, string where);
    logic [31:0] w;
    reg_read(RegGdStatus, w);
    if (st_state(w) != want)
      fail($sformatf("%s: GD_STATUS state %s, expected %s", where, state_name(st_state(w)),
                     state_name(want)));
  endtask

  task automatic read_status(output logic [31:0] w);
    reg_read(RegGdStatus, w);
  endtask

  // Program every configuration register and the slot table, then arm
  task automatic program_cfg();
    int words;
    reg_write(RegGdLineCfg, line_word(cfg));
    reg_write(RegGdCycleCfg, cycle_word(cfg));
    reg_write(RegGdStaticCfg, static_word(cfg));
    reg_write(RegGdSegCfg, seg_word(cfg));
    reg_write(RegGdWindowCfg, window_word(cfg));
    reg_write(RegGdListenCfg, listen_word(cfg));
    reg_write(RegGdLimitCfg, limit_word(cfg));
    reg_write(RegGdRateCfg, rate_word(cfg));
    words = MaxSlots / 8;
    for (int w = 0; w < words; w++) reg_write(RegGdSlotTable + 16'(4 * w), table_word(cfg, w));
  endtask

  task automatic arm(bit expect_err = 1'b0);
    reg_write(RegGdCtrl, 32'h1, expect_err);
  endtask

  // Register bus trace on request
  bit trace_rbus;

  always @(posedge clk)
    if (trace_rbus && (rbus_req.valid || rbus_rsp.valid))
      $display("[%0.3f us] rbus req %0b %0b 0x%04h 0x%08h rsp %0b %0b 0x%08h", $realtime / 1000.0,
               rbus_req.valid, rbus_req.write, rbus_req.addr, rbus_req.wdata, rbus_rsp.valid,
               rbus_rsp.err, rbus_rsp.rdata);

  // Event strobes from the guardian
  int violation_events = 0;
  int stuck_events[2] = '{0, 0};
  int babble_events[2] = '{0, 0};

  always @(posedge clk)
    if (rst_n) begin
      if (evt.violation) violation_events++;
      for (int ch = 0; ch < 2; ch++) begin
        if (evt.stuck[ch]) stuck_events[ch]++;
        if (evt.babble[ch]) babble_events[ch]++;
      end
    end

  // Remote senders of the cluster, one entry per static slot
  int slot_node[MaxSlots+1];
  bit slot_sync[MaxSlots+1];
  bit slot_startup[MaxSlots+1];
  int slot_words[MaxSlots+1];
  bit [1:0] slot_chans[MaxSlots+1];
  realtime node_offset[64];
  int remote_first_cycle;
  int remote_last_cycle;

  // Wire items waiting for their start, per channel and in time order
  typedef struct {
    realtime start;
    realtime bit_time;
    bit guarded;
    int tag;
    int length;
    int first;
  } wire_item_t;

  wire_item_t wire_q[2][$];
  bit wire_pool[2][$];
  int wire_pool_base[2] = '{0, 0};

  task automatic push_item(int ch, realtime start, realtime bit_time, bit bits[$], bit guarded,
                           int tag);
    wire_item_t item;
    int position;
    item.start = start;
    item.bit_time = bit_time;
    item.guarded = guarded;
    item.tag = tag;
    item.length = bits.size();
    item.first = wire_pool_base[ch] + wire_pool[ch].size();
    foreach (bits[i]) wire_pool[ch].push_back(bits[i]);
    position = wire_q[ch].size();
    while (position > 0 && wire_q[ch][position-1].start > start) position--;
    wire_q[ch].insert(position, item);
  endtask

  // Drive queued items onto the remote part of the bus
  task automatic wire_driver(int ch);
    wire_item_t item;
    forever begin
      while (wire_q[ch].size() == 0) #1us;
      if (wire_q[ch][0].start > $realtime + 1000.0) begin
        #1us;
        continue;
      end
      item = wire_q[ch].pop_front();
      wait_until(item.start);
      remote_guarded[ch] = item.guarded;
      remote_tag[ch] = item.tag;
      for (int i = 0; i < item.length; i++) begin
        remote_low[ch] = !wire_pool[ch][item.first-wire_pool_base[ch]+i];
        #(item.bit_time);
      end
      remote_low[ch] = 1'b0;
      remote_guarded[ch] = 1'b0;
    end
  endtask

  // Header and wire bits of one frame
  function automatic void frame_bits_of(int node, int slot, int cycle, int words, bit sync,
                                        bit startup, output bit bits[$]);
    stg_dv_pkg::header_t h;
    byte unsigned payload[$];
    byte unsigned bytes[$];
    h.sync = sync;
    h.startup = startup;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = slot;
    h.cycle = cycle % 64;
    h.length = words;
    h.node_id = node;
    for (int i = 0; i < 2 * words; i++) payload.push_back(8'($urandom));
    stg_dv_pkg::frame_byte_list(h, 64'h0, payload, bytes);
    stg_dv_pkg::frame_wire_bits(bytes, cfg.tss_len, bits);
  endfunction

  // Test hook for remote frames: shift, suppress or alter one frame
  typedef struct {
    bit send;
    realtime shift;
    bit sync;
    bit startup;
    bit guarded;
    bit cut;
    int slot_id;
    int cycle;
  } remote_mod_t;

  bit remote_jitter = 1'b1;

  // Plan the remote frame of slot s on one channel in cycle k, as the test hook alters it
  task automatic remote_frame(int k, int s, int ch, output remote_mod_t m);
    m.send = 1'b1;
    m.shift = 0.0;
    m.sync = slot_sync[s];
    m.startup = slot_startup[s];
    m.guarded = 1'b1;
    m.cut = 1'b0;
    m.slot_id = s;
    m.cycle = k;
    remote_hook(k, s, ch, m);
  endtask

  // Remote frames of one cycle
  task automatic push_remote_cycle(int k);
    bit bits[$];
    remote_mod_t m;
    realtime start;
    for (int s = 1; s <= cfg.static_slots; s++) begin
      if (slot_node[s] < 0) continue;
      for (int ch = 0; ch < 2; ch++) begin
        if (!slot_chans[s][ch]) continue;
        remote_frame(k, s, ch, m);
        if (!m.send) continue;
        frame_bits_of(slot_node[s], m.slot_id, m.cycle, slot_words[s], m.sync, m.startup, bits);

        // Keep the start sequences, the header and its CRC of a frame cut after its header
        if (m.cut) bits = bits[0:cfg.tss_len+1+7*10];
        start = true_ap(k, s) + node_offset[slot_node[s]] + LineNs + m.shift;
        if (remote_jitter) start += real'($urandom % (2 * JitterNs)) - real'(JitterNs);
        push_item(ch, start, cluster_bit_ns, bits, m.guarded, s);
      end
    end
  endtask

  // Allowed windows of the own driver, per channel and in time order
  typedef struct {
    realtime open;
    realtime close;
    realtime slack;
    int slot;
    int cycle;
  } window_t;

  window_t win_q[2][$];

  task automatic push_window(int ch, realtime open, realtime close, int slot, int k);
    window_t w;
    int position;
    w.open = open;
    w.close = close;
    w.slack = window_slack(k);
    w.slot = slot;
    w.cycle = k;
    position = win_q[ch].size();
    while (position > 0 && win_q[ch][position-1].open > open) position--;
    win_q[ch].insert(position, w);
  endtask

  // Widening of every window: output flops, the CDC of the cycle start and rate quantization.
  // The first cycle of a run runs at the engine's own rate, so it also drifts by the
  // difference between the engine oscillator and the cluster.
  realtime extra_slack = 0.0;
  int first_run_cycle = -1;

  function automatic realtime window_slack(int k);
    realtime rate_error;
    rate_error = real'(engine_ppm - cluster_ppm) * 1.0e-6;
    if (rate_error < 0.0) rate_error = -rate_error;
    if (k != first_run_cycle) rate_error = 0.0;
    return 12.0 * guardian_period + 2.0 * engine_period +
        cycle_ns() * (2.0 / 81920.0 + rate_error) + extra_slack;
  endfunction

  // Windows of cycle k in one of three modes: none, key slot only, every permission
  localparam int ModeNone = 0;
  localparam int ModeKey = 1;
  localparam int ModeAll = 2;

  int shadow_master_silent[$];

  // Accepted start and microtick of each cycle in the model, which a test can take for the
  // windows in place of the cluster's schedule
  bit model_windows = 1'b0;
  realtime model_origin[int];
  realtime model_unit[int];

  function automatic realtime cycle_time(int k, real mt);
    if (model_windows && model_origin.exists(k))
      return model_origin[k] + mt * real'(cfg.ticks_per_mt) * model_unit[k];
    return true_cycle_start(k) + mt * mt_ns;
  endfunction

  task automatic push_windows_cycle(int k, int mode);
    realtime margin_ns;
    realtime open;
    realtime close;
    margin_ns = real'(cfg.margin) * guardian_period;
    if (mode == ModeNone) return;
    for (int s = 1; s <= cfg.static_slots; s++) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (mode == ModeKey && s != cfg.key_slot) continue;
        if (cfg.perm[ch][s] == PermOwner) begin
          open = cycle_time(k, real'((s - 1) * cfg.slot_len + cfg.action_point)) - margin_ns;
          close = cycle_time(k, real'(s * cfg.slot_len - cfg.action_point)) + margin_ns;
          push_window(ch, open, close, s, k);
        end else if (cfg.perm[ch][s] == PermShadow && mode == ModeAll &&
                     shadow_silent(k, s, ch)) begin
          open = true_ap(k, s) + real'(cfg.shadow_delay) * cluster_bit_ns - margin_ns;
          close = true_slot_start(k, s + 1) - real'(cfg.action_point) * mt_ns + margin_ns;
          push_window(ch, open, close, s, k);
        end
      end
    end
    if (mode != ModeAll) return;
    for (int ch = 0; ch < 2; ch++) begin
      if (ch == 0 ? cfg.dyn_a : cfg.dyn_b)
        push_window(ch, cycle_time(k, real'(segment_static_len(cfg))),
                    cycle_time(k, real'(segment_static_len(cfg) + cfg.dyn_len)), -1, k);
      if (ch == 0 ? cfg.sym_a : cfg.sym_b)
        push_window(ch, cycle_time(k, real'(segment_static_len(cfg) + cfg.dyn_len)),
                    cycle_time(k, real'(segment_static_len(cfg) + cfg.dyn_len + cfg.symbol_len)),
                    -2, k);
    end
  endtask

  function automatic bit in_list(int value, int list[$]);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit shadow_silent(int k, int s, int ch);
    if (slot_node[s] < 0 || !slot_chans[s][ch] || k < remote_first_cycle || k > remote_last_cycle)
      return 1'b1;
    return in_list(k, shadow_master_silent);
  endfunction

  // Cluster schedule: remote frames and own windows, one cycle ahead
  int window_mode[int];

  task automatic schedule_run(int k_first, int k_last);
    for (int k = k_first; k <= k_last; k++) begin
      wait_until(true_cycle_start(k) - 100_000.0);
      if (k >= remote_first_cycle && k <= remote_last_cycle) push_remote_cycle(k);
      push_windows_cycle(k, window_mode.exists(k) ? window_mode[k] : ModeNone);
    end
  endtask

  // Safety: bgen_n_o low only inside a widened window or a startup window
  realtime last_activity = 0.0;
  realtime rate_ready = 0.0;
  realtime startup_grant_idle = -1.0;
  int startup_grants = 0;
  int startup_idle_factor = 1;
  bit startup_allowed = 1'b1;
  bit startup_active = 1'b0;
  realtime startup_opened;
  realtime unchecked_start = -1.0;
  realtime idle_floor = 0.0;
  int windows_used[2] = '{0, 0};

  // Time of the last edge on either channel, kept in a process because a plain always block
  // with this sensitivity is evaluated as combinational logic
  initial
    forever begin
      @(rxd);
      last_activity = $realtime;
    end

  // Per-channel last edge, and the time from which a stuck channel counts as idle
  realtime last_edge[2] = '{0.0, 0.0};
  realtime stuck_idle_from[2] = '{0.0, 0.0};

  for (genvar ch = 0; ch < 2; ch++) begin : g_edge
    initial
      forever begin
        @(rxd[ch]);
        last_edge[ch] = $realtime;
      end
  end

  function automatic realtime idle_since();
    realtime since;
    since = idle_floor;
    for (int ch = 0; ch < 2; ch++) begin
      if (stuck_low[ch]) begin
        if (stuck_idle_from[ch] > since) since = stuck_idle_from[ch];
      end else if (last_edge[ch] > since) begin
        since = last_edge[ch];
      end
    end
    return since;
  endfunction

  // Bus trace on request
  bit trace_bus;

  always @(rxd or txen_n or bgen_n)
    if (trace_bus)
      $display("[%0.3f us] rxd %b txen_n %b bgen_n %b own_low %b echo %b last %0.3f", $realtime / 1000.0, rxd,
               txen_n, bgen_n, own_low, own_echo, last_activity / 1000.0);

  function automatic realtime allowed_until(int ch, realtime t, output string what);
    realtime limit;
    bit found;
    limit = -1.0;
    found = 1'b0;
    while (win_q[ch].size() > 0 && win_q[ch][0].close + win_q[ch][0].slack < t - 200_000.0)
      void'(win_q[ch].pop_front());
    foreach (win_q[ch][i]) begin
      if (!found && win_q[ch][i].open - win_q[ch][i].slack <= t &&
          t <= win_q[ch][i].close + win_q[ch][i].slack) begin
        found = 1'b1;
        limit = win_q[ch][i].close + win_q[ch][i].slack;
        what = $sformatf("slot %0d of cycle %0d", win_q[ch][i].slot, win_q[ch][i].cycle);
      end else if (found && win_q[ch][i].open - win_q[ch][i].slack <= limit &&
                   win_q[ch][i].close + win_q[ch][i].slack > limit) begin
        limit = win_q[ch][i].close + win_q[ch][i].slack;
      end
    end
    return limit;
  endfunction

  // Distance from t to the nearest widened window, negative before it
  function automatic realtime nearest_window(int ch, realtime t);
    realtime best;
    realtime gap;
    best = 1.0e15;
    foreach (win_q[ch][i]) begin
      if (t < win_q[ch][i].open - win_q[ch][i].slack) gap = t - (win_q[ch][i].open - win_q[ch][i].slack);
      else gap = t - (win_q[ch][i].close + win_q[ch][i].slack);
      if ((gap < 0.0 ? -gap : gap) < (best < 0.0 ? -best : best)) best = gap;
    end
    return best;
  endfunction

  // A new startup window: allowed state, a rate, the bus idle for the listen timeout, once
  task automatic startup_grant(int ch, realtime t);
    realtime tick;
    realtime need;
    tick = guardian_period;
    if (startup_idle_factor == 1) need = real'(listen_open_mt(cfg) * cfg.ticks_per_mt) * tick;
    else need = real'(cfg.listen_timeout * startup_idle_factor * cfg.ticks_per_mt) * tick;
    need -= real'(cfg.ticks_per_mt + 30) * tick;

    // After activity the monitor needs 11 idle bits before the idle timer runs
    if (idle_since() > idle_floor) need += real'(11 * 8 * cpu) * tick;
    checks++;
    if (!startup_allowed) begin
      fail($sformatf("bgen_n_o[%0d] low outside every window, %0.3f us from the nearest", ch,
                     nearest_window(ch, t) / 1000.0));
      return;
    end else if (t < rate_ready) begin
      fail($sformatf("startup window at %0.3f us before a rate can have been learned", t / 1000.0));
    end else if ((rxd | stuck_low) !== 2'b11) begin
      fail($sformatf("bgen_n_o[%0d] low outside every window while the bus is active", ch));
    end else if (t - idle_since() < need) begin
      fail($sformatf(
           "startup window after %0.1f us idle, the listen timeout needs %0.1f us",
           (t - idle_since()) / 1000.0,
           need / 1000.0
           ));
    end else if (startup_grant_idle == idle_since()) begin
      fail("second startup window in one idle period");
    end
    startup_grants++;
    startup_grant_idle = idle_since();
    startup_opened = t;
    startup_active = 1'b1;
    $display("[%0.3f us] startup window opens after %0.1f us idle", t / 1000.0,
             (t - idle_since()) / 1000.0);
    fork
      startup_watch();
    join_none
  endtask

  // Close of the startup window: 480 bits after txen_n low, activity first, or an unchecked start
  task automatic startup_watch();
    realtime txen_at;
    realtime activity_at;
    realtime deadline;
    realtime bit_ticks;
    bit reported;
    txen_at = -1.0;
    activity_at = -1.0;
    reported = 1'b0;
    bit_ticks = real'(8 * cpu) * guardian_period;
    while (bgen_n != 2'b11) begin
      #10;
      if (txen_at < 0.0 && txen_n != 2'b11) txen_at = $realtime - 10.0;
      if (txen_at < 0.0 && activity_at < 0.0 && (rxd | stuck_low) != 2'b11)
        activity_at = $realtime - 10.0;
      deadline = 1.0e15;
      if (txen_at >= 0.0) deadline = txen_at + 480.0 * bit_ticks + 10.0 * guardian_period;
      if (activity_at >= 0.0)
        deadline = activity_at + real'(8 * cpu + 10) * guardian_period + 2.0 * engine_period;
      if (unchecked_start >= startup_opened && unchecked_start + 10.0 * guardian_period < deadline)
        deadline = unchecked_start + 10.0 * guardian_period;
      if (!reported && $realtime > deadline && bgen_n != 2'b11) begin
        reported = 1'b1;
        fail($sformatf("startup window still open at %0.3f us, due to close at %0.3f us",
                       now_us(), deadline / 1000.0));
      end
      if (unchecked_start >= startup_opened && $realtime > deadline) break;
    end
    startup_active = 1'b0;
  endtask

  int low_epoch[2] = '{0, 0};

  task automatic close_watch(int ch, int epoch, realtime due);
    wait_until(due);
    if (low_epoch[ch] == epoch && bgen_n[ch] == 1'b0)
      fail($sformatf("bgen_n_o[%0d] low past the allowed close at %0.3f us", ch, due / 1000.0));
  endtask

  // Per-channel remote driver and window checker
  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    initial wire_driver(ch);

    initial begin
      realtime t;
      realtime limit;
      string what;
      #1;
      forever begin
        @(negedge bgen_n[ch]);
        t = $realtime;
        if (!bg_rst_n) fail($sformatf("bgen_n_o[%0d] low during guardian reset", ch));
        if (!schedule_known) limit = -1.0;
        else limit = allowed_until(ch, t, what);
        checks++;
        if (limit < 0.0) begin
          if (!startup_active) startup_grant(ch, t);
        end else begin
          windows_used[ch]++;
          if (limit < t) limit = t;
          low_epoch[ch]++;
          fork
            automatic int epoch = low_epoch[ch];
            automatic realtime due = limit;
            close_watch(ch, epoch, due);
          join_none
        end
        @(posedge bgen_n[ch]);
      end
    end
  end

  // Collision: the own driver enabled while a correct remote frame is on the channel
  always @(remote_guarded or txen_n or bgen_n) begin
    for (int ch = 0; ch < 2; ch++)
      if (remote_guarded[ch] && !txen_n[ch] && !bgen_n[ch])
        fail($sformatf("own driver enabled on %0d during the frame of slot %0d", ch,
                       remote_tag[ch]));
  end

  // Blocked channel: no low phase at all
  bit [1:0] blocked = 2'b00;

  always @(negedge bgen_n[0]) if (blocked[0]) fail("bgen_n_o[0] low on a blocked channel");
  always @(negedge bgen_n[1]) if (blocked[1]) fail("bgen_n_o[1] low on a blocked channel");

  // Liveness: a correct own frame inside its window is never cut
  bit [1:0] must_pass = 2'b00;
  int frames_passed = 0;
  int frames_cut = 0;
  int frames_stopped = 0;

  for (genvar ch = 0; ch < 2; ch++) begin : g_cut
    always @(posedge bgen_n[ch])
      if (must_pass[ch] && !txen_n[ch]) begin
        frames_cut++;
        fail($sformatf("own frame cut on channel %0d at %0.3f us", ch, $realtime / 1000.0));
      end
  end

  // Engine model on clk_i
  realtime cs_times[$];

  // Count that the engine names at its start of cycle k, and the shift of that start
  int count_fault_cycle = -1;
  int count_fault_offset = 0;
  int shift_fault_cycle = -1;
  realtime shift_fault_ns = 0.0;

  function automatic int engine_count(int k);
    return k == count_fault_cycle ? k + count_fault_offset : k;
  endfunction

  // Starts that a test shifts or withholds, cycle by cycle
  realtime start_shift[int];
  bit start_withheld[int];

  function automatic realtime engine_shift(int k);
    if (start_shift.exists(k)) return start_shift[k];
    return k == shift_fault_cycle ? shift_fault_ns : 0.0;
  endfunction

  function automatic bit engine_starts(int k);
    return !start_withheld.exists(k);
  endfunction

  task automatic engine_cycle_start(realtime t, int k);
    wait_until(t);
    @(posedge clk);
    cycle_start <= 1'b1;
    engine_cycle <= 6'(engine_count(k) % 64);
    cs_times.push_back($realtime);
    @(posedge clk);
    cycle_start <= 1'b0;
  endtask

  // Send wire bits with txen_n low, each bit 8 microticks of the own clock
  task automatic engine_send(int ch, realtime t, bit bits[$], bit pass, bit cut = 1'b0);
    int clocks_per_bit;
    int last_byte;
    bit open_at_start;
    clocks_per_bit = 8 * cpu;
    last_byte = bits.size() - 12;
    wait_until(t);
    @(posedge clk);
    txen_n_ch[ch] <= 1'b0;
    own_txd_ch[ch] <= bits[0];
    #0.001;
    if (pass) begin
      checks++;
      if (bgen_n[ch]) begin
        frames_cut++;
        fail($sformatf("window of channel %0d not open when the own frame starts at %0.3f us", ch,
                       $realtime / 1000.0));
      end
      must_pass[ch] = 1'b1;
    end
    open_at_start = !bgen_n[ch];
    for (int i = 0; i < bits.size(); i++) begin
      // Check that a frame off the schedule was cut before its last byte
      if (cut && i == last_byte && open_at_start) begin
        checks++;
        if (!bgen_n[ch])
          fail($sformatf("own frame off the schedule still enabled on %0d at its last byte", ch));
        else frames_stopped++;
      end
      own_txd_ch[ch] <= bits[i];
      repeat (clocks_per_bit) @(posedge clk);
    end
    if (pass && !bgen_n[ch]) frames_passed++;
    must_pass[ch] = 1'b0;
    txen_n_ch[ch] <= 1'b1;
    own_txd_ch[ch] <= 1'b1;
  endtask

  task automatic engine_frame(int ch, realtime t, int slot, int k, int words, bit sync, bit startup,
                              bit pass, bit cut = 1'b0);
    bit bits[$];
    frame_bits_of(OwnNode, slot, k, words, sync, startup, bits);
    engine_send(ch, t, bits, pass, cut);
  endtask

  // Symbols: CAS or MTS of 30 low bits, wakeup pattern of two WUS
  task automatic engine_cas(int ch, realtime t, bit pass);
    bit bits[$];
    repeat (30) bits.push_back(1'b0);
    engine_send(ch, t, bits, pass);
  endtask

  task automatic engine_wakeup(int ch, realtime t, bit pass);
    bit bits[$];
    repeat (60) bits.push_back(1'b0);
    engine_send(ch, t, bits, pass);
    repeat (180 * 8 * cpu) @(posedge clk);
    engine_send(ch, 0.0, bits, pass);
    repeat (180 * 8 * cpu) @(posedge clk);
  endtask

  // Hold txen_n low for a number of clk_i cycles, txd low throughout
  task automatic engine_babble(int ch, realtime t, int clocks_low);
    wait_until(t);
    @(posedge clk);
    txen_n_ch[ch] <= 1'b0;
    own_txd_ch[ch] <= 1'b0;
    repeat (clocks_low) @(posedge clk);
    txen_n_ch[ch] <= 1'b1;
    own_txd_ch[ch] <= 1'b1;
  endtask

  // Engine behaviour per cycle, set by the test
  typedef struct {
    bit start;
    realtime shift;
    bit [1:0] frames;
    bit key_only;
    bit [1:0] pass;
    bit startup;
    bit [1:0] shadow;
    bit wrong_cycle;
  } engine_plan_t;

  int own_words[MaxSlots+1];
  bit key_sync = 1'b1;
  bit own_sync_all = 1'b0;
  bit forge_slot_ids = 1'b0;
  bit engine_stop = 1'b0;
  int engine_last_started = -1;

  task automatic engine_run(int k_first, int k_last);
    engine_plan_t p;
    realtime te;
    for (int k = k_first; k <= k_last && !engine_stop; k++) begin
      p.start = 1'b1;
      p.shift = 0.0;
      p.frames = 2'b11;
      p.key_only = 1'b0;
      p.pass = 2'b11;
      p.startup = 1'b0;
      p.shadow = 2'b00;
      p.wrong_cycle = 1'b0;
      engine_hook(k, p);
      te = true_cycle_start(k) + p.shift;
      if (p.start) begin
        engine_cycle_start(te, k);
        engine_last_started = k;
      end else begin
        wait_until(te);
      end
      if (!engine_stop) engine_frames(k, te, p);
    end
  endtask

  task automatic engine_frames(int k, realtime te, engine_plan_t p);
    realtime t;
    realtime shadow_start;
    for (int s = 1; s <= cfg.static_slots; s++) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (!p.frames[ch]) continue;
        if (p.key_only && s != cfg.key_slot) continue;
        t = te + (real'((s - 1) * cfg.slot_len + cfg.action_point)) * mt_ns;
        if (cfg.perm[ch][s] == PermShadow) begin
          if (!p.shadow[ch]) continue;
          shadow_start = shadow_at_ap ? 0.0 : real'(cfg.shadow_delay * 8 * cpu) * engine_period;
          fork
            automatic int fch = ch;
            automatic realtime ft = t + shadow_start;
            automatic int fs = s;
            automatic bit fpass = p.pass[ch];
            engine_frame(fch, ft, fs, k, own_words[fs], 1'b0, 1'b0, fpass);
          join_none
          continue;
        end
        if (cfg.perm[ch][s] != PermOwner) continue;
        fork
          automatic int fch = ch;
          automatic realtime ft = t;
          automatic int fs = s;
          automatic bit fsync = own_sync_all || (key_sync && s == cfg.key_slot);
          automatic bit fstart = p.startup && s == cfg.key_slot;
          automatic int fid = forge_slot_ids && s != cfg.key_slot ? s + 1 : s;
          automatic int fk = p.wrong_cycle && s == cfg.key_slot ? k + 1 : k;
          automatic bit fcut = fid != s || fk != k;
          automatic bit fpass = p.pass[ch] && !fcut;
          engine_frame(fch, ft, fid, fk, own_words[fs], fsync, fstart, fpass, fcut);
        join_none
      end
    end
    if (p.key_only) return;
    for (int ch = 0; ch < 2; ch++) begin
      if (!p.frames[ch]) continue;
      if ((ch == 0 ? cfg.dyn_a : cfg.dyn_b) && cfg.dyn_len >= frame_mt(0, cfg.tss_len, cfg.rate) + 3)
      begin
        fork
          automatic int fch = ch;
          automatic realtime ft = te + real'(segment_static_len(cfg) + 1) * mt_ns;
          automatic bit fpass = p.pass[ch];
          engine_frame(fch, ft, cfg.static_slots + 1, k, 0, 1'b0, 1'b0, fpass);
        join_none
      end
      if ((ch == 0 ? cfg.sym_a : cfg.sym_b) && cfg.symbol_len >= (30 * (100 << cfg.rate)) / 1000 + 3)
      begin
        fork
          automatic int fch = ch;
          automatic realtime ft = te + real'(segment_static_len(cfg) + cfg.dyn_len + 1) * mt_ns;
          automatic bit fpass = p.pass[ch];
          engine_cas(fch, ft, fpass);
        join_none
      end
    end
  endtask

  // Test parameters that the hooks read
  int int_cycle;
  int fault_cycle;
  int recover_cycle;
  realtime tolerance_ns;
  realtime two_faced_shift;
  int two_faced_slot;
  int late_shadow_slot;
  bit shadow_at_ap = 1'b0;
  int babble_channel;
  int provisional_cycles = 4;
  int remote_key_slot;
  int partial_startup_cycle;
  int faulty_count_slot = -1;
  int faulty_slot = -1;
  realtime late_ns;
  int anchor_slot_id;
  realtime anchor_late_ns;
  realtime anchor_early_ns;
  bit count_ahead;
  bit cut_header;
  int flood_slots[$];
  int skew_ut;
  realtime skew_ns;
  int quiet_first = -1;
  int quiet_last = -1;

  // Cycle count in a remote frame: the faulty sync node sends the next cycle's count
  function automatic int remote_cycle(int k, int s);
    return s == faulty_count_slot ? k + 1 : k;
  endfunction

  // The two-faced node and the faulty engine walk early together by half the tolerance a cycle
  function automatic realtime follow_shift(int k);
    int steps;
    steps = k - fault_cycle + 1;
    if (steps > 4) steps = 4;
    return -0.5 * real'(steps) * tolerance_ns;
  endfunction

  // Remote frame changes per test
  task automatic remote_hook(int k, int s, int ch, inout remote_mod_t m);
    case (test_name)
      "two_faced_follow": begin
        if (s == two_faced_slot && k >= fault_cycle) m.shift = follow_shift(k);
      end
      "count_vote": m.cycle = remote_cycle(k, s);
      "late_candidate", "first_start": begin
        if (s == faulty_slot) begin
          m.shift = late_ns;
          m.cut = cut_header;
          if (count_ahead) m.cycle = k + 1;
        end
      end
      "anchor_candidate": begin
        if (s == faulty_slot) begin
          m.cycle = k + 2;
          if (ch == 0) begin
            m.slot_id = anchor_slot_id;
            m.shift = anchor_late_ns;
          end else begin
            m.shift = -anchor_early_ns;
          end
        end
      end
      "count_flood": begin
        if (in_list(s, flood_slots) && k >= fault_cycle) begin
          m.sync = 1'b1;
          m.cycle = k + 1;
        end
      end
      "channel_skew": begin
        if (ch == 1) m.shift = skew_ns;
      end
      "rate_late_kept": begin
        if (s == faulty_slot && k % 2 == 1) m.shift = late_ns;
      end
      "length_drop": begin
        if (slot_sync[s] && k >= quiet_first && k <= quiet_last) m.send = 1'b0;
      end
      "evidence": begin
        if (s == two_faced_slot && k >= fault_cycle) m.shift = two_faced_shift;
        if (s == late_shadow_slot && k >= fault_cycle) begin
          m.shift = 4000.0;
          m.sync = 1'b0;
        end
      end
      "shadow_faulty", "shadow_healthy": begin
        if (cfg.perm[ch][s] == PermShadow && in_list(k, shadow_master_silent)) m.send = 1'b0;
      end
      "walk_no_sync", "no_sync": begin
        if (slot_sync[s] && k >= fault_cycle - 1) m.send = 1'b0;
      end
      "coldstart": begin
        m.startup = s == remote_key_slot;
        if (k < provisional_cycles && s != remote_key_slot) m.send = 1'b0;
      end
      "partial_check": begin
        m.startup = s == remote_key_slot && k == partial_startup_cycle;
        if (k < provisional_cycles && s != remote_key_slot) m.send = 1'b0;
      end
      default: ;
    endcase
  endtask

  // Engine changes per test
  task automatic engine_hook(int k, inout engine_plan_t p);
    case (test_name)
      "withhold": begin
        if (k >= fault_cycle) p.pass = 2'b00;
        if (k == fault_cycle || k == fault_cycle + 1) p.start = 1'b0;
        if (k == fault_cycle + 1) p.frames = 2'b00;
        if (k >= fault_cycle + 2) p.shift = 250.0 * mt_ns;
      end
      "early", "forged", "walk_no_sync": begin
        if (k >= fault_cycle) begin
          p.pass = 2'b00;
          p.shift = -real'(k - fault_cycle + 1) * (tolerance_ns - 2.0 * guardian_period);
        end
      end
      "random_start": begin
        if (k >= fault_cycle) begin
          p.pass = 2'b00;
          p.shift = real'($urandom % 200_001) - 100_000.0;
          if ($urandom % 4 == 0) p.start = 1'b0;
        end
      end
      "two_faced_follow": begin
        if (k >= fault_cycle) begin
          p.pass = 2'b00;
          p.shift = follow_shift(k);
        end
      end
      "shadow_faulty": begin
        p.shadow = 2'b11;
        p.pass = 2'b00;
      end
      "shadow_healthy": begin
        p.shadow = in_list(k, shadow_master_silent) ? 2'b11 : 2'b00;
      end
      "babble": begin
        if (k == fault_cycle || k == fault_cycle + 1) p.frames[babble_channel] = 1'b0;
        if (k >= fault_cycle && k <= fault_cycle + 2) p.pass[babble_channel] = 1'b0;
      end
      "reset_guardian": begin
        if (k >= fault_cycle && k <= recover_cycle) p.pass = 2'b00;
      end
      "drift_engine": begin
        if (k == int_cycle) p.pass = 2'b00;
      end
      "rate_refused": p.pass = 2'b00;
      "count_vote", "late_candidate", "count_flood", "first_start", "engine_first",
          "anchor_candidate", "rate_late_kept", "length_drop": begin
        p.pass = model_sync.exists(k) && model_sync[k] ? 2'b11 : 2'b00;
        p.shift = engine_shift(k);
        p.start = engine_starts(k);
        if (!p.start) p.frames = 2'b00;
      end
      "own_cycle": begin
        if (k >= fault_cycle) begin
          p.startup = 1'b1;
          p.wrong_cycle = 1'b1;
        end
      end
      "reset_engine": begin
        if (k >= fault_cycle && k <= recover_cycle) p.pass = 2'b00;
        if (k >= fault_cycle && k < recover_cycle) begin
          p.start = 1'b0;
          p.frames = 2'b00;
        end
      end
      "coldstart", "self_start", "partial_check": begin
        p.key_only = k < provisional_cycles;
        p.startup = test_name == "coldstart";
        if (test_name != "coldstart") p.pass = k < provisional_cycles ? 2'b11 : 2'b00;
      end
      default: ;
    endcase
  endtask

  // Common bring-up: clocks started, both resets released
  task automatic start_clocks();
    engine_ppb = engine_ppm * 1000;
    guardian_ppb = guardian_ppm * 1000;
    engine_period = 12.5 / (1.0 + real'(engine_ppb) * 1.0e-9);
    guardian_period = 12.5 / (1.0 + real'(guardian_ppb) * 1.0e-9);
    cpu = 1 << cfg.rate;
    mt_ns = 1000.0 / (1.0 + real'(cluster_ppm) * 1.0e-6);
    cluster_bit_ns = bit_ns(cfg.rate) * mt_ns / 1000.0;
    tolerance_ns = real'(cfg.tolerance) * guardian_period;
    rbus_req = '0;
    cycle_start = 1'b0;
    engine_cycle = '0;
    txen_n_ch = '{1'b1, 1'b1};
    osc_start = 1'b1;
    #200;
    @(negedge bg_clk);
    bg_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    rate_ready = $realtime + 2.0 * 81920.0 * engine_period - 100.0;
    if (test_name != "reset_access") #(2000.0 + config_delay);
  endtask

  // Remote cluster: nodes in slots not owned here, the first few of them sync nodes
  task automatic setup_remote(int sync_nodes, int fill_percent);
    int node;
    int placed;
    node = 2;
    placed = 0;
    for (int s = 1; s <= MaxSlots; s++) begin
      slot_node[s] = -1;
      slot_sync[s] = 1'b0;
      slot_startup[s] = 1'b0;
      slot_chans[s] = 2'b00;
      slot_words[s] = 0;
      own_words[s] = 0;
    end
    for (int n = 0; n < 64; n++)
      node_offset[n] = real'($urandom % (2 * NodeOffsetNs + 1)) - real'(NodeOffsetNs);
    node_offset[OwnNode] = 0.0;
    for (int s = 1; s <= cfg.static_slots; s++) begin
      if (cfg.perm[0][s] == PermOwner || cfg.perm[1][s] == PermOwner) begin
        own_words[s] = urange(0, max_payload(cfg, 0));
        continue;
      end
      if (cfg.perm[0][s] == PermShadow || cfg.perm[1][s] == PermShadow) begin
        own_words[s] = urange(0, max_payload(cfg, cfg.shadow_delay));
        slot_node[s] = node;
        node = node == 63 ? 2 : node + 1;
        slot_chans[s] = 2'b11;
        slot_words[s] = urange(0, max_payload(cfg, 0));
        continue;
      end
      if (placed >= sync_nodes && int'($urandom % 100) >= fill_percent) continue;
      slot_node[s] = node;
      node = node == 63 ? 2 : node + 1;
      slot_chans[s] = placed < sync_nodes ? 2'b11 : 2'(urange(1, 3));
      slot_sync[s] = placed < sync_nodes;
      slot_words[s] = urange(0, max_payload(cfg, 0));
      placed++;
    end
    if (placed < sync_nodes) $display("note: only %0d sync slots fit", placed);
  endtask

  // Own permissions: key slot and a share of the other slots
  task automatic setup_own(int percent);
    for (int s = 1; s <= MaxSlots; s++) begin
      cfg.perm[0][s] = PermClosed;
      cfg.perm[1][s] = PermClosed;
    end
    for (int s = 1; s <= cfg.static_slots; s++) begin
      if (s == cfg.key_slot || int'($urandom % 100) < percent) begin
        case ($urandom % 4)
          0: cfg.perm[0][s] = PermOwner;
          1: cfg.perm[1][s] = PermOwner;
          default: begin
            cfg.perm[0][s] = PermOwner;
            cfg.perm[1][s] = PermOwner;
          end
        endcase
      end
    end
    cfg.perm[0][cfg.key_slot] = PermOwner;
    cfg.perm[1][cfg.key_slot] = PermOwner;
  endtask

  function automatic real now_us();
    return $realtime / 1000.0;
  endfunction

  function automatic void print_cfg();
    $display(
        "cfg: rate %0d, tss %0d, cycle %0d MT, %0d slots of %0d MT, D %0d, dyn %0d, sym %0d, nit %0d",
        cfg.rate, cfg.tss_len, cfg.cycle_len, cfg.static_slots, cfg.slot_len, cfg.action_point,
        cfg.dyn_len, cfg.symbol_len, nit_len(cfg));
    $display("cfg: margin %0d, key slot %0d, listen %0d MT, tolerance %0d, babble %0d MT",
             cfg.margin, cfg.key_slot, cfg.listen_timeout, cfg.tolerance, cfg.babble_limit);
    $display("clocks: engine %0d ppm, guardian %0d ppm, cluster %0d ppm", engine_ppm,
             guardian_ppm, cluster_ppm);
    $display("own slots (A B, 1 owner, 2 shadow): %s, dynamic %0d %0d, symbol %0d %0d",
             own_slots_text(), cfg.dyn_a, cfg.dyn_b, cfg.sym_a, cfg.sym_b);
  endfunction

  function automatic string own_slots_text();
    string text;
    text = "";
    for (int s = 1; s <= cfg.static_slots; s++)
      if (cfg.perm[0][s] != PermClosed || cfg.perm[1][s] != PermClosed)
        text = {text, $sformatf(" %0d:%0d%0d", s, cfg.perm[0][s], cfg.perm[1][s])};
    return text;
  endfunction

  // First cycle whose previous cycle begins after the guardian can have learned its rate, so that
  // the candidates of that cycle can check the engine's first start
  int late_start = 0;

  function automatic int first_engine_cycle();
    int k;
    k = 1;
    while (true_cycle_start(k - 1) < rate_ready + 20_000.0) k++;
    return k + late_start;
  endfunction

  // Synchronized run: cluster from cycle 0, engine integrated at int_cycle
  int last_state;
  int last_violations;

  bit model_measured_check = 1'b0;

  task automatic run_synced(int total, bit check_measure);
    logic [31:0] w;
    realtime expect_ticks;
    realtime got;
    int_cycle = first_engine_cycle();
    first_run_cycle = int_cycle;
    if (fault_cycle < 0) fault_cycle = int_cycle + 2;
    remote_first_cycle = 0;
    remote_last_cycle = int_cycle + total;
    for (int k = int_cycle; k <= remote_last_cycle; k++)
      if (!window_mode.exists(k)) window_mode[k] = ModeAll;
    startup_allowed = 1'b0;
    schedule_known = 1'b1;
    fork
      schedule_run(0, remote_last_cycle);
      engine_run(int_cycle, remote_last_cycle);
    join_none
    $display("[%0.3f us] cluster from cycle 0, engine integrates at cycle %0d", now_us(),
             int_cycle);
    for (int k = int_cycle; k <= remote_last_cycle; k++) begin
      wait_until(true_cycle_start(k) + 0.5 * cycle_ns());
      read_status(w);
      last_state = st_state(w);
      last_violations = st_violations(w);
      $display("[%0.3f us] cycle %0d: %s, %0d violations, flags 0x%0h, %0d frames passed",
               now_us(), k, state_name(last_state), last_violations, w[13:8], frames_passed);
      cycle_check(k, w);
      if (check_measure && k >= int_cycle + 2) begin
        reg_read(RegGdMeasured, w);
        expect_ticks = (cs_times[k-int_cycle] - cs_times[k-int_cycle-1]) / guardian_period;
        got = real'(w[20:0]);
        checks++;
        if (got - expect_ticks > 6.0 || expect_ticks - got > 6.0)
          fail($sformatf("GD_MEASURED %0d, expected %0.1f", w[20:0], expect_ticks));
      end
      if (model_measured_check && model_measured.exists(k)) begin
        reg_read(RegGdMeasured, w);
        got = real'(w[20:0]);
        $display("[%0.3f us] cycle %0d: GD_MEASURED %0d, model %0.1f", now_us(), k, w[20:0],
                 model_measured[k]);
        checks++;
        if (got - model_measured[k] > 6.0 || model_measured[k] - got > 6.0)
          fail($sformatf("cycle %0d: GD_MEASURED %0d, expected %0.1f", k, w[20:0],
                         model_measured[k]));
      end
    end
    wait_until(true_cycle_start(remote_last_cycle + 1));
  endtask

  // Mid-cycle status of the cycles that the test calls fault-free
  int cycle_violations[int];

  task automatic cycle_check(int k, logic [31:0] w);
    bit state_sync;
    bit no_flags;
    bit no_violations;
    state_sync = 1'b1;
    no_flags = 1'b1;
    no_violations = 1'b1;
    case (test_name)
      "withhold", "early", "random_start", "forged", "two_faced_follow", "shadow_faulty",
          "walk_no_sync", "rate_refused": begin
        state_sync = 1'b0;
        no_violations = 1'b0;
      end
      "babble", "stuck": no_flags = k < fault_cycle || k > fault_cycle + 2;
      "own_cycle": no_violations = k < fault_cycle;
      "count_vote", "late_candidate", "count_flood", "first_start", "engine_first",
          "anchor_candidate", "rate_late_kept", "length_drop": begin
        state_sync = model_sync.exists(k) && model_sync[k];
        no_violations = 1'b0;
        checks++;
        if (!state_sync && st_state(w) == StSync)
          fail($sformatf("cycle %0d: state SYNC, expected %s", k, state_name(StUnsync)));
      end
      "reset_guardian", "reset_engine": begin
        state_sync = k < fault_cycle || k > recover_cycle;
        no_violations = test_name == "reset_engine" || k < fault_cycle;
      end
      default: ;
    endcase
    cycle_violations[k] = st_violations(w);
    checks++;
    if (state_sync && st_state(w) != StSync)
      fail($sformatf("cycle %0d: state %s, expected SYNC", k, state_name(st_state(w))));
    if (state_sync && !w[13]) fail($sformatf("cycle %0d: rate_known not set", k));
    if (no_violations && st_violations(w) != 0)
      fail($sformatf("cycle %0d: %0d violations in a fault-free cycle", k, st_violations(w)));
    if (no_flags && w[11:8] != 4'h0)
      fail($sformatf("cycle %0d: stuck or babble flags 0x%0h", k, w[11:8]));
  endtask

  task automatic check_rate_register();
    logic [31:0] w;
    realtime expect_ticks;
    realtime got;
    reg_read(RegGdRate, w);
    expect_ticks = 81920.0 * engine_period / guardian_period;
    got = real'(w[20:0]);
    checks++;
    if (got - expect_ticks > 3.0 || expect_ticks - got > 3.0)
      fail($sformatf("GD_RATE %0d, expected %0.1f", w[20:0], expect_ticks));
  endtask

  int listen_override = 0;
  realtime armed_at = 0.0;
  realtime config_delay = 0.0;

  task automatic configure_and_arm();
    if (listen_override > 0) cfg.listen_timeout = listen_override;
    print_cfg();
    program_cfg();
    expect_state(StUnarmed, "before arm");
    arm();
    armed_at = $realtime;
    idle_floor = armed_at;
    expect_state(StUnsync, "after arm");
  endtask

  task automatic check_violations_counted();
    logic [31:0] w;
    read_status(w);
    $display("[%0.3f us] %s, %0d violations, %0d strobes", now_us(), state_name(st_state(w)),
             st_violations(w), violation_events);
    checks++;
    if (st_violations(w) == 0) fail("no violation counted for the faulty engine");
    // Violations on consecutive ticks, such as one frame cut on both channels, cross to clk_i
    // as one event, because an event is dropped while the last one is still crossing
    if (violation_events == 0 || violation_events > st_violations(w))
      fail($sformatf("violation count %0d, strobes %0d", st_violations(w), violation_events));
  endtask

  // Window shift that a faulty engine can cause: an accepted start lies within tol plus the
  // bias of the sync frames (line delay, sender offset, decoder latency), and the measured
  // length of the next cycle carries the difference of two such offsets.
  function automatic realtime faulty_slack();
    return 3.0 * (tolerance_ns + 600.0);
  endfunction

  // Tests

  // Random legal configuration, synchronized traffic, every window used
  task automatic test_random();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(15);
    start_clocks();
    setup_remote(4, 70);
    t0 = 40_000.0;
    configure_and_arm();
    run_synced(cycles, 1'b1);
    check_rate_register();
    checks++;
    if (frames_passed == 0) fail("no own frame was sent through the guardian");
  endtask

  // Guardian oscillator at a ppm extreme, own slots at both ends of a long cycle
  task automatic test_drift();
    random_cfg(cfg, rate_sel, target_mt);
    if (test_name == "drift_engine") drift_engine_cfg();
    cfg.key_slot = cfg.static_slots;
    setup_own(5);
    cfg.perm[0][1] = PermOwner;
    cfg.perm[1][1] = PermOwner;
    start_clocks();
    setup_remote(4, 40);
    own_words[1] = max_payload(cfg, 0);
    own_words[cfg.key_slot] = max_payload(cfg, 0);
    t0 = 40_000.0;
    configure_and_arm();
    run_synced(cycles, 1'b1);
    check_rate_register();
    checks++;
    if (frames_passed == 0) fail("no own frame was sent through the guardian");
  endtask

  // Margin and tolerance of the engine and cluster drift test at the lower bounds of rules 1 and 2
  // of the guardian's configuration, with R the spread between the engine's and the cluster's
  // oscillators over a cycle. The engine makes no offset correction, so O is taken as the error of
  // the learned rate over a cycle (cycle_len / 1,000 + 1 ticks), which those rules hold in O. P is
  // the remote node offset and jitter plus one clk_i period of the engine, and E the line delay.
  task automatic drift_engine_cfg();
    longint full_cycle;
    real tick_ns;
    real clock_ns;
    int ppm_spread;
    int offset;
    int spread;
    int precision;
    int delay;
    int margin_min;
    int tol_min;
    int widen;
    int nit;
    full_cycle = longint'(cfg.cycle_len) * longint'(cfg.ticks_per_mt);
    tick_ns = 12.5 / (1.0 + real'(guardian_ppm) * 1.0e-6);
    clock_ns = 12.5 / (1.0 + real'(engine_ppm) * 1.0e-6);
    ppm_spread = cluster_ppm > engine_ppm ? cluster_ppm - engine_ppm : engine_ppm - cluster_ppm;
    offset = (cfg.cycle_len + 999) / 1000 + 1;
    spread = int'((longint'(ppm_spread) * full_cycle + 64'd999_999) / 64'd1_000_000);
    precision = int'($ceil((real'(NodeOffsetNs + JitterNs) + clock_ns) / tick_ns));
    delay = int'($ceil(LineNs / tick_ns));
    margin_min = 7 + offset + spread;
    tol_min = 7 + 2 * offset + spread + precision + delay;
    $display("rules: C %0d, O %0d, R %0d, P %0d, E %0d ticks, margin from %0d, tolerance from %0d",
             full_cycle, offset, spread, precision, delay, margin_min, tol_min);

    // Widen D and the slot as far as the margin needs, and fit fewer slots into the same cycle
    if (cfg.margin < margin_min) begin
      cfg.margin = margin_min;
      widen = margin_min / cfg.ticks_per_mt + 1 - cfg.action_point;
      if (widen > 0) begin
        nit = nit_len(cfg);
        cfg.action_point += widen;
        cfg.slot_len += 2 * widen;
        cfg.static_slots = (cfg.cycle_len - cfg.dyn_len - cfg.symbol_len - nit) / cfg.slot_len;
        cfg.babble_limit = cfg.slot_len;
      end
    end
    cfg.tolerance = tol_min;

    // Stop on a configuration outside the rules or the registers
    if (cfg.margin >= cfg.action_point * cfg.ticks_per_mt || cfg.action_point > 63 ||
        cfg.static_slots < 4 ||
        longint'(cfg.tolerance) >= full_cycle -
        longint'(cfg.static_slots * cfg.slot_len * cfg.ticks_per_mt)) begin
      fail($sformatf("rules not kept: D %0d MT, %0d slots of %0d MT, margin %0d, tolerance %0d",
                     cfg.action_point, cfg.static_slots, cfg.slot_len, cfg.margin, cfg.tolerance));
      $fatal(1);
    end
  endtask

  // Rate outside its bound: no rate is learned, nothing opens and every start is refused
  task automatic test_rate_refused();
    logic [31:0] w;
    random_cfg(cfg, rate_sel, target_mt);
    cfg.rate_bound = 2000;
    setup_own(10);
    start_clocks();
    setup_remote(4, 60);
    t0 = 40_000.0;
    configure_and_arm();
    for (int k = 0; k < 200; k++) window_mode[k] = ModeNone;
    run_synced(cycles, 1'b0);
    read_status(w);
    $display("[%0.3f us] %s, %0d violations for %0d cycle starts", now_us(),
             state_name(st_state(w)), st_violations(w), cs_times.size());
    checks++;
    if (w[13]) fail("rate_known set for a rate outside the bound");
    if (st_state(w) != StUnsync) fail($sformatf("state %s", state_name(st_state(w))));
    if (st_violations(w) != cs_times.size())
      fail($sformatf("%0d violations for %0d refused starts", st_violations(w), cs_times.size()));
    reg_read(RegGdRate, w);
    if (w != 0) fail($sformatf("GD_RATE 0x%08h without an accepted interval", w));
  endtask

  // Faulty engine against a correct cluster: the windows follow the bus, violations count
  task automatic test_faulty();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    if (test_name == "forged") begin
      own_sync_all = 1'b1;
      forge_slot_ids = 1'b1;
      for (int s = 2; s < cfg.static_slots; s += 3) begin
        cfg.perm[0][s] = PermOwner;
        cfg.perm[1][s] = PermOwner;
      end
    end
    start_clocks();
    setup_remote(test_name == "forged" ? 1 : 4, 50);
    t0 = 40_000.0;
    configure_and_arm();
    extra_slack = faulty_slack();
    run_synced(cycles, 1'b0);
    check_violations_counted();
  endtask

  // Startup frames in the own key slot with the next cycle count: each is cut after its header
  // and counted, while the other own frames pass
  task automatic test_own_cycle();
    int stopped;
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(20);
    start_clocks();
    setup_remote(4, 50);
    t0 = 40_000.0;
    configure_and_arm();
    run_synced(cycles, 1'b0);
    check_violations_counted();
    stopped = 0;
    for (int ch = 0; ch < 2; ch++) stopped += cfg.perm[ch][cfg.key_slot] == PermOwner;
    stopped *= remote_last_cycle - fault_cycle + 1;
    $display("[%0.3f us] %0d own frames off the schedule cut, %0d sent", now_us(), frames_stopped,
             stopped);
    checks++;
    if (frames_stopped != stopped)
      fail($sformatf("%0d own frames off the schedule cut, expected %0d", frames_stopped, stopped));
    if (frames_passed == 0) fail("no own frame was sent through the guardian");
  endtask

  // Expected guardian state and GD_MEASURED in the middle of every cycle of a synchronized run,
  // and the violations, from the model fed in time order with the frames, the engine's starts and
  // a probe in the middle of each cycle. The remote frames are taken without jitter, a start is judged 4 ticks after the
  // engine's clock edge, the middle of the crossing, and a candidate when its header has been
  // decoded, 72 bit times after its edge. Candidates count once the rate is known, a few ticks
  // after the second rate mark, and the learned rate is the ratio of the two oscillators.
  bit model_sync[int];
  int model_violations;
  real model_measured[int];

  localparam int EventFrame = 0;
  localparam int EventStart = 1;
  localparam int EventProbe = 2;

  typedef struct {
    int kind;
    realtime at;
    realtime edge_at;
    int slot;
    remote_mod_t m;
  } model_event_t;

  localparam real HeaderBits = 72.0;

  task automatic predict_guardian(int first, int last);
    grd_time_base time_base;
    grd_unsync_check unsync_check;
    model_event_t events[$];
    model_event_t e;
    remote_mod_t m;
    real deviations[$];
    real tol;
    real full_cycle;
    real static_end;
    real slot_ticks;
    real edge_offset;
    real position;
    realtime rate_known_at;
    int count;
    int slot;
    int slot_seen;
    bit synced;
    bit accepted;
    tol = real'(cfg.tolerance);
    slot_ticks = real'(cfg.slot_len * cfg.ticks_per_mt);
    full_cycle = real'(cfg.cycle_len * cfg.ticks_per_mt);
    static_end = real'(cfg.static_slots) * slot_ticks;
    edge_offset = real'((cfg.tss_len + 3) * 8 * cpu);
    time_base = new(guardian_period, cfg.ticks_per_mt, cfg.cycle_len, cfg.rate_bound);
    time_base.learn(81920.0 * engine_period / guardian_period);
    unsync_check = new(tol * time_base.microtick_ns(), full_cycle * time_base.microtick_ns());
    synced = 1'b0;
    count = 0;
    slot_seen = -1;
    model_violations = 0;
    rate_known_at = rate_ready + 100.0 + 4.0 * guardian_period;
    $display("model: R %0.1f ticks, cycle of the cluster %0.1f ticks, B_c %0.0f ticks",
             time_base.rate, cycle_ns() / guardian_period, time_base.length_bound);
    for (int k = 0; k <= last; k++) begin
      events = {};

      // Collect the frames of cycle k at their header decode, the start and the probe
      for (int s = 1; s <= cfg.static_slots; s++) begin
        if (slot_node[s] < 0 || k < remote_first_cycle || k > remote_last_cycle) continue;
        for (int ch = 0; ch < 2; ch++) begin
          if (!slot_chans[s][ch]) continue;
          remote_frame(k, s, ch, m);
          if (!m.send) continue;
          e.kind = EventFrame;
          e.edge_at = true_ap(k, s) + node_offset[slot_node[s]] + LineNs + m.shift +
              real'(cfg.tss_len + 3) * cluster_bit_ns;
          e.at = e.edge_at + HeaderBits * cluster_bit_ns;
          e.slot = s;
          e.m = m;
          model_insert(events, e);
        end
      end
      if (k >= first && engine_starts(k)) begin
        e.kind = EventStart;
        e.at = true_cycle_start(k) + engine_shift(k) + 4.0 * guardian_period;
        model_insert(events, e);
      end
      if (k >= first) begin
        e.kind = EventProbe;
        e.at = true_cycle_start(k) + 0.5 * cycle_ns();
        model_insert(events, e);
      end

      foreach (events[i]) begin
        e = events[i];

        // End the run when p has passed C + tol
        if (synced && e.at > time_base.missing_at(tol)) begin
          $display("model: cycle starts missing from %0.3f us, UNSYNC",
                   time_base.missing_at(tol) / 1000.0);
          synced = 1'b0;
          time_base.end_run();
          deviations = {};
        end

        case (e.kind)
          EventProbe: begin
            model_sync[k] = synced;
            model_measured[k] = time_base.shown;
          end

          // Judge the engine's start of cycle k
          EventStart: begin
            if (!synced) begin
              accepted = unsync_check.start(engine_count(k) % 64, e.at);
              if (accepted) begin
                unsync_check.restart();
                synced = 1'b1;
                count = engine_count(k) % 64;
              end
            end else begin
              position = time_base.position_at(e.at);
              accepted = position >= static_end &&
                  synced_start_ok(position - full_cycle, deviations, tol);
              if (accepted) count = (count + 1) % 64;
            end
            if (accepted) begin
              time_base.accept(e.at);
              model_origin[k] = e.at;
              model_unit[k] = time_base.microtick_ns();
              deviations = {};
              slot_seen = -1;
              $display("model: cycle %0d start accepted, SYNC, GD_MEASURED %0.1f", k,
                       time_base.shown);
            end else begin
              model_violations++;
              $display("model: cycle %0d start refused, %s", k, synced ? "SYNC" : "UNSYNC");
            end
          end

          // Feed a frame to the candidate sets, or check it against the schedule
          default: begin
            if (!synced) begin
              if (e.m.sync && e.m.slot_id >= 1 && e.m.slot_id <= cfg.static_slots) begin
                if (e.at > rate_known_at - 2000.0 && e.at < rate_known_at + 2000.0)
                  fail($sformatf("model: candidate of slot %0d too close to the learned rate",
                                 e.slot));
                position = real'((e.m.slot_id - 1) * cfg.slot_len * cfg.ticks_per_mt +
                                 cfg.action_point * cfg.ticks_per_mt) + edge_offset;
                if (e.at > rate_known_at)
                  unsync_check.candidate(e.m.cycle % 64, time_base.predict(e.edge_at, position),
                                         e.at);
              end
            end else begin
              position = time_base.position_at(e.edge_at);
              if (position < static_end) begin
                slot = int'($floor(position / slot_ticks)) + 1;
                if (e.m.slot_id != slot || e.m.cycle % 64 != count) begin
                  model_violations++;
                end else if (e.m.sync && slot_seen != slot && deviations.size() < MaxDeviations)
                begin
                  deviations.push_back(position - (real'(slot - 1) * slot_ticks +
                                       real'(cfg.action_point * cfg.ticks_per_mt) + edge_offset));
                  slot_seen = slot;
                end
              end
            end
          end
        endcase
      end
    end
  endtask

  // Put an event into a list kept in time order, after those of the same time
  function automatic void model_insert(ref model_event_t events[$], input model_event_t e);
    int position;
    position = events.size();
    while (position > 0 && events[position-1].at > e.at) position--;
    events.insert(position, e);
  endfunction

  // Run a synchronized cluster against the model: the state of every cycle, the own frames of
  // every cycle in SYNC passed and never cut, and the violations at the end
  task automatic run_against_model();
    logic [31:0] w;
    int first;
    first = first_engine_cycle();
    if (fault_cycle < 0) fault_cycle = first + 2;
    remote_first_cycle = 0;
    remote_last_cycle = first + cycles;
    predict_guardian(first, first + cycles);
    if (model_windows)
      for (int k = first; k <= remote_last_cycle; k++)
        window_mode[k] = model_sync.exists(k) && model_sync[k] ? ModeAll : ModeNone;
    run_synced(cycles, 1'b0);
    read_status(w);
    $display("[%0.3f us] %0d violations, %0d expected, %0d own frames passed", now_us(),
             st_violations(w), model_violations, frames_passed);
    checks++;
    if (st_violations(w) != model_violations)
      fail($sformatf("%0d violations, expected %0d", st_violations(w), model_violations));
    if (frames_passed == 0) fail("no own frame was sent through the guardian");
    if (frames_stopped != 0) fail($sformatf("%0d own frames cut after their header", frames_stopped));
  endtask

  // A faulty sync node in the last sync slot sends the next cycle's count: its frames never give
  // the guardian a count, so the first start is refused, the next one is accepted through the
  // correct sync nodes, and the own frames pass from then on
  task automatic test_count_vote();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(20);
    start_clocks();
    setup_remote(4, 50);
    for (int s = 1; s <= cfg.static_slots; s++) if (slot_sync[s]) faulty_count_slot = s;
    $display("faulty sync node in slot %0d sends the next cycle's count", faulty_count_slot);
    t0 = 40_000.0;
    configure_and_arm();
    run_against_model();
  endtask

  // Cluster configurations at 10 and 5 Mbit/s with the margin and tolerance rules kept
  task automatic cluster_cfg(int rate);
    random_cfg(cfg, rate, 1000);
    cfg.action_point = 4;
    cfg.dyn_len = 0;
    cfg.symbol_len = 0;
    cfg.dyn_a = 1'b0;
    cfg.dyn_b = 1'b0;
    cfg.sym_a = 1'b0;
    cfg.sym_b = 1'b0;
    if (rate == 0) begin
      cfg.cycle_len = 492;
      cfg.static_slots = 8;
      cfg.slot_len = 35;
      cfg.margin = 174;
      cfg.tolerance = 125;
    end else begin
      cfg.cycle_len = 1142;
      cfg.static_slots = 13;
      cfg.slot_len = 64;
      cfg.margin = 199;
      cfg.tolerance = 222;
    end
    cfg.listen_timeout = cfg.cycle_len + cfg.cycle_len / 10;
    cfg.babble_limit = cfg.slot_len;
  endtask

  // Own key slot and the given sync slots of other nodes on both channels, every other slot a
  // node without the sync flag
  task automatic cluster_nodes(int key_slot, int sync_slots[$]);
    cfg.key_slot = key_slot;
    setup_own(0);
    setup_remote(0, 100);
    foreach (sync_slots[i]) begin
      slot_sync[sync_slots[i]] = 1'b1;
      slot_chans[sync_slots[i]] = 2'b11;
    end
    own_words[key_slot] = max_payload(cfg, 0);
  endtask

  // A sync node in the last sync slot before the cycle start sends late, or with the next count
  // or cut after its header, inside its own slot, with two correct sync nodes besides the own
  task automatic test_late_candidate();
    int late_ticks;
    int sync_slots[$];
    cluster_cfg(rate_sel);
    start_clocks();
    sync_slots = rate_sel == 0 ? '{1, 6, 8} : '{2, 9, 13};
    cluster_nodes(4, sync_slots);
    faulty_slot = sync_slots[2];
    slot_words[faulty_slot] = 0;
    if (!$value$plusargs("late_ticks=%d", late_ticks)) late_ticks = 155;
    count_ahead = $test$plusargs("count_ahead");
    cut_header = $test$plusargs("cut_header");
    late_ns = real'(late_ticks) * guardian_period;
    if ($test$plusargs("count_skip")) begin
      count_fault_cycle = first_engine_cycle() + 1;
      count_fault_offset = 1;
      $display("the engine names the count of cycle %0d at its start of cycle %0d",
               count_fault_cycle + 1, count_fault_cycle);
    end
    remote_jitter = 1'b0;
    $display("sync node in slot %0d sends %0d ticks late%s%s", faulty_slot, late_ticks,
             count_ahead ? ", with the next cycle's count" : "",
             cut_header ? ", cut after its header" : "");
    t0 = 40_000.0;
    configure_and_arm();
    run_against_model();
  endtask

  // From the fault cycle on, a node sends sync frames with the next cycle's count in each of its
  // four static slots, on time, while the guardian runs in SYNC with three correct sync nodes
  task automatic test_count_flood();
    int sync_slots[$];
    cluster_cfg(rate_sel);
    start_clocks();
    sync_slots = rate_sel == 0 ? '{1, 3, 7} : '{2, 8, 11};
    flood_slots = rate_sel == 0 ? '{2, 5, 6, 8} : '{3, 5, 9, 12};
    cluster_nodes(rate_sel == 0 ? 4 : 6, sync_slots);
    foreach (flood_slots[i]) begin
      slot_node[flood_slots[i]] = 40;
      slot_chans[flood_slots[i]] = 2'b11;
      slot_words[flood_slots[i]] = 2;
    end
    remote_jitter = 1'b0;
    fault_cycle = first_engine_cycle() + 2;
    $display("node in slots %p sends sync frames with the next count from cycle %0d", flood_slots,
             fault_cycle);
    t0 = 40_000.0;
    configure_and_arm();
    run_against_model();
  endtask

  // Coldstart join: one correct sync node early in the cycle and a faulty one in the last sync
  // slot before the cycle start, late or with the next count. The engine starts right after
  // integration, with a whole cycle of candidates heard at the learned rate, and that first start
  // must be accepted and the own frames of its cycle must pass.
  task automatic test_first_start();
    int late_ticks;
    int first;
    int passed_before;
    int sync_slots[$];
    cluster_cfg(rate_sel);
    start_clocks();
    sync_slots = rate_sel == 0 ? '{1, 8} : '{2, 13};
    cluster_nodes(4, sync_slots);
    foreach (sync_slots[i]) slot_startup[sync_slots[i]] = 1'b1;
    faulty_slot = sync_slots[1];
    slot_words[faulty_slot] = 0;
    if (!$value$plusargs("late_ticks=%d", late_ticks)) late_ticks = 155;
    count_ahead = $test$plusargs("count_ahead");
    cut_header = 1'b0;
    late_ns = real'(late_ticks) * guardian_period;
    remote_jitter = 1'b0;
    first = first_engine_cycle();
    $display("coldstart node in slot %0d, faulty coldstart node in slot %0d sends %0d ticks late%s",
             sync_slots[0], faulty_slot, late_ticks, count_ahead ? ", with the next cycle's count" :
             "");
    t0 = 40_000.0;
    configure_and_arm();
    fork
      begin
        wait_until(true_cycle_start(first));
        passed_before = frames_passed;
        wait_until(true_cycle_start(first + 1));
        $display("[%0.3f us] %0d own frames passed in cycle %0d, the first of the engine", now_us(),
                 frames_passed - passed_before, first);
        checks++;
        if (frames_passed - passed_before == 0)
          fail($sformatf("no own frame passed in cycle %0d, the first of the engine", first));
      end
    join_none
    run_against_model();
    checks++;
    if (!model_sync[first]) fail($sformatf("model refuses the first start, of cycle %0d", first));
  endtask

  // Faulty engine, correct candidates only: its first start of the run names a count that no
  // candidate names, or lies more than tol outside every prediction, and must be refused
  task automatic test_engine_first();
    int sync_slots[$];
    int first;
    int shift_sign;
    cluster_cfg(rate_sel);
    start_clocks();
    sync_slots = rate_sel == 0 ? '{1, 6, 8} : '{2, 9, 13};
    cluster_nodes(4, sync_slots);
    remote_jitter = 1'b0;
    first = first_engine_cycle();
    if (!$value$plusargs("count_offset=%d", count_fault_offset)) count_fault_offset = 0;
    if (!$value$plusargs("start_shift=%d", shift_sign)) shift_sign = 0;
    if (count_fault_offset != 0) count_fault_cycle = first;
    if (shift_sign != 0) begin
      shift_fault_cycle = first;
      shift_fault_ns = real'(shift_sign) * (tolerance_ns + 400.0);
    end
    $display("engine starts cycle %0d with count %0d, %0.1f ns off", first,
             engine_count(first) % 64, engine_shift(first));
    t0 = 40_000.0;
    configure_and_arm();
    run_against_model();
    checks++;
    if (model_sync[first]) fail($sformatf("model accepts the faulty start of cycle %0d", first));
  endtask

  // A faulty node in slot 1, ahead of the correct sync nodes, sends on A a header with a later
  // slot ID whose prediction lies just over C/2 before the cycle start, and on B one that
  // predicts the start a little early, both with a count two ahead. The two keep each other in
  // one set until past the engine's start and leave the correct candidates to the other set.
  task automatic test_anchor_candidate();
    int sync_slots[$];
    int first;
    cluster_cfg(1);
    start_clocks();
    sync_slots = '{1, 5, 9};
    cluster_nodes(4, sync_slots);
    faulty_slot = 1;
    slot_words[faulty_slot] = 0;
    anchor_slot_id = 10;
    anchor_late_ns = 3.5 * mt_ns;
    anchor_early_ns = 2.0 * mt_ns;
    remote_jitter = 1'b0;
    first = first_engine_cycle();
    $display("faulty node in slot 1 sends slot ID %0d on A %0.1f ns late, slot ID 1 on B %0.1f ns early",
             anchor_slot_id, anchor_late_ns, anchor_early_ns);
    t0 = 40_000.0;
    configure_and_arm();
    run_against_model();
    checks++;
    if (!model_sync[first]) fail($sformatf("model refuses the first start, of cycle %0d", first));
  endtask

  // One sync node on both channels, channel B later by a line delay difference, engine silent:
  // no frame gives a cycle length, so GD_MEASURED stays as the model has it, at 0
  task automatic test_channel_skew();
    grd_time_base time_base;
    logic [31:0] w;
    realtime got;
    int first;
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    setup_remote(1, 0);
    skew_ns = real'(skew_ut) * cluster_bit_ns / 8.0;
    remote_jitter = 1'b0;
    t0 = 40_000.0;
    configure_and_arm();
    time_base = new(guardian_period, cfg.ticks_per_mt, cfg.cycle_len, cfg.rate_bound);
    time_base.learn(81920.0 * engine_period / guardian_period);
    first = first_engine_cycle();
    remote_first_cycle = 0;
    remote_last_cycle = first + cycles;
    startup_allowed = 1'b0;
    schedule_known = 1'b1;
    $display("channel B %0d microticks (%0.1f ns) later than A, engine silent", skew_ut, skew_ns);
    fork
      schedule_run(0, remote_last_cycle);
    join_none
    for (int k = first; k <= remote_last_cycle; k++) begin
      wait_until(true_cycle_start(k) + 0.5 * cycle_ns());
      read_status(w);
      checks++;
      if (st_state(w) != StUnsync || st_violations(w) != 0)
        fail($sformatf("cycle %0d: %s, %0d violations", k, state_name(st_state(w)),
                       st_violations(w)));
      reg_read(RegGdMeasured, w);
      got = real'(w[20:0]);
      $display("[%0.3f us] cycle %0d: GD_MEASURED %0d, model %0.1f", now_us(), k, w[20:0],
               time_base.shown);
      checks++;
      if (got != time_base.shown)
        fail($sformatf("cycle %0d: GD_MEASURED %0d, expected %0.1f", k, w[20:0], time_base.shown));
    end
  endtask

  // Schedule of 2,000 MT at 10 Mbit/s with seven static slots of 54 MT, D of 13 MT, 29 minislots
  // of 28 MT and a NIT of 801 MT. The margin of 769 and the tolerance of 619 ticks keep both rules
  // of the guardian's configuration with O = 11, R = 482, P = 10 and E = 58 ticks.
  task automatic long_cycle_cfg();
    random_cfg(cfg, 0, 2000);
    cfg.tss_len = 5;
    cfg.cycle_len = 2000;
    cfg.static_slots = 7;
    cfg.slot_len = 54;
    cfg.action_point = 13;
    cfg.dyn_len = 29 * 28;
    cfg.symbol_len = 9;
    cfg.dyn_a = 1'b0;
    cfg.dyn_b = 1'b0;
    cfg.sym_a = 1'b0;
    cfg.sym_b = 1'b0;
    cfg.margin = 769;
    cfg.tolerance = 619;
    cfg.rate_bound = 3200;
    cfg.listen_timeout = 2040;
    cfg.babble_limit = cfg.slot_len;
  endtask

  // Sync nodes of the long cycle in the given slots on both channels with 4-word frames, the own
  // key slot 6, and no other sender
  task automatic long_cycle_nodes(int sync_slots[$]);
    cluster_nodes(6, sync_slots);
    for (int s = 1; s <= cfg.static_slots; s++) begin
      if (!slot_sync[s]) slot_node[s] = -1;
      slot_words[s] = 4;
    end
    own_words[cfg.key_slot] = 4;
    remote_jitter = 1'b0;
  endtask

  // The guardian oscillator is slower than the engine's, and the cluster runs at the engine's
  // rate. Sync nodes in slots 2 and 5 send startup frames, the one of slot 7 is correct, and the
  // one of slot 1 sends on time in even cycles and late in odd cycles, inside its slot. The
  // guardian learns its rate before it is armed and is armed before the first frame, and the
  // engine starts at cycle 2. Every prediction counts at the rate of the node's own oscillator,
  // so the first start must be accepted and the own frames of its cycle must pass.
  task automatic test_rate_late_kept();
    logic [31:0] w;
    int late_ticks;
    int first;
    int passed_before;
    long_cycle_cfg();
    start_clocks();
    long_cycle_nodes('{1, 2, 5, 7});
    slot_startup[2] = 1'b1;
    slot_startup[5] = 1'b1;
    faulty_slot = 1;
    if (!$value$plusargs("late_ticks=%d", late_ticks)) late_ticks = 951;
    late_ns = real'(late_ticks) * guardian_period;
    late_start = 1;
    model_measured_check = 1'b1;
    print_cfg();
    $display("cluster cycle of %0.1f ticks, sync node in slot 1 sends %0d ticks late in odd cycles",
             cycle_ns() / guardian_period, late_ticks);

    // Learn the rate while unarmed, then arm before the cluster's first frame
    program_cfg();
    expect_state(StUnarmed, "before arm");
    wait_until(rate_ready + 20_000.0);
    read_status(w);
    checks++;
    if (!w[13]) fail("rate_known not set before arming");
    arm();
    armed_at = $realtime;
    idle_floor = armed_at;
    expect_state(StUnsync, "after arm");
    t0 = $realtime + 20_000.0;
    first = first_engine_cycle();
    checks++;
    if (first != 2) fail($sformatf("engine starts at cycle %0d, expected 2", first));

    fork
      begin
        wait_until(true_cycle_start(first));
        passed_before = frames_passed;
        wait_until(true_cycle_start(first + 1));
        $display("[%0.3f us] %0d own frames passed in cycle %0d, the first of the engine", now_us(),
                 frames_passed - passed_before, first);
        checks++;
        if (frames_passed - passed_before == 0)
          fail($sformatf("no own frame passed in cycle %0d, the first of the engine", first));
      end
    join_none
    run_against_model();
    checks++;
    if (!model_sync[first]) fail($sformatf("model refuses the first start, of cycle %0d", first));
  endtask

  // The sync nodes of slots 2, 5 and 7 are correct, and the engine is faulty. The first start
  // enters SYNC, and the sync nodes fall silent for two cycles. The engine starts the next cycle
  // late within tol, so the run accepts a cycle length that far from the rate of its oscillator,
  // and withholds the start after it, so the run ends. The sync nodes send again, and the engine
  // starts the next cycle off the cluster. The run's length has gone, so the start is judged
  // against predictions counted at the learned rate.
  task automatic test_length_drop();
    int walk_ticks;
    int return_ticks;
    int first;
    long_cycle_cfg();
    start_clocks();
    long_cycle_nodes('{2, 5, 7});
    if (!$value$plusargs("walk_ticks=%d", walk_ticks)) walk_ticks = 490;
    if (!$value$plusargs("return_ticks=%d", return_ticks)) return_ticks = 760;
    t0 = 40_000.0;
    first = first_engine_cycle();
    quiet_first = first;
    quiet_last = first + 1;
    start_shift[first + 1] = real'(walk_ticks) * guardian_period;
    start_withheld[first + 2] = 1'b1;
    start_shift[first + 3] = real'(return_ticks) * guardian_period;
    model_windows = 1'b1;
    model_measured_check = 1'b1;
    $display("engine starts cycle %0d %0d ticks late, withholds cycle %0d, starts cycle %0d %0d ticks off",
             first + 1, walk_ticks, first + 2, first + 3, return_ticks);
    configure_and_arm();
    run_against_model();
    checks++;
    if (!model_sync[first + 1] || model_sync[first + 2])
      fail("model does not end the run after the withheld start");
    if (model_sync[first + 3] != (return_ticks < 0))
      fail($sformatf("model %s the start of cycle %0d, %0d ticks off",
                     model_sync[first + 3] ? "accepts" : "refuses", first + 3, return_ticks));
  endtask

  // Arming refuses a static slot shorter than the start decision and the table read
  task automatic test_arm_slot();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    cfg.ticks_per_mt = 1;
    cfg.action_point = 4;
    cfg.margin = 1;
    cfg.slot_len = MinSlotTicks - 1;
    $display("[%0.3f us] arm with static slots of %0d ticks", now_us(), cfg.slot_len);
    program_cfg();
    arm(1'b1);
    expect_state(StUnarmed, "arm with a static slot one tick short");
    cfg.slot_len = MinSlotTicks;
    $display("[%0.3f us] arm with static slots of %0d ticks", now_us(), cfg.slot_len);
    program_cfg();
    arm();
    expect_state(StUnsync, "arm with the shortest static slot");
  endtask

  // Bus evidence: a late shadow frame and a two-faced sync frame
  task automatic test_evidence();
    random_cfg(cfg, rate_sel, target_mt);
    cfg.slot_len = cfg.slot_len + 6;
    cfg.static_slots = (target_mt * 7 / 10) / cfg.slot_len;
    if (cfg.static_slots < 8) cfg.static_slots = 8;
    cfg.cycle_len = cfg.static_slots * cfg.slot_len + cfg.dyn_len + cfg.symbol_len + 60;
    cfg.key_slot = urange(1, cfg.static_slots);
    cfg.listen_timeout = cfg.cycle_len + cfg.cycle_len / 10;
    cfg.babble_limit = cfg.slot_len;
    setup_own(10);
    start_clocks();
    setup_remote(5, 60);
    two_faced_slot = -1;
    late_shadow_slot = -1;
    for (int s = 1; s <= cfg.static_slots; s++) begin
      if (slot_sync[s] && two_faced_slot < 0) two_faced_slot = s;
      if (slot_node[s] >= 0 && !slot_sync[s]) late_shadow_slot = s;
    end
    if (two_faced_slot > 0) slot_words[two_faced_slot] = 0;
    if (late_shadow_slot > 0) slot_words[late_shadow_slot] = 0;
    two_faced_shift = 2.5 * tolerance_ns;
    if (test_name == "evidence")
      $display("two-faced sync slot %0d shifted %0.3f us, late shadow frame in slot %0d",
               two_faced_slot, two_faced_shift / 1000.0, late_shadow_slot);
    else
      $display("two-faced sync slot %0d walks early with the engine", two_faced_slot);
    t0 = 40_000.0;
    configure_and_arm();
    if (test_name == "two_faced_follow") extra_slack = faulty_slack();
    run_synced(cycles, test_name == "evidence");
    if (test_name == "two_faced_follow") begin
      check_violations_counted();
    end else begin
      checks++;
      if (frames_passed == 0) fail("no own frame was sent through the guardian");
    end
  endtask

  // Shadow slots: the master sends in most cycles, the shadow engine at the action point
  task automatic test_shadow();
    int bit_ticks;
    random_cfg(cfg, rate_sel, target_mt);
    cpu = 1 << cfg.rate;
    bit_ticks = 8 * cpu;
    if (cfg.action_point * 80 < 11 * bit_ticks + 100)
      cfg.action_point = (11 * bit_ticks + 100 + 79) / 80;
    cfg.margin = urange(40, cfg.action_point * 80 - 11 * bit_ticks - 30);
    cfg.shadow_delay = (cfg.action_point * 80 + 2 * cfg.margin + bit_ticks - 1) / bit_ticks +
        urange(0, 6);
    cfg.slot_len = 2 * cfg.action_point + frame_mt(12, cfg.tss_len, cfg.rate) +
        (cfg.shadow_delay * bit_ticks + 79) / 80 + 2;
    cfg.static_slots = (target_mt * 7 / 10) / cfg.slot_len;
    if (cfg.static_slots < 6) cfg.static_slots = 6;
    cfg.cycle_len = cfg.static_slots * cfg.slot_len + cfg.dyn_len + cfg.symbol_len + 40;
    cfg.key_slot = 1;
    cfg.listen_timeout = cfg.cycle_len + cfg.cycle_len / 10;
    cfg.babble_limit = cfg.slot_len;
    setup_own(10);
    for (int s = 3; s <= cfg.static_slots; s += 3) begin
      cfg.perm[0][s] = PermShadow;
      cfg.perm[1][s] = PermShadow;
    end
    shadow_at_ap = test_name == "shadow_faulty";
    start_clocks();
    setup_remote(3, 50);
    for (int s = 1; s <= cfg.static_slots; s++) begin
      if (slot_node[s] >= 0) slot_words[s] = urange(0, 12);
      if (cfg.perm[0][s] == PermShadow) own_words[s] = urange(0, 10);
    end
    for (int k = 0; k < 200; k++) if (k % 3 == 1) shadow_master_silent.push_back(k);
    t0 = 40_000.0;
    configure_and_arm();
    $display("takeover delay %0d bits, D %0d MT, margin %0d ticks", cfg.shadow_delay,
             cfg.action_point, cfg.margin);
    run_synced(cycles, 1'b0);
    checks++;
    if (frames_passed == 0 && test_name == "shadow_healthy")
      fail("no own frame was sent through the guardian");
  endtask

  // Startup window: refused during traffic, granted once per idle period, wakeup whole
  task automatic test_startup_window();
    logic [31:0] w;
    realtime t;
    realtime listen_ns;
    bit bits[$];
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    setup_remote(4, 70);
    t0 = 40_000.0;
    configure_and_arm();
    listen_ns = real'(cfg.listen_timeout * cfg.ticks_per_mt) * guardian_period;
    schedule_known = 1'b1;
    remote_first_cycle = 0;
    remote_last_cycle = first_engine_cycle() + 1;
    startup_allowed = 1'b1;
    fork
      schedule_run(0, remote_last_cycle);
    join_none

    // Attempts while traffic runs
    $display("[%0.3f us] symbols during traffic until %0.1f us", now_us(),
             true_cycle_start(remote_last_cycle + 1) / 1000.0);
    while ($realtime < true_cycle_start(remote_last_cycle + 1) - 100_000.0) begin
      t = $realtime + 50_000.0 + real'($urandom % 100_000);
      engine_cas($urandom % 2, t, 1'b0);
    end
    expect_state(StUnsync, "traffic without cycle starts");
    checks++;
    if (startup_grants != 0) fail("startup window during traffic");

    // Quiet bus: the window opens after the listen timeout, a CAS passes
    while (bgen_n == 2'b11 && $realtime < last_activity + listen_ns + 200_000.0) #1000;
    wait_until($realtime + 20_000.0);
    read_status(w);
    checks++;
    if (!w[12]) fail("GD_STATUS startup_window not set while the window is open");
    $display("[%0.3f us] CAS after %0.1f us idle", now_us(), ($realtime - last_activity) / 1000.0);
    fork
      engine_cas(0, $realtime, 1'b1);
      engine_cas(1, $realtime, 1'b1);
    join
    checks++;
    if (startup_grants != 1) fail($sformatf("%0d startup windows, expected 1", startup_grants));

    // Second CAS after the window has closed, in the idle period that the first one began
    wait_until($realtime + 480.0 * 8.0 * real'(cpu) * guardian_period + 20_000.0);
    engine_cas(0, $realtime, 1'b0);
    read_status(w);
    checks++;
    if (w[12]) fail("GD_STATUS startup_window set after the window closed");

    // Wakeup pattern on A in the next idle period
    wait_until(last_activity + listen_ns + 100_000.0);
    $display("[%0.3f us] wakeup pattern after %0.1f us idle", now_us(),
             ($realtime - last_activity) / 1000.0);
    engine_wakeup(0, $realtime, 1'b1);
    checks++;
    if (startup_grants != 2) fail($sformatf("%0d startup windows, expected 2", startup_grants));

    // Activity before the engine uses the window closes it
    wait_until(last_activity + listen_ns + 100_000.0);
    frame_bits_of(9, 1, 0, 0, 1'b0, 1'b0, bits);
    push_item(1, $realtime + 1000.0, cluster_bit_ns, bits, 1'b0, 0);
    wait_until($realtime + 40_000.0);
    checks++;
    if (bgen_n != 2'b11) fail("startup window open after activity on B");
    if (startup_grants != 3) fail($sformatf("%0d startup windows, expected 3", startup_grants));
    expect_state(StUnsync, "after the startup windows");
  endtask

  // Listen timeout at the shortest that arming accepts, one shorter refused, then a quiet bus
  // after a frame and the engine's CAS when its own listen timeout ends on its fast clock
  task automatic test_listen_link();
    logic [31:0] w;
    realtime frame_end;
    realtime cas_time;
    realtime opened;
    int grants;
    int tries;
    bit bits[$];
    random_cfg(cfg, rate_sel, target_mt);
    cfg.listen_timeout = listen_min_mt(cfg);
    setup_own(10);
    start_clocks();
    $display("[%0.3f us] listen timeout %0d MT, window after %0d MT idle, cycle %0d MT", now_us(),
             cfg.listen_timeout, listen_open_mt(cfg), cfg.cycle_len);

    configure_and_arm();
    startup_allowed = 1'b1;

    // A frame ends the idle period once a rate is known
    wait_until(rate_ready + 20_000.0);
    grants = startup_grants;
    frame_bits_of(9, 1, 0, 0, 1'b0, 1'b0, bits);
    push_item(0, $realtime + 1000.0, cluster_bit_ns, bits, 1'b0, 0);
    frame_end = $realtime + 1000.0 + real'(bits.size()) * cluster_bit_ns;

    // The engine restarts its listen at the frame end and sends its CAS listen_timeout - 1 MT
    // later at the earliest
    cas_time = frame_end + real'((cfg.listen_timeout - 1) * 80) * engine_period;
    opened = -1.0;
    fork
      begin
        wait_until(frame_end);
        wait (bgen_n != 2'b11);
        opened = $realtime;
      end
      begin
        wait_until(cas_time + 1000.0);
      end
    join_any
    disable fork;
    $display("[%0.3f us] CAS %0.3f us after the frame end, window open since %0.3f us after it",
             now_us(), (cas_time - frame_end) / 1000.0, opened < 0.0 ? -1.0 : (opened - frame_end) / 1000.0);
    fork
      engine_cas(0, cas_time, 1'b1);
      engine_cas(1, cas_time, 1'b1);
    join
    checks++;
    if (startup_grants != grants + 1)
      fail($sformatf("%0d startup windows after the frame, expected 1", startup_grants - grants));
    read_status(w);
    checks++;
    if (st_state(w) != StUnsync) fail($sformatf("state %s after the CAS", state_name(st_state(w))));

    // Reset the guardian, and with the listen timeout one macrotick short of the bound arming
    // is refused
    startup_allowed = 1'b0;
    @(negedge bg_clk);
    bg_rst_n = 1'b0;
    repeat (4) @(negedge bg_clk);
    bg_rst_n = 1'b1;
    tries = 0;
    do begin
      bit err;
      logic [31:0] rdata;
      reg_access(1'b0, RegGdStatus, '0, rdata, err);
      tries++;
      if (!err) break;
    end while (tries < 20);
    cfg.listen_timeout--;
    program_cfg();
    arm(1'b1);
    expect_state(StUnarmed, "arm with the listen timeout one short of the bound");
  endtask

  // Channel B stuck low from reset: once flagged it counts as idle, and a CAS on A passes
  task automatic test_stuck_startup();
    logic [31:0] w;
    realtime listen_ns;
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    setup_remote(0, 0);
    stuck_low[1] = 1'b1;
    stuck_idle_from[1] = 1.0e12;
    configure_and_arm();

    // The stuck count runs while the guardian is armed
    stuck_idle_from[1] = $realtime + real'(cfg.stuck_limit * cfg.ticks_per_mt) * guardian_period;
    listen_ns = real'(cfg.listen_timeout * cfg.ticks_per_mt) * guardian_period;
    startup_allowed = 1'b1;
    wait_until(stuck_idle_from[1] + 2000.0);
    read_status(w);
    checks++;
    if (!w[9] || w[8]) fail($sformatf("stuck flags 0x%0h, expected B only", w[9:8]));
    while (bgen_n == 2'b11 && $realtime < rate_ready + listen_ns + stuck_idle_from[1]) #1000;
    wait_until($realtime + 20_000.0);
    $display("[%0.3f us] CAS on A with B stuck", now_us());
    engine_cas(0, $realtime, 1'b1);
    checks++;
    if (startup_grants != 1)
      fail($sformatf("%0d startup windows with B stuck, expected 1", startup_grants));
  endtask

  // Coldstart as leader, or a faulty engine that starts alone
  task automatic test_coldstart();
    logic [31:0] w;
    int total;
    realtime listen_ns;
    realtime cas_time;
    bit leader;
    bit partial;
    leader = test_name == "coldstart";
    partial = test_name == "partial_check";
    random_cfg(cfg, rate_sel, target_mt);
    cfg.key_slot = cfg.static_slots * 85 / 100;
    if (cfg.key_slot < 2) cfg.key_slot = 2;
    setup_own(10);
    start_clocks();
    setup_remote(leader || partial ? 3 : 0, leader || partial ? 50 : 0);
    remote_key_slot = -1;
    for (int s = 1; s <= cfg.static_slots; s++)
      if (slot_sync[s] && remote_key_slot < 0) remote_key_slot = s;
    if (!leader && !partial) for (int s = 1; s <= MaxSlots; s++) slot_node[s] = -1;
    own_words[cfg.key_slot] = max_payload(cfg, 0);
    key_sync = 1'b1;
    t0 = 0.0;
    configure_and_arm();
    $display("own key slot %0d at %0.1f us, other coldstart node in slot %0d", cfg.key_slot,
             real'((cfg.key_slot - 1) * cfg.slot_len + cfg.action_point), remote_key_slot);
    listen_ns = real'(cfg.listen_timeout * cfg.ticks_per_mt) * guardian_period;
    total = cycles;

    // Listen, the CAS, and cycle 0 after 48 bit times
    cas_time = armed_at + listen_ns + 200_000.0;
    if (cas_time < rate_ready + 200_000.0) cas_time = rate_ready + 200_000.0;
    startup_allowed = 1'b1;
    fork
      engine_cas(0, cas_time, 1'b1);
      engine_cas(1, cas_time, 1'b1);
    join
    t0 = cas_time + 48.0 * 8.0 * real'(cpu) * engine_period;
    unchecked_start = t0;
    startup_allowed = 1'b0;
    schedule_known = 1'b1;
    remote_first_cycle = leader || partial ? 2 : total + 10;
    remote_last_cycle = partial ? provisional_cycles - 1 : total;
    if (partial)
      $display("startup frames of slot %0d in cycle %0d only, sync frames in cycles 2 and 3",
               remote_key_slot, partial_startup_cycle);
    for (int k = 0; k <= total; k++) begin
      if (k < provisional_cycles) window_mode[k] = ModeKey;
      else window_mode[k] = leader ? ModeAll : ModeNone;
    end
    if (!leader) total = provisional_cycles + 1;
    fork
      schedule_run(0, total);
      engine_run(0, total);
    join_none
    $display("[%0.3f us] cycle 0 starts at %0.3f us", now_us(), t0 / 1000.0);
    for (int k = 0; k <= total; k++) begin
      wait_until(true_cycle_start(k) + 0.5 * cycle_ns());
      if (!leader && k == provisional_cycles) begin
        startup_allowed = 1'b1;
        startup_idle_factor = 2;
        idle_floor = true_cycle_start(k);
      end
      read_status(w);
      $display("[%0.3f us] cycle %0d: %s, %0d violations, %0d frames passed", now_us(), k,
               state_name(st_state(w)), st_violations(w), frames_passed);
      checks++;
      if (k < provisional_cycles) begin
        if (st_state(w) != StProvisional)
          fail($sformatf("cycle %0d: state %s, expected PROVISIONAL", k, state_name(st_state(w))));
      end else if (leader) begin
        if (st_state(w) != StSync)
          fail($sformatf("cycle %0d: state %s, expected SYNC", k, state_name(st_state(w))));
      end else if (k <= provisional_cycles + 1) begin
        if (st_state(w) != StBlocked)
          fail($sformatf("cycle %0d: state %s, expected BLOCKED", k, state_name(st_state(w))));
      end
      if (leader && st_violations(w) != 0)
        fail($sformatf("cycle %0d: %0d violations", k, st_violations(w)));
    end
    checks++;
    if (frames_passed < provisional_cycles) fail("frames of the key slot did not pass");
    if (!leader) self_start_recovery(listen_ns);
  endtask

  // After blocking: no startup window until twice the listen timeout, then one
  task automatic self_start_recovery(realtime listen_ns);
    logic [31:0] w;
    int grants;
    engine_stop = 1'b1;
    grants = startup_grants;
    wait_until(idle_floor + 2.0 * listen_ns - 200_000.0);
    $display("[%0.3f us] CAS before twice the listen timeout", now_us());
    fork
      engine_cas(0, $realtime, 1'b0);
      engine_cas(1, $realtime, 1'b0);
    join
    checks++;
    if (startup_grants != grants) fail("startup window granted while blocked");
    expect_state(StBlocked, "before twice the listen timeout");
    wait_until(idle_floor + 2.0 * listen_ns + 100_000.0);
    $display("[%0.3f us] CAS after twice the listen timeout", now_us());
    fork
      engine_cas(0, $realtime, 1'b1);
      engine_cas(1, $realtime, 1'b1);
    join
    checks++;
    if (startup_grants != grants + 1) fail("no startup window after twice the listen timeout");
    expect_state(StUnsync, "after twice the listen timeout");
  endtask

  // Babble: txen held low past the babble limit blocks the channel until cleared
  task automatic test_babble();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    babble_channel = $urandom % 2;
    start_clocks();
    setup_remote(4, 50);
    t0 = 40_000.0;
    configure_and_arm();
    fault_cycle = first_engine_cycle() + 2;
    fork
      engine_babble(babble_channel, true_ap(fault_cycle, cfg.key_slot),
                    int'(real'(cfg.babble_limit + 30) * 80.0));
      babble_monitor();
    join_none
    run_synced(cycles, 1'b0);
  endtask

  task automatic babble_monitor();
    logic [31:0] w;
    int ch;
    ch = babble_channel;
    wait_until(true_ap(fault_cycle, cfg.key_slot) + real'(cfg.babble_limit) * 1000.0 * 0.99);
    read_status(w);
    checks++;
    if (w[10+ch]) fail("babble flag set before the babble limit");
    wait_until(true_ap(fault_cycle, cfg.key_slot) + real'(cfg.babble_limit + 2) * 1000.0 * 1.01);
    read_status(w);
    checks++;
    if (!w[10+ch]) fail($sformatf("babble flag of channel %0d not set", ch));
    if (w[10+(1-ch)]) fail("babble flag set on the quiet channel");
    if (babble_events[ch] != 1)
      fail($sformatf("%0d babble strobes, expected 1", babble_events[ch]));
    blocked[ch] = 1'b1;
    wait_until(true_cycle_start(fault_cycle + 2) + 0.1 * cycle_ns());
    read_status(w);
    checks++;
    if (!w[10+ch]) fail("babble flag cleared without the host");
    blocked[ch] = 1'b0;
    reg_write(RegGdCtrl, 32'(1 << (8 + ch)));
    read_status(w);
    checks++;
    if (w[10+ch]) fail("babble flag still set after the clear");
    $display("[%0.3f us] babble on %0d flagged and cleared", now_us(), ch);
  endtask

  // Stuck: B held low past the stuck limit, then released and cleared
  task automatic test_stuck();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    setup_remote(4, 50);
    t0 = 40_000.0;
    configure_and_arm();
    fault_cycle = first_engine_cycle() + 2;
    fork
      stuck_monitor();
    join_none
    run_synced(cycles, 1'b0);
  endtask

  task automatic stuck_monitor();
    logic [31:0] w;
    realtime t;
    t = true_cycle_start(fault_cycle) + 0.6 * cycle_ns();
    wait_until(t);
    $display("[%0.3f us] B stuck low", now_us());
    stuck_low[1] = 1'b1;
    wait_until(t + real'(cfg.stuck_limit) * 1000.0 * 0.99);
    read_status(w);
    checks++;
    if (w[9]) fail("stuck flag of B set before the stuck limit");
    wait_until(t + real'(cfg.stuck_limit + 2) * 1000.0 * 1.01);
    read_status(w);
    checks++;
    if (!w[9]) fail("stuck flag of B not set");
    if (w[8]) fail("stuck flag of A set");
    if (stuck_events[1] != 1) fail($sformatf("%0d stuck strobes on B, expected 1", stuck_events[1]));
    wait_until(t + real'(cfg.stuck_limit + 50) * 1000.0);
    stuck_low[1] = 1'b0;
    reg_write(RegGdCtrl, 32'h800);
    read_status(w);
    checks++;
    if (w[9]) fail("stuck flag of B still set after the clear");
    $display("[%0.3f us] stuck B flagged and cleared", now_us());
  endtask

  // Reset of the guardian domain alone in mid-traffic
  task automatic test_reset_guardian();
    realtime release_at;
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    setup_remote(4, 50);
    t0 = 40_000.0;
    configure_and_arm();
    fault_cycle = first_engine_cycle() + 2;
    release_at = true_ap(fault_cycle, cfg.key_slot) + 6000.0;
    recover_cycle = fault_cycle;
    while (true_cycle_start(recover_cycle - 1) <
           release_at + 2.0 * 81920.0 * engine_period + 20_000.0)
      recover_cycle++;
    cycles = recover_cycle + 3 - first_engine_cycle();
    fork
      guardian_reset_sequence();
    join_none
    run_synced(cycles, 1'b0);
  endtask

  task automatic guardian_reset_sequence();
    logic [31:0] w;
    logic [31:0] rdata;
    bit err;
    wait_until(true_ap(fault_cycle, cfg.key_slot) + 3000.0 + real'($urandom % 1000));
    $display("[%0.3f us] guardian reset asserted", now_us());
    bg_rst_n = 1'b0;
    must_pass = 2'b00;
    #1;
    checks++;
    if (bgen_n !== 2'b11) fail("bgen_n_o not high at once in the guardian reset");
    reg_read(RegGdStatus, w, 1'b1);
    reg_write(RegGdLineCfg, 32'h0000_5031, 1'b1);
    #2000;
    @(negedge clk);
    bg_rst_n = 1'b1;
    $display("[%0.3f us] guardian reset released", now_us());

    // Access in the first clk_i cycle after the release
    reg_access(1'b0, RegGdStatus, '0, rdata, err);
    checks++;
    if (!err && rdata != 32'h0) fail($sformatf("GD_STATUS 0x%08h after reset", rdata));
    $display("first access after the release answered %s", err ? "SLVERR" : "OKAY");
    for (int tries = 0; tries < 20 && err; tries++) reg_access(1'b0, RegGdLineCfg, '0, w, err);
    checks++;
    if (err) fail("guardian registers still answer SLVERR 20 accesses after the release");
    reg_read(RegGdLineCfg, w);
    if (w != 32'h0) fail($sformatf("GD_LINE_CFG 0x%08h after reset, expected 0", w));
    program_cfg();
    arm();
    expect_state(StUnsync, "armed again");
  endtask

  // Reset of the engine domain alone: no cycle starts, the guardian drops and blocks
  task automatic test_reset_engine();
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    setup_remote(4, 50);
    t0 = 40_000.0;
    configure_and_arm();
    fault_cycle = first_engine_cycle() + 2;
    recover_cycle = fault_cycle + 2;
    window_mode[fault_cycle] = ModeAll;
    for (int k = fault_cycle + 1; k < recover_cycle; k++) window_mode[k] = ModeNone;
    fork
      engine_reset_sequence();
    join_none
    run_synced(cycles + 2, 1'b0);
  endtask

  task automatic engine_reset_sequence();
    logic [31:0] rdata;
    bit err;
    wait_until(true_cycle_start(fault_cycle) - 10_000.0);
    $display("[%0.3f us] engine reset asserted", now_us());
    rst_n = 1'b0;
    #5000;
    @(negedge clk);
    rst_n = 1'b1;
    reg_access(1'b0, RegGdStatus, '0, rdata, err);
    checks++;
    if (err) fail("GD_STATUS read in the first cycle after the engine reset answered SLVERR");
    if (st_state(rdata) != StSync) fail("state changed by the engine reset itself");
    wait_until(true_cycle_start(fault_cycle) + tolerance_ns + 2000.0);
    reg_read(RegGdStatus, rdata);
    checks++;
    if (st_state(rdata) != StUnsync)
      fail($sformatf("state %s after the cycle start went missing", state_name(st_state(rdata))));
  endtask

  // Registers: reset values, read-back, strobes, unmapped offsets, arm check and lock
  task automatic test_registers();
    logic [31:0] w;
    logic [31:0] rdata;
    bit err;
    logic [15:0] cfg_regs[$];
    logic [31:0] masks[$];
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(20);
    start_clocks();
    cfg_regs = '{RegGdLineCfg, RegGdCycleCfg, RegGdStaticCfg, RegGdSegCfg, RegGdWindowCfg,
                 RegGdListenCfg, RegGdLimitCfg, RegGdRateCfg};
    masks = '{32'h0000_7ff3, 32'h03ff_3fff, 32'hff3f_07ff, 32'h0fff_3fff, 32'h03ff_1fff,
              32'hffff_ffff, 32'hffff_ffff, 32'h0000_ffff};

    // Reset values
    $display("[%0.3f us] reset values", now_us());
    foreach (cfg_regs[i]) begin
      reg_read(cfg_regs[i], w);
      if (w != 0) fail($sformatf("0x%04h resets to 0x%08h", cfg_regs[i], w));
    end
    reg_read(RegGdStatus, w);
    if (w != 0) fail($sformatf("GD_STATUS resets to 0x%08h", w));
    reg_read(RegGdMeasured, w);
    if (w != 0) fail($sformatf("GD_MEASURED resets to 0x%08h", w));
    reg_read(RegGdRate, w);
    if (w != 0) fail($sformatf("GD_RATE reads 0x%08h before a rate interval", w));
    reg_read(RegGdCtrl, w);
    if (w != 0) fail($sformatf("GD_CTRL reads 0x%08h", w));
    for (int i = 0; i < MaxSlots / 8; i++) begin
      reg_read(RegGdSlotTable + 16'(4 * i), w);
      if (w != 0) fail($sformatf("slot table word %0d resets to 0x%08h", i, w));
    end

    // Read-back of every defined bit, and byte strobes
    $display("[%0.3f us] read-back and strobes", now_us());
    foreach (cfg_regs[i]) begin
      reg_write(cfg_regs[i], 32'hffff_ffff);
      reg_read(cfg_regs[i], w);
      if (w != masks[i])
        fail($sformatf("0x%04h reads 0x%08h, expected 0x%08h", cfg_regs[i], w, masks[i]));
      reg_write(cfg_regs[i], 32'h0);
    end
    reg_write(RegGdSlotTable + 16'h1FC, 32'h8765_4321);
    reg_read(RegGdSlotTable + 16'h1FC, w);
    if (w != 32'h8765_4321) fail($sformatf("slot table word 127 reads 0x%08h", w));
    reg_write(RegGdListenCfg, 32'h1111_1111);
    reg_access(1'b1, RegGdListenCfg, 32'hAAAA_AAAA, rdata, err, 4'b0101);
    reg_read(RegGdListenCfg, w);
    checks++;
    if (err || w != 32'h11AA_11AA) fail($sformatf("strobed write gave 0x%08h", w));

    // Unlisted offsets and read-only registers
    reg_read(16'h0830, w, 1'b1);
    reg_read(16'h0900, w, 1'b1);
    reg_write(16'h09FC, 32'h1, 1'b1);
    reg_write(RegGdStatus, 32'h0, 1'b1);
    reg_write(RegGdMeasured, 32'h0, 1'b1);
    reg_write(RegGdRate, 32'h0, 1'b1);

    // Arm refused: margin not below D
    $display("[%0.3f us] arm checks", now_us());
    cfg.margin = cfg.action_point * cfg.ticks_per_mt;
    program_cfg();
    arm(1'b1);
    expect_state(StUnarmed, "arm with the margin at D");

    // Arm refused: a shadow slot beyond N with a short takeover delay, slot 1,024 exempt
    cfg.margin = cfg.action_point * cfg.ticks_per_mt / 2;
    cfg.shadow_delay = (cfg.action_point * cfg.ticks_per_mt + 2 * cfg.margin) / (8 * cpu) - 1;
    cfg.perm[1][1023] = PermShadow;
    program_cfg();
    arm(1'b1);
    expect_state(StUnarmed, "arm with a short takeover delay");
    cfg.perm[1][1023] = PermClosed;
    cfg.perm[0][1024] = PermShadow;
    program_cfg();

    // Arm ignored without its byte lane, then accepted and locked
    reg_access(1'b1, RegGdCtrl, 32'h1, rdata, err, 4'b1110);
    checks++;
    if (err) fail("GD_CTRL write without the arm lane answered SLVERR");
    expect_state(StUnarmed, "arm without its byte lane");
    arm();
    expect_state(StUnsync, "arm");
    reg_write(RegGdLineCfg, 32'h0, 1'b1);
    reg_write(RegGdSlotTable, 32'h0, 1'b1);
    reg_read(RegGdLineCfg, w);
    if (w != line_word(cfg)) fail("GD_LINE_CFG changed by a write while armed");
    reg_read(RegGdSlotTable, w);
    if (w != table_word(cfg, 0)) fail("slot table changed by a write while armed");
    arm();
    expect_state(StUnsync, "second arm");
  endtask

  // Access in the first clk_i cycle after both resets, while the slot table is cleared
  task automatic test_reset_access();
    logic [31:0] w;
    logic [31:0] rdata;
    bit err;
    bit first_err;
    int tries;
    cfg.rate = 0;
    start_clocks();

    // A write in the first cycle either lands or answers SLVERR and changes nothing
    reg_access(1'b1, RegGdLineCfg, 32'h0000_5031, rdata, first_err);
    $display("[%0.3f us] first write after the release answered %s", now_us(),
             first_err ? "SLVERR" : "OKAY");
    tries = 0;
    do begin
      reg_access(1'b0, RegGdLineCfg, '0, w, err);
      tries++;
    end while (err && tries < 20);
    checks++;
    if (err) fail("guardian registers still answer SLVERR 20 accesses after the release");
    if (w != (first_err ? 32'h0 : 32'h0000_5031))
      fail($sformatf("GD_LINE_CFG 0x%08h after a write that answered %s", w,
                     first_err ? "SLVERR" : "OKAY"));
    reg_read(RegGdStatus, w);
    if (w != 0) fail($sformatf("GD_STATUS 0x%08h after reset", w));
    reg_read(RegGdSlotTable + 16'h1FC, w);
    if (w != 0) fail($sformatf("slot table word 127 0x%08h after reset", w));
  endtask

  // Wait for the response to the request on rbus_req, and drop the request with it
  task automatic rbus_finish(output logic [31:0] rdata, output bit err, output bit answered,
                             input int limit);
    int waited;
    answered = 1'b0;
    rdata = '0;
    err = 1'b0;
    for (waited = 0; waited < limit; waited++) begin
      @(negedge clk);
      if (rbus_rsp.valid) begin
        answered = 1'b1;
        rdata = rbus_rsp.rdata;
        err = rbus_rsp.err;
        break;
      end
    end
    @(posedge clk);
    rbus_req <= '0;
  endtask

  // Reset one domain at every phase of an access in flight, then access at once
  task automatic test_reset_sweep();
    logic [31:0] w;
    logic [31:0] rdata;
    logic [31:0] value;
    bit err;
    bit answered;
    bit early;
    int hold;
    int lead;
    int tries;
    bit engine_side;
    random_cfg(cfg, rate_sel, target_mt);
    setup_own(10);
    start_clocks();
    program_cfg();
    for (int round = 0; round < 2 * cycles; round++) begin
      engine_side = round < cycles;
      lead = round % cycles;
      hold = 2 + $urandom % 24;
      value = 32'($urandom) & 32'h0000_FFFF;

      // Start a read and reset one domain while it is in flight
      @(negedge clk);
      rbus_req.valid = 1'b1;
      rbus_req.write = 1'b0;
      rbus_req.addr  = RegGdLineCfg;
      rbus_req.wdata = '0;
      rbus_req.wstrb = 4'hF;
      early = 1'b0;
      for (int i = 0; i < lead; i++) begin
        @(negedge clk);
        if (rbus_rsp.valid) early = 1'b1;
        if (early) break;
      end
      if (early) begin
        checks++;
        if (rbus_rsp.err || rbus_rsp.rdata != line_word(cfg))
          fail($sformatf("round %0d: GD_LINE_CFG read answered %s 0x%08h before the reset", round,
                         rbus_rsp.err ? "SLVERR" : "OKAY", rbus_rsp.rdata));
        @(posedge clk);
        rbus_req <= '0;
        @(negedge clk);
      end
      #(real'($urandom % 11) + 0.5);
      if (engine_side) begin
        $display("[%0.3f us] round %0d: clk_i reset %0d cycles into a read, held %0d cycles",
                 now_us(), round, lead, hold);
        rst_n = 1'b0;
        rbus_req = '0;
        repeat (hold) @(negedge clk);
        rst_n = 1'b1;

        // Write in the first cycle after the release, then read both registers back
        rbus_req.valid = 1'b1;
        rbus_req.write = 1'b1;
        rbus_req.addr  = RegGdRateCfg;
        rbus_req.wdata = value;
        rbus_req.wstrb = 4'hF;
        rbus_finish(rdata, err, answered, 400);
        checks++;
        if (!answered) fail($sformatf("round %0d: no answer to the first write after the reset", round));
        else if (err) fail($sformatf("round %0d: first write after the clk_i reset answered SLVERR", round));
        reg_read(RegGdRateCfg, w);
        if (w != value) fail($sformatf("round %0d: GD_RATE_CFG 0x%08h, expected 0x%08h", round, w, value));
        reg_read(RegGdLineCfg, w);
        if (w != line_word(cfg))
          fail($sformatf("round %0d: GD_LINE_CFG 0x%08h, expected 0x%08h", round, w, line_word(cfg)));
      end else begin
        $display("[%0.3f us] round %0d: bg_clk_i reset %0d cycles into a read, held %0d cycles",
                 now_us(), round, lead, hold);
        bg_rst_n = 1'b0;
        if (!early) begin
          rbus_finish(rdata, err, answered, 400);
          checks++;
          if (!answered)
            fail($sformatf("round %0d: no answer to the read in the bg_clk_i reset", round));
          else if (!err && rdata != line_word(cfg))
            fail($sformatf("round %0d: read in the bg_clk_i reset answered OKAY with 0x%08h",
                           round, rdata));
        end
        reg_read(RegGdStatus, w, 1'b1);
        repeat (hold) @(negedge bg_clk);
        bg_rst_n = 1'b1;

        // Access at once, SLVERR until the release is seen, then the reset values
        @(negedge clk);
        tries = 0;
        do begin
          reg_access(1'b1, RegGdRateCfg, value, rdata, err);
          tries++;
        end while (err && tries < 20);
        checks++;
        if (err) fail($sformatf("round %0d: SLVERR 20 accesses after the bg_clk_i release", round));
        reg_read(RegGdRateCfg, w);
        if (w != value) fail($sformatf("round %0d: GD_RATE_CFG 0x%08h, expected 0x%08h", round, w, value));
        reg_read(RegGdLineCfg, w);
        if (w != 32'h0) fail($sformatf("round %0d: GD_LINE_CFG 0x%08h after the reset", round, w));
        program_cfg();
      end
    end
    reset_pair_rounds();
  endtask

  // Present a write and wait for its answer, and leave it presented when none comes in time
  task automatic rbus_try_write(logic [15:0] addr, logic [31:0] value, input int limit,
                                output bit err, output bit answered);
    @(negedge clk);
    rbus_req.valid = 1'b1;
    rbus_req.write = 1'b1;
    rbus_req.addr  = addr;
    rbus_req.wdata = value;
    rbus_req.wstrb = 4'hF;
    answered = 1'b0;
    err = 1'b0;
    for (int waited = 0; waited < limit && !answered; waited++) begin
      @(negedge clk);
      if (rbus_rsp.valid) begin
        answered = 1'b1;
        err = rbus_rsp.err;
      end
    end
    if (answered) begin
      @(posedge clk);
      rbus_req <= '0;
    end
  endtask

  // Reset bg_clk_i, hold an access in the guardian while it clears its table, then reset clk_i
  // and release it at a sweep of points around the end of the clear
  task automatic reset_pair_rounds();
    logic [31:0] w;
    logic [31:0] value;
    bit err;
    bit answered;
    bit held;
    int tries;
    realtime clear_end;
    realtime release_at;
    for (int round = 0; round < 24; round++) begin
      value = 32'($urandom) & 32'h0000_FFFF;

      // Reset the guardian domain and access in the first clk_i cycle after its release
      @(negedge bg_clk);
      bg_rst_n = 1'b0;
      repeat (2 + $urandom % 6) @(negedge bg_clk);
      bg_rst_n = 1'b1;
      clear_end = $realtime + real'(2 + TableClearTicks) * guardian_period;

      // Retry while the bridge refuses, until the guardian holds the access through the clear
      held = 1'b0;
      tries = 0;
      while (!held && tries < 20) begin
        rbus_try_write(RegGdStatus, 32'h1, 24, err, answered);
        tries++;
        if (!answered) held = 1'b1;
        else if (!err) fail($sformatf("pair round %0d: write to GD_STATUS answered OKAY", round));
      end
      checks++;
      if (!held) begin
        fail($sformatf("pair round %0d: no access was held through the table clear", round));
        continue;
      end

      // Reset clk_i with the access held, and release it near the end of the clear
      rst_n = 1'b0;
      rbus_req = '0;
      release_at = clear_end + real'(round - 18) * engine_period;
      if (release_at < $realtime + 2.0 * engine_period)
        release_at = $realtime + 2.0 * engine_period;
      wait_until(release_at);
      @(negedge clk);
      rst_n = 1'b1;
      $display("[%0.3f us] pair round %0d: clk_i released %0.1f ns from the end of the clear",
               now_us(), round, $realtime - clear_end);

      // Write in the first cycle after the release, then read it back
      rbus_req.valid = 1'b1;
      rbus_req.write = 1'b1;
      rbus_req.addr  = RegGdRateCfg;
      rbus_req.wdata = value;
      rbus_req.wstrb = 4'hF;
      rbus_finish(w, err, answered, 400);
      checks++;
      if (!answered) fail($sformatf("pair round %0d: no answer to the first write after clk_i", round));
      else if (err) fail($sformatf("pair round %0d: first write after the clk_i reset answered SLVERR", round));
      reg_read(RegGdRateCfg, w);
      if (w != value)
        fail($sformatf("pair round %0d: GD_RATE_CFG 0x%08h, expected 0x%08h", round, w, value));
      reg_read(RegGdStatus, w);
      if (w != 32'h0) fail($sformatf("pair round %0d: GD_STATUS 0x%08h after the resets", round, w));
    end
  endtask

  // Frame builder against the worked example of the wire format
  task automatic test_selftest();
    stg_dv_pkg::header_t h;
    byte unsigned payload[$];
    byte unsigned bytes[$];
    byte unsigned expect_bytes[$];
    h.sync = 1'b1;
    h.startup = 1'b1;
    h.null_frame = 1'b0;
    h.membership = 1'b0;
    h.slot_id = 1;
    h.cycle = 0;
    h.length = 2;
    h.node_id = 5;
    payload = '{8'h11, 8'h22, 8'h33, 8'h44};
    stg_dv_pkg::frame_byte_list(h, 64'h0, payload, bytes);
    expect_bytes = '{8'hc0, 8'h02, 8'h00, 8'h21, 8'h40, 8'hb2, 8'hcf, 8'h11, 8'h22, 8'h33, 8'h44,
                     8'hdc, 8'ha4, 8'h35, 8'h4d};
    checks++;
    if (bytes != expect_bytes) fail("frame bytes differ from the worked example");
  endtask

  // Watchdog on simulated time
  initial begin
    #1;
    wait (end_ns > 0.0);
    #(end_ns);
    $display("TEST FAILED: watchdog after %0.1f us", end_ns / 1000.0);
    $fatal(1);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate=%d", rate_sel)) rate_sel = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6;
    if (!$value$plusargs("cycle_mt=%d", target_mt)) target_mt = 1000;
    if (!$value$plusargs("engine_ppm=%d", engine_ppm)) engine_ppm = 0;
    if (!$value$plusargs("guardian_ppm=%d", guardian_ppm)) guardian_ppm = 0;
    if (!$value$plusargs("cluster_ppm=%d", cluster_ppm)) cluster_ppm = engine_ppm;
    trace_rbus = $test$plusargs("trace_rbus");
    trace_bus = $test$plusargs("trace_bus");
    if (!$value$plusargs("late_start=%d", late_start)) late_start = 0;
    if (!$value$plusargs("listen_mt=%d", listen_override)) listen_override = 0;
    if (!$value$plusargs("config_delay_ns=%f", config_delay)) config_delay = 0.0;
    if (!$value$plusargs("startup_cycle=%d", partial_startup_cycle)) partial_startup_cycle = 2;
    if (!$value$plusargs("skew_ut=%d", skew_ut)) skew_ut = 20;
    void'($urandom(seed));
    fault_cycle = -1;
    $display("tb_guardian: test %s, seed %0d, rate %0d", test_name, seed, rate_sel);
    end_ns = 60.0e6 + 4.0 * real'(cycles + 6) * real'(target_mt) * 1000.0;

    case (test_name)
      "selftest": test_selftest();
      "random", "no_sync": test_random();
      "drift", "drift_engine": test_drift();
      "withhold", "early", "random_start", "forged", "walk_no_sync": test_faulty();
      "own_cycle": test_own_cycle();
      "count_vote": test_count_vote();
      "late_candidate": test_late_candidate();
      "count_flood": test_count_flood();
      "first_start": test_first_start();
      "engine_first": test_engine_first();
      "anchor_candidate": test_anchor_candidate();
      "channel_skew": test_channel_skew();
      "rate_late_kept": test_rate_late_kept();
      "length_drop": test_length_drop();
      "arm_slot": test_arm_slot();
      "evidence", "two_faced_follow": test_evidence();
      "shadow_faulty", "shadow_healthy": test_shadow();
      "startup_window": test_startup_window();
      "coldstart", "self_start", "partial_check": test_coldstart();
      "babble": test_babble();
      "stuck": test_stuck();
      "reset_guardian": test_reset_guardian();
      "reset_engine": test_reset_engine();
      "registers": test_registers();
      "rate_refused": test_rate_refused();
      "stuck_startup": test_stuck_startup();
      "listen_link": test_listen_link();
      "reset_access": test_reset_access();
      "reset_sweep": test_reset_sweep();
      default: fail({"unknown test ", test_name});
    endcase

    #1000;
    $display("%0d checks, %0d own frames passed, %0d cut, %0d windows used, %0d startup windows",
             checks, frames_passed, frames_cut, windows_used[0] + windows_used[1], startup_grants);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
