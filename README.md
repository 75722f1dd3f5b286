# Stanger-TTCC

Stanger-TTCC is a dual-channel, fault-tolerant time-triggered communication
controller for safety networks of up to 64 nodes, written in SystemVerilog.
One node drives channels A and B at 10, 5 or 2.5 Mbit/s through a transceiver
and a star coupler each, follows a static schedule of up to 1,023 slots in
cycles of up to 16 ms, keeps the cluster time by fault-tolerant midpoint clock
synchronization, and moves frames between the wire and 128 message buffers in
8 KB of message RAM. A host CPU reaches it through an AXI4-Lite subordinate and
two interrupt lines. The protocol engine and the host port run on one 80 MHz
clock. The ports, registers and protocol are specified in *Stanger-TTCC
interface* and *Stanger-TTCC protocol*, and the test plan is *Stanger-TTCC
verification*, all in `doc/`. Software uses the C register header in
`sw/include/`.

```
          s_axi_* (AXI4-Lite)                                  irq_o[1:0]
                 |                                                  ^
 +---------------v--------------------------------------------------+--------+
 | Host interface: registers, timers, interrupts, status vectors             |
 +-------+-----------------------------+-------------+-------------+---------+
         | commands, configuration     | register    | guardian    | events
 +-------v----------------+            | bus         | registers   |
 | Protocol operation     |  +---------v-----------+ |             |
 | control: startup,      |  | Message handler:    | |  +----------+---------+
 | passive, wakeup        |  | 8 KB message RAM,   | |  | Membership: votes, |
 +---+--------------^-----+  | match table, locks, | |  | clique avoidance   |
     | run,         |        | FIFO, host buffers  | |  +----------^---------+
     | integrate    |        +--+--------+------^--+ |             | valid frames
 +---v---------+  +-+----------+-+  +----v-----+  |  |  +----------+---------+
 | Time base   |<-+ Clock sync   |  | Media    |  |  |  | Frame processing   |
 | uT, MT, DDA |  | midpoints    |  | access:  |  |  |  | static and dynamic |
 +---+---------+  +-----^--------+  | static,  |  |  |  | slot checks        |
     |                  |           | dynamic, |  |  |  +--^-------------+---+
     |                  |           | shadow   |  |  |     |             |
     |                  +-----------+----+-----+  |  |     |             |
     |                   sync deviations |        |  |     |             |
     |                              +----v--------v+ |  +--+-----------+ |
     +--> time to every unit        | Encoder A, B | |  | Decoder A, B |-+
                                    +--+--------+--+ |  +------^-------+
                                       |        |    |         |
                                   txd_o  txen_n_o   |     rxd_i[1:0]
                                                     |         |
 +---------------------------------------------------v---------+-------------+
 | Bus guardian on bg_clk_i: own registers, rate-learned time base, bus       |
 | monitor, slot table, windows, stuck and babble detection -> bgen_n_o[1:0] |
 +----------------------------------------------------------------------------+
```

## What works now

These features are shown by the unit and top-level tests described in
*Stanger-TTCC verification*.

- Cluster startup from reset: coldstart with CAS and collision resolution,
  integration on a pair of startup frames, joining, and the consistency checks
  up to NORMAL_ACTIVE, in clusters of up to eight nodes.
- Static frames exchanged on both channels at 10, 5 and 2.5 Mbit/s, with
  payloads of 0 to 254 bytes, checked against a slot-level reference model.
- The dynamic segment: minislot counting per channel, transmit arbitration by
  slot ID with the latest-transmit check, stretched frame ends, muting after
  unexpected activity, dynamic transmit and receive buffers.
- Shadow takeover of a silent master's static slot, and media test symbols in
  the symbol window.
- Frame coding and decoding with the 5-sample majority filter, strobe
  realignment on byte starts, CRC-16 header and CRC-32C frame checks, symbols,
  and rejection of cut, truncated and corrupted frames.
- Clock synchronization with the fault-tolerant midpoint, offset correction
  every cycle and rate correction every double cycle, in an eight-node cluster
  with one two-faced sync node.
- Membership and clique avoidance: the reception set with a configured
  membership slot per node ID, per-node votes with a quorum of two, the
  vector sent from the second full cycle in normal operation, clique
  avoidance at every cycle end over the members and the voters of the
  previous cycle, and the membership vector and error counters in host
  registers, in clusters of four and five nodes with
  crashed, cut-off, deaf and returning nodes, and in a cluster of three that
  survives the crash of one node.
- Startup checks against a faulty coldstart node: an integration candidate
  dropped by startup frames off its schedule in slot, cycle count or time, a
  check cycle that fails when frames off the schedule outnumber the fitting
  startup frames, and a plain node that checks three cycles, each later one
  with two senders of the first. The cluster tests replay the model check's
  findings 1, 2 and 6 to 8.
- `make model`: the rumur model of coldstart, integration, membership and
  clique avoidance with four nodes, one of them faulty that may send any
  vector, outside CI. Scenarios 1 and 2 pass. Scenario 0 finds no safety
  error for faulty node 0 but does not complete within 300 s on a loaded
  machine (see Known issues).
- The return from NORMAL_PASSIVE after good double cycles, passive recovery
  after a disturbed cycle, and wakeup with a listen before the pattern,
  refusal into running traffic and collision detection.
- The local bus guardian on its own clock: rate learning, checked
  resynchronization to cycle starts against bus evidence, provisional start,
  static, shadow, dynamic and startup windows, stuck and babble detection,
  its registers through a CDC handshake, and a reset of either clock domain
  alone.
- Message buffers with a parallel match table, a receive FIFO with an
  acceptance filter, double-buffered host transfers and buffer locks, and a
  match look-ahead bounded at 128 clk_i cycles.
- AXI4-Lite register access with full backpressure, SLVERR rules, the
  configuration lock, two absolute timers and one relative timer, interrupt
  bits 0 to 20 on two lines, status vectors, and per-channel error counters.

## Measured results

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Clock precision, 8 nodes, 6 sync nodes with one two-faced, clk_i across +-1,500 ppm with jitter, 200 cycles of 250 us, guardians unarmed | within 1 us | 198.4 ns | `make test-cluster TEST=precision` |
| The same with every guardian armed, empty payloads, D = 5 MT | within 1 us | 192.3 ns | `make test-cluster TEST=precision_armed` |
| Restart from reset, 1 ms cycles, 4 coldstart nodes, the leader crashed before its CAS | within 10 ms | 6.140 ms unarmed, 8.197 ms armed | `make test-cluster TEST=restart_before_cas` and `TEST=restart_before_cas_armed` |
| The same, the leader crashed just after its CAS | within 10 ms | 7.188 ms unarmed, 9.245 ms armed | `make test-cluster TEST=restart_after_cas` and `TEST=restart_after_cas_armed` |
| The same, the leader crashed after its first startup frame | within 10 ms | 7.210 ms unarmed, 9.274 ms armed | `make test-cluster TEST=restart_cycle0` and `TEST=restart_cycle0_armed` |
| The same, the leader crashed in cycle 2 | within 10 ms | 6.082 ms unarmed, 8.143 ms armed | `make test-cluster TEST=restart_cycle2` and `TEST=restart_cycle2_armed` |
| Frames accepted with each sample inverted at 1e-3, two nodes, 16-byte payloads | at least 99.9% of 5,000 frames | 5,005 of 5,005 (100%), no wrong content delivered | `make test-top TEST=noise` |
| The same with payloads of 0 to 254 bytes, four parts | at least 99.9% of 5,000 frames | 5,010 of 5,010 (100%), no wrong content delivered | `make test-top TEST=noise_254_a` to `_d` |
| Cycle start agreement, two nodes at +1,500 and -1,500 ppm with jitter | within 1 us | 197.6 ns | `make test-top TEST=drift` |
| Standard cells after synthesis, with the guardian | | 135,913 cells, 2.85 mm2 with the SRAM macros | `make synth` |
| Setup slack at 80 MHz after floorplan, slow corner | no negative slack | +4.02 ns on clk_i, +2.61 ns on bg_clk_i | `make synth` |
| Setup slack at 80 MHz after detailed placement, slow corner | no negative slack | -0.13 ns on clk_i, -0.87 ns on bg_clk_i, before the repair of the next stage | the flow's `place` target, then `scripts/timing_report.sh -r 3_detailed_place` |
| Slack at 80 MHz after clock tree synthesis and the flow's timing repair, setup at the slow corner, hold at the fast corner | no negative slack | setup +0.20 ns on clk_i, +0.05 ns on bg_clk_i, hold +0.20 ns on both | the flow's `cts` target, then `scripts/timing_report.sh -r 4_cts_final` |
| `make test` on 8 cores | about 10 minutes | 48.1 minutes with 8 jobs, 16,946 s of processor time summed over the tests. Missed | `make test` |

The precision figure fell from 649.4 ns in the previous measurement of the
same test. Between the two runs the testbench's line delay model was
corrected (an edge overtaken by a later edge is now dropped) and plain nodes
check three cycles before they become active. Which of the two moved the
figure was not traced. The restart times grew by about 1 ms with the third
check cycle of plain nodes, and the armed runs need D = 9 MT. The slack from
`make synth` is measured before placement, with ideal clocks, and the
placement figure is taken before clock tree synthesis, so hold is not checked
there. Synthesis, placement and clock tree synthesis were run on this tree
before the last change of the POC (the steady set of plain nodes, the timed
pair and the drift allowance of the next cycle), which adds a 64-bit set
register and widens one compare, and before the media access held the lock
of an unsent frame until the encoder's fetch ends, which adds one term to a
release condition. The same flow on the tree before the timed
candidate drop and the clique test voters left +0.10 ns (clk_i) and +0.45 ns
(bg_clk_i) of setup slack after clock tree synthesis. The worst paths after
clock tree synthesis run from the time base's running flag to an encoder's
vector register (clk_i) and from the guardian time base's slot count to its
slot register (bg_clk_i). `make pnr`
does not exist yet.

## Known issues

Not built or not tested yet:

- The SymbiYosys proofs of the midpoint bounds and of buffer handoff, and
  coverage. `make formal` runs the decoder's single-flip check (bounded, 330
  steps) and the guardian window proof (unbounded, the window unit alone),
  outside CI. Both passed on this RTL before the guardian's bus cycle
  measurement was registered, and `make formal` was not run again after
  that change.
- The full layout flow (`make pnr`). The power grid of the SRAM macros is not
  connected by the flow's default grid.
- Shadow takeover and the media test symbol are tested with the guardians
  unarmed. The guardian's shadow window (TR-5) is tested in the guardian unit
  testbench only.

Open issues in what is built:

- While exactly two good nodes send vectors, as when a third node joins late,
  one vector of a faulty node that only one of them receives gives the two
  different memberships (finding 11 of the model check). No rule of
  resolution can remove this, so the specification states it as the fault
  hypothesis (three correct voters), and finding11_two_voters shows the case.
- A faulty coldstart node that keeps sending startup frames out of phase with
  the cluster keeps an aborted leader from integrating for as long as it
  sends, because each such frame drops the leader's kept frame
  (forged_startup shows 16 cycles of it). Behind its armed guardian, with no
  accepted cycle start, none of these frames reaches the bus
  (forged_startup_armed). A faulty engine whose guardian is synchronized can
  still send them in its own slot with a wrong cycle count, because the
  guardian does not check the cycle count, so the bound is still open there.
  The model limits the faulty node to five transmissions and cannot show a
  faulty node that keeps sending.
- A plain node that is active alone keeps the coldstart nodes listening for as
  long as it sends, while the passive and halt limits are 0.
- The timed candidate drop needs the precision, the offset correction limit
  and the drift over the static segment to stay below half a static slot,
  which the configuration check does not test. The drift allowance of the
  next cycle is capped below half a slot, so from cycle_len of 128 static
  slots on a correct pair whose receiver drifts by more than that over one
  cycle is dropped and waits for the next pair. No unit test covers the cap
  yet.
- The guardian unit test sr1_walk_no_sync is marked known, as a limit of the
  specification (*Stanger-TTCC protocol*, Bus guardian, Limits). With no
  sync frame on the bus only the prediction is checked, so a faulty engine can
  walk the windows by just under the tolerance every cycle, and a two-faced
  sync node can drag them by twice the tolerance (tr3_two_faced_follow).
- The time base unit test offset_bound_rate_10m is marked known. Rule 3 of the
  configuration check takes the NIT at its nominal length, so an offset limit
  of 520 uT with a rate limit of 6,000 uT passes the check, but a rate
  correction of -6,000 uT shortens the 15 MT NIT to about 840 uT, and the
  assertion offset_fits_nit fails. big_negative_offset_10m shows the check
  refusing 550 uT with the same NIT.
- With armed guardians the margin must cover the offset correction limit, the
  drift of a cycle and the precision, and it must stay below D. In cycles of
  250 us, eight static slots then fit only with D = 5 MT, empty payloads and
  an offset correction limit of at most 249 uT, which is how precision_armed
  runs. The unarmed precision test keeps payloads and D = 4 MT.
- The guardian's listen timeout equals the engine's, and no rule links the
  two. With the guardian's clock slow and the engine's fast, the startup
  window can open up to about 3.3 us after the engine's listen timeout.
- A clk_i reset asserted while the guardian holds a register request during
  the table clear that follows a bg_clk_i reset (the first 128 bg_clk_i
  cycles) can return that request's answer to the next access. This was found
  by reasoning and has no test.
- After the crash of one node of three, the two survivors keep an empty M
  and each other alone in V, so clique avoidance does not separate them if
  they then lose each other (member_three_lost, marked known). Rejecting a
  single other voter would let one faulty vector send a lone leader passive
  (model findings 12 to 15), so the rules keep this limit.
- The membership slot table (MEMBER_SLOT) is unchecked after reset, and the
  configuration check does not test it, so a node ID counts in any slot until
  the host writes the table. A node active alone has an empty M and never
  finds itself in a minority.
- The static slot rule does not guarantee 11 idle bits between frames at low
  rates, and a node that integrates inside the dynamic segment has no dynamic
  slots in that cycle.
- The time base spreads a negative offset correction over at most half of the
  NIT, so the configuration check demands a NIT of at least twice the offset
  correction limit plus 2 MT.
- A bad byte start followed by 11 high bits lets the decoder see idle inside a
  broken frame and restart on the following bits. This yields a coding error,
  never a good frame.
- A shadow takeover in stg_media_access does not check that the schedule is
  still running. A takeover in the same clock as a slot end or a stop would
  start a frame from a buffer whose lock has just been released. This was
  found by reading the code and has no test. It needs a takeover delay that
  reaches the slot end, or a stop on that microtick.
- The host model's write and read tasks sample ready just after the rising
  clock edge, the pattern that hung one reset test before it was changed to
  sample on the falling edge. No failure has been seen from them.
- The match look-ahead bound is asserted (match_latency_bound) in every
  top-level run, but no planted fault has been seen to fire it at the top
  level. dyn_sr4 has no empty dynamic slot, and dyn_noise places only a few
  bursts.
- The media access releases a sent frame's lock one clock after the encoder
  reports done, without checking for a payload fetch in flight. An encoder
  underrun after a slow fetch could leave a fetch pending after that release.
  This was found by reasoning and has no test.
- `make model` does not complete scenario 0 within 300 s per run on the
  loaded machine since the faulty node may send a vector there (about
  1,880,000 states for faulty node 0, no safety error, liveness unfinished
  at 420 s), and its runs with faulty nodes 1 to 3 were cut off.
- The cluster replays of the model findings sample every node once per
  cycle, so a split shorter than a cycle can be missed. Model findings 13 to
  15 have no cluster replay yet.
- The cluster tests member_foreign_id, member_three_lost,
  member_split_single, finding11_two_voters, finding12_lone_voter and
  forged_startup_armed have not been run yet, and the membership, finding,
  three_node_crash and forged_startup cluster tests have not been run again
  since the clique test changed, because the cluster build did not complete
  in the time available on the shared machine. The membership unit tests
  cover the new clique rule and the membership slot table.
- `make ci` is far over the ten minutes aimed at. `make test` took 48.1
  minutes on 8 cores. Its critical path is the cluster build (about 13
  minutes) followed by precision_armed (about 30 minutes of one core). The
  cost of a cluster time step grows with the square of the node count, and
  about a third of it is the sampling and evaluation of the RTL's concurrent
  assertions. On 2 cores `make ci` would need about three hours (16,946 s
  of test processor time plus the builds and the mutants), which is over the
  limit of CI.

SECDED on the message RAM, a second schedule table, selective wakeup, a
global-time export with a pulse-per-second output and a lockstep copy of the
protocol engine are later work.

## Build and test

You need Verilator 5.052, slang, and Yosys 0.69 with read_slang built in, on
the PATH, together with GNU make, gcc, g++, python3 and shuf. `make synth`
also needs the OpenROAD flow scripts (FLOW_HOME) and the IHP SG13G2 PDK.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the RTL file list |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | Every unit and top-level test, with one summary line |
| `make test-unit UNIT=<name>` | One unit testbench, for example `UNIT=msg_handler`, and `TEST=<test>` for one test |
| `make test-top` | The two-node top-level tests, and `TEST=<test>` for one test |
| `make test-cluster` | The cluster tests of up to eight nodes, and `TEST=<test>` for one test |
| `make formal` | The SymbiYosys proofs, outside CI |
| `make model` | The rumur model of startup, integration and membership, outside CI |
| `make mutants` | The one-line RTL mutants, each run against its test |
| `make synth` | Full-size synthesis and timing after floorplan |
| `make ci` | lint, elab, test and mutants |

The test command is:

```
make ci
```

`.ci/run` installs the Debian packages it needs, checks that verilator, slang
and yosys are present, and then runs `make ci`.
