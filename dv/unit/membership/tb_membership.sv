// Membership unit testbench

`timescale 1ns / 1ps

module tb_membership;
  import stg_pkg::*;

  localparam int unsigned WatchdogClocks = 20_000_000;
  localparam int unsigned CycleEndDelay = 32;
  // Clocks after the expected point in which an output may appear, a stop has no
  // stated latency
  localparam int unsigned Slack = 0;
  localparam int unsigned StopSlack = 4;
  localparam int unsigned MaxSlots = 16;

  typedef logic [63:0] vec_t;

  // One expected cycle end or schedule stop
  typedef struct {
    longint due;
    int     slack;
    bit     is_stop;
    bit     optional;
    vec_t   members;
    bit     changed;
    bit     minority_irq;
    bit     tested;
    bit     minority;
    int     cycle_no;
  } expect_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint clocks = 0;

  always #6.25ns clk = !clk;
  always @(posedge clk) clocks <= clocks + 1;

  // Test controls
  int unsigned seed = 1;
  int unsigned cycles = 400;
  string test_name = "random";
  int unsigned errors = 0;
  bit verbose = 0;
  int unsigned seen[string];

  // DUT ports
  stg_cfg_t cfg;
  stg_member_slot_t [NumNodes-1:0] member_slots;
  stg_tb_t tb;
  stg_poc_ctrl_t poc;
  stg_frame_evt_t frame_evt;
  vec_t tx_vector;
  logic mem_flag;
  logic minority;
  logic majority;
  stg_mem_status_t status;

  stg_membership u_dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .cfg_i        (cfg),
      .member_slots_i(member_slots),
      .tb_i         (tb),
      .poc_i        (poc),
      .frame_evt_i  (frame_evt),
      .tx_vector_o  (tx_vector),
      .mem_flag_o   (mem_flag),
      .minority_o   (minority),
      .majority_o   (majority),
      .status_o     (status)
  );

  // Reference model of the membership rules
  vec_t   m_rx;
  vec_t   m_voted;
  vec_t   m_vote_vec[64];
  vec_t   m_members;
  vec_t   m_prev_members;
  vec_t   m_prev_voted;
  vec_t   m_established;
  vec_t   m_tx_vector;
  int     m_normal_cycles;
  bit     m_full;
  bit     m_running;
  expect_t pending[$];
  int     cycle_no = 0;

  // Cluster and stimulus state
  int     own_id;
  int     slot_owner[MaxSlots + 1];
  int     slots;
  int     slot_len;
  int     nit_len;
  int     dyn_len;
  vec_t   cluster;
  vec_t   alive;
  vec_t   sent_last;
  bit     deaf;
  bit     stop_req;
  longint stop_at;
  bit     to_passive;

  // Directed scenario state
  bit     clean = 0;
  vec_t   own_hears;
  vec_t   hears[64];
  vec_t   heard_by[64];
  vec_t   established;
  vec_t   sent_now;
  vec_t   members_at[int];
  int     passive_at = -1;

  // Report an error and count it
  function automatic void fail(input string msg);
    $display("ERROR clock %0d: %s", clocks, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic int popcount(input vec_t v);
    int c = 0;
    for (int i = 0; i < 64; i++) c += int'(v[i]);
    return c;
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit is_normal(input stg_poc_state_e s);
    return s == POC_NORMAL_ACTIVE || s == POC_NORMAL_PASSIVE;
  endfunction

  // Clear the model as at a schedule stop or reset
  function automatic void model_clear();
    m_rx = '0;
    m_voted = '0;
    m_members = '0;
    m_prev_members = '0;
    m_tx_vector = '0;
    m_prev_voted = '0;
    m_established = '0;
    m_normal_cycles = 0;
    m_full = 0;
    m_running = 0;
  endfunction

  // Count one frame event
  function automatic void model_event(input stg_frame_evt_t e);
    int id = int'(e.header.node_id);
    if (verbose && e.valid) begin
      $display("clock %0d: event node %0d sched %0d ch %0d vector %0d %h", clocks, id, e.scheduled,
               e.channel, e.header.membership, e.vector);
    end
    if (!e.valid || !e.scheduled || !m_running) return;
    if (member_slots[id].checked && int'(member_slots[id].slot) != int'(e.header.slot_id)) begin
      seen["foreign ID refused"]++;
      return;
    end
    if (slot_owner[int'(e.header.slot_id)] != id) seen["foreign ID counted unchecked"]++;
    m_rx[id] = 1'b1;
    if (e.header.membership) begin
      if (m_voted[id]) begin
        seen["second vote ignored"]++;
      end else begin
        m_voted[id] = 1'b1;
        m_vote_vec[id] = e.vector;
      end
    end
  endfunction

  // Resolve M and run the clique test at the cycle end
  function automatic expect_t model_cycle_end(input stg_poc_state_e state);
    expect_t x;
    vec_t resolved = '0;
    int accepted = 1;
    int rejected = 0;
    for (int i = 0; i < 64; i++) begin
      int yes = 0;
      int no = 0;
      for (int j = 0; j < 64; j++) begin
        if (j == i || !m_voted[j]) continue;
        if (m_vote_vec[j][i]) yes++;
        else no++;
      end
      resolved[i] = yes >= 2 && yes > no;
      if (yes == no && yes > 0) seen["tie left out"]++;
      if (yes == 1 && no == 0) seen["single vote left out"]++;
    end
    if (!m_full) begin
      resolved = '0;
      seen["partial cycle"]++;
    end
    x = '{default: 0};
    x.cycle_no = cycle_no;
    x.tested = m_full && is_normal(state);
    if (x.tested) begin
      int other_voters = 0;
      bit voters_reject;
      for (int j = 0; j < 64; j++) begin
        if (j == own_id) continue;
        if (m_prev_voted[j]) other_voters++;
      end
      voters_reject = other_voters >= 2;
      for (int j = 0; j < 64; j++) begin
        if (j != own_id && !(m_prev_members[j] || m_prev_voted[j]) && m_rx[j] && m_voted[j]) begin
          accepted++;
          seen["new voter accepted"]++;
        end
        if (j == own_id || !(m_prev_members[j] || m_prev_voted[j])) continue;
        if (m_rx[j]) begin
          accepted++;
          if (!m_prev_members[j]) seen["voter outside M accepted"]++;
        end else if (m_prev_members[j] || voters_reject) begin
          rejected++;
          if (!m_prev_members[j]) seen["voter outside M rejected"]++;
        end else if (m_established[j]) begin
          rejected++;
          seen["lone voter once in M rejected"]++;
        end else begin
          seen["voter outside M kept"]++;
        end
      end
      x.minority = accepted <= rejected;
      if (x.minority) seen[state == POC_NORMAL_ACTIVE ? "minority active" : "minority passive"]++;
      else seen["majority"]++;
      if (accepted == rejected) seen["clique tie"]++;
    end
    x.minority_irq = x.tested && x.minority && state == POC_NORMAL_ACTIVE;
    x.members = resolved;
    x.changed = resolved != m_members;
    if (x.changed) seen["members changed"]++;
    if (resolved[63] || resolved[0]) seen["edge node member"]++;
    if (popcount(resolved) > 32) seen["large membership"]++;
    m_prev_members = resolved;
    m_members = resolved;
    m_established |= resolved;
    m_tx_vector = m_rx;
    m_prev_voted = m_voted;
    m_rx = '0;
    m_voted = '0;
    m_full = 1;
    return x;
  endfunction

  // Expected outputs at a schedule stop
  function automatic expect_t model_stop();
    expect_t x = '{default: 0};
    x.is_stop = 1;
    x.members = '0;
    x.changed = m_members != '0;
    x.optional = !x.changed;
    x.cycle_no = cycle_no;
    model_clear();
    return x;
  endfunction

  // Compare one update against the oldest expectation
  task automatic check_update();
    expect_t x;
    if (pending.size() == 0) begin
      fail($sformatf("unexpected status update, members %h", status.members));
      return;
    end
    x = pending.pop_front();
    if (clocks < x.due || clocks > x.due + x.slack) begin
      fail($sformatf("update at clock %0d, expected %0d to %0d (cycle %0d%s)", clocks, x.due,
                     x.due + x.slack, x.cycle_no, x.is_stop ? ", stop" : ""));
    end else begin
      seen[$sformatf("update %0d clocks late", clocks - x.due)]++;
    end
    if (status.members != x.members) begin
      fail($sformatf("cycle %0d members %h, expected %h", x.cycle_no, status.members, x.members));
    end
    members_at[x.cycle_no] = status.members;
    if (status.changed != x.changed) begin
      fail($sformatf("cycle %0d changed %0d, expected %0d", x.cycle_no, status.changed, x.changed));
    end
    if (status.minority != x.minority_irq) begin
      fail($sformatf("cycle %0d status minority %0d, expected %0d", x.cycle_no, status.minority,
                     x.minority_irq));
    end
    if (minority != (x.tested && x.minority) || majority != (x.tested && !x.minority)) begin
      fail($sformatf("cycle %0d minority %0d majority %0d, expected test %0d minority %0d",
                     x.cycle_no, minority, majority, x.tested, x.minority));
    end
    if (x.is_stop) seen["stop update"]++;
  endtask

  // Output monitor, sampled before each rising edge
  vec_t shown = '0;
  always @(negedge clk) begin
    if (!rst_n) begin
      shown <= '0;
    end else begin
      if (status.update) begin
        if (verbose) begin
          $display("clock %0d: update members %h changed %0d minority %0d/%0d majority %0d, state %s",
                   clocks, status.members, status.changed, status.minority, minority, majority,
                   poc.state.name());
        end
        check_update();
        shown <= status.members;
      end else begin
        if (status.members != shown) fail("members changed without an update");
        if (minority || majority) fail("clique result without an update");
      end
      while (pending.size() > 0 && clocks > pending[0].due + pending[0].slack) begin
        if (pending[0].optional) begin
          seen["stop without update"]++;
          void'(pending.pop_front());
          continue;
        end
        fail($sformatf("no update for cycle %0d%s", pending[0].cycle_no,
                       pending[0].is_stop ? " stop" : ""));
        void'(pending.pop_front());
      end
      if (minority && poc.state == POC_NORMAL_ACTIVE) to_passive = 1'b1;
    end
  end

  // Watchdog
  initial begin
    #(WatchdogClocks * 12.5ns);
    $display("TEST FAILED: watchdog after %0d clocks", WatchdogClocks);
    $fatal(1);
  end

  // Drive one clock of time base strobes and one frame event
  task automatic tick(input stg_frame_evt_t e);
    frame_evt = e;
    model_event(e);
    @(negedge clk);
    tb.cycle_start = 1'b0;
    tb.slot_start = 1'b0;
    tb.slot_end = 1'b0;
    tb.static_end = 1'b0;
    tb.nit_start = 1'b0;
    tb.cycle_end = 1'b0;
    tb.action_point = 1'b0;
    frame_evt = '0;
    if (to_passive) begin
      poc.state = POC_NORMAL_PASSIVE;
      to_passive = 1'b0;
      if (passive_at < 0) passive_at = cycle_no;
      seen["passive on minority"]++;
    end
  endtask

  task automatic idle();
    tick('0);
  endtask

  // Check the vector and flag for frames of the running cycle
  task automatic check_tx(input int slot);
    bit flag = m_normal_cycles >= 2;
    if (mem_flag != flag) fail($sformatf("slot %0d membership flag %0d, expected %0d", slot,
                                         mem_flag, flag));
    if (tx_vector != m_tx_vector) fail($sformatf("slot %0d vector %h, expected %h", slot,
                                                 tx_vector, m_tx_vector));
    if (flag) seen["flag sent"]++;
  endtask

  // Build the frame event of one sender in one slot
  function automatic stg_frame_evt_t make_event(input int id, input int slot, input bit channel,
                                                input vec_t vector, input bit with_vector);
    stg_frame_evt_t e = '0;
    e.valid = 1'b1;
    e.channel = channel;
    e.scheduled = clean || chance(92);
    e.own = id == own_id;
    e.header.slot_id = SlotW'(slot);
    e.header.cycle = CycleW'(tb.cycle);
    e.header.node_id = NodeW'(id);
    e.header.membership = with_vector;
    e.vector = with_vector ? vector : '0;
    if (!e.scheduled) seen["unscheduled event"]++;
    return e;
  endfunction

  // Pick a node of the cluster
  function automatic int pick_member();
    int id;
    do id = $urandom % 64; while (!cluster[id]);
    return id;
  endfunction

  // Fill the membership slot table. Every node of the cluster is checked in its own slot, and
  // every other ID is either checked in no slot, checked in a random slot or left unchecked.
  function automatic void fill_member_slots(input bit checked);
    member_slots = '0;
    if (!checked) begin
      seen["table unchecked"]++;
      return;
    end
    seen["table checked"]++;
    for (int id = 0; id < 64; id++) begin
      if (cluster[id]) continue;
      if (chance(60)) begin
        member_slots[id].checked = 1'b1;
      end else if (chance(50)) begin
        member_slots[id].checked = 1'b1;
        member_slots[id].slot = StaticSlotW'(1 + $urandom % slots);
      end
    end
    for (int s = 1; s <= slots; s++) begin
      if (slot_owner[s] >= 0) begin
        member_slots[slot_owner[s]].checked = 1'b1;
        member_slots[slot_owner[s]].slot = StaticSlotW'(s);
      end
    end
  endfunction

  // Vector a sender puts in its frames this cycle
  function automatic vec_t sender_vector(input int id);
    vec_t v = sent_last;
    if (chance(25)) begin
      for (int k = 0; k < 1 + $urandom % 3; k++) v[$urandom % 64] ^= 1'b1;
      seen["faulty vector"]++;
    end
    if (chance(5)) v = {$urandom, $urandom};
    v[id] = chance(90) ? 1'b1 : v[id];
    return v;
  endfunction

  // One static slot with its frame events
  task automatic static_slot(input int slot, input int late_events);
    stg_frame_evt_t plan[$];
    int at[$];
    int next;
    bit adjacent = 0;
    int id = slot_owner[slot];
    tb.slot = StaticSlotW'(slot);
    tb.slot_start = 1'b1;
    tb.segment = SEG_STATIC;

    // Plan the events of the slot owner and of stray senders
    if (clean) begin
      if (id >= 0 && alive[id] && !(id == own_id && poc.state != POC_NORMAL_ACTIVE)) begin
        bit with_vector = id == own_id ? m_normal_cycles >= 2 : established[id];
        vec_t v = id == own_id ? m_tx_vector : heard_by[id];
        int pattern = $urandom % 3;
        sent_now[id] = 1'b1;
        if (id == own_id || own_hears[id]) begin
          if (pattern != 1) plan.push_back(make_event(id, slot, 1'b0, v, with_vector));
          if (pattern != 0) plan.push_back(make_event(id, slot, 1'b1, v, with_vector));
        end
      end
    end else if (id >= 0 && alive[id] && !(id == own_id && poc.state != POC_NORMAL_ACTIVE)) begin
      bit with_vector = chance(85);
      vec_t v = sender_vector(id);
      int pattern = $urandom % 4;
      if (!deaf || chance(20)) begin
        if (pattern != 1) plan.push_back(make_event(id, slot, 1'b0, v, with_vector));
        if (pattern != 0) begin
          vec_t vb = v;
          if (chance(10)) begin
            vb = {$urandom, $urandom};
            seen["channels differ"]++;
          end
          plan.push_back(make_event(id, slot, 1'b1, vb, with_vector));
        end
        adjacent = pattern >= 2 && chance(30);
      end
    end
    if (!clean && chance(4)) begin
      int other = chance(50) ? pick_member() : $urandom % 64;
      plan.push_back(make_event(other, slot, 1'b0, {$urandom, $urandom}, chance(70)));
      seen["stray sender"]++;
    end

    // Place the events on distinct clocks inside the slot, the last one past
    // the slot end when the NIT follows at once
    for (int k = 0; k < plan.size(); k++) at.push_back(2 + $urandom % (slot_len - 4));
    at.sort();

    // Put the A and B frames of the owner on adjacent clocks, as frame processing passes two
    // frames that end on one clock, A first, and let B carry another vector
    if (adjacent && plan.size() >= 2) begin
      at[1] = at[0] + 1;
      plan[1].vector = {$urandom, $urandom};
      if (plan[0].scheduled && plan[1].scheduled && plan[0].header.membership) begin
        seen["A and B on adjacent clocks"]++;
      end
    end
    for (int k = 1; k < at.size(); k++) if (at[k] <= at[k-1]) at[k] = at[k-1] + 1;
    if (late_events > 0 && at.size() > 0) begin
      at[at.size()-1] = slot_len + late_events - 1;
      seen["late event of last slot"]++;
    end

    next = 0;
    for (int t = 0; t < slot_len + late_events; t++) begin
      if (t == 1) check_tx(slot);
      if (t == slot_len - 1) begin
        tb.slot_end = 1'b1;
        if (slot == slots) tb.static_end = 1'b1;
      end
      if (t == slot_len) begin
        tb.segment = SEG_NIT;
        tb.nit_start = 1'b1;
      end
      if (next < at.size() && at[next] == t) begin
        tick(plan[next]);
        next++;
      end else begin
        idle();
      end
    end
  endtask

  // Stop the schedule as the POC does on an abort, recovery or halt, or in
  // the reset test by a reset in mid-traffic
  task automatic stop_schedule();
    if (test_name == "reset" && chance(70)) begin
      reset_pulse();
      stop_req = 0;
      return;
    end
    tb.running = 1'b0;
    poc.tb_run = 1'b0;
    poc.state = chance(50) ? POC_STARTUP : POC_HALT;
    pending.push_back(model_stop());
    pending[pending.size()-1].due = clocks + 1;
    pending[pending.size()-1].slack = StopSlack;
    stop_req = 0;
    idle();
    repeat (10) idle();
  endtask

  // One cycle. Returns 0 when the schedule stopped in it.
  task automatic run_cycle(input bit full, input int first_slot, output bit running);
    bit late_nit;
    longint nit_clock;
    int late = 0;
    running = 1;
    cycle_no++;
    if (full) begin
      tb.cycle_start = 1'b1;
      if (is_normal(poc.state) && m_normal_cycles < 2) m_normal_cycles++;
    end
    deaf = !clean && chance(8);
    if (deaf) seen["deaf cycle"]++;

    // Static segment
    late_nit = dyn_len == 0 && chance(30);
    for (int s = first_slot; s <= slots; s++) begin
      if (stop_req && clocks >= stop_at) begin
        stop_schedule();
        running = 0;
        return;
      end
      late = (s == slots && late_nit) ? 1 + $urandom % 4 : 0;
      static_slot(s, late);
    end
    sent_last = alive & cluster;

    // Form the vectors that the other nodes send next cycle
    if (clean) begin
      for (int id = 0; id < 64; id++) heard_by[id] = hears[id] & sent_now;
      sent_now = '0;
    end

    // Dynamic segment without counted frames
    if (dyn_len > 0) begin
      tb.segment = SEG_DYNAMIC;
      for (int t = 0; t < dyn_len; t++) begin
        if (t == 3 && chance(30)) begin
          stg_frame_evt_t e = make_event(slot_owner[1] >= 0 ? slot_owner[1] : 0, slots + 1, 1'b0,
                                         {$urandom, $urandom}, 1'b1);
          e.scheduled = 1'b0;
          tick(e);
          seen["dynamic event"]++;
        end else begin
          idle();
        end
      end
    end

    // NIT with the membership cycle end
    if (!(late > 0)) begin
      tb.segment = SEG_NIT;
      tb.nit_start = 1'b1;
      nit_clock = clocks + 1;
      if (poc.state == POC_STARTUP && chance(40)) poc.state = POC_NORMAL_ACTIVE;
      idle();
    end else begin
      nit_clock = clocks - late + 1;
      if (poc.state == POC_STARTUP && chance(40)) poc.state = POC_NORMAL_ACTIVE;
    end
    while (clocks + 1 < nit_clock + CycleEndDelay - 1) idle();
    if (stop_req && clocks >= stop_at) begin
      seen["stop before cycle end"]++;
      stop_schedule();
      running = 0;
      return;
    end

    // Cycle end, the expectation is formed from the state at that clock
    begin
      expect_t x = model_cycle_end(poc.state);
      x.due = nit_clock + CycleEndDelay;
      x.slack = Slack;
      pending.push_back(x);
    end
    while (clocks + 1 < nit_clock + nit_len - 1) idle();
    tb.cycle_end = 1'b1;
    idle();

    // Return to active as a POC might, after the update
    if (!clean && poc.state == POC_NORMAL_PASSIVE && tb.cycle % 2 == 1 && chance(50)) begin
      poc.state = POC_NORMAL_ACTIVE;
      seen["return to active"]++;
    end
    tb.cycle = tb.cycle + 1;
  endtask

  // Pick a cluster of node IDs and a slot for each
  task automatic new_cluster();
    int members;
    slots = 3 + $urandom % (MaxSlots - 2);
    slot_len = 24 + $urandom % 40;
    members = 2 + $urandom % (slots - 1);
    for (int s = 0; s <= MaxSlots; s++) slot_owner[s] = -1;
    cluster = '0;
    own_id = $urandom % 64;
    cfg.node_id = NodeW'(own_id);
    cfg.static_slots = StaticSlotW'(slots);
    cfg.static_slot_len = SlotLenW'(slot_len);
    for (int k = 0; k < members; k++) begin
      int s;
      int id;
      do s = 1 + $urandom % slots; while (slot_owner[s] >= 0);
      if (k == 0) begin
        id = own_id;
      end else begin
        do id = chance(20) ? (chance(50) ? 0 : 63) : $urandom % 64; while (cluster[id]);
      end
      slot_owner[s] = id;
      cluster[id] = 1'b1;
    end
    alive = cluster;
    sent_last = cluster;
    fill_member_slots(chance(60));
    nit_len = CycleEndDelay + 8 + $urandom % 40;
    dyn_len = chance(50) ? 0 : 10 + $urandom % 30;
  endtask

  // One run of the schedule from its start to a stop
  task automatic run_schedule(input int max_cycles);
    bit running;
    bit integrate = test_name == "integrate" || (test_name != "coldstart" && chance(40));
    int first_slot = integrate ? 1 + $urandom % slots : 1;
    new_cluster();
    tb.cycle = integrate ? CycleW'($urandom) : '0;
    poc.state = POC_STARTUP;
    tb.running = 1'b1;
    poc.tb_run = 1'b1;
    m_running = 1;
    m_full = !integrate;
    stop_req = test_name != "coldstart" && test_name != "integrate" && chance(60);
    stop_at = clocks + longint'(1 + $urandom % (max_cycles * (slots * slot_len + nit_len + dyn_len)));
    if (integrate) seen["integration start"]++;
    for (int c = 0; c < max_cycles; c++) begin
      if (chance(3)) begin
        int id = $urandom % 64;
        if (cluster[id] && id != own_id) begin
          alive[id] = !alive[id];
          seen["node crash or restart"]++;
        end
      end
      run_cycle(c > 0 || !integrate, c == 0 ? first_slot : 1, running);
      if (!running) return;
    end
    stop_schedule();
  endtask

  // Run one directed scenario on a formed cluster, exact frames and one fault
  task automatic run_directed(input int lose_first);
    int size;
    int ids[$];
    int first_cycle;
    int fault_cycle;
    int fault_at = 4;
    int run_cycles = 12;
    bit running;
    vec_t formed;
    size = test_name inside {"crash3", "crash3lost"} ? 3 :
        test_name inside {"split4", "first", "split4single"} ? 4 : 5;

    // Place the nodes, every one of them in its own slot
    slots = size;
    slot_len = 24 + $urandom % 40;
    nit_len = CycleEndDelay + 8 + $urandom % 40;
    dyn_len = 0;
    own_id = $urandom % 64;
    cluster = '0;
    cluster[own_id] = 1'b1;
    ids.push_back(own_id);
    while (ids.size() < size) begin
      int id = $urandom % 64;
      if (!cluster[id]) begin
        cluster[id] = 1'b1;
        ids.push_back(id);
      end
    end
    ids.shuffle();
    for (int s = 0; s <= MaxSlots; s++) slot_owner[s] = -1;
    for (int s = 1; s <= size; s++) slot_owner[s] = ids[s-1];
    ids.delete();
    for (int id = 0; id < 64; id++) if (cluster[id] && id != own_id) ids.push_back(id);
    ids.shuffle();
    cfg.node_id = NodeW'(own_id);
    cfg.static_slots = StaticSlotW'(slots);
    cfg.static_slot_len = SlotLenW'(slot_len);
    fill_member_slots(1'b1);

    // Start every node in normal operation, the others already sending vectors, and hold back the
    // two nodes that join5 brings in at the fault
    alive = cluster;
    if (test_name == "join5") begin
      alive[ids[0]] = 1'b0;
      alive[ids[1]] = 1'b0;
    end
    formed = alive;
    own_hears = cluster;
    sent_now = '0;
    for (int id = 0; id < 64; id++) begin
      hears[id] = cluster;
      heard_by[id] = formed;
    end
    established = formed & ~(vec_t'(1) << own_id);
    if (test_name == "first") begin
      established = vec_t'(1) << ids[0];
      if (lose_first != 0) own_hears[ids[0]] = 1'b0;
    end
    tb.cycle = '0;
    poc.state = POC_NORMAL_ACTIVE;
    tb.running = 1'b1;
    poc.tb_run = 1'b1;
    m_running = 1;
    m_full = 1;
    stop_req = 0;
    passive_at = -1;
    first_cycle = cycle_no + 1;
    fault_cycle = first_cycle + fault_at;

    for (int c = 0; c < run_cycles; c++) begin
      // Apply the fault of the scenario
      if (c == fault_at) begin
        case (test_name)
          "crash3", "crash3lost": alive[ids[0]] = 1'b0;
          "split4": begin
            own_hears = (vec_t'(1) << own_id) | (vec_t'(1) << ids[0]);
            hears[own_id] = own_hears;
            hears[ids[0]] = own_hears;
            hears[ids[1]] = (vec_t'(1) << ids[1]) | (vec_t'(1) << ids[2]);
            hears[ids[2]] = hears[ids[1]];
          end
          "deaf5": begin
            own_hears = (vec_t'(1) << own_id) | (vec_t'(1) << ids[0]);
            hears[own_id] = own_hears;
          end
          "lone5": hears[ids[0]] = vec_t'(1) << ids[0];
          "join5": begin
            alive = cluster;
            own_hears = (vec_t'(1) << own_id) | (vec_t'(1) << ids[0]) | (vec_t'(1) << ids[1]);
            hears[own_id] = own_hears;
            hears[ids[0]] = own_hears;
            hears[ids[1]] = own_hears;
            hears[ids[2]] = (vec_t'(1) << ids[2]) | (vec_t'(1) << ids[3]);
            hears[ids[3]] = hears[ids[2]];
          end
          default: ;
        endcase
      end

      // Let the two survivors of crash3lost lose each other once M is empty
      if (test_name == "crash3lost" && c == fault_at + 4) begin
        own_hears = vec_t'(1) << own_id;
        hears[own_id] = own_hears;
        hears[ids[1]] = vec_t'(1) << ids[1];
      end

      // Leave M(c - 1) with node ids[2] alone while three nodes vote, then split two against two.
      // In cycle c - 2 each of the other three misses one of them in a ring, and in cycle c - 1
      // nobody hears ids[2].
      if (test_name == "split4single") begin
        vec_t a = vec_t'(1) << own_id;
        vec_t b = vec_t'(1) << ids[0];
        vec_t d = vec_t'(1) << ids[1];
        vec_t x = vec_t'(1) << ids[2];
        if (c == fault_at - 2) begin
          own_hears = cluster & ~d;
          hears[ids[0]] = cluster & ~a;
          hears[ids[1]] = cluster & ~b;
        end else if (c == fault_at - 1) begin
          own_hears = cluster & ~x;
          hears[ids[0]] = cluster & ~x;
          hears[ids[1]] = cluster & ~x;
        end else if (c == fault_at) begin
          own_hears = a | b;
          hears[ids[0]] = a | b;
          hears[ids[1]] = d | x;
          hears[ids[2]] = d | x;
        end
        hears[own_id] = own_hears;
      end

      // Silence the deaf node of lone5 after its minority
      if (test_name == "lone5" && c == fault_at + 1) alive[ids[0]] = 1'b0;

      // Let every node vote from the second cycle of first
      if (test_name == "first" && c == 1) begin
        established = cluster & ~(vec_t'(1) << own_id);
        own_hears = cluster;
      end
      run_cycle(1, 1, running);
    end
    stop_schedule();

    // Check the outcome that the scenario requires
    if (test_name == "split4single") begin
      if (members_at[fault_cycle - 1] != vec_t'(1) << ids[2]) begin
        fail($sformatf("members %h before the split, expected node %0d alone",
                       members_at[fault_cycle - 1], ids[2]));
      end
    end else if (test_name != "first" && members_at[fault_cycle - 1] != formed) begin
      fail($sformatf("members %h before the fault, expected the formed cluster %h",
                     members_at[fault_cycle - 1], formed));
    end
    case (test_name)
      "crash3", "lone5": begin
        if (passive_at >= 0) begin
          fail($sformatf("%s: node went passive at cycle %0d, fault in cycle %0d", test_name,
                         passive_at, fault_cycle));
        end else begin
          seen["active after the fault"]++;
        end
      end
      "crash3lost": begin
        if (passive_at != fault_cycle + 4) begin
          fail($sformatf("crash3lost: node went passive at cycle %0d, expected %0d", passive_at,
                         fault_cycle + 4));
        end else begin
          seen["passive at the loss"]++;
        end
      end
      "split4", "deaf5", "join5", "split4single": begin
        if (passive_at != fault_cycle) begin
          fail($sformatf("%s: node went passive at cycle %0d, expected %0d", test_name,
                         passive_at, fault_cycle));
        end else begin
          seen["passive at the fault"]++;
        end
      end
      "first": begin
        if (members_at[first_cycle] != '0) begin
          fail($sformatf("first: members %h from a single vector, expected none",
                         members_at[first_cycle]));
        end else begin
          seen[lose_first != 0 ? "first vector lost" : "first vector received"]++;
        end
        if (members_at[first_cycle + 2] != cluster) begin
          fail($sformatf("first: members %h two cycles later, expected %h",
                         members_at[first_cycle + 2], cluster));
        end
      end
      default: fail($sformatf("no directed scenario %s", test_name));
    endcase
  endtask

  // Reset in mid-traffic, then an event in the first clock after it
  task automatic reset_pulse();
    rst_n = 1'b0;
    tb.running = 1'b0;
    poc.tb_run = 1'b0;
    pending.delete();
    model_clear();
    repeat (3) idle();
    rst_n = 1'b1;
    frame_evt = '0;
    @(negedge clk);
    if (status.members != '0 || tx_vector != '0 || mem_flag) fail("outputs not cleared by reset");
    seen["reset"]++;
  endtask

  initial begin
    int runs = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("membership test %s, seed %0d, %0d cycles", test_name, seed, cycles);

    cfg = '0;
    tb = '0;
    tb.utick = 1'b1;
    poc = '0;
    poc.state = POC_CONFIG;
    frame_evt = '0;
    member_slots = '0;
    to_passive = 0;
    model_clear();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    clean = test_name inside {"crash3", "split4", "deaf5", "lone5", "join5", "first",
                              "crash3lost", "split4single"};
    while (clean && cycle_no < int'(cycles)) begin
      runs++;
      run_directed(runs % 2);
      $display("clock %0d: %s run %0d done, %0d errors", clocks, test_name, runs, errors);
    end
    while (!clean && cycle_no < int'(cycles)) begin
      runs++;
      run_schedule(test_name == "random" || test_name == "reset" ? 4 + $urandom % 40 : 200);
      if (runs % 10 == 0) $display("clock %0d: %0d runs, %0d cycles, %0d errors", clocks, runs,
                                   cycle_no, errors);
    end
    repeat (20) idle();
    if (pending.size() != 0) fail($sformatf("%0d updates missing", pending.size()));

    // Require every case that the checks aim at
    foreach (seen[k]) $display("  %-28s %0d", k, seen[k]);
    begin
      string need[$] = '{"partial cycle", "tie left out", "minority active", "minority passive",
                         "majority", "members changed", "second vote ignored", "flag sent",
                         "stop update", "unscheduled event", "late event of last slot",
                         "channels differ", "passive on minority", "integration start",
                         "edge node member", "deaf cycle", "stray sender",
                         "single vote left out", "voter outside M accepted",
                         "foreign ID refused", "foreign ID counted unchecked", "voter outside M rejected",
                         "voter outside M kept", "lone voter once in M rejected",
                         "new voter accepted",
                         "A and B on adjacent clocks"};
      if (test_name == "reset") need.push_back("reset");
      if (clean) begin
        need = '{"majority"};
        if (test_name inside {"crash3", "lone5"}) begin
          need.push_back("active after the fault");
        end
        if (test_name == "crash3lost") begin
          need.push_back("passive at the loss");
          need.push_back("lone voter once in M rejected");
        end
        if (test_name == "crash3") need.push_back("voter outside M accepted");
        if (test_name inside {"split4", "deaf5", "join5", "split4single"}) begin
          need.push_back("passive at the fault");
        end
        if (test_name == "first") need = '{"first vector lost", "first vector received"};
      end
      if (test_name == "coldstart" || test_name == "integrate") begin
        need = '{"majority", "members changed", "flag sent"};
        if (test_name == "integrate") need.push_back("partial cycle");
      end
      foreach (need[k]) if (!seen.exists(need[k])) fail($sformatf("case not exercised: %s", need[k]));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
