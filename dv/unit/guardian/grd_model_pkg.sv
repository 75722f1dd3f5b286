// Guardian testbench configuration and register model

`timescale 1ns / 1ps

package grd_model_pkg;

  // Permission codes of the slot table
  localparam int PermClosed = 0;
  localparam int PermOwner = 1;
  localparam int PermShadow = 2;

  // Guardian states as GD_STATUS reports them
  localparam int StUnarmed = 0;
  localparam int StUnsync = 1;
  localparam int StProvisional = 2;
  localparam int StSync = 3;
  localparam int StBlocked = 4;

  localparam int MaxSlots = 1024;

  // Deviations kept for one cycle
  localparam int MaxDeviations = 15;

  // Shortest static slot that arming accepts, static_slot_len x ticks_per_mt
  localparam int MinSlotTicks = 24;

  // One guardian configuration, a field per register field
  typedef struct {
    int rate;
    int tss_len;
    int ticks_per_mt;
    int cycle_len;
    int static_slots;
    int slot_len;
    int action_point;
    int shadow_delay;
    int dyn_len;
    int symbol_len;
    bit dyn_a;
    bit dyn_b;
    bit sym_a;
    bit sym_b;
    int margin;
    int key_slot;
    int listen_timeout;
    int stuck_limit;
    int babble_limit;
    int tolerance;
    int rate_bound;
    int perm[2][MaxSlots+1];
  } grd_cfg_t;

  // Register words
  function automatic logic [31:0] line_word(grd_cfg_t c);
    return 32'(c.rate & 3) | (32'(c.tss_len & 'hf) << 4) | (32'(c.ticks_per_mt & 'h7f) << 8);
  endfunction

  function automatic logic [31:0] cycle_word(grd_cfg_t c);
    return 32'(c.cycle_len & 'h3fff) | (32'(c.static_slots & 'h3ff) << 16);
  endfunction

  function automatic logic [31:0] static_word(grd_cfg_t c);
    return 32'(c.slot_len & 'h7ff) | (32'(c.action_point & 'h3f) << 16) |
        (32'(c.shadow_delay & 'hff) << 24);
  endfunction

  function automatic logic [31:0] seg_word(grd_cfg_t c);
    return 32'(c.dyn_len & 'h3fff) | (32'(c.symbol_len & 'hff) << 16) | (32'(c.dyn_a) << 24) |
        (32'(c.dyn_b) << 25) | (32'(c.sym_a) << 26) | (32'(c.sym_b) << 27);
  endfunction

  function automatic logic [31:0] window_word(grd_cfg_t c);
    return 32'(c.margin & 'h1fff) | (32'(c.key_slot & 'h3ff) << 16);
  endfunction

  function automatic logic [31:0] listen_word(grd_cfg_t c);
    return 32'(c.listen_timeout & 'hffff) | (32'(c.stuck_limit & 'hffff) << 16);
  endfunction

  function automatic logic [31:0] limit_word(grd_cfg_t c);
    return 32'(c.babble_limit & 'hffff) | (32'(c.tolerance & 'hffff) << 16);
  endfunction

  function automatic logic [31:0] rate_word(grd_cfg_t c);
    return 32'(c.rate_bound & 'hffff);
  endfunction

  // Slot table word w holds slots 8w + 1 to 8w + 8
  function automatic logic [31:0] table_word(grd_cfg_t c, int w);
    logic [31:0] value;
    int slot;
    value = '0;
    for (int j = 0; j < 8; j++) begin
      slot = 8 * w + j + 1;
      value[4*j+:2] = 2'(c.perm[0][slot]);
      value[4*j+2+:2] = 2'(c.perm[1][slot]);
    end
    return value;
  endfunction

  // Cycle start check in SYNC and PROVISIONAL: the error within tol, and more than half of the
  // cycle's deviations within tol of it. Times in any one unit.
  function automatic bit synced_start_ok(real error, real deviations[$], real tolerance);
    int agree;
    if (error > tolerance || error < -tolerance) return 1'b0;
    agree = 0;
    foreach (deviations[i])
      if (error - deviations[i] <= tolerance && deviations[i] - error <= tolerance) agree++;
    return deviations.size() == 0 || 2 * agree > deviations.size();
  endfunction

  // Guardian time base. The pair is (1,024 x T, R) outside a run of SYNC and PROVISIONAL and in a
  // run until it accepts a cycle length, then (cycle_len x T, M) of the last length of that run.
  // No frame sets the rate. Times in ns, lengths in ticks, positions in microticks.
  class grd_time_base;
    real tick_ns;
    real full_cycle;
    real rate_interval;
    real length_bound;
    real rate;
    real length;
    real shown;
    bit running;
    real origin;

    function new(real tick_ns, int ticks_per_mt, int cycle_len, int rate_bound);
      longint rate_limit;
      this.tick_ns = tick_ns;
      full_cycle = real'(cycle_len * ticks_per_mt);
      rate_interval = real'(1024 * ticks_per_mt);
      rate_limit = (longint'(ticks_per_mt) * longint'(rate_bound) * 64'd1074) >> 20;
      length_bound = real'((longint'(cycle_len) * rate_limit) / 1024);
      rate = 0.0;
      length = 0.0;
      shown = 0.0;
      running = 1'b0;
      origin = 0.0;
    endfunction

    // Take R, the ticks of one accepted rate interval
    function void learn(real ticks);
      rate = ticks;
    endfunction

    function real microtick_ns();
      if (running && length > 0.0) return tick_ns * length / full_cycle;
      return tick_ns * rate / rate_interval;
    endfunction

    // Time at which a count from position p at time t reaches C
    function real predict(real t, real position);
      return t + (full_cycle - position) * microtick_ns();
    endfunction

    // Position at time t since the last accepted start of the run
    function real position_at(real t);
      return (t - origin) / microtick_ns();
    endfunction

    // Time at which p passes C + tol and starts are missing
    function real missing_at(real tolerance);
      return origin + (full_cycle + tolerance) * microtick_ns();
    endfunction

    // Accept a start at time t: within a run the ticks since the last one are a cycle length
    function void accept(real t);
      real measured;
      if (running) begin
        measured = (t - origin) / tick_ns;
        if (measured - full_cycle <= length_bound && full_cycle - measured <= length_bound) begin
          length = measured;
          shown = measured;
        end
      end
      running = 1'b1;
      origin = t;
    endfunction

    // End the run: its length goes, GD_MEASURED keeps showing it
    function void end_run();
      running = 1'b0;
      length = 0.0;
    endfunction
  endclass

  // Cycle start check in UNSYNC and BLOCKED, fed in time order with the candidates (sync frames
  // of other nodes with a slot ID from 1 to N, once a rate is known) and the engine's cycle
  // starts. A candidate predicts the next start and names its cycle count + 1. It joins the
  // current set when that set is empty or its prediction lies less than C/2 after the set's
  // earliest one, and the next set otherwise. The current set lapses when the time passes its
  // latest prediction by more than tol, and the next set takes its place. A start is accepted
  // when either set names the engine's count and the start lies from its earliest prediction -
  // tol to its latest + tol. After every start the next set takes the place of the current one.
  // Times are in one unit, counts modulo 64.
  typedef struct {
    bit held;
    real first;
    real last;
    bit [63:0] counts;
  } grd_set_t;

  class grd_unsync_check;
    real tolerance;
    real half_cycle;
    grd_set_t current;
    grd_set_t next;

    function new(real tolerance, real cycle);
      this.tolerance = tolerance;
      this.half_cycle = cycle / 2.0;
      restart();
    endfunction

    // Empty both sets, as on leaving UNSYNC and BLOCKED or while no rate is known
    function void restart();
      current.held = 1'b0;
      next.held = 1'b0;
    endfunction

    function void move_up();
      current = next;
      next.held = 1'b0;
    endfunction

    // Let the current set lapse at time t, as often as it has
    function void advance(real t);
      while (current.held && t - current.last > tolerance) move_up();
    endfunction

    function void join_set(ref grd_set_t set, input int named, input real predicted);
      if (!set.held) begin
        set.held = 1'b1;
        set.first = predicted;
        set.last = predicted;
        set.counts = '0;
      end
      if (predicted < set.first) set.first = predicted;
      if (predicted > set.last) set.last = predicted;
      set.counts[named] = 1'b1;
    endfunction

    function void candidate(int count, real predicted, real t);
      int named;
      advance(t);
      named = (count + 1) % 64;
      if (!current.held || predicted - current.first < half_cycle)
        join_set(current, named, predicted);
      else join_set(next, named, predicted);
    endfunction

    // Whether a start of cycle count at time t lies within a set that names it
    function bit set_within(grd_set_t set, int count, real t);
      return set.held && set.counts[count % 64] && t >= set.first - tolerance &&
          t <= set.last + tolerance;
    endfunction

    // Judge the engine's start of cycle count at time t, and return 1 when it is accepted
    function bit start(int count, real t);
      bit accept;
      advance(t);
      accept = set_within(current, count, t) || set_within(next, count, t);
      move_up();
      return accept;
    endfunction

    // Whether a start without a check is possible: no candidate held
    function bit empty();
      return !current.held && !next.held;
    endfunction
  endclass

  // Frame lengths
  function automatic int frame_bits(int payload_words, int tss_len);
    return tss_len + 2 + 10 * (5 + 2 + 2 * payload_words + 4) + 2;
  endfunction

  function automatic real bit_ns(int rate);
    return 100.0 * real'(1 << rate);
  endfunction

  // Macroticks a frame needs at the nominal rate, rounded up
  function automatic int frame_mt(int payload_words, int tss_len, int rate);
    return (frame_bits(payload_words, tss_len) * (100 << rate) + 999) / 1000;
  endfunction

  // Longest payload that fits between the action point and D before the slot end
  function automatic int max_payload(grd_cfg_t c, int reserve_bits);
    int room_bits;
    int words;
    room_bits = ((c.slot_len - 2 * c.action_point) * 1000) / (100 << c.rate) - reserve_bits - 2;
    words = (room_bits - c.tss_len - 2 - 2 - 110) / 20;
    if (words > 127) words = 127;
    return words;
  endfunction

  function automatic int segment_static_len(grd_cfg_t c);
    return c.static_slots * c.slot_len;
  endfunction

  function automatic int nit_len(grd_cfg_t c);
    return c.cycle_len - c.static_slots * c.slot_len - c.dyn_len - c.symbol_len;
  endfunction

  function automatic int urange(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Idle time in nominal macroticks after which the startup window opens
  // The guardian cuts the listen timeout by its drift at the rate bound, rounded up, and by
  // 4, 5 or 7 macroticks of idle detection at rate code 0, 1 or 2.
  function automatic int listen_open_mt(grd_cfg_t c);
    longint scaled;
    int cut;
    int lag;
    scaled = longint'(c.listen_timeout) * longint'(c.rate_bound) * 64'd1074;
    lag = c.rate == 1 ? 5 : c.rate == 2 ? 7 : 4;
    cut = int'(scaled >> 30) + 1 + lag;
    return c.listen_timeout > cut ? c.listen_timeout - cut : 0;
  endfunction

  // Shortest listen timeout that arming accepts, where the window opens a cycle after the bus
  // went quiet
  function automatic int listen_min_mt(grd_cfg_t c);
    grd_cfg_t probe;
    probe = c;
    probe.listen_timeout = c.cycle_len;
    while (listen_open_mt(probe) < c.cycle_len) probe.listen_timeout++;
    return probe.listen_timeout;
  endfunction

  // Random legal configuration near a target cycle length
  function automatic void random_cfg(output grd_cfg_t c, input int rate, input int target_mt);
    int frame;
    int nit;
    c.rate = rate;
    c.tss_len = urange(3, 15);
    c.ticks_per_mt = 80;
    c.action_point = urange(3, 8);
    c.margin = urange(60, c.action_point * 80 - 60);
    c.shadow_delay = 0;
    frame = frame_mt(urange(2, 40 >> rate), c.tss_len, rate);
    c.slot_len = 2 * c.action_point + frame + urange(0, 12);
    c.static_slots = (target_mt * 7 / 10) / c.slot_len;
    if (c.static_slots < 4) c.static_slots = 4;
    if (c.static_slots > 1023) c.static_slots = 1023;
    c.dyn_len = urange(0, target_mt / 8);
    c.symbol_len = urange(0, 60);
    nit = urange(20, 200);
    c.cycle_len = c.static_slots * c.slot_len + c.dyn_len + c.symbol_len + nit;
    if (c.cycle_len > 16000) begin
      c.dyn_len = 0;
      c.cycle_len = c.static_slots * c.slot_len + c.symbol_len + nit;
    end
    c.dyn_a = c.dyn_len > 0 && $urandom % 2 == 0;
    c.dyn_b = c.dyn_len > 0 && $urandom % 2 == 0;
    c.sym_a = c.symbol_len > 0 && $urandom % 3 == 0;
    c.sym_b = c.symbol_len > 0 && $urandom % 3 == 0;
    c.key_slot = urange(1, c.static_slots);
    c.listen_timeout = c.cycle_len + c.cycle_len / 10;
    c.stuck_limit = 200 << rate;
    c.babble_limit = c.slot_len;
    c.tolerance = 120;
    c.rate_bound = 3200;
    foreach (c.perm[ch, s]) c.perm[ch][s] = PermClosed;
  endfunction

endpackage
