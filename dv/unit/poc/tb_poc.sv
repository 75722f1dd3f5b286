// POC unit testbench

`timescale 1ns / 1ps

module tb_poc;
  import stg_pkg::*;

  localparam int unsigned Nodes = 3;
  localparam int unsigned SlotCount = 4;
  localparam int unsigned ActionPoint = 2;
  localparam int unsigned NitLen = 6;

  // Frame or symbol on the modelled bus
  typedef struct {
    stg_header_t       header;
    int                sender;
    longint            start;
    longint            fs_at;
    longint            end_at;
    logic [StampW-1:0] ap_stamp;
    bit                bad;
    bit                collided;
  } tx_t;

  // Expected outcome of one command
  typedef struct {
    bit             refused;
    stg_poc_state_e state;
    bit             at_cycle_end;
  } outcome_t;

  logic                 clk;
  logic                 rst_n       [Nodes];
  logic                 model_rst_n;

  stg_cfg_t             cfg         [Nodes];
  logic                 cmd_valid   [Nodes];
  stg_poc_cmd_e         cmd         [Nodes];
  stg_dec_evt_t         dec_evt     [Nodes] [NumChannels];
  stg_frame_evt_t       frame_evt   [Nodes];
  logic                 corr_ok     [Nodes];
  logic                 corr_fail   [Nodes];
  logic                 minority    [Nodes];
  logic                 majority    [Nodes];
  logic                 init_busy   [Nodes];
  bit                   close_cycles[Nodes];
  stg_poc_ctrl_t        poc         [Nodes];
  stg_tb_init_t         tb_init     [Nodes];
  logic                 cmd_refused [Nodes];
  logic                 cfg_err     [Nodes];
  logic           [3:0] fail_count  [Nodes];
  stg_tb_t              tb          [Nodes];
  logic                 tx_start    [Nodes];
  stg_header_t          tx_header   [Nodes];

  // Close every cycle in the majority where the test asks for the clique test
  for (genvar n = 0; n < Nodes; n++) begin : g_close
    assign majority[n] = close_cycles[n] && tb[n].cycle_end && !minority[n];
  end

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    tb_poc_node u_node (
        .clk        (clk),
        .rst_n      (rst_n[n]),
        .model_rst_n(model_rst_n),
        .cfg        (cfg[n]),
        .cmd_valid  (cmd_valid[n]),
        .cmd        (cmd[n]),
        .dec_evt    (dec_evt[n]),
        .frame_evt  (frame_evt[n]),
        .corr_ok    (corr_ok[n]),
        .corr_fail  (corr_fail[n]),
        .minority   (minority[n]),
        .majority   (majority[n]),
        .init_busy  (init_busy[n]),
        .poc        (poc[n]),
        .tb_init    (tb_init[n]),
        .cmd_refused(cmd_refused[n]),
        .cfg_err    (cfg_err[n]),
        .fail_count (fail_count[n]),
        .tb         (tb[n]),
        .tx_start   (tx_start[n]),
        .tx_header  (tx_header[n])
    );
  end

  string                       test_name;
  int unsigned                 seed;
  int unsigned                 rate_sel;
  int unsigned                 n_errors;
  int unsigned                 n_checks;
  bit                          verbose;
  longint                      now;

  // Bus model state
  tx_t                         air              [          $];
  tx_t                         inject           [          $];
  longint                      cas_low_start;
  longint                      cas_low_end;
  longint                      noise_until;
  bit                          stuck_a;
  int unsigned                 bit_clocks;
  int unsigned                 g_ut_div;
  int unsigned                 g_mt_div;
  logic           [StampW-1:0] g_stamp;
  bit                          g_mtick;

  // Phantom cluster: startup frames from node IDs 40 + slot on a free-running schedule
  bit                          phantom_on;
  bit                          phantom_send     [SlotCount+1];
  int unsigned                 ph_pos;
  int unsigned                 ph_cycle;

  // Observed history
  longint                      last_formed;
  longint                      cas_req_at       [      Nodes];
  int unsigned                 cas_count        [      Nodes];
  stg_tb_init_t                init_seen        [      Nodes];
  longint                      init_at          [      Nodes];
  longint                      active_at        [      Nodes];
  int unsigned                 active_cycle     [      Nodes];
  string                       trace            [      Nodes];
  stg_startup_e                sub_prev         [      Nodes];
  stg_poc_state_e              state_prev       [      Nodes];
  int                          first_even_sender[         64];

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    n_errors++;
    if (n_errors >= 5) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1);
    end
  endfunction

  function automatic void check(input bit ok, input string msg);
    n_checks++;
    if (!ok) fail(msg);
  endfunction

  // Cluster configuration that passes the check at every rate
  function automatic stg_cfg_t cluster_cfg(input int unsigned node_id, input bit coldstart,
                                           input int unsigned key_slot);
    stg_cfg_t c;
    int unsigned slot_len;
    int unsigned cycle_len;
    slot_len          = (rate_sel == 0) ? 26 : (rate_sel == 1) ? 46 : 86;
    cycle_len         = SlotCount * slot_len + NitLen;
    c                 = '0;
    c.node_id         = NodeW'(node_id);
    c.coldstart       = coldstart;
    c.sync_node       = coldstart;
    c.key_slot        = StaticSlotW'(key_slot);
    c.rate            = stg_rate_e'(rate_sel);
    c.tss_len         = 4'd5;
    c.channels        = 2'b11;
    c.cycle_len       = MtCycleW'(cycle_len);
    c.static_slots    = StaticSlotW'(SlotCount);
    c.static_slot_len = SlotLenW'(slot_len);
    c.action_point    = 6'(ActionPoint);
    c.nit_len         = 10'(NitLen);
    // Rule 3 of the configuration check allows at most 39 uT with a 6 MT NIT at 2.5 Mbit/s
    c.offset_limit    = 16'd39;
    c.rate_limit      = 16'd60;
    c.listen_timeout  = 16'(cycle_len + cycle_len / 10);
    c.noise_timeout   = 16'(3 * cycle_len);
    c.passive_limit   = 4'd3;
    c.halt_limit      = 4'd6;
    return c;
  endfunction

  function automatic int unsigned cycle_clocks(input int unsigned n);
    return cfg[n].cycle_len * 80;
  endfunction

  function automatic string sub_name(input stg_startup_e s);
    case (s)
      SU_IDLE: return "IDLE";
      SU_LISTEN: return "LISTEN";
      SU_COLDSTART_CAS: return "CAS";
      SU_COLLISION_RES: return "COLLISION_RES";
      SU_CONSISTENCY_CHECK: return "CONSISTENCY";
      SU_INTEGRATION_LISTEN: return "INT_LISTEN";
      SU_INTEGRATION_CHECK: return "INT_CHECK";
      SU_JOIN: return "JOIN";
      SU_INTEGRATION_CONSISTENCY: return "INT_CONSISTENCY";
      default: return "?";
    endcase
  endfunction

  function automatic string state_name(input stg_poc_state_e s);
    case (s)
      POC_CONFIG: return "CONFIG";
      POC_READY: return "READY";
      POC_WAKEUP: return "WAKEUP";
      POC_STARTUP: return "STARTUP";
      POC_NORMAL_ACTIVE: return "ACTIVE";
      POC_NORMAL_PASSIVE: return "PASSIVE";
      POC_HALT: return "HALT";
      default: return "?";
    endcase
  endfunction

  // Put a frame or error on the bus, colliding with whatever overlaps it
  function automatic void launch(input tx_t t);
    t.collided = 1'b0;
    foreach (air[i]) begin
      if (air[i].end_at > t.start) begin
        air[i].collided = 1'b1;
        t.collided = 1'b1;
      end
    end
    air.push_back(t);
  endfunction

  function automatic tx_t make_frame(input int sender, input stg_header_t h,
                                     input logic [StampW-1:0] ap_stamp, input longint start);
    tx_t t;
    t.header   = h;
    t.sender   = sender;
    t.start    = start;
    t.fs_at    = start + 8 * bit_clocks;
    t.end_at   = start + longint'(cfg[0].static_slot_len - 2 * ActionPoint - 4) * 80;
    t.ap_stamp = ap_stamp;
    t.bad      = 1'b0;
    t.collided = 1'b0;
    return t;
  endfunction

  function automatic stg_header_t startup_header(input int unsigned node_id,
                                                 input int unsigned slot, input int unsigned cycle);
    stg_header_t h;
    h         = '0;
    h.sync    = 1'b1;
    h.startup = 1'b1;
    h.slot_id = SlotW'(slot);
    h.cycle   = CycleW'(cycle);
    h.node_id = NodeW'(node_id);
    return h;
  endfunction

  function automatic void start_cas(input longint start);
    longint finish;
    finish = start + 30 * bit_clocks;
    if (cas_low_end < 0 || start > cas_low_end) begin
      cas_low_start = start;
      cas_low_end   = finish;
    end else if (finish > cas_low_end) begin
      cas_low_end = finish;
    end
  endfunction

  // Bus, phantom cluster and observers, one clock at a time
  always @(posedge clk) begin
    stg_dec_evt_t   d;
    stg_frame_evt_t f             [Nodes];
    longint         next;
    bit             any_frame_end;
    tx_t            done_tx;
    next = now + 1;

    // Global microtick and macrotick, as every node counts them
    g_mtick = 1'b0;
    if (!model_rst_n) begin
      g_ut_div = 0;
      g_mt_div = 0;
      g_stamp  = '0;
    end else begin
      g_ut_div++;
      if (g_ut_div >= clocks_per_ut(cfg[0].rate)) begin
        g_ut_div = 0;
        g_stamp++;
        g_mt_div++;
        if (g_mt_div >= ut_per_mt(cfg[0].rate)) begin
          g_mt_div = 0;
          g_mtick  = 1'b1;
        end
      end
    end

    // Phantom senders at their action points
    if (phantom_on && g_mtick) begin
      ph_pos++;
      if (ph_pos >= cfg[0].cycle_len) begin
        ph_pos   = 0;
        ph_cycle = (ph_cycle + 1) % 64;
      end
      for (int s = 1; s <= SlotCount; s++) begin
        if (phantom_send[s] && ph_pos == (s - 1) * cfg[0].static_slot_len + ActionPoint) begin
          launch(make_frame(-1, startup_header(40 + s, s, ph_cycle), g_stamp, next + 1));
        end
      end
    end

    // Node transmissions and CAS
    for (int n = 0; n < Nodes; n++) begin
      if (tx_start[n]) begin
        launch(make_frame(n, tx_header[n], tb[n].ap_stamp, next));
      end
      if (poc[n].cas_req) begin
        start_cas(next);
      end
    end
    while (inject.size() > 0 && inject[0].start <= next) begin
      tx_t t;
      t = inject.pop_front();
      if (t.header.reserved == 6'h3f) begin
        start_cas(next);
      end else begin
        launch(t);
      end
    end

    // Decoder events of the next clock
    d = '0;
    foreach (f[n]) f[n] = '0;
    any_frame_end = 1'b0;
    for (int i = air.size() - 1; i >= 0; i--) begin
      if (air[i].fs_at == next) d.frame_start = 1'b1;
      if (air[i].start <= next && next < air[i].end_at) d.active = 1'b1;
      if (air[i].end_at == next) begin
        done_tx = air[i];
        air.delete(i);
        d.frame_end = 1'b1;
        if (verbose) begin
          $display("[%0t] frame end: sender %0d node %0d slot %0d cycle %0d startup %0b, %s",
                   $time, done_tx.sender, done_tx.header.node_id, done_tx.header.slot_id,
                   done_tx.header.cycle, done_tx.header.startup,
                   (done_tx.bad || done_tx.collided) ? "error" : "good");
        end
        if (done_tx.bad || done_tx.collided) begin
          d.frame_err.coding = 1'b1;
        end else begin
          any_frame_end = 1'b1;
          d.header_valid = 1'b1;
          d.header_crc_ok = 1'b1;
          d.header = done_tx.header;
          for (int n = 0; n < Nodes; n++) begin
            f[n].valid = 1'b1;
            f[n].header = done_tx.header;
            f[n].ap_stamp = done_tx.ap_stamp;
            f[n].own = done_tx.sender == n;
            f[n].scheduled = tb[n].running && tb[n].segment == SEG_STATIC &&
                SlotW'(tb[n].slot) == done_tx.header.slot_id && tb[n].cycle == done_tx.header.cycle;
          end
          if (done_tx.header.startup && !done_tx.header.cycle[0] &&
              first_even_sender[done_tx.header.cycle] < 0) begin
            first_even_sender[done_tx.header.cycle] = done_tx.header.node_id;
          end
        end
      end
    end
    if (cas_low_end >= 0) begin
      if (next >= cas_low_start && next < cas_low_end) d.active = 1'b1;
      if (next == cas_low_end + bit_clocks) begin
        if (cas_low_end - cas_low_start <= 34 * bit_clocks) d.symbol_cas = 1'b1;
        cas_low_end = -1;
      end
    end
    if (next < noise_until) d.active = 1'b1;
    d.idle = !d.active;
    if (d.frame_start || d.frame_end || d.symbol_cas || d.symbol_wus) last_formed = next;
    for (int n = 0; n < Nodes; n++) begin
      dec_evt[n][ChA] <= d;
      dec_evt[n][ChB] <= d;
      if (stuck_a) begin
        dec_evt[n][ChA].active <= 1'b1;
        dec_evt[n][ChA].idle   <= 1'b0;
      end
      frame_evt[n] <= f[n];
    end

    // Observe the nodes
    for (int n = 0; n < Nodes; n++) begin
      if (poc[n].cas_req) begin
        cas_req_at[n] = now;
        cas_count[n]++;
      end
      if (tb_init[n].valid) begin
        init_seen[n] = tb_init[n];
        init_at[n]   = now;
      end
      if (poc[n].state == POC_STARTUP && state_prev[n] == POC_READY) trace[n] = "";
      if (poc[n].state != state_prev[n] || poc[n].startup != sub_prev[n]) begin
        string step;
        step = (poc[n].state == POC_STARTUP) ? sub_name(poc[n].startup) : state_name(poc[n].state);
        trace[n] = {trace[n], " ", step};
        $display("[%0t] node %0d: %s (cycle %0d, running %0b)", $time, n, step, tb[n].cycle,
                 tb[n].running);
        if (poc[n].state == POC_NORMAL_ACTIVE && state_prev[n] != POC_NORMAL_ACTIVE) begin
          active_at[n] = now;
          active_cycle[n] = tb[n].cycle;
        end
      end
      state_prev[n] = poc[n].state;
      sub_prev[n]   = poc[n].startup;
    end
    now = next;
  end

  // Stop a hung simulation
  initial begin
    longint bound;
    bound = 64'd30_000_000;
    repeat (bound) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", bound);
    $fatal(1);
  end

  // Advance one clock and read the outputs of the new clock
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Reset every node and the models
  task automatic reset_all();
    model_rst_n = 1'b0;
    for (int n = 0; n < Nodes; n++) begin
      rst_n[n] = 1'b0;
      cmd_valid[n] = 1'b0;
      cmd[n] = CMD_NOP;
      corr_ok[n] = 1'b0;
      corr_fail[n] = 1'b0;
      minority[n] = 1'b0;
      init_busy[n] = 1'b0;
      close_cycles[n] = 1'b0;
      cas_req_at[n] = -1;
      cas_count[n] = 0;
      init_seen[n] = '0;
      init_at[n] = -1;
      active_at[n] = -1;
      trace[n] = "";
      state_prev[n] = POC_CONFIG;
      sub_prev[n] = SU_IDLE;
    end
    air.delete();
    inject.delete();
    cas_low_end = -1;
    noise_until = 0;
    stuck_a = 1'b0;
    phantom_on = 1'b0;
    ph_pos = 0;
    ph_cycle = 0;
    last_formed = -1;
    foreach (phantom_send[s]) phantom_send[s] = 1'b0;
    foreach (first_even_sender[c]) first_even_sender[c] = -1;
    repeat (3) tick();
    model_rst_n = 1'b1;
    for (int n = 0; n < Nodes; n++) rst_n[n] = 1'b1;
    tick();
  endtask

  // Issue one command and return the refusal flag
  task automatic command(input int n, input stg_poc_cmd_e c, output bit refused);
    cmd_valid[n] = 1'b1;
    cmd[n] = c;
    tick();
    cmd_valid[n] = 1'b0;
    cmd[n] = CMD_NOP;
    refused = cmd_refused[n];
    tick();
    check(!cmd_refused[n], "refusal lasts one clock");
  endtask

  task automatic command_ok(input int n, input stg_poc_cmd_e c);
    bit refused;
    command(n, c, refused);
    check(!refused, $sformatf("node %0d: command %0d refused in %s", n, c, state_name(poc[n].state)
          ));
  endtask

  task automatic wait_state(input int n, input stg_poc_state_e s, input longint limit);
    longint start;
    start = now;
    while (poc[n].state != s && now - start < limit) tick();
    check(poc[n].state == s, $sformatf(
          "node %0d: no %s within %0d clocks, still %s",
          n,
          state_name(
              s
          ),
          limit,
          state_name(
              poc[n].state
          )
          ));
    tick();
  endtask

  task automatic wait_sub(input int n, input stg_startup_e s, input longint limit);
    longint start;
    start = now;
    while (poc[n].startup != s && now - start < limit) tick();
    check(poc[n].startup == s, $sformatf(
          "node %0d: no %s within %0d clocks, still %s",
          n,
          sub_name(
              s
          ),
          limit,
          sub_name(
              poc[n].startup
          )
          ));
    tick();
  endtask

  // Configure a node and take it to READY
  task automatic bring_ready(input int n, input stg_cfg_t c);
    cfg[n] = c;
    tick();
    command_ok(n, CMD_READY);
    wait_state(n, POC_READY, 10);
  endtask

  // Count macroticks until a node raises cas_req
  task automatic wait_cas(input int n, input longint limit, output longint mticks);
    longint start;
    start  = now;
    mticks = 0;
    while (!poc[n].cas_req && now - start < limit) begin
      tick();
      if (tb[n].mtick) mticks++;
    end
    check(poc[n].cas_req, $sformatf("node %0d: no CAS within %0d clocks", n, limit));
    tick();
  endtask

  // Take node 0 to a state by the normal route
  task automatic goto_state(input stg_poc_state_e s);
    reset_all();
    if (s == POC_CONFIG) return;
    bring_ready(0, cluster_cfg(1, 1'b0, 0));
    case (s)
      POC_WAKEUP: command_ok(0, CMD_WAKEUP);
      POC_STARTUP: command_ok(0, CMD_RUN);
      POC_HALT: command_ok(0, CMD_FREEZE);
      POC_NORMAL_ACTIVE, POC_NORMAL_PASSIVE: begin
        phantom_send[1] = 1'b1;
        phantom_send[3] = 1'b1;
        phantom_on = 1'b1;
        command_ok(0, CMD_RUN);
        wait_state(0, POC_NORMAL_ACTIVE, 8 * cycle_clocks(0));
        if (s == POC_NORMAL_PASSIVE) begin
          cfg[0].passive_limit = 4'd1;
          tick();
          corr_fail[0] = 1'b1;
          tick();
          corr_fail[0] = 1'b0;
          tick();
        end
      end
      default: ;
    endcase
    tick();
    check(poc[0].state == s, $sformatf("could not reach %s", state_name(s)));
  endtask

  // Command table written from the specification
  function automatic outcome_t expected_outcome(input stg_poc_state_e s, input int unsigned c);
    outcome_t o;
    o.refused = 1'b1;
    o.state = s;
    o.at_cycle_end = 1'b0;
    case (c)
      0: o.refused = 1'b0;
      1:
      if (s == POC_READY || s == POC_HALT) begin
        o.refused = 1'b0;
        o.state   = POC_CONFIG;
      end
      2:
      if (s == POC_CONFIG) begin
        o.refused = 1'b0;
        o.state   = POC_READY;
      end
      3:
      if (s == POC_READY) begin
        o.refused = 1'b0;
        o.state   = POC_WAKEUP;
      end
      4:
      if (s == POC_READY) begin
        o.refused = 1'b0;
        o.state   = POC_STARTUP;
      end
      5: if (s == POC_READY || s == POC_STARTUP) o.refused = 1'b0;
      6:
      if (s == POC_STARTUP || s == POC_NORMAL_ACTIVE || s == POC_NORMAL_PASSIVE) begin
        o.refused = 1'b0;
        o.state = POC_HALT;
        o.at_cycle_end = s != POC_STARTUP;
      end
      7:
      if (s != POC_CONFIG) begin
        o.refused = 1'b0;
        o.state   = POC_HALT;
      end
      default: ;
    endcase
    return o;
  endfunction

  task automatic test_cmd_table();
    stg_poc_state_e states[7] = '{
        POC_CONFIG,
        POC_READY,
        POC_WAKEUP,
        POC_STARTUP,
        POC_NORMAL_ACTIVE,
        POC_NORMAL_PASSIVE,
        POC_HALT
    };
    foreach (states[i]) begin
      for (int unsigned c = 0; c < 16; c++) begin
        outcome_t o;
        bit refused;
        goto_state(states[i]);
        o = expected_outcome(states[i], c);
        command(0, stg_poc_cmd_e'(c), refused);
        check(refused == o.refused, $sformatf(
              "%s command %0d: refused %0b, expected %0b",
              state_name(
                  states[i]
              ),
              c,
              refused,
              o.refused
              ));
        if (o.at_cycle_end) begin
          check(poc[0].state == states[i], $sformatf(
                "%s HALT: halted before the cycle end", state_name(states[i])));
          while (!tb[0].cycle_end) tick();
          tick();
        end else begin
          repeat (3) tick();
        end
        check(poc[0].state == o.state, $sformatf(
              "%s command %0d: state %s, expected %s",
              state_name(
                  states[i]
              ),
              c,
              state_name(
                  poc[0].state
              ),
              state_name(
                  o.state
              )
              ));
      end
      $display("[%0t] command table: %s done, %0d checks", $time, state_name(states[i]), n_checks);
    end
  endtask

  // Frame length in microticks, as the rule defines it
  function automatic int unsigned frame_ut(input stg_cfg_t c);
    return 8 * (c.tss_len + 2 + 10 * (5 + 2 + 8 + 2 * c.static_payload + 4) + 2);
  endfunction

  function automatic int unsigned nominal(input stg_cfg_t c);
    return ut_per_mt(c.rate);
  endfunction

  // Rule 3: the NIT less 2 MT, shortened by the rate limit, holds twice the offset limit
  function automatic bit nit_rule_met(input stg_cfg_t c);
    if (c.nit_len < 2) return 1'b0;
    return 2 * longint'(c.offset_limit) * c.cycle_len <=
        longint'(c.nit_len - 2) * (longint'(c.cycle_len) * nominal(c) - c.rate_limit);
  endfunction

  // Rule 14: D, the offset limit and the drift over the static segment below half a slot
  function automatic bit window_rule_met(input stg_cfg_t c);
    longint room;
    room = longint'(c.static_slot_len) * nominal(c) - 2 * longint'(c.action_point) * nominal(c) -
        2 * longint'(c.offset_limit);
    return 1000 * room > 6 * longint'(c.static_slots) * c.static_slot_len * nominal(c);
  endfunction

  // Rule 15: the frame and 11 idle bits between the action point and the slot end
  function automatic bit idle_rule_met(input stg_cfg_t c);
    return (longint'(c.static_slot_len) - c.action_point) * nominal(c) >= frame_ut(c) + 88;
  endfunction

  // Rule 16: D, the offset limit and the drift over a cycle below a slot less a microtick
  function automatic bit pair_rule_met(input stg_cfg_t c);
    longint room;
    room = (longint'(c.static_slot_len) - c.action_point) * nominal(c) - c.offset_limit - 1;
    return 1000 * room > 3 * longint'(c.cycle_len) * nominal(c);
  endfunction

  // Rule 2 alone
  function automatic bit frame_rule_met(input stg_cfg_t c);
    return (longint'(c.static_slot_len) - 2 * c.action_point) * nominal(c) >= frame_ut(c);
  endfunction

  function automatic stg_cfg_t with_sum(input stg_cfg_t c);
    c.cycle_len = MtCycleW'(c.static_slots * c.static_slot_len + c.minislots * c.minislot_len +
                            c.symbol_window + c.nit_len);
    return c;
  endfunction

  // Shortest static slot that rules 2, 14, 15 and 16 allow, with the cycle length that follows
  function automatic int unsigned min_slot(input stg_cfg_t c);
    c.static_slot_len = SlotLenW'(2 * c.action_point);
    c = with_sum(c);
    while (!(frame_rule_met(c) && window_rule_met(c) && idle_rule_met(c) && pair_rule_met(c))) begin
      c.static_slot_len++;
      c = with_sum(c);
    end
    return c.static_slot_len;
  endfunction

  // Lengthen the NIT until rule 3 holds, keeping the cycle sum
  function automatic stg_cfg_t fit_nit(input stg_cfg_t c);
    c = with_sum(c);
    while (!nit_rule_met(c)) begin
      c.nit_len++;
      c = with_sum(c);
    end
    return c;
  endfunction

  // Largest offset limit that rule 3 allows
  function automatic int unsigned nit_offset_bound(input stg_cfg_t c);
    return int'(longint'(c.nit_len - 2) * (longint'(c.cycle_len) * nominal(c) - c.rate_limit) /
                (2 * longint'(c.cycle_len)));
  endfunction

  // Random configuration that meets every rule
  function automatic stg_cfg_t random_good();
    stg_cfg_t c;
    c = '0;
    c.node_id = NodeW'($urandom % 64);
    c.coldstart = $urandom % 2;
    c.sync_node = $urandom % 2;
    c.rate = stg_rate_e'($urandom % 3);
    c.tss_len = 4'(3 + $urandom % 13);
    c.static_payload = 7'($urandom % 128);
    c.action_point = 6'(1 + $urandom % 63);
    c.static_slots = StaticSlotW'(2 + $urandom % 8);
    c.offset_limit = 16'($urandom % 2000);
    c.static_slot_len = SlotLenW'(min_slot(c) + $urandom % 20);
    if (c.static_slot_len > 2047) c.static_slot_len = 2047;
    c.key_slot = StaticSlotW'(1 + $urandom % c.static_slots);
    // Keep minislot action points D from both minislot ends, and room for an idle channel
    c.minislots = c.action_point > 20 ? 11'd0 : 11'($urandom % 50);
    if (c.minislots != 0) begin
      int unsigned ap;
      int unsigned len;
      ap = int'(c.action_point) + $urandom % 5;
      len = ap + int'(c.action_point) + $urandom % 10;
      c.minislot_ap  = 5'(ap);
      c.minislot_len = 6'(len);
      while ((2 * c.minislot_len - 2 * c.action_point) * nominal(c) < 88) begin
        c.minislot_len++;
      end
    end
    c.symbol_window = 8'($urandom % 100);
    c.nit_len = 10'(2 + (2 * c.offset_limit + nominal(c) - 1) / nominal(c) + $urandom % 10);
    c = with_sum(c);
    // Rate limits of up to 4,000 ppm of the cycle
    c.rate_limit = 16'($urandom % (c.cycle_len * nominal(c) * 4 / 1000 + 1));
    c = fit_nit(c);
    while (!pair_rule_met(c)) begin
      c.static_slot_len++;
      c = fit_nit(c);
    end
    return c;
  endfunction

  task automatic expect_check(input stg_cfg_t c, input bit pass, input string what);
    bit refused;
    bit err_seen;
    reset_all();
    cfg[0] = c;
    tick();
    command(0, CMD_READY, refused);
    check(!refused, "READY refused in CONFIG");
    err_seen = 1'b0;
    repeat (6) begin
      tick();
      if (cfg_err[0]) err_seen = 1'b1;
    end
    check((poc[0].state == POC_READY) == pass && err_seen == !pass, $sformatf(
          "%s (D %0d, minislots %0d of %0d MT, action point %0d, rate %0d): state %s, cfg_err %0b, expected pass %0b",
          what,
          c.action_point,
          c.minislots,
          c.minislot_len,
          c.minislot_ap,
          c.rate,
          state_name(
              poc[0].state
          ),
          err_seen,
          pass
          ));
  endtask

  // READY while the message RAM initialization runs fails the configuration check like any
  // other rule: the command is taken, ERROR_FLAGS[1] is set and the node stays in CONFIG
  task automatic ready_during_init(input stg_cfg_t c, input bit busy, input bit pass,
                                   input string what);
    bit refused;
    bit err_seen;
    bit ready_seen;
    cfg[0] = c;
    init_busy[0] = busy;
    tick();
    command(0, CMD_READY, refused);
    check(!refused, {what, ": READY command refused instead of checked"});
    err_seen = 1'b0;
    ready_seen = 1'b0;
    repeat (6) begin
      tick();
      if (cfg_err[0]) err_seen = 1'b1;
      if (poc[0].state == POC_READY) ready_seen = 1'b1;
    end
    check(ready_seen == pass && err_seen == !pass, $sformatf(
          "%s: state %s, configuration error %0b, expected pass %0b", what,
          state_name(poc[0].state), err_seen, pass));
    check(poc[0].state == (pass ? POC_READY : POC_CONFIG),
          $sformatf("%s: state %s after the check", what, state_name(poc[0].state)));
  endtask

  task automatic test_init_busy();
    stg_cfg_t g;
    for (int i = 0; i < 4; i++) begin
      g = random_good();
      if (g.cycle_len > 16000) begin
        i--;
        continue;
      end
      reset_all();
      init_busy[0] = 1'b1;
      repeat (5) tick();
      ready_during_init(g, 1'b1, 1'b0, $sformatf("good config %0d during initialization", i));
      ready_during_init(g, 1'b1, 1'b0, $sformatf("good config %0d, READY again", i));
      ready_during_init(g, 1'b0, 1'b1, $sformatf("good config %0d after initialization", i));

      // A configuration that fails another rule still fails after the initialization
      reset_all();
      g.cycle_len = g.cycle_len + 1;
      ready_during_init(g, 1'b1, 1'b0, $sformatf("bad config %0d during initialization", i));
      ready_during_init(g, 1'b0, 1'b0, $sformatf("bad config %0d after initialization", i));

      // Back to CONFIG and READY again with the RAM ready
      g.cycle_len = g.cycle_len - 1;
      ready_during_init(g, 1'b0, 1'b1, $sformatf("good config %0d, RAM ready", i));
      command_ok(0, CMD_CONFIG);
      check(poc[0].state == POC_CONFIG, "CONFIG command from READY");
      ready_during_init(g, 1'b0, 1'b1, $sformatf("good config %0d, second READY", i));
    end
  endtask

  task automatic test_cfg_check();
    stg_cfg_t g;
    stg_cfg_t c;
    int idle_binds = 0;
    int pair_binds = 0;
    for (int i = 0; i < 12; i++) begin
      g = random_good();
      if (g.cycle_len > 16000) begin
        i--;
        continue;
      end
      expect_check(g, 1'b1, $sformatf("good config %0d", i));

      // Cycle sum one off either way
      c = g;
      c.cycle_len = g.cycle_len + 1;
      expect_check(c, 1'b0, "cycle sum +1");
      c.cycle_len = g.cycle_len - 1;
      expect_check(c, 1'b0, "cycle sum -1");

      // Static slot at its limit and one below
      c = g;
      c.static_slot_len = SlotLenW'(min_slot(c));
      c = with_sum(c);
      if (c.cycle_len <= 16000) begin
        expect_check(c, 1'b1, $sformatf("slot at limit %0d MT", c.static_slot_len));
        c.static_slot_len--;
        c = with_sum(c);
        expect_check(c, 1'b0, $sformatf("slot below limit %0d MT", c.static_slot_len));
      end

      // NIT against the offset limit, with a slot long enough for rule 14 at either value
      c = g;
      c.offset_limit = 16'((c.nit_len - 2) * nominal(c) / 2 + 1);
      c.static_slot_len = SlotLenW'(min_slot(c));
      c = with_sum(c);
      c.offset_limit = 16'(nit_offset_bound(c));
      if (c.cycle_len <= 16000 && c.static_slot_len <= 2047 && pair_rule_met(c)) begin
        expect_check(c, 1'b1, $sformatf(
                     "NIT exactly covers the offset limit %0d uT with the rate limit %0d uT",
                     c.offset_limit,
                     c.rate_limit
                     ));
        c.offset_limit++;
        expect_check(c, 1'b0, "NIT one microtick short");
        c.offset_limit--;

        // Rate limit at the NIT rule bound and one microtick past
        c.rate_limit = 16'(longint'(c.cycle_len) * nominal(c) -
                           (2 * longint'(c.offset_limit) * c.cycle_len + c.nit_len - 3) /
                           (c.nit_len - 2));
        if (c.nit_len > 2 && nit_rule_met(c) && c.rate_limit < 16'hFFFF) begin
          expect_check(c, 1'b1, $sformatf("rate limit %0d uT at the NIT rule bound", c.rate_limit));
          c.rate_limit++;
          check(!nit_rule_met(c), "the rate limit bound of the testbench is not the bound");
          expect_check(c, 1'b0, "rate limit one microtick past the NIT rule bound");
        end
      end
      c = g;
      c.offset_limit = 0;
      c.nit_len = 1;
      c = with_sum(c);
      expect_check(c, 1'b0, "NIT of 1 MT");

      // Static slot count
      c = g;
      c.static_slots = 1;
      c.key_slot = 1;
      c = with_sum(c);
      expect_check(c, 1'b0, "one static slot");
      c.static_slots = 2;
      c = with_sum(c);
      if (c.cycle_len <= 16000 && nit_rule_met(c) && window_rule_met(c) && pair_rule_met(c))
        expect_check(c, 1'b1, "two static slots");

      // Key slot range for coldstart and sync nodes
      c = g;
      c.coldstart = 1'b1;
      c.key_slot = 0;
      expect_check(c, 1'b0, "key slot 0");
      c.key_slot = c.static_slots + 1;
      expect_check(c, 1'b0, "key slot past the static segment");
      c.key_slot = c.static_slots;
      expect_check(c, 1'b1, "key slot last");
      c.key_slot = 1;
      expect_check(c, 1'b1, "key slot 1");
      c.coldstart = 1'b0;
      c.sync_node = 1'b0;
      c.key_slot  = 0;
      expect_check(c, 1'b1, "no key slot for a plain node");

      // TSS range
      c = g;
      c.tss_len = 2;
      c.static_slot_len = SlotLenW'(min_slot(c) + 1);
      c = with_sum(c);
      if (c.cycle_len <= 16000) begin
        expect_check(c, 1'b0, "TSS 2 bits");
        c.tss_len = 3;
        expect_check(c, 1'b1, "TSS 3 bits");
      end

      // Action point
      c = g;
      c.action_point = 0;
      expect_check(c, 1'b0, "action point 0");

      // Candidate window: the largest offset limit that rule 14 allows, and one more, with a NIT
      // that covers both
      c = g;
      c.offset_limit = 16'((1000 * (longint'(c.static_slot_len) * nominal(c) -
                                   2 * longint'(c.action_point) * nominal(c)) -
                            6 * longint'(c.static_slots) * c.static_slot_len * nominal(c) - 1) /
                           2000);
      c.offset_limit++;
      c = fit_nit(c);
      c.offset_limit--;
      if (c.cycle_len <= 16000 && pair_rule_met(c)) begin
        check(window_rule_met(c), "the rule 14 bound of the testbench is not met");
        expect_check(c, 1'b1, $sformatf("offset limit %0d uT at the rule 14 bound, %0d slots of %0d MT",
                                        c.offset_limit, c.static_slots, c.static_slot_len));
        c.offset_limit++;
        check(!window_rule_met(c), "the rule 14 bound of the testbench is not the bound");
        expect_check(c, 1'b0, "offset limit one microtick past the rule 14 bound");
      end
      $display("[%0t] configuration check: %0d configs done, %0d checks", $time, i + 1, n_checks);
    end

    // Static slot against rules 2 and 15 at every rate and small D, where the channel idle
    // decides at the lower rates
    for (int rate = 0; rate < 3; rate++) begin
      for (int ap = 1; ap <= 4; ap++) begin
        int unsigned idle_min;
        int unsigned frame_min;
        c = '0;
        c.rate = stg_rate_e'(rate);
        c.tss_len = 4'(3 + 4 * ap);
        c.static_payload = 7'(ap);
        c.action_point = 6'(ap);
        c.static_slots = 3;
        c.offset_limit = 0;
        c.nit_len = 4;
        frame_min = 2 * ap + (frame_ut(c) + nominal(c) - 1) / nominal(c);
        idle_min = ap + (frame_ut(c) + 88 + nominal(c) - 1) / nominal(c);
        c.static_slot_len = SlotLenW'(frame_min > idle_min ? frame_min : idle_min);
        c = with_sum(c);
        expect_check(c, 1'b1, $sformatf("rate %0d, D %0d: slot of %0d MT, rule 2 needs %0d, rule 15 %0d",
                                        rate, ap, c.static_slot_len, frame_min, idle_min));
        c.static_slot_len--;
        c = with_sum(c);
        check(!(frame_rule_met(c) && idle_rule_met(c)), "the slot bound of the testbench is not the bound");
        expect_check(c, 1'b0, $sformatf("rate %0d, D %0d: slot one macrotick short", rate, ap));
        if (idle_min > frame_min) idle_binds++;
      end
    end
    check(idle_binds > 0, "rule 15 never decided the slot length");
    $display("[%0t] configuration check: rule 15 decided %0d of 12 slot limits", $time, idle_binds);

    // Pair window in 16 ms cycles: the shortest static slot that rule 16 allows and one less,
    // with the dynamic segment and the symbol window keeping the cycle length
    for (int rate = 0; rate < 3; rate++) begin
      int unsigned slot_mt;
      c = '0;
      c.rate = stg_rate_e'(rate);
      c.tss_len = 4'd5;
      c.action_point = 6'd2;
      c.static_slots = 4;
      c.offset_limit = 16'(ut_per_mt(c.rate) / 2);
      c.nit_len = 4;
      c.minislot_len = 6'd10;
      c.minislot_ap = 5'd2;
      c.cycle_len = MtCycleW'(16000);
      slot_mt = 2 * c.action_point;
      c.static_slot_len = SlotLenW'(slot_mt);
      while (!(pair_rule_met(c) && frame_rule_met(c) && idle_rule_met(c) && window_rule_met(c)))
        c.static_slot_len++;
      for (int k = 0; k < 2; k++) begin
        int unsigned rest;
        rest = 16000 - c.static_slots * c.static_slot_len - c.nit_len;
        c.minislots = 11'(rest / 10);
        c.symbol_window = 8'(rest % 10);
        check(with_sum(c).cycle_len == 16000, "the rule 16 case lost its cycle length");
        if (k == 0) begin
          expect_check(c, 1'b1, $sformatf("rate %0d: 16 ms cycle with slots of %0d MT at rule 16",
                                          rate, c.static_slot_len));
          c.static_slot_len--;
        end else begin
          if (frame_rule_met(c) && idle_rule_met(c) && window_rule_met(c)) pair_binds++;
          else $display("[%0t] rate %0d: a frame rule decides the slot before rule 16", $time, rate);
          check(!(pair_rule_met(c) && frame_rule_met(c) && idle_rule_met(c) && window_rule_met(c)),
                "the slot bound of the testbench is not the bound");
          expect_check(c, 1'b0, $sformatf("rate %0d: 16 ms cycle with slots of %0d MT", rate,
                                          c.static_slot_len));
        end
      end
    end

    check(pair_binds > 0, "rule 16 never decided the slot length");

    // Cycle length limit with every other rule met
    c = '0;
    c.rate = RATE_10M;
    c.tss_len = 5;
    c.action_point = 5;
    c.static_slots = 4;
    c.static_slot_len = 2000;
    c.minislots = 796;
    c.minislot_len = 10;
    c.minislot_ap = 5;
    c.offset_limit = 100;
    c.nit_len = 40;
    c = with_sum(c);
    expect_check(c, 1'b1, "cycle of 16000 MT");
    c.nit_len = 41;
    c = with_sum(c);
    expect_check(c, 1'b0, "cycle of 16001 MT");
  endtask

  // Listen for the listen timeout on a quiet channel, then send one pattern
  task automatic test_wakeup();
    longint start;
    longint wus_at;
    longint listen;
    longint pattern;
    longint pattern_clocks;
    int unsigned strobes;
    bit left_wakeup;
    goto_state(POC_READY);
    cmd_valid[0] = 1'b1;
    cmd[0] = CMD_WAKEUP;
    tick();
    cmd_valid[0] = 1'b0;
    start = now;
    wus_at = -1;
    strobes = 0;
    left_wakeup = 1'b0;
    while (poc[0].state != POC_READY && now - start < 200000) begin
      if (poc[0].state != POC_WAKEUP) left_wakeup = 1'b1;
      if (poc[0].wus_req) begin
        strobes++;
        if (wus_at < 0) wus_at = now;
      end
      tick();
    end
    check(!left_wakeup, "stayed in WAKEUP until READY");
    check(strobes == 1, $sformatf("wus_req strobes %0d, expected 1", strobes));
    check(poc[0].state == POC_READY, "back to READY after wakeup");

    // Check the listen, then the pattern time
    listen = wus_at - start;
    pattern = now - wus_at;
    pattern_clocks = 480 * 8 * clocks_per_ut(cfg[0].rate);
    $display("wakeup: listen %0d clocks for %0d MT, pattern %0d clocks", listen,
             cfg[0].listen_timeout, pattern);
    check(wus_at >= 0 && listen + 80 >= cfg[0].listen_timeout * 80 &&
            listen <= cfg[0].listen_timeout * 80 + 2, $sformatf(
          "listen lasted %0d clocks, listen timeout %0d MT", listen, cfg[0].listen_timeout));
    check(pattern + clocks_per_ut(cfg[0].rate) >= pattern_clocks &&
            pattern <= pattern_clocks + 8, $sformatf("pattern lasted %0d clocks", pattern));
  endtask

  // Listen timeout on a silent bus, without and then with coldstart allowed
  task automatic test_listen_timeout();
    longint mticks;
    longint start;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    command_ok(0, CMD_RUN);
    wait_sub(0, SU_INTEGRATION_LISTEN, 2);
    start = now;
    while (now - start < 3 * cycle_clocks(0)) tick();
    check(cas_count[0] == 0, "CAS without coldstart allowed");
    command_ok(0, CMD_ALLOW_COLDSTART);
    wait_sub(0, SU_LISTEN, 2);
    wait_cas(0, 4 * cycle_clocks(0), mticks);
    check(mticks + 1 >= cfg[0].listen_timeout && mticks <= cfg[0].listen_timeout + 1, $sformatf(
          "CAS after %0d MT, listen timeout %0d", mticks, cfg[0].listen_timeout));

    // Cycle 0 starts a fixed 48 bit times after the CAS request
    start = cas_req_at[0];
    while (!poc[0].tb_run) tick();
    check(now - start >= 48 * 8 * clocks_per_ut(cfg[0].rate
          ) && now - start <= 48 * 8 * clocks_per_ut(cfg[0].rate) + clocks_per_ut(cfg[0].rate) + 1,
          $sformatf("tb_run %0d clocks after cas_req", now - start));
    check(poc[0].startup == SU_COLLISION_RES && poc[0].tx_startup && poc[0].tx_sync,
          "collision resolution sends startup frames");

    // Alone, the consistency check fails in cycle 2 and listening starts again
    wait_sub(0, SU_CONSISTENCY_CHECK, 3 * cycle_clocks(0));
    check(tb[0].cycle == 1 && tb[0].segment == SEG_NIT,
          "consistency check from the NIT of cycle 1");
    wait_sub(0, SU_LISTEN, 2 * cycle_clocks(0));
    check(tb[0].cycle == 2 && !poc[0].tb_run && !poc[0].tx_startup,
          "back to listen at the NIT of cycle 2");
    wait_cas(0, 4 * cycle_clocks(0), mticks);
    check(cas_count[0] == 2, "second CAS after the failed check");
  endtask

  // Frames and symbols restart the listen timeout
  task automatic test_listen_restart();
    longint mticks;
    longint last;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(0, CMD_RUN);
    for (int i = 0; i < 6; i++) begin
      tx_t t;
      repeat (cfg[0].listen_timeout * 80 * 3 / 4) tick();
      if (i % 3 == 2) begin
        t.header = '0;
        t.header.reserved = 6'h3f;
        t.start = now + 2;
        inject.push_back(t);
      end else begin
        t = make_frame(-1, '0, '0, now + 2);
        t.header.slot_id = 11'd2;
        t.header.node_id = 6'd50;
        t.bad = i % 3 == 1;
        inject.push_back(t);
      end
    end
    check(cas_count[0] == 0, "CAS while traffic went on");
    wait_cas(0, 4 * cycle_clocks(0), mticks);
    last = last_formed;
    check(
        cas_req_at[0] - last >= cfg[0].listen_timeout * 80 - 80 &&
          cas_req_at[0] - last <= cfg[0].listen_timeout * 80 + 160,
        $sformatf(
        "CAS %0d clocks after the last frame, timeout %0d MT",
        cas_req_at[0] - last,
        cfg[0].listen_timeout
        ));
  endtask

  // A channel stuck low delays the listen decision to the noise timeout, no more
  task automatic test_stuck_channel();
    longint mticks;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    stuck_a = 1'b1;
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(0, CMD_RUN);
    wait_cas(0, 6 * cycle_clocks(0), mticks);
    check(mticks + 1 >= cfg[0].noise_timeout && mticks <= cfg[0].noise_timeout + 1, $sformatf(
          "CAS after %0d MT with A stuck, noise timeout %0d", mticks, cfg[0].noise_timeout));

    // Noise at the listen deadline holds the decision until the channel is idle again
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(0, CMD_RUN);
    noise_until = now + cfg[0].listen_timeout * 80 - 400 + 2000;
    repeat (cfg[0].listen_timeout * 80 - 400) tick();
    wait_cas(0, 4 * cycle_clocks(0), mticks);
    check(cas_req_at[0] >= noise_until && cas_req_at[0] <= noise_until + 3, $sformatf(
          "CAS at %0d, noise ended at %0d", cas_req_at[0], noise_until));
  endtask

  // Reach collision resolution alone, then disturb it
  task automatic test_collision(input int unsigned variant);
    longint mticks;
    tx_t t;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 3));
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(0, CMD_RUN);
    wait_cas(0, 4 * cycle_clocks(0), mticks);
    wait_sub(0, SU_COLLISION_RES, 1000);
    repeat (cfg[0].static_slot_len * 80 / 2) tick();
    case (variant)
      0: t = make_frame(-1, startup_header(50, 1, 0), g_stamp, now + 2);
      1: begin
        t.header = '0;
        t.header.reserved = 6'h3f;
        t.start = now + 2;
      end
      2: begin
        t = make_frame(-1, startup_header(50, 1, 0), g_stamp, now + 2);
        t.bad = 1'b1;
      end
      default: begin
        t = make_frame(-1, startup_header(50, 1, 0), g_stamp, now + 2);
        t.header.startup = 1'b0;
      end
    endcase
    inject.push_back(t);
    if (variant <= 2) begin
      wait_sub(0, SU_LISTEN, cfg[0].static_slot_len * 80);
      check(!poc[0].tb_run && !poc[0].tx_startup, "abort drops the schedule");
      check(tb[0].cycle == 0, "abort in cycle 0");
      if (variant == 0) begin
        // The aborting frame pairs with the odd frame of the same sender
        logic [StampW-1:0] stamp;
        repeat (cfg[0].cycle_len * 80 - cfg[0].static_slot_len * 80) tick();
        stamp = g_stamp;
        inject.push_back(make_frame(-1, startup_header(50, 1, 1), stamp, now + 2));
        wait_sub(0, SU_INTEGRATION_CHECK, cfg[0].static_slot_len * 80);
        check(
            init_seen[0].valid && init_seen[0].slot == 1 && init_seen[0].cycle == 1 &&
              init_seen[0].ap_stamp == stamp && poc[0].tb_run,
            $sformatf(
            "tb_init slot %0d cycle %0d stamp %0d, expected 1 1 %0d",
            init_seen[0].slot,
            init_seen[0].cycle,
            init_seen[0].ap_stamp,
            stamp
            ));
      end
    end else begin
      wait_sub(0, SU_CONSISTENCY_CHECK, 3 * cycle_clocks(0));
      check(cas_count[0] == 1 && poc[0].tb_run, "no abort on a non-startup frame");
    end
  endtask

  // A plain node integrates on a phantom pair, then checks two senders per cycle for three cycles
  task automatic test_integration(input bit second_sender_stops);
    int unsigned cyc;
    int unsigned sender;
    reset_all();
    phantom_send[1] = 1'b1;
    phantom_send[3] = 1'b1;
    phantom_on = 1'b1;
    bring_ready(0, cluster_cfg(1, 1'b0, 0));
    repeat (($urandom % 3) * cycle_clocks(0) + $urandom % cycle_clocks(0)) tick();
    command_ok(0, CMD_RUN);
    wait_sub(0, SU_INTEGRATION_CHECK, 4 * cycle_clocks(0));
    cyc = init_seen[0].cycle;
    sender = first_even_sender[(cyc+63)%64];
    check(
        init_seen[0].valid && init_seen[0].cycle[0] == 1'b1 && sender >= 40 &&
          init_seen[0].slot == sender - 40,
        $sformatf(
        "tb_init slot %0d cycle %0d, first even sender %0d", init_seen[0].slot, cyc, sender));
    check(poc[0].tb_run && !poc[0].tx_startup && !poc[0].tx_allowed, "integrated, silent");
    if (second_sender_stops) phantom_send[3] = 1'b0;
    wait_sub(0, SU_INTEGRATION_CONSISTENCY, cycle_clocks(0));
    check(tb[0].cycle == cyc && tb[0].segment == SEG_NIT, "consistency from the integration NIT");
    if (second_sender_stops) begin
      wait_sub(0, SU_INTEGRATION_LISTEN, 2 * cycle_clocks(0));
      check(!poc[0].tb_run && tb[0].cycle == (cyc + 1) % 64, "one sender fails the check");
    end else begin
      wait_state(0, POC_NORMAL_ACTIVE, 4 * cycle_clocks(0));
      check(tb[0].cycle == (cyc + 3) % 64 && tb[0].segment == SEG_NIT, $sformatf(
            "active in cycle %0d, integrated in %0d", tb[0].cycle, cyc));
      check(poc[0].tx_allowed && !poc[0].tx_startup && !poc[0].tx_sync, "plain node flags");
    end
  endtask

  // Action point stamp a number of cycles and slots after another on the nominal schedule
  function automatic logic [StampW-1:0] ap_after(input logic [StampW-1:0] base,
                                                 input int unsigned cycles,
                                                 input int unsigned slots);
    return base + StampW'((longint'(cycles) * cfg[0].cycle_len +
                           longint'(slots) * cfg[0].static_slot_len) * ut_per_mt(cfg[0].rate));
  endfunction

  // Pairs that must not integrate, each frame on time on one schedule
  task automatic test_integration_negative();
    logic [StampW-1:0] s;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b0, 0));
    command_ok(0, CMD_RUN);
    s = g_stamp;

    // Send odd before even, different senders, a gap in the cycle count, no startup flag
    inject.push_back(make_frame(-1, startup_header(50, 2, 5), ap_after(s, 5, 1), now + 10));
    inject.push_back(make_frame(-1, startup_header(50, 2, 6), ap_after(s, 6, 1), now + 3000));
    inject.push_back(make_frame(-1, startup_header(51, 2, 7), ap_after(s, 7, 1), now + 6000));
    inject.push_back(make_frame(-1, startup_header(52, 3, 10), ap_after(s, 10, 2), now + 9000));
    inject.push_back(make_frame(-1, startup_header(52, 3, 13), ap_after(s, 13, 2), now + 12000));
    begin
      tx_t t;
      t = make_frame(-1, startup_header(53, 1, 20), ap_after(s, 20, 0), now + 15000);
      t.header.startup = 1'b0;
      inject.push_back(t);
      t = make_frame(-1, startup_header(53, 1, 21), ap_after(s, 21, 0), now + 18000);
      t.header.startup = 1'b0;
      inject.push_back(t);
    end
    repeat (22000) tick();
    check(!init_seen[0].valid && poc[0].startup == SU_INTEGRATION_LISTEN,
          "integrated on a bad pair");

    // Send a good pair, the odd frame 7 microticks late
    s = g_stamp;
    inject.push_back(make_frame(-1, startup_header(53, 1, 22), s, now + 10));
    inject.push_back(make_frame(-1, startup_header(53, 1, 23), ap_after(s, 1, 0) + 7, now + 3000));
    repeat (3000 + cfg[0].static_slot_len * 80) tick();
    check(
        init_seen[0].valid && init_seen[0].cycle == 23 && init_seen[0].slot == 1 &&
          init_seen[0].ap_stamp == ap_after(s, 1, 0) + 7,
        "integration on the good pair");
  endtask

  // A startup frame of another node that lies neither between a kept frame and its pair nor is
  // the pair drops the kept frame, and a frame that lies between keeps it
  task automatic test_candidate_drop();
    logic [StampW-1:0] s;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b0, 0));
    command_ok(0, CMD_RUN);
    s = g_stamp;
    inject.push_back(make_frame(-1, startup_header(54, 2, 30), s, now + 10));
    inject.push_back(make_frame(-1, startup_header(55, 3, 12), s, now + 1500));
    inject.push_back(make_frame(-1, startup_header(54, 2, 31), ap_after(s, 1, 0), now + 3000));
    repeat (3000 + cfg[0].static_slot_len * 80) tick();
    check(!init_seen[0].valid && poc[0].startup == SU_INTEGRATION_LISTEN,
          "integrated on a pair that another startup frame contradicts");
    s = g_stamp;
    inject.push_back(make_frame(-1, startup_header(56, 2, 40), s, now + 10));
    inject.push_back(make_frame(-1, startup_header(57, 3, 40),
                                s + cfg[0].static_slot_len * ut_per_mt(cfg[0].rate), now + 1500));
    inject.push_back(make_frame(-1, startup_header(56, 2, 41), ap_after(s, 1, 0) + 7, now + 3000));
    repeat (3000 + cfg[0].static_slot_len * 80) tick();
    check(init_seen[0].valid && init_seen[0].cycle == 41 && init_seen[0].slot == 2,
          "integration on a pair with a fitting startup frame between");
  endtask

  // Frame of a candidate timing case, its action point in microticks after the kept frame's
  typedef struct {
    int unsigned node;
    int unsigned slot;
    int unsigned cycle;
    longint      ap;
  } timed_frame_t;

  // Drift allowance of the next cycle, cycle_len / 256 in microticks, rounded down
  function automatic longint drift_allowance(input stg_cfg_t c);
    longint drift;
    longint cap;
    drift = longint'(c.cycle_len) * longint'(ut_per_mt(c.rate)) / 256;
    cap = longint'(c.static_slot_len) * longint'(ut_per_mt(c.rate)) / 2 - 1;
    return drift < cap ? drift : cap;
  endfunction

  // Cluster configuration with 16 ms cycles, static slots three times as long, which rule 16
  // needs for the drift of a whole cycle at 10 Mbit/s, and the rest dynamic
  function automatic stg_cfg_t long_cycle_cfg();
    stg_cfg_t c;
    c               = cluster_cfg(1, 1'b0, 0);
    c.static_slot_len = 3 * c.static_slot_len;
    c.cycle_len     = MtCycleW'(16000);
    c.minislot_len  = 6'd10;
    c.minislot_ap   = 5'(ActionPoint);
    c.minislots     = 11'((16000 - SlotCount * c.static_slot_len - NitLen) / 10);
    c.symbol_window = 8'((16000 - SlotCount * c.static_slot_len - NitLen) % 10);
    c.listen_timeout = 16'(16000 + 1600);
    c.noise_timeout = 16'(3 * 16000);
    return c;
  endfunction

  // Integration that the candidate rules of the specification give for a run of startup frames
  // from other nodes, all within the candidate's age limit: the index of the odd frame that
  // completes a pair, or -1
  function automatic int expected_pair(input timed_frame_t frames[$], input stg_cfg_t c);
    bit          kept;
    timed_frame_t candidate;
    longint      slot_ut;
    longint      half;
    longint      tolerance;
    longint      error;
    bit          next;
    bit          in_order;
    bit          on_time;
    slot_ut = longint'(c.static_slot_len) * longint'(ut_per_mt(c.rate));
    half    = slot_ut / 2;
    kept    = 1'b0;
    foreach (frames[i]) begin
      timed_frame_t f;
      f = frames[i];
      if (kept) begin
        next = f.cycle == (candidate.cycle + 1) % 64;
        in_order = (f.cycle == candidate.cycle && f.slot >= candidate.slot) ||
            (next && f.slot <= candidate.slot);
        error = f.ap - candidate.ap - longint'(next) * c.cycle_len * ut_per_mt(c.rate) -
            (longint'(f.slot) - longint'(candidate.slot)) * slot_ut;
        tolerance = next ? half + drift_allowance(c) : half;
        on_time = f.slot >= 1 && f.slot <= c.static_slots && error >= -tolerance &&
            error < tolerance;
        if (f.node == candidate.node && f.slot == candidate.slot && next && on_time) begin
          return i;
        end
        if (!(in_order && on_time)) kept = 1'b0;
      end
      if (f.cycle % 2 == 0 && f.slot >= 1 && f.slot <= c.static_slots &&
          (!kept || candidate.cycle != f.cycle)) begin
        kept = 1'b1;
        candidate = f;
      end
    end
    return -1;
  endfunction

  // Send timed frames one after another, each with its own action point stamp, and check the
  // integration against the expected pair
  task automatic send_timed_frames(input string name, input timed_frame_t frames[$],
                                   input int expected, input stg_cfg_t c);
    longint gap;
    logic [StampW-1:0] base;

    // Send the frames in order
    reset_all();
    bring_ready(0, c);
    command_ok(0, CMD_RUN);
    base = g_stamp;
    gap  = longint'(c.static_slot_len - 2 * ActionPoint - 4) * 80 + 200;
    foreach (frames[i]) begin
      inject.push_back(make_frame(-1, startup_header(frames[i].node, frames[i].slot,
                                                     frames[i].cycle),
                                  base + StampW'(frames[i].ap), now + 10 + i * gap));
    end
    repeat (frames.size() * gap + c.static_slot_len * 80) tick();
    if (expected < 0) begin
      check(!init_seen[0].valid && poc[0].startup == SU_INTEGRATION_LISTEN,
            $sformatf("%s: integrated on slot %0d of cycle %0d", name, init_seen[0].slot,
                      init_seen[0].cycle));
    end else begin
      check(
          init_seen[0].valid && init_seen[0].slot == frames[expected].slot &&
            init_seen[0].cycle == frames[expected].cycle &&
            init_seen[0].ap_stamp == base + StampW'(frames[expected].ap),
          $sformatf(
          "%s: integration %0b on slot %0d of cycle %0d, expected slot %0d of cycle %0d",
          name,
          init_seen[0].valid,
          init_seen[0].slot,
          init_seen[0].cycle,
          frames[expected].slot,
          frames[expected].cycle
          ));
    end
  endtask

  // A kept frame of node 54 in slot 2 of cycle 30, a startup frame of node 55 in a slot of the
  // same or the next cycle, placed off the kept schedule by an error in microticks, then the
  // pairs of both
  task automatic candidate_timing_case(input string name, input int unsigned slot,
                                       input int unsigned step, input longint error,
                                       input bit fits, input bit long_cycle = 1'b0);
    stg_cfg_t c;
    timed_frame_t frames[$];
    timed_frame_t f;
    longint slot_ut;
    longint cycle_ut;
    int expected;
    c        = long_cycle ? long_cycle_cfg() : cluster_cfg(1, 1'b0, 0);
    slot_ut  = longint'(c.static_slot_len) * ut_per_mt(c.rate);
    cycle_ut = longint'(c.cycle_len) * ut_per_mt(c.rate);
    frames   = {};
    f        = '{node: 54, slot: 2, cycle: 30, ap: 0};
    frames.push_back(f);
    f = '{node: 55, slot: slot, cycle: 30 + step,
          ap: longint'(step) * cycle_ut + (longint'(slot) - 2) * slot_ut + error};
    frames.push_back(f);
    f = '{node: 54, slot: 2, cycle: 31, ap: cycle_ut};
    frames.push_back(f);
    if (step == 0) begin
      f = '{node: 55, slot: slot, cycle: 31, ap: frames[1].ap + cycle_ut};
      frames.push_back(f);
    end
    expected = expected_pair(frames, c);
    $display("[%0t] case %s: slot %0d of cycle %0d, %0d uT off the kept schedule, expected %s",
             $time, name, slot, 30 + step, error,
             expected < 0 ? "no integration" : $sformatf("integration on frame %0d", expected));
    check((expected == 2) == fits, $sformatf("%s: the rule model disagrees with the case", name));

    send_timed_frames(name, frames, expected, c);
  endtask

  // A kept frame of node 54 in slot 2 of cycle 30, its odd frame off the kept schedule by an error
  // in microticks, then its odd frame in phase
  task automatic pair_timing_case(input string name, input longint error, input bit fits,
                                  input bit long_cycle);
    stg_cfg_t c;
    timed_frame_t frames[$];
    longint cycle_ut;
    int expected;
    c        = long_cycle ? long_cycle_cfg() : cluster_cfg(1, 1'b0, 0);
    cycle_ut = longint'(c.cycle_len) * ut_per_mt(c.rate);
    frames   = {};
    frames.push_back('{node: 54, slot: 2, cycle: 30, ap: 0});
    frames.push_back('{node: 54, slot: 2, cycle: 31, ap: cycle_ut + error});
    frames.push_back('{node: 54, slot: 2, cycle: 31, ap: cycle_ut});
    expected = expected_pair(frames, c);
    $display("[%0t] case %s: cycle of %0d MT, odd frame %0d uT off the kept schedule, expected %s",
             $time, name, c.cycle_len, error,
             expected < 0 ? "no integration" : $sformatf("integration on frame %0d", expected));
    check((expected == 1) == fits && expected != 2,
          $sformatf("%s: the rule model disagrees with the case", name));

    send_timed_frames(name, frames, expected, c);
  endtask

  // The odd frame of the kept sender completes the pair only within the tolerance of the next
  // cycle, half a slot and the drift allowance
  task automatic test_pair_timing();
    stg_cfg_t c;
    longint slot_ut;
    longint tolerance;
    longint far_drift;
    c = cluster_cfg(1, 1'b0, 0);
    slot_ut = longint'(c.static_slot_len) * ut_per_mt(c.rate);
    tolerance = slot_ut / 2 + drift_allowance(c);
    pair_timing_case("pair in phase", 0, 1'b1, 1'b0);
    pair_timing_case("pair one slot early", -slot_ut, 1'b0, 1'b0);
    pair_timing_case("pair one slot late", slot_ut, 1'b0, 1'b0);
    pair_timing_case("pair late within the tolerance", tolerance - 1, 1'b1, 1'b0);
    pair_timing_case("pair late by the tolerance", tolerance, 1'b0, 1'b0);
    pair_timing_case("pair early by the tolerance", -tolerance, 1'b1, 1'b0);
    pair_timing_case("pair early beyond the tolerance", -tolerance - 1, 1'b0, 1'b0);

    // Place the odd frame as a receiver at +1,500 ppm sees a sender at -1,500 ppm, and back
    c = long_cycle_cfg();
    slot_ut = longint'(c.static_slot_len) * ut_per_mt(c.rate);
    tolerance = slot_ut / 2 + drift_allowance(c);
    far_drift = longint'(c.cycle_len) * ut_per_mt(c.rate) * 3000 / 998500;
    pair_timing_case("16 ms pair, receiver fast at the far drift", far_drift, 1'b1, 1'b1);
    pair_timing_case("16 ms pair, receiver slow at the far drift", -far_drift, 1'b1, 1'b1);
    pair_timing_case("16 ms pair late within the tolerance", tolerance - 1, 1'b1, 1'b1);
    pair_timing_case("16 ms pair late by the tolerance", tolerance, 1'b0, 1'b1);
    pair_timing_case("16 ms pair early by the tolerance", -tolerance, 1'b1, 1'b1);
    pair_timing_case("16 ms pair early beyond the tolerance", -tolerance - 1, 1'b0, 1'b1);

    // The capped allowance of cycles of 128 slots and more still drops a one-slot shift
    pair_timing_case("16 ms pair one slot early", -slot_ut, 1'b0, 1'b1);
    pair_timing_case("16 ms pair one slot late", slot_ut, 1'b0, 1'b1);
  endtask

  // A startup frame of another node keeps the candidate only at the slot and cycle count that
  // the kept frame's schedule gives, within half a static slot
  task automatic test_candidate_timing();
    longint half;
    longint next;
    longint slot_ut;
    slot_ut = longint'(cluster_cfg(1, 1'b0, 0).static_slot_len) *
        ut_per_mt(stg_rate_e'(rate_sel));
    half = slot_ut / 2;
    next = half + drift_allowance(cluster_cfg(1, 1'b0, 0));
    candidate_timing_case("in phase", 3, 0, 0, 1'b1);
    candidate_timing_case("late within the tolerance", 3, 0, half - 1, 1'b1);
    candidate_timing_case("late by half a slot", 3, 0, half, 1'b0);
    candidate_timing_case("early by half a slot", 3, 0, -half, 1'b1);
    candidate_timing_case("early beyond the tolerance", 3, 0, -half - 1, 1'b0);
    candidate_timing_case("one slot late", 3, 0, slot_ut, 1'b0);
    candidate_timing_case("one slot early", 3, 0, -slot_ut, 1'b0);
    candidate_timing_case("next cycle in phase", 1, 1, 0, 1'b1);
    candidate_timing_case("next cycle late within the tolerance", 1, 1, next - 1, 1'b1);
    candidate_timing_case("next cycle late by the tolerance", 1, 1, next, 1'b0);
    candidate_timing_case("next cycle early by the tolerance", 1, 1, -next, 1'b1);
    candidate_timing_case("next cycle early beyond the tolerance", 1, 1, -next - 1, 1'b0);
    candidate_timing_case("slot beyond the static segment", SlotCount + 1, 0, 0, 1'b0);
  endtask

  // Pass or fail of the check cycles of a non-coldstart node from the startup frames of each
  // cycle, listed by slot, one sender per slot: the first failing check cycle, or -1
  function automatic int expected_plain_fail(input int unsigned senders[3][$]);
    bit steady_set[int unsigned];
    for (int k = 0; k < 3; k++) begin
      int found;
      if (senders[k].size() < 2) return k;
      if (k == 0) begin
        foreach (senders[0][i]) steady_set[senders[0][i]] = 1'b1;
      end else begin
        found = 0;
        foreach (senders[k][i]) if (steady_set.exists(senders[k][i])) found++;
        if (found < 2) return k;
      end
    end
    return -1;
  endfunction

  // A plain node integrates on the phantom cluster and then sees the given phantom slots send in
  // each of its three check cycles
  task automatic test_steady_senders(input int unsigned variant);
    int unsigned senders[3][$];
    int unsigned cyc;
    int expected;
    string plan;
    case (variant)
      0: senders = '{'{1, 2, 3}, '{1, 2}, '{1, 2}};
      1: senders = '{'{2, 3, 4}, '{1, 2, 3}, '{2, 3}};
      2: senders = '{'{1, 2, 3}, '{1, 3}, '{1, 2}};
      3: senders = '{'{1, 2}, '{1, 2}, '{2, 3, 4}};
      default: senders = '{'{1, 2, 3}, '{1, 3}, '{3, 4}};
    endcase
    expected = expected_plain_fail(senders);
    plan = "";
    for (int k = 0; k < 3; k++) begin
      plan = {plan, " {"};
      foreach (senders[k][i]) plan = {plan, $sformatf(" %0d", senders[k][i])};
      plan = {plan, " }"};
    end
    $display("[%0t] check cycle senders by slot:%s, expected %s", $time, plan,
             expected < 0 ? "NORMAL_ACTIVE" : $sformatf("failure in check cycle %0d", expected));

    reset_all();
    for (int s = 1; s <= SlotCount; s++) phantom_send[s] = 1'b1;
    phantom_on = 1'b1;
    bring_ready(0, cluster_cfg(1, 1'b0, 0));
    command_ok(0, CMD_RUN);
    wait_sub(0, SU_INTEGRATION_CONSISTENCY, 4 * cycle_clocks(0));
    cyc = tb[0].cycle;

    // Change the senders in the NIT before each check cycle
    for (int k = 0; k < 3; k++) begin
      for (int s = 1; s <= SlotCount; s++) phantom_send[s] = 1'b0;
      foreach (senders[k][i]) phantom_send[senders[k][i]] = 1'b1;
      while (!tb[0].nit_start && poc[0].state == POC_STARTUP) tick();
      tick();
      if (k == expected) break;
    end
    repeat (4) tick();
    if (expected < 0) begin
      check(poc[0].state == POC_NORMAL_ACTIVE && tb[0].cycle == (cyc + 3) % 64,
            $sformatf("%s in cycle %0d, integrated in %0d, expected NORMAL_ACTIVE in %0d",
                      state_name(poc[0].state), tb[0].cycle, cyc, (cyc + 3) % 64));
    end else begin
      check(poc[0].state == POC_STARTUP && poc[0].startup == SU_INTEGRATION_LISTEN &&
              !poc[0].tb_run && tb[0].cycle == (cyc + 1 + expected) % 64,
            $sformatf("%s %s in cycle %0d, integrated in %0d, expected INT_LISTEN from %0d",
                      state_name(poc[0].state), sub_name(poc[0].startup), tb[0].cycle, cyc,
                      (cyc + 1 + expected) % 64));
    end
  endtask

  // Two or three nodes from reset to NORMAL_ACTIVE
  task automatic test_cluster(input bit collide, input bit with_plain, input bit late_joiner);
    longint gap;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    bring_ready(1, cluster_cfg(2, 1'b1, 3));
    if (with_plain) bring_ready(2, cluster_cfg(3, 1'b0, 0));
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(1, CMD_ALLOW_COLDSTART);
    // A joiner that listens before the first startup frame integrates on cycles 0 and 1
    if (collide) begin
      gap = 0;
    end else if (late_joiner) begin
      gap = cfg[0].listen_timeout * 80 + cycle_clocks(0) / 2 + $urandom % cycle_clocks(0);
    end else begin
      gap = cycle_clocks(0) / 10 + $urandom % (cfg[0].listen_timeout * 80 * 8 / 10);
    end
    fork
      command_ok(0, CMD_RUN);
      begin
        repeat (gap) tick();
        command_ok(1, CMD_RUN);
      end
      if (with_plain) command_ok(2, CMD_RUN);
    join
    fork
      wait_state(0, POC_NORMAL_ACTIVE, 12 * cycle_clocks(0));
      wait_state(1, POC_NORMAL_ACTIVE, 12 * cycle_clocks(0));
      if (with_plain) wait_state(2, POC_NORMAL_ACTIVE, 12 * cycle_clocks(0));
    join
    tick();
    for (int n = 0; n < (with_plain ? 3 : 2); n++) begin
      $display("node %0d trace:%s", n, trace[n]);
    end
    if (late_joiner) begin
      // The joiner hears only part of the first startup, so the leader's check fails once
      check(active_at[0] >= 0 && active_at[1] >= 0, "late joiner cluster active");
      return;
    end
    // The plain node checks one cycle more than the coldstart nodes
    for (int n = 0; n < (with_plain ? 3 : 2); n++) begin
      check(active_cycle[n] == (n == 2 ? 4 : 3), $sformatf(
            "node %0d active in cycle %0d", n, active_cycle[n]));
    end
    check(trace[0] == " LISTEN CAS COLLISION_RES CONSISTENCY ACTIVE", "leader path");
    check(
        trace[1] == (collide ? " LISTEN CAS COLLISION_RES LISTEN INT_CHECK JOIN ACTIVE" :
                                 " LISTEN INT_CHECK JOIN ACTIVE"),
        "joiner path");
    if (with_plain) begin
      check(trace[2] == " INT_LISTEN INT_CHECK INT_CONSISTENCY ACTIVE", "plain node path");
    end
    check(init_seen[1].slot == 1 && init_seen[1].cycle == 1,
          "joiner integrates on cycle 1 of the leader");
    check(cas_count[0] == 1 && cas_count[1] == (collide ? 1 : 0), "CAS count");

    // Keep running: flags and schedules stay aligned
    repeat (4 * cycle_clocks(0)) tick();
    for (int n = 0; n < (with_plain ? 3 : 2); n++) begin
      check(poc[n].state == POC_NORMAL_ACTIVE && poc[n].tx_allowed, $sformatf(
            "node %0d stays active", n));
      check(tb[n].cycle == tb[0].cycle && tb[n].mt_in_cycle == tb[0].mt_in_cycle, $sformatf(
            "node %0d schedule aligned", n));
    end
    check(poc[0].tx_startup && poc[1].tx_startup && poc[0].tx_sync,
          "coldstarters keep startup frames");
  endtask

  // The leader disappears while the joiner checks
  task automatic test_join_fail();
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    bring_ready(1, cluster_cfg(2, 1'b1, 3));
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(1, CMD_ALLOW_COLDSTART);
    command_ok(0, CMD_RUN);
    command_ok(1, CMD_RUN);
    wait_sub(1, SU_JOIN, 6 * cycle_clocks(0));
    command_ok(0, CMD_FREEZE);
    wait_sub(1, SU_LISTEN, 2 * cycle_clocks(0));
    check(!poc[1].tb_run && !poc[1].tx_startup && tb[1].cycle == 2, "join check fails in cycle 2");
    check(poc[0].state == POC_HALT, "leader frozen");
  endtask

  // Frames that miss the joiner's schedule in its first JOIN cycle, in the free slots 2 and 4,
  // against the leader's startup frame in slot 1
  task automatic test_join_misfit(input int unsigned misfits);
    int unsigned cyc;
    int unsigned placed;
    longint start;
    stg_header_t header;
    reset_all();
    bring_ready(0, cluster_cfg(1, 1'b1, 1));
    bring_ready(1, cluster_cfg(2, 1'b1, 3));
    command_ok(0, CMD_ALLOW_COLDSTART);
    command_ok(1, CMD_ALLOW_COLDSTART);
    command_ok(0, CMD_RUN);
    command_ok(1, CMD_RUN);
    wait_sub(1, SU_JOIN, 6 * cycle_clocks(0));
    cyc = (tb[1].cycle + 1) % 64;

    // Send startup frames with a wrong cycle count at the action points of the free slots
    placed = 0;
    start = now;
    while (placed < misfits && now - start < 3 * cycle_clocks(0)) begin
      tick();
      if (tb[1].action_point && tb[1].cycle == cyc && (tb[1].slot == 2 || tb[1].slot == 4)) begin
        $display("[%0t] misfit frame in slot %0d of cycle %0d", $time, tb[1].slot, cyc);
        header = startup_header(50 + placed, tb[1].slot, (cyc + 7) % 64);
        inject.push_back(make_frame(-1, header, g_stamp, now + 1));
        placed++;
      end
    end
    check(placed == misfits, $sformatf("%0d of %0d misfit frames sent", placed, misfits));

    // More misfit slots than fitting ones fail the cycle, as many pass it
    if (misfits > 1) begin
      wait_sub(1, SU_LISTEN, 2 * cycle_clocks(0));
      check(!poc[1].tb_run && !poc[1].tx_startup && tb[1].cycle == cyc,
            "two misfit slots against one fitting slot fail JOIN");
    end else begin
      wait_state(1, POC_NORMAL_ACTIVE, 3 * cycle_clocks(0));
      check(tb[1].cycle == (cyc + 1) % 64 && tb[1].segment == SEG_NIT,
            "one misfit slot against one fitting slot passes JOIN");
    end
  endtask

  // Correction failures count to passive and halt
  task automatic test_corr_fail();
    int unsigned expected;
    goto_state(POC_NORMAL_ACTIVE);
    cfg[0].passive_limit = 4'd3;
    cfg[0].halt_limit = 4'd5;
    expected = 0;
    for (int i = 0; i < 9; i++) begin
      bit is_fail;
      is_fail = !(i == 2);
      corr_fail[0] = is_fail;
      corr_ok[0] = !is_fail;
      tick();
      corr_fail[0] = 1'b0;
      corr_ok[0] = 1'b0;
      expected = is_fail ? expected + 1 : 0;
      tick();
      check(fail_count[0] == expected, $sformatf(
            "fail count %0d, expected %0d", fail_count[0], expected));
      check(
          poc[0].state == ((expected >= 5) ? POC_HALT : (expected >= 3) ? POC_NORMAL_PASSIVE :
                             POC_NORMAL_ACTIVE),
          $sformatf("after %0d failures: %s", expected, state_name(poc[0].state)));
      check(poc[0].tx_allowed == (poc[0].state == POC_NORMAL_ACTIVE), "transmission follows state");
      if (poc[0].state == POC_HALT) break;
      repeat (100) tick();
    end
    check(poc[0].state == POC_HALT && !poc[0].tb_run, "halted by correction failures");

    // Limits of 0 never act, and the count saturates
    goto_state(POC_NORMAL_ACTIVE);
    cfg[0].passive_limit = 4'd0;
    cfg[0].halt_limit = 4'd0;
    repeat (20) begin
      corr_fail[0] = 1'b1;
      tick();
      corr_fail[0] = 1'b0;
      tick();
    end
    tick();
    check(fail_count[0] == 4'd15 && poc[0].state == POC_NORMAL_ACTIVE, "limits of 0 disabled");

    // Minority drops an active node to passive
    minority[0] = 1'b1;
    tick();
    minority[0] = 1'b0;
    repeat (2) tick();
    check(poc[0].state == POC_NORMAL_PASSIVE, "minority to passive");
  endtask

  // An active node that hears no other node for recovery cycle ends restarts its startup
  task automatic test_active_recovery();
    int silent;
    int limits[3] = '{0, 1, 3};
    int expect_silent;
    foreach (limits[i]) begin
      int limit;
      limit = limits[i];

      // A recovery of 0 still restarts a node active alone, at its second silent cycle end
      expect_silent = limit == 0 ? 2 : limit;
      goto_state(POC_NORMAL_ACTIVE);
      cfg[0].recovery_cycles = 4'(limit);
      close_cycles[0] = 1'b1;

      // Stay active while the phantom senders are heard
      repeat (4) begin
        while (!tb[0].cycle_end) tick();
        tick();
      end
      check(poc[0].state == POC_NORMAL_ACTIVE, $sformatf(
            "recovery %0d: left NORMAL_ACTIVE while hearing others", limit));

      // Silence the others after the static segment, so that this cycle still counts as heard
      while (!tb[0].nit_start) tick();
      foreach (phantom_send[s]) phantom_send[s] = 1'b0;
      while (!tb[0].cycle_end) tick();
      tick();
      silent = 0;
      while (silent < 10 && poc[0].state == POC_NORMAL_ACTIVE) begin
        while (!tb[0].cycle_end) tick();
        silent++;
        repeat (2) tick();
        if (silent < expect_silent)
          check(poc[0].state == POC_NORMAL_ACTIVE, $sformatf(
                "recovery %0d: left NORMAL_ACTIVE after %0d silent cycles", limit, silent));
      end
      check(silent == expect_silent && poc[0].state == POC_STARTUP && !poc[0].tb_run &&
            poc[0].startup == SU_INTEGRATION_LISTEN, $sformatf(
            "recovery %0d: %s after %0d silent cycles, running %0b, expected INTEGRATION_LISTEN after %0d",
            limit, state_name(poc[0].state), silent, poc[0].tb_run, expect_silent));
      $display("[%0t] active recovery %0d: %s after %0d silent cycles", $time, limit,
               state_name(poc[0].state), silent);
    end
  endtask

  // A coldstart node active alone with a recovery of 0 keeps its schedule only while it sends
  // startup frames. Without the coldstart allowance, or with it given only after integration,
  // it enters NORMAL_ACTIVE as a plain node and must restart at its second silent cycle end.
  task automatic test_recovery_coldstart();
    string cases[3] = '{"never allowed", "allowed after integration", "allowed"};
    foreach (cases[k]) begin
      int silent;
      bit sends_startup;
      stg_startup_e restart_sub;
      sends_startup = k == 2;
      restart_sub = k == 0 ? SU_INTEGRATION_LISTEN : SU_LISTEN;

      // Integrate node 0 on the phantom senders of slots 1 and 3
      reset_all();
      bring_ready(0, cluster_cfg(1, 1'b1, 2));
      check(cfg[0].recovery_cycles == '0, "recovery of 0");
      phantom_send[1] = 1'b1;
      phantom_send[3] = 1'b1;
      phantom_on = 1'b1;
      if (k == 2) command_ok(0, CMD_ALLOW_COLDSTART);
      command_ok(0, CMD_RUN);
      if (k == 1) begin
        wait_sub(0, SU_INTEGRATION_CONSISTENCY, 4 * cycle_clocks(0));
        command_ok(0, CMD_ALLOW_COLDSTART);
      end
      wait_state(0, POC_NORMAL_ACTIVE, 8 * cycle_clocks(0));
      check(poc[0].tx_startup == sends_startup, $sformatf(
            "%s: startup frames %0b in NORMAL_ACTIVE, expected %0b", cases[k], poc[0].tx_startup,
            sends_startup));
      close_cycles[0] = 1'b1;
      repeat (2) begin
        while (!tb[0].cycle_end) tick();
        tick();
      end
      check(poc[0].state == POC_NORMAL_ACTIVE, $sformatf(
            "%s: left NORMAL_ACTIVE while hearing others", cases[k]));

      // Silence the others after the static segment and count the silent cycle ends
      while (!tb[0].nit_start) tick();
      foreach (phantom_send[s]) phantom_send[s] = 1'b0;
      while (!tb[0].cycle_end) tick();
      tick();
      silent = 0;
      while (silent < 6 && poc[0].state == POC_NORMAL_ACTIVE) begin
        while (!tb[0].cycle_end) tick();
        silent++;
        repeat (2) tick();
      end
      if (sends_startup) begin
        check(silent == 6 && poc[0].state == POC_NORMAL_ACTIVE && poc[0].tb_run, $sformatf(
              "%s: %s after %0d silent cycles, expected NORMAL_ACTIVE after 6", cases[k],
              state_name(poc[0].state), silent));
      end else begin
        check(silent == 2 && poc[0].state == POC_STARTUP && !poc[0].tb_run &&
              poc[0].startup == restart_sub, $sformatf(
              "%s: %s %s after %0d silent cycles, running %0b, expected %s after 2", cases[k],
              state_name(poc[0].state), sub_name(poc[0].startup), silent, poc[0].tb_run,
              sub_name(restart_sub)));
      end
      $display("[%0t] coldstart node %s: %s after %0d silent cycles", $time, cases[k],
               state_name(poc[0].state), silent);
    end
  endtask

  // A passive node that hears nobody keeps its schedule and sends nothing with a recovery of 0
  task automatic test_passive_no_recovery();
    int ends;
    goto_state(POC_NORMAL_PASSIVE);
    check(cfg[0].recovery_cycles == '0, "recovery of 0");
    close_cycles[0] = 1'b1;
    while (!tb[0].nit_start) tick();
    foreach (phantom_send[s]) phantom_send[s] = 1'b0;
    ends = 0;
    while (ends < 8) begin
      while (!tb[0].cycle_end) tick();
      ends++;
      repeat (2) tick();
      check(poc[0].state == POC_NORMAL_PASSIVE && poc[0].tb_run && !poc[0].tx_allowed &&
            !poc[0].tx_startup, $sformatf(
            "%s after %0d silent cycle ends, running %0b, sending %0b", state_name(poc[0].state),
            ends, poc[0].tb_run, poc[0].tx_allowed));
    end
    $display("[%0t] passive node with a recovery of 0: %s after %0d silent cycle ends", $time,
             state_name(poc[0].state), ends);
  endtask

  // HALT waits for the cycle end, FREEZE does not
  task automatic test_halt_freeze();
    longint at;
    goto_state(POC_NORMAL_ACTIVE);
    repeat ($urandom % cycle_clocks(0)) tick();
    command_ok(0, CMD_HALT);
    at = -1;
    while (poc[0].state == POC_NORMAL_ACTIVE) begin
      if (tb[0].cycle_end) at = now;
      tick();
    end
    check(at >= 0 && now == at + 1 && poc[0].state == POC_HALT, $sformatf(
          "HALT at %0d, cycle end at %0d", now, at));
    check(!poc[0].tb_run && !poc[0].tx_allowed, "halted node is silent");

    goto_state(POC_NORMAL_ACTIVE);
    repeat ($urandom % cycle_clocks(0)) tick();
    cmd_valid[0] = 1'b1;
    cmd[0] = CMD_FREEZE;
    tick();
    cmd_valid[0] = 1'b0;
    tick();
    check(poc[0].state == POC_HALT && !poc[0].tb_run, "FREEZE halts in the next clock");

    // HALT while not running acts at once
    goto_state(POC_STARTUP);
    cmd_valid[0] = 1'b1;
    cmd[0] = CMD_HALT;
    tick();
    cmd_valid[0] = 1'b0;
    tick();
    check(poc[0].state == POC_HALT, "HALT at once when not running");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cluster";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate=%d", rate_sel)) rate_sel = 0;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    bit_clocks = 8 * clocks_per_ut(stg_rate_e'(rate_sel));
    now = 0;
    for (int n = 0; n < Nodes; n++) cfg[n] = cluster_cfg(n + 1, 1'b0, 0);
    $display("tb_poc: test %s, seed %0d, rate %0d", test_name, seed, rate_sel);
    reset_all();

    case (test_name)
      "cmd_table": test_cmd_table();
      "cfg_check": test_cfg_check();
      "init_busy": test_init_busy();
      "wakeup": test_wakeup();
      "listen_timeout": test_listen_timeout();
      "listen_restart": test_listen_restart();
      "stuck_channel": test_stuck_channel();
      "abort_startup_frame": test_collision(0);
      "abort_cas": test_collision(1);
      "abort_bad_frame": test_collision(2);
      "no_abort": test_collision(3);
      "integration": test_integration(1'b0);
      "integration_fail": test_integration(1'b1);
      "integration_negative": test_integration_negative();
      "candidate_drop": test_candidate_drop();
      "candidate_timing": test_candidate_timing();
      "steady_third": test_steady_senders(0);
      "steady_third_late": test_steady_senders(1);
      "steady_swap": test_steady_senders(2);
      "steady_swap_last": test_steady_senders(3);
      "steady_outside": test_steady_senders(4);
      "pair_timing": test_pair_timing();
      "cluster": test_cluster(1'b0, 1'b0, 1'b0);
      "cluster_collide": test_cluster(1'b1, 1'b0, 1'b0);
      "cluster_three": test_cluster(1'b0, 1'b1, 1'b0);
      "cluster_late_joiner": test_cluster(1'b0, 1'b0, 1'b1);
      "join_fail": test_join_fail();
      "join_misfit": test_join_misfit(2);
      "join_misfit_tie": test_join_misfit(1);
      "corr_fail": test_corr_fail();
      "active_recovery": test_active_recovery();
      "recovery_coldstart": test_recovery_coldstart();
      "passive_no_recovery": test_passive_no_recovery();
      "halt_freeze": test_halt_freeze();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("summary: %0d checks, %0d errors", n_checks, n_errors);
    if (n_checks == 0) fail("no check ran");
    if (n_errors != 0) begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
