-- Stanger-TTCC startup, integration and membership model

const
  -- 0 cold start with a faulty node, 1 formed cluster with a faulty node,
  -- 2 formed cluster in which one node is reset once and restarted
  SCENARIO: 0;
  NODES: 4;
  STATIC: 4;
  CYCLES: 4;
  LISTEN_TIMEOUT: 6;
  ACTIVE_RETURN: 1;
  RECOVERY: 2;
  START_WINDOW: 3;
  FAULTY_FIRST: 0;
  FAULTY_LAST: NODES - 1;
  -- Frames and CAS that the faulty node sends at most, which bounds the check.
  -- A budget of six doubles the states of a cold start run, and without a bound the
  -- coarse guardian below lets the faulty node split the cluster (finding 16).
  FAULT_BUDGET: 5;
  -- Outcomes of a faulty frame at each good receiver: nothing, as sent, and
  -- with an error flag when 3
  OUTCOMES: 2;
  OUTCOME_CODES: OUTCOMES * OUTCOMES * OUTCOMES - 1;
  -- Vectors of the faulty node, one bit per good node
  VECTOR_CODES: 8;
  -- Keep the first even startup frame until its pair arrives, as first written
  KEEP_FIRST_FOREVER: false;
  -- Count the own vector, read back valid, in the resolution
  OWN_VECTOR_VOTES: true;
  -- Yes votes that a node needs to be in M
  QUORUM: 2;
  -- A node that checks or joins fails the cycle when frames from other nodes
  -- that do not fit its schedule outnumber the valid startup frames from
  -- other nodes
  STARTUP_FIT: true;
  -- Fail the cycle already when the two counts are equal
  FIT_EQUAL_FAILS: false;
  -- Cycles of INTEGRATION_CONSISTENCY, 3 as specified
  PLAIN_CHECKS: 3;
  -- A kept startup frame is dropped by a startup frame from another node
  -- that does not fit it: 0 never, 1 when its slot and cycle count do not
  -- lie between the kept frame and its pair, 2 when it is not at the slot
  -- and cycle count that the kept frame gives for its time (specified)
  CANDIDATE_FIT: 2;
  -- Each later INTEGRATION_CONSISTENCY cycle needs startup frames from at
  -- least two of the senders of the first one
  STEADY_SENDERS: true;
  -- Valid startup frames from other nodes that CONSISTENCY_CHECK and JOIN need
  -- in each cycle, 1 as specified
  JOIN_OTHERS: 1;
  -- Proposed: the membership invariant holds among active nodes that sent
  -- their own vector in the cycle
  SENDERS_AGREE: false;
  -- Fault hypothesis: the membership invariant is required only after a cycle
  -- in which at least this many good nodes sent their vector, 3 as specified
  GOOD_VOTERS: 3;
  -- The faulty node may put a vector in its frames in every scenario, with
  -- any set of good nodes. Its own bit is left 0, because nobody votes on
  -- itself and no rule reads it. In the cold start scenario only frames
  -- without the startup flag carry one, and only COLD_VECTORS of them in a
  -- run, to keep each run within its limit.
  FAULTY_VECTORS: true;
  COLD_VECTORS: 1;
  -- Vector codes that the faulty node may send in the cold start, which make
  -- model splits in two halves
  VECTOR_FIRST: 1;
  VECTOR_LAST: VECTOR_CODES;
  -- Check that every good node reaches normal operation. Its proof takes several times the
  -- safety check, so scenario 0 runs it only without a vector of the faulty node and with a
  -- FAULT_BUDGET of 4.
  CHECK_PROGRESS: true;
  -- The clique test also accepts a node heard in cycle c that is outside
  -- M(c - 1) but sent a vector in cycle c - 1, as specified
  VOTERS_ACCEPTED: true;
  -- Such a voter that is not heard in cycle c is also rejected when V(c - 1)
  -- holds at least two other nodes, as specified
  VOTERS_REJECTED: true;
  -- A node heard in cycle c that votes in cycle c is accepted too, as
  -- specified
  NEW_VOTERS_ACCEPTED: true;
  -- A single other voter of c - 1 that is not heard in cycle c is rejected
  -- when it has been in M at a cycle end since the schedule started, as
  -- specified
  ESTABLISHED_REJECTED: true;
  -- Alternative to VOTERS_ACCEPTED, not specified: a node that is not in its
  -- own M(c - 1) runs no clique test
  TEST_IN_M: false;

type
  node_t: 0..NODES - 1;
  pos_t: 0..STATIC;
  cycle_t: 0..CYCLES - 1;
  set_t: array [node_t] of boolean;

  poc_e: enum {
    OFF,
    LISTEN,
    COLDSTART_CAS,
    COLLISION_RES,
    CONSISTENCY_CHECK,
    INTEGRATION_LISTEN,
    INTEGRATION_CHECK,
    JOIN,
    INTEGRATION_CONSISTENCY,
    NORMAL_ACTIVE,
    NORMAL_PASSIVE
  };

  kind_e: enum {M_NONE, M_CAS, M_ERR, M_FRAME};

  msg_t: record
    kind: kind_e;
    sender: node_t;
    slot: 0..STATIC - 1;
    cycle: cycle_t;
    startup: boolean;
    has_vector: boolean;
    vector: set_t;
  end;

  node_s: record
    poc: poc_e;
    running: boolean;
    pos: pos_t;
    cycle: cycle_t;
    timer: 0..LISTEN_TIMEOUT;
    kept: boolean;
    kept_sender: node_t;
    kept_cycle: cycle_t;
    kept_age: 0..STATIC + 1;
    phase: 0..PLAIN_CHECKS - 1;
    steady: set_t;
    seen: set_t;
    misfit: 0..NODES;
    sent_vector: boolean;
    voted: boolean;
    partial: boolean;
    leader: boolean;
    rx: set_t;
    last_rx: set_t;
    members: set_t;
    got_vector: set_t;
    last_voters: set_t;
    established: set_t;
    vectors: array [node_t] of set_t;
    normal_cycles: 0..2;
    even_majority: boolean;
    good_doubles: 0..ACTIVE_RETURN;
    quiet: 0..RECOVERY;
  end;

var
  nodes: array [node_t] of node_s;
  faulty: 0..NODES;
  resets: 0..1;
  bus_idle: 0..2 * LISTEN_TIMEOUT;
  guard_used: boolean;
  guard_blocked: boolean;
  guard_running: boolean;
  guard_pos: pos_t;
  guard_cycles: 0..CYCLES - 1;
  stage: 0..2;
  clock: 0..START_WINDOW;
  fault_msg: msg_t;
  fault_budget: 0..FAULT_BUDGET;
  vector_budget: 0..FAULT_BUDGET;

-- Configuration helpers

function coldstart(n: node_t): boolean;
begin
  return n < NODES - 1;
end;

function good(n: node_t): boolean;
begin
  return n != faulty;
end;

function count(s: set_t): 0..NODES;
var c: 0..NODES;
begin
  c := 0;
  for i: node_t do
    if s[i] then
      c := c + 1;
    end;
  end;
  return c;
end;

-- Idle fields

procedure clear_kept(var n: node_s);
begin
  n.kept := false;
  undefine n.kept_sender;
  undefine n.kept_cycle;
  undefine n.kept_age;
end;

procedure clear_cycle(var n: node_s);
begin
  n.misfit := 0;
  n.sent_vector := false;
  for i: node_t do
    n.seen[i] := false;
    n.rx[i] := false;
    n.got_vector[i] := false;
  end;
  undefine n.vectors;
end;

procedure stop_schedule(var n: node_s; p: poc_e);
begin
  n.poc := p;
  n.running := false;
  n.voted := false;
  undefine n.partial;
  undefine n.pos;
  undefine n.cycle;
  n.timer := 0;
  if p != LISTEN then
    undefine n.timer;
  end;
  undefine n.phase;
  undefine n.steady;
  n.leader := false;
  clear_cycle(n);
  for i: node_t do
    n.last_rx[i] := false;
    n.members[i] := false;
    n.last_voters[i] := false;
    n.established[i] := false;
  end;
  undefine n.normal_cycles;
  undefine n.even_majority;
  undefine n.good_doubles;
  undefine n.quiet;
end;

procedure start_schedule(var n: node_s; p: poc_e; pos: pos_t; cycle: cycle_t);
begin
  n.poc := p;
  n.running := true;
  n.voted := false;
  n.partial := false;
  n.pos := pos;
  n.cycle := cycle;
  undefine n.timer;
  clear_kept(n);
  n.phase := 0;
end;

procedure restart_startup(var n: node_s; self: node_t);
begin
  if coldstart(self) then
    stop_schedule(n, LISTEN);
  else
    stop_schedule(n, INTEGRATION_LISTEN);
  end;
end;

procedure enter_normal(var n: node_s; lead: boolean);
begin
  n.poc := NORMAL_ACTIVE;
  n.leader := lead;
  n.normal_cycles := 0;
  undefine n.phase;
  undefine n.steady;
end;

-- Transmissions of a good node in this step

function transmission(self: node_t): msg_t;
var m: msg_t;
    n: node_s;
begin
  n := nodes[self];
  undefine m;
  m.kind := M_NONE;
  if n.poc = COLDSTART_CAS then
    m.kind := M_CAS;
  elsif n.running & n.pos = self &
        (n.poc = COLLISION_RES | n.poc = CONSISTENCY_CHECK | n.poc = JOIN |
         n.poc = NORMAL_ACTIVE) then
    m.kind := M_FRAME;
    m.sender := self;
    m.slot := self;
    m.cycle := n.cycle;
    m.startup := n.poc != NORMAL_ACTIVE | n.leader;
    m.has_vector := n.poc = NORMAL_ACTIVE & n.normal_cycles = 2;
    if m.has_vector then
      m.vector := n.last_rx;
    end;
  end;
  return m;
end;

-- Frame checks

function misfit_fails(n: node_s): boolean;
begin
  return STARTUP_FIT &
         (n.misfit > count(n.seen) | (FIT_EQUAL_FAILS & n.misfit = count(n.seen)));
end;

function fits(n: node_s; m: msg_t): boolean;
begin
  return m.kind = M_FRAME & n.running & n.pos < STATIC & m.slot = n.pos &
         m.cycle = n.cycle;
end;

function startup_from_other(self: node_t; m: msg_t): boolean;
begin
  return m.kind = M_FRAME & m.startup & m.sender != self;
end;

-- A startup frame that fits the schedule of a kept startup frame
function fits_candidate(n: node_s; m: msg_t): boolean;
var p: 0..2 * (STATIC + 1);
begin
  if CANDIDATE_FIT = 2 then
    p := n.kept_sender + n.kept_age;
    return p % (STATIC + 1) != STATIC & m.slot = p % (STATIC + 1) &
           m.cycle = (n.kept_cycle + p / (STATIC + 1)) % CYCLES;
  end;
  return (m.cycle = n.kept_cycle & m.slot >= n.kept_sender) |
         (m.cycle = (n.kept_cycle + 1) % CYCLES & m.slot <= n.kept_sender);
end;

-- Integration on a pair of startup frames from one sender
procedure pair(var n: node_s; self: node_t; m: msg_t);
begin
  if !startup_from_other(self, m) then
    return;
  end;

  -- Drop a kept frame that this frame contradicts. With CANDIDATE_FIT = 2 a
  -- frame from the kept sender with the next cycle count is dropped too when
  -- it is not at its expected time, because a faulty sender whose guardian
  -- runs out of phase can otherwise complete the pair one slot early.
  if CANDIDATE_FIT != 0 & n.kept & !fits_candidate(n, m) then
    clear_kept(n);
  end;

  -- Integrate on the odd frame of the pair
  if n.kept & m.sender = n.kept_sender & m.cycle = (n.kept_cycle + 1) % CYCLES then
    start_schedule(n, INTEGRATION_CHECK, m.slot, m.cycle);
    n.partial := true;
    clear_cycle(n);
    n.rx[m.sender] := true;
    undefine n.normal_cycles;
    return;
  end;
  if !n.kept & m.cycle % 2 = 0 then
    n.kept := true;
    n.kept_sender := m.sender;
    n.kept_cycle := m.cycle;
    n.kept_age := 0;
  end;
end;

-- Reception of a valid frame by a running node
procedure accept(var n: node_s; self: node_t; m: msg_t);
begin
  n.rx[m.sender] := true;
  if m.sender = self & m.has_vector then
    n.sent_vector := true;
  end;
  if m.startup & m.sender != self then
    n.seen[m.sender] := true;
  end;
  if m.has_vector & (m.sender != self | OWN_VECTOR_VOTES) then
    n.got_vector[m.sender] := true;
    n.vectors[m.sender] := m.vector;
  end;
end;

-- Message table, one case per state and message kind
procedure receive(self: node_t; m: msg_t; from_good: boolean);
var n: node_s;
begin
  n := nodes[self];
  switch n.poc
  case OFF:
    -- not listening yet
  case LISTEN:
    switch m.kind
    case M_NONE:
      if n.timer < LISTEN_TIMEOUT then
        n.timer := n.timer + 1;
      end;
    case M_CAS, M_ERR:
      n.timer := 0;
    case M_FRAME:
      n.timer := 0;
      pair(n, self, m);
    end;
  case INTEGRATION_LISTEN:
    switch m.kind
    case M_NONE, M_CAS, M_ERR:
    case M_FRAME:
      pair(n, self, m);
    end;
  case COLDSTART_CAS:
    -- own CAS and anything overlapping it pass unseen
  case COLLISION_RES:
    switch m.kind
    case M_NONE:
    case M_CAS, M_ERR:
      stop_schedule(n, LISTEN);
    case M_FRAME:
      if startup_from_other(self, m) then
        stop_schedule(n, LISTEN);
        pair(n, self, m);
      elsif fits(n, m) then
        accept(n, self, m);
      end;
    end;
  case CONSISTENCY_CHECK, JOIN, NORMAL_ACTIVE:
    switch m.kind
    case M_NONE, M_ERR:
    case M_CAS:
      -- A node that missed the faulty node's frames can time out and send a
      -- CAS while another node checks or joins, so only NORMAL_ACTIVE
      -- treats it as an error.
      if n.poc = NORMAL_ACTIVE then
        error "CAS reaches an active node";
      end;
    case M_FRAME:
      if fits(n, m) then
        accept(n, self, m);
      elsif from_good & n.poc = NORMAL_ACTIVE then
        error "frame of another schedule reaches an active node";
      elsif STARTUP_FIT & m.sender != self & n.misfit < NODES then
        n.misfit := n.misfit + 1;
      end;
    end;
  case INTEGRATION_CHECK, INTEGRATION_CONSISTENCY:
    switch m.kind
    case M_NONE, M_CAS, M_ERR:
    case M_FRAME:
      if fits(n, m) then
        accept(n, self, m);
      elsif STARTUP_FIT & m.sender != self & n.misfit < NODES then
        n.misfit := n.misfit + 1;
      end;
    end;
  case NORMAL_PASSIVE:
    switch m.kind
    case M_NONE, M_CAS, M_ERR:
    case M_FRAME:
      -- A node that restarted while this one is passive can send off this
      -- schedule. That is no error, because a passive node sends nothing,
      -- drops the frame as invalid for the slot and leaves through passive
      -- recovery when nothing else is heard.
      if fits(n, m) then
        accept(n, self, m);
      end;
    end;
  else
    error "state without a message table";
  end;
  nodes[self] := n;
end;

-- The two lowest nodes of a set, which are the first two senders of a cycle
function both(a: set_t; b: set_t): set_t;
var r: set_t;
begin
  for i: node_t do
    r[i] := a[i] & b[i];
  end;
  return r;
end;

-- Decisions at the start of the NIT
procedure static_end(var n: node_s; self: node_t);
begin
  switch n.poc
  case COLLISION_RES:
    if n.cycle = 1 then
      n.poc := CONSISTENCY_CHECK;
    end;
  case CONSISTENCY_CHECK:
    if count(n.seen) < JOIN_OTHERS | misfit_fails(n) then
      stop_schedule(n, LISTEN);
    elsif n.cycle = 3 then
      enter_normal(n, true);
    end;
  case INTEGRATION_CHECK:
    n.phase := 0;
    if coldstart(self) then
      n.poc := JOIN;
    else
      n.poc := INTEGRATION_CONSISTENCY;
    end;
  case JOIN:
    if count(n.seen) < JOIN_OTHERS | misfit_fails(n) then
      stop_schedule(n, LISTEN);
    elsif n.phase = 1 then
      enter_normal(n, true);
    else
      n.phase := 1;
    end;
  case INTEGRATION_CONSISTENCY:
    if STEADY_SENDERS & n.phase = 0 then
      n.steady := n.seen;
    end;
    if count(n.seen) < 2 | misfit_fails(n) |
       (STEADY_SENDERS & count(both(n.steady, n.seen)) < 2) then
      stop_schedule(n, INTEGRATION_LISTEN);
    elsif n.phase = PLAIN_CHECKS - 1 then
      enter_normal(n, false);
    else
      n.phase := n.phase + 1;
    end;
  else
  end;
end;

-- Resolution of M(c) from the vectors of this cycle
function resolve(n: node_s): set_t;
var r: set_t;
    hold: 0..NODES;
    lack: 0..NODES;
begin
  for i: node_t do
    hold := 0;
    lack := 0;
    for j: node_t do
      if j != i & n.got_vector[j] then
        if n.vectors[j][i] then
          hold := hold + 1;
        else
          lack := lack + 1;
        end;
      end;
    end;
    r[i] := hold >= QUORUM & hold > lack;
  end;
  return r;
end;

-- Clique avoidance against M(c - 1)
function majority(n: node_s; self: node_t): boolean;
var accepted: 0..NODES;
    rejected: 0..NODES;
    other_voters: 0..NODES;
begin
  accepted := 1;
  rejected := 0;
  other_voters := 0;
  if VOTERS_ACCEPTED then
    for j: node_t do
      if j != self & n.last_voters[j] then
        other_voters := other_voters + 1;
      end;
    end;
  end;
  for j: node_t do
    if j != self & n.members[j] then
      if n.rx[j] then
        accepted := accepted + 1;
      else
        rejected := rejected + 1;
      end;
    end;
  end;
  -- With neither rule the voters do not matter, and they are undefined
  -- before the first cycle end
  if VOTERS_ACCEPTED & (VOTERS_REJECTED | rejected > 0) then
    for j: node_t do
      if j != self & !n.members[j] & n.last_voters[j] then
        if n.rx[j] then
          accepted := accepted + 1;
        elsif VOTERS_REJECTED &
              (other_voters >= 2 | (ESTABLISHED_REJECTED & n.established[j])) then
          rejected := rejected + 1;
        end;
      end;
    end;
  end;
  if NEW_VOTERS_ACCEPTED then
    for j: node_t do
      if j != self & !n.members[j] & !(VOTERS_ACCEPTED & n.last_voters[j]) &
         n.rx[j] & n.got_vector[j] then
        accepted := accepted + 1;
      end;
    end;
  end;
  return accepted > rejected;
end;

-- Membership, clique avoidance and passive return at the cycle end
procedure cycle_end(var n: node_s; self: node_t);
var ok: boolean;
    heard: boolean;
begin
  -- Skip the clique test after a partial cycle or outside the own M(c - 1)
  ok := n.partial | (TEST_IN_M & !n.members[self]) | majority(n, self);
  heard := exists j: node_t do j != self & n.rx[j] end;

  if n.poc = NORMAL_ACTIVE & !ok then
    n.poc := NORMAL_PASSIVE;
    n.even_majority := false;
    n.good_doubles := 0;
    n.quiet := 0;
  elsif n.poc = NORMAL_PASSIVE then
    if heard then
      n.quiet := 0;
    elsif n.quiet < RECOVERY then
      n.quiet := n.quiet + 1;
    end;
    if n.cycle % 2 = 0 then
      n.even_majority := ok;
    elsif n.even_majority & ok then
      n.even_majority := false;
      if n.good_doubles < ACTIVE_RETURN then
        n.good_doubles := n.good_doubles + 1;
      end;
    else
      n.good_doubles := 0;
    end;
  end;

  -- Resolve M(c), empty after a partial cycle
  if n.partial then
    for i: node_t do
      n.members[i] := false;
    end;
    n.partial := false;
  else
    n.members := resolve(n);
  end;
  if ESTABLISHED_REJECTED then
    for i: node_t do
      n.established[i] := n.established[i] | n.members[i];
    end;
  end;
  n.last_rx := n.rx;
  n.voted := n.sent_vector;
  if VOTERS_ACCEPTED then
    n.last_voters := n.got_vector;
  end;

  if n.poc = NORMAL_PASSIVE & n.quiet = RECOVERY then
    restart_startup(n, self);
  elsif n.poc = NORMAL_PASSIVE & n.good_doubles = ACTIVE_RETURN then
    n.poc := NORMAL_ACTIVE;
    undefine n.even_majority;
    undefine n.good_doubles;
    undefine n.quiet;
  end;

  if n.running & (n.poc = NORMAL_ACTIVE | n.poc = NORMAL_PASSIVE) &
     n.normal_cycles < 2 then
    n.normal_cycles := n.normal_cycles + 1;
  end;
end;

-- Time and state at the end of a step
procedure finish(self: node_t);
var n: node_s;
begin
  n := nodes[self];
  -- Drop a kept frame whose pair did not come one cycle later
  if n.kept then
    if n.kept_age = STATIC + 1 then
      if !KEEP_FIRST_FOREVER then
        clear_kept(n);
      end;
    else
      n.kept_age := n.kept_age + 1;
    end;
  end;

  if n.running then
    if n.pos = STATIC - 1 then
      static_end(n, self);
    elsif n.pos = STATIC then
      cycle_end(n, self);
    end;
  end;

  if n.running then
    if n.pos = STATIC then
      n.pos := 0;
      n.cycle := (n.cycle + 1) % CYCLES;
      clear_cycle(n);
    else
      n.pos := n.pos + 1;
    end;
  elsif n.poc = COLDSTART_CAS then
    start_schedule(n, COLLISION_RES, 0, 0);
    clear_cycle(n);
  elsif n.poc = LISTEN & n.timer = LISTEN_TIMEOUT then
    n.poc := COLDSTART_CAS;
    undefine n.timer;
  end;
  nodes[self] := n;
end;

-- Guardian of the faulty node

-- In the cold start the faulty node falls silent once every good node is
-- active, the formed cluster scenarios take over from there.
function cluster_formed(): boolean;
begin
  return SCENARIO = 0 &
         forall n: node_t do !good(n) | nodes[n].poc = NORMAL_ACTIVE end;
end;

function faulty_slot_open(): boolean;
begin
  return faulty < NODES & !cluster_formed() &
         ((guard_running & guard_pos = faulty) |
         exists g: node_t do good(g) & nodes[g].running & nodes[g].pos = faulty end);
end;

function faulty_cas_open(): boolean;
begin
  return faulty < NODES & !cluster_formed() & !guard_used & !guard_running &
         ((!guard_blocked & bus_idle >= LISTEN_TIMEOUT) |
          bus_idle = 2 * LISTEN_TIMEOUT);
end;

-- One step of the whole cluster. The outcome gives, per good receiver in
-- node order, 0 for nothing, 1 for the faulty frame as sent and 2 for a
-- frame with an error flag.
procedure step(fault: msg_t; outcome: 0..OUTCOME_CODES);
var tx: array [node_t] of msg_t;
    m: msg_t;
    items: 0..NODES + 1;
    digit: 0..2;
    code: 0..OUTCOME_CODES;
    from_good: boolean;
    active: boolean;
begin
  for n: node_t do
    if good(n) then
      tx[n] := transmission(n);
    else
      undefine tx[n];
    end;
  end;

  code := outcome;
  for r: node_t do
    if good(r) then
      digit := code % OUTCOMES;
      code := code / OUTCOMES;
      undefine m;
      m.kind := M_NONE;
      items := 0;
      from_good := false;
      for n: node_t do
        if good(n) & tx[n].kind != M_NONE then
          items := items + 1;
          m := tx[n];
          from_good := true;
        end;
      end;
      if fault.kind != M_NONE & digit != 0 then
        items := items + 1;
        if digit = 1 then
          m := fault;
        else
          undefine m;
          m.kind := M_ERR;
        end;
        from_good := false;
      end;
      if items > 1 then
        undefine m;
        m.kind := M_ERR;
        from_good := false;
      end;
      receive(r, m, from_good);
    end;
  end;

  -- Update the faulty node's guardian from the bus, or forget it once the faulty node has
  -- nothing left to send
  active := fault.kind != M_NONE |
            exists n: node_t do good(n) & tx[n].kind != M_NONE end;
  if fault_budget = 0 then
    undefine vector_budget;
    undefine bus_idle;
    undefine guard_used;
    undefine guard_blocked;
    undefine guard_running;
    undefine guard_pos;
    undefine guard_cycles;
  elsif active then
    bus_idle := 0;
    guard_used := guard_used & fault.kind = M_CAS;
  elsif bus_idle < 2 * LISTEN_TIMEOUT then
    bus_idle := bus_idle + 1;
  end;
  if fault_budget = 0 then
  elsif guard_blocked & bus_idle = 2 * LISTEN_TIMEOUT then
    guard_blocked := false;
  end;
  if fault_budget = 0 then
  elsif guard_running then
    if guard_pos = STATIC then
      guard_pos := 0;
      if guard_cycles = CYCLES - 1 then
        -- A provisional start is kept only in step with a good node
        guard_running := false;
        undefine guard_pos;
        undefine guard_cycles;
        if !exists g: node_t do good(g) & nodes[g].running &
                                nodes[g].pos = STATIC end then
          guard_blocked := true;
        end;
      else
        guard_cycles := guard_cycles + 1;
      end;
    else
      guard_pos := guard_pos + 1;
    end;
  elsif fault.kind = M_CAS then
    guard_used := true;
    guard_running := true;
    guard_pos := 0;
    guard_cycles := 0;
  end;

  for n: node_t do
    if good(n) then
      finish(n);
    end;
  end;

  if clock < START_WINDOW then
    clock := clock + 1;
  end;
end;

-- Rules

-- Time stops at the end of the start window until every good node runs
function may_step(): boolean;
begin
  return stage = 0 &
         !(SCENARIO != 2 & clock = START_WINDOW - 1 &
           exists n: node_t do good(n) & nodes[n].poc = OFF end);
end;

procedure init(f: 0..NODES);
begin
  faulty := f;
  resets := 0;
  for n: node_t do
    undefine nodes[n];
    if good(n) then
      nodes[n].poc := OFF;
      nodes[n].running := false;
      nodes[n].leader := false;
      clear_kept(nodes[n]);
      clear_cycle(nodes[n]);
      for i: node_t do
        nodes[n].last_rx[i] := false;
        nodes[n].members[i] := false;
        nodes[n].established[i] := false;
      end;
    end;
  end;
  bus_idle := 0;
  stage := 0;
  clock := 0;
  undefine fault_msg;
  fault_budget := FAULT_BUDGET;
  if SCENARIO = 0 then
    vector_budget := COLD_VECTORS;
  else
    vector_budget := FAULT_BUDGET;
  end;
  guard_used := false;
  guard_blocked := false;
  guard_running := false;
  undefine guard_pos;
  undefine guard_cycles;
end;

-- Put every good node in its first full cycle of NORMAL_ACTIVE, after a
-- startup in which only the good coldstart nodes sent, so no vector is sent
-- before cycle 1.
procedure formed();
begin
  clock := START_WINDOW;
  guard_used := true;
  for n: node_t do
    if good(n) then
      start_schedule(nodes[n], NORMAL_ACTIVE, 0, 0);
      undefine nodes[n].phase;
      nodes[n].leader := coldstart(n);
      nodes[n].normal_cycles := 1;
      for i: node_t do
        nodes[n].last_rx[i] := good(i) & coldstart(i);
        nodes[n].members[i] := false;
        nodes[n].last_voters[i] := false;
        nodes[n].established[i] := false;
      end;
    end;
  end;
end;

ruleset f: FAULTY_FIRST..FAULTY_LAST do
  startstate "faulty node"
  begin
    if SCENARIO = 2 then
      init(NODES);
      resets := 1;
    else
      init(f);
    end;
    if SCENARIO != 0 then
      formed();
    end;
  end;
end;

ruleset n: node_t do
  rule "host resets a node"
    stage = 0 & resets > 0 & nodes[n].poc != OFF
  ==>
  begin
    resets := resets - 1;
    stop_schedule(nodes[n], OFF);
    clear_kept(nodes[n]);
  end;

  rule "host restarts a node after its reset"
    stage = 0 & SCENARIO = 2 & resets = 0 & nodes[n].poc = OFF
  ==>
  begin
    restart_startup(nodes[n], n);
  end;
end;

ruleset n: node_t do
  rule "host starts a node"
    stage = 0 & clock < START_WINDOW & good(n) & nodes[n].poc = OFF
  ==>
  begin
    restart_startup(nodes[n], n);
  end;
end;

rule "step, faulty node silent"
  may_step()
==>
var fault: msg_t;
begin
  undefine fault;
  fault.kind := M_NONE;
  step(fault, 0);
end;

-- The faulty node builds its frame field by field, so each choice is one
-- small rule set instead of one rule per combination.
ruleset c: cycle_t; s: boolean do
  rule "faulty node picks a frame header"
    may_step() & fault_budget > 0 & faulty_slot_open()
  ==>
  begin
    undefine fault_msg;
    fault_msg.kind := M_FRAME;
    fault_msg.sender := faulty;
    fault_msg.slot := faulty;
    fault_msg.cycle := c;
    fault_msg.startup := s;
    stage := 1;
  end;
end;

-- In the cold start a vector is sent only on a frame that fits the schedule of a good node,
-- because no other node reads it, and spending the one vector there only repeats states.
ruleset v: 0..VECTOR_CODES do
  rule "faulty node picks a vector"
    stage = 1 & (v = 0 | SCENARIO = 1 |
                 (FAULTY_VECTORS & vector_budget > 0 &
                  (SCENARIO != 0 |
                   (!fault_msg.startup & v >= VECTOR_FIRST & v <= VECTOR_LAST &
                    exists g: node_t do good(g) & fits(nodes[g], fault_msg) end))))
  ==>
  var bits: 0..VECTOR_CODES - 1;
  begin
    fault_msg.has_vector := v != 0;
    if v != 0 then
      if SCENARIO = 0 then
        vector_budget := vector_budget - 1;
      end;
      bits := v - 1;
      for i: node_t do
        if good(i) then
          fault_msg.vector[i] := bits % 2 = 1;
          bits := bits / 2;
        else
          fault_msg.vector[i] := false;
        end;
      end;
    end;
    stage := 2;
  end;
end;

rule "faulty node picks a CAS"
  may_step() & fault_budget > 0 & faulty_cas_open()
==>
begin
  undefine fault_msg;
  fault_msg.kind := M_CAS;
  fault_msg.sender := faulty;
  stage := 2;
end;

ruleset o: 1..OUTCOME_CODES do
  rule "step, faulty node sends"
    stage = 2
  ==>
  var fault: msg_t;
  begin
    fault := fault_msg;
    undefine fault_msg;
    fault_budget := fault_budget - 1;
    stage := 0;
    step(fault, o);
  end;
end;

-- Properties

-- Good nodes whose own vector voted in the cycle that the last cycle end closed
function good_voters(): 0..NODES;
var c: 0..NODES;
begin
  c := 0;
  for n: node_t do
    if good(n) & nodes[n].voted then
      c := c + 1;
    end;
  end;
  return c;
end;

invariant "at most one cluster"
  forall a: node_t do forall b: node_t do
    (good(a) & good(b) &
     (nodes[a].poc = NORMAL_ACTIVE | nodes[a].poc = NORMAL_PASSIVE) &
     (nodes[b].poc = NORMAL_ACTIVE | nodes[b].poc = NORMAL_PASSIVE)) ->
    (nodes[a].pos = nodes[b].pos & nodes[a].cycle = nodes[b].cycle)
  end end;

invariant "active nodes hold the same membership"
  forall a: node_t do forall b: node_t do
    (good(a) & good(b) & nodes[a].poc = NORMAL_ACTIVE &
     nodes[b].poc = NORMAL_ACTIVE &
     (!SENDERS_AGREE | (nodes[a].voted & nodes[b].voted)) &
     good_voters() >= GOOD_VOTERS) ->
    forall i: node_t do nodes[a].members[i] = nodes[b].members[i] end
  end end;

liveness "every good node reaches normal operation"
  !CHECK_PROGRESS | forall n: node_t do !good(n) | nodes[n].poc = NORMAL_ACTIVE end;
