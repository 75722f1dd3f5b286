// Cluster of up to eight nodes: roles, schedule and faults

typedef enum int {
  RolePlain,
  RoleSync,
  RoleColdstart
} role_e;

typedef enum int {
  CrashReset,
  CrashClock
} crash_e;

role_e role[MaxNodes];
realtime run_delay_ns[MaxNodes];

// Give every node its role from a string of c (coldstart), s (sync) and p (plain)
function automatic void set_roles(string roles);
  for (int n = 0; n < MaxNodes; n++) begin
    role[n] = RolePlain;
    crash_at[n] = -1;
    run_delay_ns[n] = 0;
  end
  for (int n = 0; n < nodes && n < roles.len(); n++) begin
    case (roles[n])
      "c": role[n] = RoleColdstart;
      "s": role[n] = RoleSync;
      default: role[n] = RolePlain;
    endcase
  end
endfunction

function automatic string role_name(int n);
  case (role[n])
    RoleColdstart: return "coldstart";
    RoleSync: return "sync";
    default: return "plain";
  endcase
endfunction

// Spread the clk_i oscillators evenly across +-ppm in a shuffled order, bg_clk_i at random
task automatic spread_oscillators(int ppm, int jitter);
  int order[$];
  for (int n = 0; n < nodes; n++) order.push_back(n);
  for (int i = nodes - 1; i > 0; i--) begin
    int j;
    int t;
    j = random_below(i + 1);
    t = order[i];
    order[i] = order[j];
    order[j] = t;
  end
  for (int i = 0; i < nodes; i++) begin
    int n;
    n = order[i];
    clk_ppb[n] = -ppm * 1000 + (2 * ppm * 1000 / (nodes - 1)) * i;
    bg_ppb[n] = random_below(2 * ppm * 1000 + 1) - ppm * 1000;
    jitter_ps[n] = jitter;
  end
endtask

// Static schedule of one slot per node (node n owns slot n+1) plus spare slots to fill the
// cycle. Every node sends two buffer classes (even and odd cycles) and, with receive_all,
// receives the slot of every other node; otherwise only its neighbour's.
task automatic setup_cluster(int payload_words, int cycle_mt, int action_point, bit receive_all);
  int slot_len;
  int slots;
  int nit;
  slot_len = 2 * action_point + frame_mt(payload_words, 1'b1, 5, rate);
  slots = nodes;
  while ((slots + 1) * slot_len + 12 <= cycle_mt) slots++;
  nit = cycle_mt - slots * slot_len;
  if (nit < 4) fail_now($sformatf("a cycle of %0d MT cannot hold %0d slots of %0d MT", cycle_mt,
                                  slots, slot_len));
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, payload_words, slots, 0);
    c.action_point = action_point;
    c.slot_len = slot_len;
    c.nit_len = nit;
    c.cycle_len = cycle_mt;
    c.coldstart = role[n] == RoleColdstart;
    c.sync_node = role[n] != RolePlain;

    // The negative offset needs twice its size in NIT microticks, of a NIT that a rate
    // correction at its limit has shortened (rule 3)
    c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
    c.offset_limit = rule3_offset_limit(c);
    if (c.offset_limit > 4 * ut_per_mt(rate)) c.offset_limit = 4 * ut_per_mt(rate);
    c.listen_timeout = c.cycle_len * 11 / 10;
    c.noise_timeout = c.cycle_len * 2;
    node_cfg[n] = c;
    model.add_node(c);
  end
  for (int n = 0; n < nodes; n++) begin
    for (int k = 0; k < 2; k++) begin
      buffer_t b;
      b = make_buffer(k, 1'b1, n + 1, k, 1, 1'b1, 1'b1, payload_words);
      model.add_buffer(n, b);
    end
    for (int m = 0; m < nodes; m++) begin
      if (m == n || (!receive_all && m != (n + 1) % nodes)) continue;
      for (int k = 0; k < 2; k++) begin
        buffer_t b;
        b = make_buffer(8 + 2 * m + k, 1'b0, m + 1, k, 1, 1'b1, 1'b1, payload_words);
        model.add_buffer(n, b);
      end
    end
  end
  $display("cluster: %0d nodes, %0d slots of %0d MT, NIT %0d MT, cycle %0d MT, action point %0d MT",
           nodes, slots, slot_len, nit, cycle_mt, action_point);
  for (int n = 0; n < nodes; n++)
    $display(
        "node %0d: %s, key slot %0d, clk_i %0d ppm, bg_clk_i %0d ppm, delay compensation %0d uT%s",
        n, role_name(n), node_cfg[n].key_slot, clk_ppb[n] / 1000, bg_ppb[n] / 1000,
        node_cfg[n].delay_comp_a, faulty[n] ? string'(", faulty") : string'(""));
endtask

// Configure a node and load its buffers, without the run command
task automatic configure_node(int n);
  bit ok;
  $display("%t node %0d: configure", $realtime, n);
  host[n].reset_signals();
  prepare_guardian(n);
  host[n].configure(node_cfg[n], errors);
  foreach (model.buffers[n][i]) begin
    buffer_t b;
    b = model.buffers[n][i];
    if (b.transmit) begin
      write_tx(n, b, 1'b1, 1'b1, ok);
    end else begin
      logic [31:0] none[$];
      host[n].input_transfer(b, none, 1'b1, 1'b0, 1'b0, ok);
      if (ok) host[n].wait_not_busy(RegIbfStatus, 200, ok);
      if (!ok) error($sformatf("node %0d: configuration of buffer %0d failed", n, b.number));
    end
  end
  if (!quick_bring_up) read_back_buffers(n);
endtask

// Take a configured node to READY and allow the coldstart where its role says so
task automatic ready_node(int n);
  poc_state_e state;
  bit running;
  host[n].poc_command(CmdReady);
  host[n].poc_state(state, running);
  if (state != PocReady) begin
    logic [31:0] flags;
    host[n].read_ok(RegErrorFlags, flags);
    fail_now($sformatf(
             "node %0d: POC state %0d after READY, expected READY (error flags %08h)",
             n,
             state,
             flags
             ));
  end
  if (node_cfg[n].coldstart) host[n].poc_command(CmdAllowColdstart);
  wait_guardian_rate(n);
endtask

task automatic run_node(int n);
  host[n].poc_command(CmdRun);
  run_issued[n] = 1'b1;
  $display("%t node %0d: running the startup", $realtime, n);
endtask

// Power up, configure every node and make it ready, then issue RUN to all together, each after
// its own run delay
task automatic start_nodes(bit write, bit read);
  realtime configured;
  power_up();
  for (int n = 0; n < nodes; n++) begin
    service_write[n] = write;
    service_read[n]  = read;
  end
  // Keep each wait to the processes of its own step, not the faults a test has forked
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          configure_node(node);
        join_none
      end
      wait fork;
    end
  join
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          ready_node(node);
        join_none
      end
      wait fork;
    end
  join
  configured = $realtime;
  $display("%t all nodes configured, %0.3f ms after the reset release", $realtime,
           (configured - reset_release) / 1.0e6);
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          begin
            if (run_delay_ns[node] > 0) #(run_delay_ns[node]);
            if (!crashed[node]) run_node(node);
          end
        join_none
      end
      wait fork;
    end
  join
  start_services();
endtask

// Crash a node: hold its reset, or stop both of its clocks. A stopped clock freezes the engine
// outputs, so the driver is released as well, as the guardian will do for a stuck enable.
task automatic crash_node(int n, crash_e how);
  crashed[n] = 1'b1;
  faulty[n] = 1'b1;
  crash_at[n] = $realtime;
  for (int ch = 0; ch < 2; ch++) begin
    dont_care_from[ch].push_back($realtime - real'(cycle_ns(0)));
    dont_care_to[ch].push_back($realtime + 2.0 * real'(cycle_ns(0)));
  end
  model.normal[n] = 1'b0;
  tx_block[n] = 1'b1;
  if (how == CrashReset) begin
    rst_n[n] = 1'b0;
    bg_rst_n[n] = 1'b0;
  end else begin
    clk_hold[n] = 1'b1;
    bg_clk_hold[n] = 1'b1;
  end
  $display("%t node %0d: crashed (%s)", $realtime, n,
           how == CrashReset ? string'("reset held") : string'("clocks stopped"));
endtask

// Make a node's frames reach some receivers early and others late on both channels
function automatic void set_two_faced(int n, int skew_ps, int base_ps);
  faulty[n] = 1'b1;
  for (int ch = 0; ch < 2; ch++) begin
    star_delay_ps[ch] = base_ps;
    star_skew_input[ch] = n;
    for (int r = 0; r < MaxNodes; r++) star_skew_ps[ch][r] = (r % 2 == 0) ? -skew_ps : skew_ps;
    star_skew_ps[ch][n] = 0;
  end
endfunction

// Drive random bits from a node's pads for a while, as a babbling engine does
task automatic babble_node(int n, bit [1:0] channels, realtime length_ns);
  realtime end_ns;
  real bit_time;
  bit_time = bit_ns(rate);
  end_ns = $realtime + length_ns;
  inject_from[0].push_back($realtime);
  inject_to[0].push_back(end_ns + 2.0 * bit_time);
  inject_from[1].push_back($realtime);
  inject_to[1].push_back(end_ns + 2.0 * bit_time);
  babble_txd[n] = 2'b11;
  babble[n] = 1'b1;
  while ($realtime < end_ns) begin
    logic [1:0] value;
    value = 2'(random_below(4));
    babble_txd[n] = (value & channels) | ~channels;
    #(bit_time * real'(1 + random_below(4)));
  end
  babble[n] = 1'b0;
  babble_txd[n] = 2'b11;
endtask

// Toggle a star output at random for a while, as a noise burst does
task automatic noise_burst(int ch, realtime at_ns, realtime length_ns);
  inject_from[ch].push_back(at_ns);
  inject_to[ch].push_back(at_ns + length_ns);
  fork
    begin
      if (at_ns > $realtime) #(at_ns - $realtime);
      while ($realtime < at_ns + length_ns) begin
        star_force[ch] = random_below(2) ? 2'd3 : 2'd0;
        #(real'(10 + random_below(150)));
      end
      star_force[ch] = 2'd0;
    end
  join_none
endtask

// Hold a channel low from now on, or for a given time
task automatic stick_channel(int ch, realtime at_ns, realtime length_ns);
  force_star(ch, 2'd1, at_ns, length_ns);
  stuck_from[ch].push_back(at_ns);
  stuck_to[ch].push_back(at_ns + length_ns);
  dont_care_from[ch].push_back(at_ns - 20_000.0);
  dont_care_to[ch].push_back(at_ns + 20_000.0);
  dont_care_from[ch].push_back(at_ns + length_ns - 20_000.0);
  dont_care_to[ch].push_back(at_ns + length_ns + 20_000.0);
endtask

// Wait end_ns every node that is not faulty reports normal operation
task automatic wait_live_normal(realtime max_ns, output realtime all_at);
  realtime start;
  start = $realtime;
  forever begin
    bit all;
    all = 1'b1;
    all_at = 0;
    for (int n = 0; n < nodes; n++) begin
      if (faulty[n]) continue;
      if (normal_since[n] < 0) all = 1'b0;
      else if (normal_since[n] > all_at) all_at = normal_since[n];
    end
    if (all) break;
    if ($realtime - start > max_ns) begin
      string states;
      states = "";
      for (int n = 0; n < nodes; n++) begin
        logic [31:0] poc;
        if (faulty[n]) continue;
        host[n].read_ok(RegPocStatus, poc);
        states = {states, $sformatf(" node %0d POC_STATUS %08h;", n, poc)};
      end
      dump_wire(0, 30);
      fail_now($sformatf("no normal operation within %0.2f ms:%s", max_ns / 1.0e6, states));
    end
    #(real'(poll_ns));
  end
  $display("%t every live node in normal operation, the last %0.3f ms after the reset release",
           $realtime, (all_at - reset_release) / 1.0e6);
endtask
