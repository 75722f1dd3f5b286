// Frame processing testbench

module tb_frame_proc;
  import stg_pkg::*;

  localparam int unsigned Chans = 2;
  localparam int unsigned OwnId = 5;
  localparam int unsigned StampBase = 24'hFF_0000;
  localparam int unsigned WatchdogCycles = 20_000_000;
  // Clocks per bit in the generated event timing
  localparam int unsigned ByteClocks = 10;
  localparam int unsigned IdleClocks = 11;

  typedef enum int {
    KindFrame,
    KindNoise,
    KindCas,
    KindWus
  } kind_e;

  // One transmission seen by a decoder, with the clocks of its events
  typedef struct {
    int                ch;
    kind_e             kind;
    int                tss_start;
    int                fs;
    int                hv;
    bit                hcrc_ok;
    stg_header_t       header;
    logic [63:0]       vector;
    int                nbytes;
    int                pay_base;
    int                fe;
    stg_frame_err_t    err;
    int                idle_at;
    logic [StampW-1:0] tstamp;
    int                inverted_at;
  } frame_t;

  typedef struct packed {
    logic [TbufAddrW-1:0] addr;
    logic [31:0]          data;
  } tbuf_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cyc = 0;

  always #6.25ns clk = !clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Test controls and schedule
  int unsigned            seed = 1;
  int unsigned            cycles = 40;
  int unsigned            slots = 5;
  int unsigned            slot_len = 3100;
  int unsigned            ap_offset = 40;
  int unsigned            dyn_len = 600;
  int unsigned            sym_len = 0;
  int unsigned            nit_len = 300;
  int unsigned            cycle_len;
  int unsigned            run_start = 6000;
  int unsigned            first_cycle = 60;
  int unsigned            max_payload = 127;
  int unsigned            backpressure = 1;
  string                  test_name = "random";
  int unsigned            errors = 0;

  // DUT ports
  stg_cfg_t               cfg;
  stg_tb_t                tb;
  stg_poc_ctrl_t          poc;
  stg_dec_evt_t           dec_evt              [Chans];
  logic             [1:0] own_tx;
  logic             [1:0] own_crc_inverted;
  stg_tbuf_wr_t           tbuf_wr              [Chans];
  stg_slot_result_t       slot_result;
  logic                   slot_result_valid;
  logic                   slot_result_ready;
  stg_sync_evt_t          sync_evt;
  stg_frame_evt_t         frame_evt;
  stg_dyn_slot_t          dyn_slot             [Chans];
  logic             [1:0] mts_rx;

  stg_frame_proc u_dut (
      .clk_i              (clk),
      .rst_n_i            (rst_n),
      .cfg_i              (cfg),
      .tb_i               (tb),
      .poc_i              (poc),
      .dec_evt_i          (dec_evt),
      .own_tx_i           (own_tx),
      .own_crc_inverted_i (own_crc_inverted),
      .dyn_slot_i         (dyn_slot),
      .tbuf_wr_o          (tbuf_wr),
      .slot_result_o      (slot_result),
      .slot_result_valid_o(slot_result_valid),
      .slot_result_ready_i(slot_result_ready),
      .sync_evt_o         (sync_evt),
      .frame_evt_o        (frame_evt),
      .mts_rx_o           (mts_rx)
  );

  // Generated traffic
  frame_t           frames              [    $];
  byte unsigned     pay_pool            [    $];
  stg_dec_evt_t     ev_map              [Chans]  [int];
  int               act_map             [Chans]  [int];
  int               own_slot            [int];
  int               busy_until          [Chans];
  bit               inverted_map        [Chans]  [int];
  int               plan_count          [   32];

  // Reset in the middle of one static slot
  bit               reset_test = 0;
  int               reset_k = -1;
  int               reset_s = -1;
  int               reset_at = -1;
  int               reset_end = -1;
  int               reset_next = -1;
  frame_t           lost_frames         [    $];
  int unsigned      skipped = 0;

  // Expected outputs
  stg_slot_result_t exp_results         [    $];
  stg_sync_evt_t    exp_sync            [    $];
  stg_frame_evt_t   exp_frames          [    $];
  int               exp_frame_clk       [    $];
  tbuf_t            exp_tbuf            [Chans]  [$];
  int unsigned      got_results = 0;
  int unsigned      got_sync = 0;
  int unsigned      got_frames = 0;
  int unsigned      got_tbuf = 0;
  int unsigned      delivered_count = 0;
  int unsigned      seen                [string];

  // Report an error and count it
  function automatic void fail(input string msg);
    $display("ERROR cycle %0d: %s", cyc, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  // Schedule arithmetic of the time base model
  function automatic int slot_start_clk(input int k, input int s);
    return run_start + k * cycle_len + (s - 1) * slot_len;
  endfunction

  function automatic logic [StampW-1:0] stamp_at(input int t);
    return StampW'(StampBase + t);
  endfunction

  function automatic int tss_len();
    return int'(cfg.tss_len);
  endfunction

  function automatic logic [7:0] delay_comp(input int ch);
    return ch == 0 ? cfg.delay_comp_a : cfg.delay_comp_b;
  endfunction

  // Create an empty event entry, since new entries start from random values here
  function automatic void touch(input int ch, input int t);
    if (!ev_map[ch].exists(t)) ev_map[ch][t] = '0;
  endfunction

  // Place a frame and all its decoder events
  function automatic void add_frame(input frame_t f, input int emitted);
    frames.push_back(f);
    if (f.fs >= 0) touch(f.ch, f.fs);
    if (f.hv >= 0) touch(f.ch, f.hv);
    touch(f.ch, f.fe);
    for (int i = 0; i < emitted; i++) touch(f.ch, f.hv + ByteClocks * (i + 1));
    if (f.fs >= 0) ev_map[f.ch][f.fs].frame_start = 1'b1;
    if (f.fs >= 0) ev_map[f.ch][f.fs].tstamp = f.tstamp;
    if (f.hv >= 0) begin
      ev_map[f.ch][f.hv].header_valid = 1'b1;
      ev_map[f.ch][f.hv].header_crc_ok = f.hcrc_ok;
      ev_map[f.ch][f.hv].header = f.header;
    end
    for (int i = 0; i < emitted; i++) begin
      int t = f.hv + ByteClocks * (i + 1);
      bit is_vector = f.header.membership && i < 8;
      ev_map[f.ch][t].byte_valid = 1'b1;
      ev_map[f.ch][t].byte_vector = is_vector;
      ev_map[f.ch][t].byte_data = is_vector ? f.vector[8*(7-i)+:8]
                                            : pay_pool[f.pay_base + i - (f.header.membership ? 8 : 0)];
    end
    if (f.kind == KindCas) ev_map[f.ch][f.fe].symbol_cas = 1'b1;
    if (f.kind == KindWus) ev_map[f.ch][f.fe].symbol_wus = 1'b1;
    if (f.kind == KindFrame) begin
      ev_map[f.ch][f.fe].frame_end = 1'b1;
      ev_map[f.ch][f.fe].frame_err = f.err;
    end
    if (!act_map[f.ch].exists(f.tss_start)) act_map[f.ch][f.tss_start] = 0;
    if (!act_map[f.ch].exists(f.idle_at)) act_map[f.ch][f.idle_at] = 0;
    act_map[f.ch][f.tss_start] += 1;
    act_map[f.ch][f.idle_at] -= 1;
    if (!low_map[f.ch].exists(f.tss_start)) low_map[f.ch][f.tss_start] = 0;
    if (!low_map[f.ch].exists(f.fs >= 0 ? f.fs - 2 : f.fe)) low_map[f.ch][f.fs >= 0 ? f.fs - 2 : f.fe] = 0;
    low_map[f.ch][f.tss_start] += 1;
    low_map[f.ch][f.fs >= 0 ? f.fs - 2 : f.fe] -= 1;
    busy_until[f.ch] = f.idle_at;
  endfunction

  // Clocks from the TSS start to the idle after a complete frame
  function automatic int frame_clocks(input int bytes_after_header);
    return tss_len() + 3 + 69 + ByteClocks * bytes_after_header + 42 + IdleClocks + 1;
  endfunction

  // Random header for a slot
  function automatic stg_header_t make_header(input int slot, input int cycle, input int length,
                                              input int node);
    stg_header_t h;
    h = {$urandom(), $urandom()};
    h.slot_id = SlotW'(slot);
    h.cycle = CycleW'(cycle);
    h.length = LengthW'(length);
    h.node_id = NodeW'(node);
    h.null_frame = $urandom_range(9, 0) == 0;
    h.membership = $urandom_range(3, 0) == 0;
    h.sync = $urandom_range(2, 0) == 0;
    h.startup = h.sync && $urandom_range(1, 0);
    return h;
  endfunction

  function automatic int other_node();
    int n;
    do n = $urandom_range(63, 0); while (n == OwnId);
    return n;
  endfunction

  // Build and place one frame. cut: -1 complete, -2 error before the header,
  // -3 header CRC error, else the number of bytes before a coding error
  function automatic void place(input int ch, input int tss_start, input stg_header_t h,
                                input int cut, input stg_frame_err_t end_err,
                                input logic [StampW-1:0] tstamp);
    frame_t f;
    int total = (h.membership ? 8 : 0) + 2 * int'(h.length) + 0;
    int emitted;
    f.ch = ch;
    f.kind = KindFrame;
    f.tss_start = tss_start;
    f.fs = tss_start + tss_len() + 3;
    f.header = h;
    f.vector = {$urandom(), $urandom()};
    f.tstamp = tstamp;
    f.pay_base = pay_pool.size();
    for (int i = 0; i < 2 * int'(h.length); i++) pay_pool.push_back(8'($urandom()));
    f.err = '0;
    f.hcrc_ok = 1'b1;
    if (cut == -2) begin
      f.hv = -1;
      f.fe = f.fs + $urandom_range(60, 3);
      f.err.coding = 1'b1;
      emitted = 0;
    end else if (cut == -3) begin
      f.hv = f.fs + 69;
      f.hcrc_ok = 1'b0;
      f.header = {$urandom(), $urandom()};
      f.fe = f.hv + 1;
      f.err.header_crc = 1'b1;
      emitted = 0;
    end else if (cut >= 0) begin
      f.hv = f.fs + 69;
      emitted = cut < total ? cut : total;
      f.fe = f.hv + ByteClocks * emitted + 5;
      f.err.coding = 1'b1;
    end else begin
      f.hv = f.fs + 69;
      emitted = total;
      f.fe = f.hv + ByteClocks * total + 42;
      f.err = end_err;
    end
    f.nbytes  = emitted;
    f.idle_at = f.fe + IdleClocks;
    f.inverted_at = -1;
    add_frame(f, emitted);
  endfunction

  // Place activity that is not a frame
  function automatic void place_other(input int ch, input kind_e kind, input int start,
                                      input int len);
    frame_t f;
    f.tss_start = 0;
    f.hcrc_ok = 1'b0;
    f.header = '0;
    f.vector = '0;
    f.nbytes = 0;
    f.pay_base = 0;
    f.err = '0;
    f.tstamp = '0;
    f.ch = ch;
    f.kind = kind;
    f.tss_start = start;
    f.fs = -1;
    f.hv = -1;
    f.fe = start + len;
    f.idle_at = f.fe + IdleClocks;
    f.inverted_at = -1;
    add_frame(f, 0);
  endfunction

  // Deviation for the time stamp of a frame in a slot
  function automatic logic [StampW-1:0] slot_tstamp(input int ch, input int k, input int s);
    int dev;
    int pick = $urandom_range(19, 0);
    if (pick == 0) dev = $urandom_range(50000, 30000);
    else if (pick == 1) dev = -int'($urandom_range(50000, 30000));
    else dev = int'($urandom_range(400, 0)) - 200;
    return stamp_at(
        slot_start_clk(k, s) + ap_offset
    ) + StampW'(8 * (tss_len() + 3)) + StampW'(delay_comp(
        ch
    )) + StampW'(dev);
  endfunction

  // Plan one channel of one static slot
  function automatic void plan_slot(input int ch, input int k, input int s, input bit own,
                                    inout stg_header_t shared_h, inout int shared_pay);
    int start = slot_start_clk(k, s);
    int stop = start + slot_len;
    int cycle = (first_cycle + k) % 64;
    int pick = $urandom_range(99, 0);
    int node = own ? OwnId : other_node();
    int len = ($urandom_range(3, 0) == 0) ? $urandom_range(max_payload, 0) : $urandom_range(20, 0);
    int at = start + ap_offset + $urandom_range(20, 0);
    stg_header_t h = make_header(s, cycle, len, node);
    stg_frame_err_t no_err = '0;
    stg_frame_err_t err = '0;
    int plan;

    if (busy_until[ch] >= at - 1) begin
      plan_count[0]++;
      return;
    end

    // Pick the case, weighted towards the focus of the test
    if (test_name == "dr08" && !own) begin
      pick = 78 + $urandom_range(15, 0);
    end else if (test_name == "boundary" && !own && pick < 60) begin
      pick = 68 + $urandom_range(9, 0);
    end else if (test_name == "sync") begin
      h.sync = 1'b1;
    end
    if (own) begin
      plan = pick < 50 ? 1 : pick < 65 ? 20 : pick < 80 ? 21 : 22;
      if (test_name == "own_crc" && pick % 2 == 0) plan = 23;
    end else if (pick < 10) plan = 0;
    else if (pick < 40) plan = 1;
    else if (pick < 44) plan = 2;
    else if (pick < 48) plan = 3;
    else if (pick < 53) plan = 4;
    else if (pick < 58) plan = 5;
    else if (pick < 62) plan = 6;
    else if (pick < 65) plan = 7;
    else if (pick < 68) plan = 8;
    else if (pick < 73) plan = 9;
    else if (pick < 78) plan = 10;
    else if (pick < 83) plan = 11;
    else if (pick < 88) plan = 12;
    else if (pick < 91) plan = 13;
    else if (pick < 94) plan = 14;
    else if (pick < 97) plan = 15;
    else if (pick < 99) plan = 16;
    else plan = 17;

    // Keep single frames inside the slot unless the case wants otherwise
    if (at + frame_clocks((h.membership ? 8 : 0) + 2 * len) >= stop - 2) begin
      len = 10;
      h.length = LengthW'(len);
    end

    // Reuse the other channel's frame now and then
    if (plan == 1 && ch == 1 && shared_pay >= 0 && $urandom_range(1, 0)) begin
      h   = shared_h;
      len = int'(h.length);
    end

    // A frame open across the end of the reset slot would leave state the reset has cleared
    if (k == reset_k && s == reset_s && plan == 10) plan = 1;
    plan_count[plan]++;
    unique case (plan)
      0: ;
      1: place(ch, at, h, -1, no_err, slot_tstamp(ch, k, s));
      2: begin
        h.slot_id = SlotW'(s + 1 + $urandom_range(3, 0));
        place(ch, at, h, -1, no_err, slot_tstamp(ch, k, s));
      end
      3: begin
        h.cycle = CycleW'(cycle + 1 + $urandom_range(10, 0));
        place(ch, at, h, -1, no_err, slot_tstamp(ch, k, s));
      end
      4: place(ch, at, h, -3, no_err, slot_tstamp(ch, k, s));
      5: begin
        err.frame_crc = 1'b1;
        place(ch, at, h, -1, err, slot_tstamp(ch, k, s));
      end
      6: place(ch, at, h, $urandom_range(2 * len + 8, 0), no_err, slot_tstamp(ch, k, s));
      7: place(ch, at, h, -2, no_err, slot_tstamp(ch, k, s));
      8: begin
        err.length = 1'b1;
        place(ch, at, h, -1, err, slot_tstamp(ch, k, s));
      end
      9: begin
        // TSS already running at the slot start
        int early = start - $urandom_range(4, 0);
        if (busy_until[ch] < early - 1) place(ch, early, h, -1, no_err, slot_tstamp(ch, k, s));
      end
      10: begin
        // Frame still running at the slot end
        int late = stop - frame_clocks(
            (h.membership ? 8 : 0) + 2 * len
        ) + IdleClocks + $urandom_range(
            40, 1
        );
        if (late < at) late = at;
        if (late + tss_len() + 3 >= stop) late = stop - tss_len() - 4;
        place(ch, late, h, -1, no_err, slot_tstamp(ch, k, s));
      end
      11, 12, 13, 17: begin
        // Two frames in the slot
        stg_header_t h2 = make_header(s, cycle, $urandom_range(12, 0), other_node());
        int second;
        h.length = LengthW'($urandom_range(12, 0));
        if (plan == 11) begin
          place(ch, at, h, -1, no_err, slot_tstamp(ch, k, s));
          err.frame_crc = 1'b1;
          second = busy_until[ch] + 5;
          place(ch, second, h2, -1, err, slot_tstamp(ch, k, s));
        end else if (plan == 12) begin
          err.frame_crc = 1'b1;
          place(ch, at, h, -1, err, slot_tstamp(ch, k, s));
          second = busy_until[ch] + 5;
          place(ch, second, h2, -1, no_err, slot_tstamp(ch, k, s));
        end else if (plan == 13) begin
          place(ch, at, h, -3, no_err, slot_tstamp(ch, k, s));
          second = busy_until[ch] + 5;
          place(ch, second, h2, -1, no_err, slot_tstamp(ch, k, s));
        end else begin
          place(ch, at, h, -1, no_err, slot_tstamp(ch, k, s));
          second = busy_until[ch] + 5;
          place(ch, second, h2, -1, no_err, slot_tstamp(ch, k, s));
        end
      end
      14: place_other(ch, KindNoise, at, $urandom_range(300, 20));
      15: place_other(ch, KindCas, at, 30);
      16: place_other(ch, KindWus, at, 60);
      20: begin
        err.frame_crc = 1'b1;
        place(ch, at, h, -1, err, slot_tstamp(ch, k, s));
      end
      21: begin
        h.node_id = NodeW'(other_node());
        place(ch, at, h, -1, no_err, slot_tstamp(ch, k, s));
      end
      23: begin
        // Own frame sent with its CRC inverted, reported by the encoder near the frame end
        int pulse;
        err.frame_crc = 1'b1;
        place(ch, at, h, -1, err, slot_tstamp(ch, k, s));
        pulse = frames[$].fe + int'($urandom_range(40, 0)) - 30;
        if (pulse <= start) pulse = start + 1;
        if (pulse >= stop) pulse = stop - 1;
        frames[$].inverted_at = pulse;
        inverted_map[ch][pulse] = 1'b1;
      end
      default: ;
    endcase
    if (ch == 0 && (plan == 1 || plan == 11 || plan == 17)) begin
      shared_h   = h;
      shared_pay = 1;
    end
  endfunction

  // Generate the whole run
  function automatic void generate_traffic();
    // Frames before the schedule runs
    for (int ch = 0; ch < Chans; ch++) begin
      stg_header_t h = make_header(3, 7, 4, other_node());
      place(ch, 500 + 1500 * ch, h, -1, '0, 24'h12_3456);
    end
    for (int k = 0; k < int'(cycles); k++) begin
      for (int s = 1; s <= int'(slots); s++) begin
        bit own = $urandom_range(test_name inside {"own", "own_crc"} ? 1 : 5, 0) == 0;
        stg_header_t shared_h = '0;
        int shared_pay = -1;
        if (own) own_slot[k*slots+s-1] = 1 + $urandom_range(1, 0);
        for (int ch = 0; ch < Chans; ch++) plan_slot(ch, k, s, own, shared_h, shared_pay);
      end

      // Dynamic slots, or unscheduled frames in the dynamic segment, and the NIT
      if (dyn_test) begin
        plan_dynamic(k);
      end else if ($urandom_range(1, 0)) begin
        int ch = $urandom_range(1, 0);
        int at = slot_start_clk(k, slots + 1) + 30;
        if (busy_until[ch] < at - 1) begin
          place(ch, at, make_header(slots + 3, (first_cycle + k) % 64, 6, other_node()), -1, '0,
                24'($urandom()));
        end
      end
      if ($urandom_range(3, 0) == 0) begin
        int ch = $urandom_range(1, 0);
        int at = slot_start_clk(k, slots + 1) + dyn_len + 20;
        if (busy_until[ch] < at - 1) place_other(ch, KindCas, at, 30);
      end
    end
  endfunction

  // Drive the time base model, the decoder events and own_tx for one clock
  logic [StampW-1:0] ap_stamp_q = '0;

  function automatic stg_tb_t tb_at(input int t);
    stg_tb_t v = '0;
    int rel;
    int k;
    int off;
    v.utick = 1'b1;
    v.mtick = (t % 8) == 0;
    v.stamp = stamp_at(t);
    v.ap_stamp = ap_stamp_q;
    if (t < int'(run_start) || t >= int'(run_start + cycles * cycle_len)) return v;
    rel = t - run_start;
    k = rel / cycle_len;
    off = rel % cycle_len;
    v.running = 1'b1;
    v.cycle = CycleW'((first_cycle + k) % 64);
    v.ut_in_cycle = UtCycleW'(off);
    v.mt_in_cycle = MtCycleW'(off / 8);
    v.cycle_start = off == 0;
    v.cycle_end = off == 0 && k > 0;
    if (off < int'(slots * slot_len)) begin
      int o = off % slot_len;
      v.segment = SEG_STATIC;
      v.slot = StaticSlotW'(off / slot_len + 1);
      v.mt_in_slot = SlotLenW'(o / 8);
      v.slot_start = o == 0;
      v.slot_end = o == 0 && off != 0;
      v.action_point = o == int'(ap_offset);
      if (v.action_point) v.ap_stamp = v.stamp;
    end else if (off < int'(slots * slot_len + dyn_len)) begin
      int o = off - slots * slot_len;
      v.segment = SEG_DYNAMIC;
      v.static_end = o == 0;
      // Static slot strobes in the dynamic segment must not produce slot results
      v.slot_end = o == 0 || (!dyn_test && o % 150 == 0);
      v.slot_start = !dyn_test && o % 150 == 0;
    end else if (off < int'(slots * slot_len + dyn_len + sym_len)) begin
      v.segment = SEG_SYMBOL;
    end else begin
      v.segment   = SEG_NIT;
      v.nit_start = off == int'(slots * slot_len + dyn_len + sym_len);
    end
    return v;
  endfunction

  function automatic logic own_at(input int t, input int ch);
    int rel;
    int idx;
    int o;
    if (t < int'(run_start)) return 1'b0;
    rel = t - run_start;
    if (rel % cycle_len >= slots * slot_len) begin
      // The clock after the last static slot still belongs to it when the entry says so
      if (rel % cycle_len == slots * slot_len) begin
        idx = (rel / cycle_len) * slots + slots - 1;
        return own_slot.exists(idx) && own_slot[idx] == 2;
      end
      return 1'b0;
    end
    idx = (rel / cycle_len) * slots + (rel % cycle_len) / slot_len;
    o   = (rel % cycle_len) % slot_len;
    if (o == 0 && idx > 0 && own_slot.exists(
            idx - 1
        ) && own_slot[idx-1] == 2 && (rel % cycle_len) != 0) begin
      return 1'b1;
    end
    return own_slot.exists(idx) && o >= int'(ap_offset);
  endfunction

  int active_count[Chans];

  always @(negedge clk) begin
    int t;
    t  = int'(cyc);
    tb = tb_at(t);
    if (tb.action_point) ap_stamp_q = tb.stamp;
    for (int ch = 0; ch < Chans; ch++) begin
      stg_dec_evt_t ev;
      ev = '0;
      if (ev_map[ch].exists(t)) begin
        ev = ev_map[ch][t];
        ev_map[ch].delete(t);
      end
      if (act_map[ch].exists(t)) active_count[ch] += act_map[ch][t];
      ev.active = active_count[ch] > 0;
      ev.idle = !ev.active;
      if (low_map[ch].exists(t)) low_count[ch] += low_map[ch][t];
      ev.low = low_count[ch] > 0;
      dec_evt[ch] = ev;
      own_tx[ch] = own_at(t, ch);
      own_crc_inverted[ch] = inverted_map[ch].exists(t);
      dyn_slot[ch] = dyn_slot_at(t, ch);
    end
  end

  // Apply backpressure on the slot result
  int ready_hold = 0;
  always @(negedge clk) begin
    if (!backpressure || (reset_test && int'(cyc) >= slot_start_clk(
            reset_k, reset_s
        ) && int'(cyc) <= reset_next + 10)) begin
      slot_result_ready = 1'b1;
    end else if (ready_hold > 0) begin
      ready_hold--;
      slot_result_ready = 1'b0;
    end else begin
      slot_result_ready = $urandom_range(3, 0) == 0;
      // Dynamic slots can end a minislot apart, so the holds stay short there
      if ($urandom_range(30, 0) == 0) ready_hold = $urandom_range(dyn_test ? 30 : 400, 1);
    end
  end

  // Compute the expected results from the placed frames, written from the rules alone
  function automatic logic signed [DevW-1:0] saturate(input logic [StampW-1:0] diff);
    int value = int'($signed(diff));
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return DevW'(value);
  endfunction

  function automatic logic [StampW-1:0] frame_ap(input frame_t f);
    return f.tstamp - StampW'(8 * (tss_len() + 3)) - StampW'(delay_comp(f.ch));
  endfunction

  function automatic void expect_all();
    int sf_of_frame[int];

    for (int k = 0; k < int'(cycles); k++) begin
      for (int s = 1; s <= int'(slots); s++) begin
        int start = slot_start_clk(k, s);
        int stop = start + slot_len;
        int cycle = (first_cycle + k) % 64;
        stg_chan_status_t st[Chans];
        bit inverted[Chans];
        int sf[Chans];
        bit own = own_slot.exists(k * slots + s - 1);
        bit reset_slot = k == reset_k && s == reset_s;
        stg_slot_result_t r = '0;
        stg_sync_evt_t se = '0;
        logic signed [DevW-1:0] dev[Chans];
        bit cand[Chans];

        for (int ch = 0; ch < Chans; ch++) begin
          st[ch] = '0;
          sf[ch] = -1;
          inverted[ch] = 1'b0;
          foreach (frames[i]) begin
            frame_t f = frames[i];
            if (f.ch != ch) continue;
            if (f.inverted_at > start && f.inverted_at < stop) inverted[ch] = 1'b1;
            // Activity anywhere in the slot
            if (f.tss_start < stop && f.idle_at > start) st[ch].activity = 1'b1;
            if (f.kind == KindCas || f.kind == KindWus) begin
              if (f.fe >= start && f.fe < stop) st[ch].syntax_err = 1'b1;
              continue;
            end
            if (f.kind != KindFrame) continue;
            if (f.fe >= start && f.fe < stop && f.err != '0) st[ch].syntax_err = 1'b1;
            // Open across the slot start, started under the slot start, or open at the slot end
            if (f.fs < start && f.fe >= start) st[ch].boundary_err = 1'b1;
            if (f.fs >= start && f.fs < stop && f.tss_start <= start) st[ch].boundary_err = 1'b1;
            if (f.fs >= start && f.fs < stop && f.fe >= stop) st[ch].boundary_err = 1'b1;
            if (f.fs >= start && f.fs < stop) begin
              if (sf[ch] >= 0) begin
                st[ch].content_err = 1'b1;
              end else if (f.hv >= 0 && f.hv < stop && f.hcrc_ok) begin
                sf[ch] = i;
              end
            end
          end
          if (sf[ch] >= 0) begin
            frame_t f = frames[sf[ch]];
            bit match = int'(f.header.slot_id) == s && int'(f.header.cycle) == cycle;
            if (!match) st[ch].content_err = 1'b1;
            st[ch].valid_frame = match && f.fe < stop && f.err == '0 && f.tss_start > start;
            if (st[ch].valid_frame) sf_of_frame[sf[ch]] = 1;

            // Expected transient buffer words, cut at the slot end
            begin
              logic [31:0] word = '0;
              int n = 0;
              int nv = f.header.membership ? 8 : 0;
              for (int i = nv; i < f.nbytes; i++) begin
                if (f.hv + ByteClocks * (i + 1) >= stop) break;
                word[8*(n%4)+:8] = pay_pool[f.pay_base+i-nv];
                n++;
                if (n % 4 == 0) begin
                  if (!reset_slot || f.hv + ByteClocks * (i + 1) + 1 < reset_at) begin
                    exp_tbuf[ch].push_back('{addr: TbufAddrW'(n / 4 - 1), data: word});
                  end
                  word = '0;
                end
              end
              if (f.fe < stop && n % 4 != 0 && (!reset_slot || f.fe + 1 < reset_at)) begin
                exp_tbuf[ch].push_back('{addr: TbufAddrW'(n / 4), data: word});
              end
            end
          end
          // An own frame sent with its CRC inverted on purpose reads back invalid, and is no
          // transmit conflict
          st[ch].tx_conflict = own && !inverted[ch] && !(st[ch].valid_frame
                                        && int'(frames[sf[ch]].header.node_id) == OwnId);
          if (own && inverted[ch]) seen["own frame with the CRC inverted"]++;
          cand[ch] = st[ch].valid_frame && frames[sf[ch]].header.sync
                     && int'(frames[sf[ch]].header.node_id) != OwnId;
          if (cand[ch]) dev[ch] = saturate(frame_ap(frames[sf[ch]]) - stamp_at(start + ap_offset));
        end

        // Slot result
        r.slot_id = SlotW'(s);
        r.cycle = CycleW'(cycle);
        r.status_a = st[0];
        r.status_b = st[1];
        if (st[0].valid_frame || st[1].valid_frame) begin
          int ch = st[0].valid_frame ? 0 : 1;
          r.channel = 1'(ch);
          r.header = frames[sf[ch]].header;
          r.delivered = !frames[sf[ch]].header.null_frame;
        end
        if (!reset_slot) exp_results.push_back(r);
        if (dyn_test && s == int'(slots)) expect_dynamic(k);
        for (int ch = 0; ch < Chans; ch++) begin
          if (st[ch].valid_frame) seen["valid frame"]++;
          if (st[ch].syntax_err) seen["syntax error"]++;
          if (st[ch].content_err) seen["content error"]++;
          if (st[ch].boundary_err) seen["boundary error"]++;
          if (st[ch].tx_conflict) seen["tx conflict"]++;
          if (own && !st[ch].tx_conflict) seen["own frame read back"]++;
          if (st[ch].activity) seen["activity"]++;
          if (st[ch].valid_frame && st[ch].content_err) seen["valid then later frame"]++;
          if (!st[ch].valid_frame && sf[ch] >= 0 && st[ch].content_err && st[ch].syntax_err) begin
            seen["bad first frame, later frame"]++;
          end
        end
        if (!st[0].valid_frame && st[1].valid_frame) seen["channel B chosen"]++;
        if (r.delivered) seen["delivered"]++;

        // Sync event
        if (cand[0] || cand[1]) begin
          se.valid = 1'b1;
          se.slot  = StaticSlotW'(s);
          se.odd   = cycle % 2;
          if (cand[0] && cand[1]) begin
            seen["sync on both channels"]++;
            if (dev[1] < dev[0]) seen["sync B smaller"]++;
          end
          if (cand[0] && (dev[0] == 32767 || dev[0] == -32768)) seen["deviation saturated"]++;
          if (cand[0] && cand[1]) se.deviation = dev[0] < dev[1] ? dev[0] : dev[1];
          else se.deviation = cand[0] ? dev[0] : dev[1];
          if (!reset_slot) exp_sync.push_back(se);
        end
      end
    end

    // Frame events for every good frame, in the order their ends were seen
    foreach (frames[i]) begin
      frame_t f = frames[i];
      stg_frame_evt_t fe = '0;
      int pos;
      if (f.kind != KindFrame || f.err != '0 || f.hv < 0 || !f.hcrc_ok) continue;
      fe.valid = 1'b1;
      fe.channel = 1'(f.ch);
      fe.scheduled = sf_of_frame.exists(i);
      fe.own = int'(f.header.node_id) == OwnId;
      fe.header = f.header;
      fe.ap_stamp = frame_ap(f);
      fe.vector = f.header.membership ? f.vector : '0;
      if (reset_test && f.fe + 2 >= reset_at && (f.fs < reset_next)) begin
        lost_frames.push_back(f);
        continue;
      end
      pos = 0;
      while (pos < exp_frames.size()
             && (exp_frame_clk[pos] < f.fe || (exp_frame_clk[pos] == f.fe && f.ch == 1)))
      pos++;
      seen[fe.scheduled?"scheduled frame event" : "unscheduled frame event"]++;
      if (fe.vector != '0) seen["frame event with vector"]++;
      if (fe.own) seen["own frame event"]++;
      exp_frames.insert(pos, fe);
      exp_frame_clk.insert(pos, f.fe);
    end
  endfunction

  `include "tb_frame_proc_dyn.svh"

  // Print a frame event
  function automatic string evt_text(input stg_frame_evt_t e);
    return $sformatf(
        "ch %0d sched %0d own %0d header %h ap %h vector %h",
        e.channel,
        e.scheduled,
        e.own,
        e.header,
        e.ap_stamp,
        e.vector
    );
  endfunction

  // Compare the DUT outputs with the expected streams
  stg_slot_result_t held_result;
  bit               held_valid = 0;

  // Find a frame event that the reset may have let through
  function automatic bit lost_match(input stg_frame_evt_t e);
    foreach (lost_frames[i]) begin
      if (int'(e.channel) == lost_frames[i].ch && e.header == lost_frames[i].header
          && e.ap_stamp == frame_ap(
              lost_frames[i]
          )) begin
        lost_frames.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // Outputs around the reset slot that depend on what the reset cleared
  function automatic bit in_reset_window();
    return reset_test && int'(cyc) >= reset_at && int'(cyc) <= reset_next + 5;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && cyc > 2) begin
      if (slot_result_valid || sync_evt.valid || frame_evt.valid || tbuf_wr[0].valid
          || tbuf_wr[1].valid) begin
        fail("output strobe during reset");
      end
    end else if (rst_n) begin
      // Slot results with backpressure
      if (held_valid && !slot_result_valid) fail("slot result dropped before ready");
      if (held_valid && slot_result_valid && slot_result != held_result) begin
        fail("slot result changed while waiting for ready");
      end
      held_valid  = slot_result_valid && !slot_result_ready;
      held_result = slot_result;
      if (slot_result_valid && slot_result_ready) begin
        if (in_reset_window() && int'(slot_result.slot_id) == reset_s
            && int'(slot_result.cycle) == (first_cycle + reset_k) % 64) begin
          skipped++;
        end else if (exp_results.size() == 0) begin
          fail("unexpected slot result");
        end else begin
          stg_slot_result_t e;
          e = exp_results.pop_front();
          if (slot_result != e) begin
            fail($sformatf(
                 "slot %0d cycle %0d result\n  got      %p\n  expected %p",
                 e.slot_id,
                 e.cycle,
                 slot_result,
                 e
                 ));
          end
          if (e.delivered) delivered_count++;
        end
        got_results++;
        if (got_results % 50 == 0) $display("%0d slot results checked", got_results);
      end

      // Media test symbols in the symbol window
      for (int ch = 0; ch < Chans; ch++) begin
        if (mts_rx[ch]) begin
          if (exp_mts[ch].size() == 0 || int'(cyc) < exp_mts[ch][0] ||
              int'(cyc) > exp_mts[ch][0] + 4) begin
            fail($sformatf("unexpected received-MTS strobe on channel %0d", ch));
          end else begin
            void'(exp_mts[ch].pop_front());
            got_mts++;
          end
        end
        if (exp_mts[ch].size() > 0 && int'(cyc) > exp_mts[ch][0] + 4) begin
          fail($sformatf("no received-MTS strobe on channel %0d for the symbol at %0d", ch,
                         exp_mts[ch][0]));
          void'(exp_mts[ch].pop_front());
        end
      end

      // Sync events
      if (sync_evt.valid) begin
        if (in_reset_window() && int'(sync_evt.slot) == reset_s) begin
          skipped++;
        end else if (exp_sync.size() == 0) begin
          fail("unexpected sync event");
        end else begin
          stg_sync_evt_t e;
          e = exp_sync.pop_front();
          if (sync_evt != e) fail($sformatf("sync event %p, expected %p", sync_evt, e));
        end
        got_sync++;
      end

      // Frame events
      if (frame_evt.valid) begin
        if (reset_test && int'(cyc) >= reset_at && lost_match(frame_evt)) begin
          skipped++;
        end else if (exp_frames.size() == 0) begin
          fail("unexpected frame event");
        end else begin
          stg_frame_evt_t e;
          e = exp_frames.pop_front();
          void'(exp_frame_clk.pop_front());
          if (frame_evt != e) begin
            fail($sformatf(
                 "frame event\n  got      %s\n  expected %s", evt_text(frame_evt), evt_text(e)));
          end
        end
        got_frames++;
      end

      // Transient buffer writes
      for (int ch = 0; ch < Chans; ch++) begin
        if (tbuf_wr[ch].valid) begin
          if (reset_test && int'(cyc) >= reset_at && int'(cyc) <= reset_next) begin
            skipped++;
          end else if (exp_tbuf[ch].size() == 0) begin
            fail($sformatf("unexpected transient buffer write on channel %0d", ch));
          end else begin
            tbuf_t e;
            e = exp_tbuf[ch].pop_front();
            if (tbuf_wr[ch].addr != e.addr || tbuf_wr[ch].data != e.data) begin
              fail($sformatf(
                   "channel %0d transient write %0d:%h, expected %0d:%h",
                   ch,
                   tbuf_wr[ch].addr,
                   tbuf_wr[ch].data,
                   e.addr,
                   e.data
                   ));
            end
          end
          got_tbuf++;
        end
      end
    end
  end

  // Stop a run that hangs
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // Main sequence
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("slots=%d", slots));
    void'($value$plusargs("payload=%d", max_payload));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    if (test_name == "dynamic") begin
      dyn_test = 1'b1;
      dyn_len = DynMinislots * MinislotClocks;
      sym_len = 200;
    end
    cycle_len = slots * slot_len + dyn_len + sym_len + nit_len;
    if (test_name == "reset") begin
      reset_test = 1;
      reset_k = cycles / 2;
      reset_s = $urandom_range(slots, 1);
      reset_at = slot_start_clk(reset_k, reset_s) + ap_offset + 60 + $urandom_range(400, 0);
      reset_end = reset_at + $urandom_range(4, 1);
      reset_next = slot_start_clk(reset_k, reset_s) + slot_len;
    end

    cfg = '0;
    cfg.node_id = NodeW'(OwnId);
    cfg.tss_len = 4'($urandom_range(15, 3));
    cfg.delay_comp_a = 8'($urandom_range(255, 0));
    cfg.delay_comp_b = 8'($urandom_range(255, 0));
    poc = '0;
    own_tx = '0;
    own_crc_inverted = '0;
    tb = '0;
    for (int ch = 0; ch < Chans; ch++) begin
      dec_evt[ch] = '0;
      dec_evt[ch].idle = 1'b1;
      busy_until[ch] = 0;
      active_count[ch] = 0;
      low_count[ch] = 0;
      dyn_next[ch] = 0;
      dyn_slot[ch] = '0;
    end
    $display("tb_frame_proc: test %s seed %0d cycles %0d slots %0d tss %0d delay %0d/%0d",
             test_name, seed, cycles, slots, cfg.tss_len, cfg.delay_comp_a, cfg.delay_comp_b);

    generate_traffic();
    expect_all();
    expect_mts();
    $display(
        "%0d transmissions placed, %0d slot results, %0d sync events, %0d frame events expected",
        frames.size(), exp_results.size(), exp_sync.size(), exp_frames.size());
    $write("cases:");
    for (int i = 0; i < 24; i++) $write(" %0d", plan_count[i]);
    $write("\n");
    foreach (seen[name]) $display("  %-30s %0d", name, seen[name]);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset once in the middle of a static slot, just after a clock edge
    if (reset_test) begin
      while (int'(cyc) < reset_at) @(negedge clk);
      #1ns;
      rst_n = 1'b0;
      $display("reset in slot %0d of cycle %0d at clock %0d", reset_s,
               (first_cycle + reset_k) % 64, cyc);
      while (int'(cyc) < reset_end) @(negedge clk);
      #1ns;
      rst_n = 1'b1;
    end
    wait (cyc >= run_start + cycles * cycle_len + 2000);

    $display(
        "%0d slot results (%0d delivered), %0d sync events, %0d frame events, %0d buffer writes checked",
        got_results, delivered_count, got_sync, got_frames, got_tbuf);
    if (exp_results.size() != 0) fail($sformatf("%0d slot results missing", exp_results.size()));
    if (exp_sync.size() != 0) fail($sformatf("%0d sync events missing", exp_sync.size()));
    if (exp_frames.size() != 0) fail($sformatf("%0d frame events missing", exp_frames.size()));
    for (int ch = 0; ch < Chans; ch++) begin
      if (exp_tbuf[ch].size() != 0)
        fail($sformatf("%0d buffer writes missing on %0d", exp_tbuf[ch].size(), ch));
    end
    if (got_results == 0 || got_frames == 0 || got_sync == 0 || got_tbuf == 0)
      fail("a stream was never exercised");
    if (dyn_test) begin
      $display("dynamic: %0d slot results, %0d combined, %0d received-MTS strobes checked",
               dyn_results, dyn_combined, got_mts);
      if (dyn_results == 0 || dyn_combined == 0 || got_mts == 0)
        fail("dynamic slots or symbols were not exercised");
    end
    if (seen.size() < 10) fail("too few kinds of slot outcome were exercised");
    if (test_name == "own_crc" && !seen.exists("own frame with the CRC inverted")) begin
      fail("no own frame with the CRC inverted");
    end
    if (reset_test) begin
      $display("%0d outputs of the reset slot skipped, %0d frames lost in the reset", skipped,
               lost_frames.size());
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
