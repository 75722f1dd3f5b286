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
  the symbol window, with the guardians unarmed and with every guardian armed.
- The configuration check of *Stanger-TTCC protocol*, including a NIT that a
  rate correction at its limit shortens, a candidate window of half a static
  slot that holds the precision, the offset limit and the drift, and the frame
  with 11 idle bits after the action point at every bit rate.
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
  survives the crash of one node and whose survivors go passive when they
  then lose each other.
- Startup checks against a faulty coldstart node: an integration candidate
  dropped by startup frames off its schedule in slot, cycle count or time, a
  check cycle that fails when frames off the schedule outnumber the fitting
  startup frames, and a plain node that checks three cycles, each later one
  with two senders of the first. The cluster tests replay the model check's
  findings 1, 2, 6 to 8 and 11 to 15.
- `make model`: the rumur model of coldstart, integration, membership and
  clique avoidance with four nodes, one of them faulty that may send any
  vector and at most five times, outside CI. Scenario 0 is split into three
  runs per faulty node, two for the safety properties with one vector of the
  faulty node and one for normal operation without it (*Stanger-TTCC
  verification*, section Model checking). All 17 runs pass, the longest in
  86 s with four threads at a load average of about 16.
- The return from NORMAL_PASSIVE after good double cycles, passive recovery
  after a disturbed cycle, active recovery of a node left alone, and wakeup
  with a listen before the pattern, refusal into running traffic and
  collision detection.
- The local bus guardian on its own clock: rate learning, checked
  resynchronization to cycle starts against bus evidence, provisional start,
  static, shadow, dynamic and startup windows, stuck and babble detection,
  its registers through a CDC handshake, and a reset of either clock domain
  alone.
- Message buffers with a parallel match table, a receive FIFO with an
  acceptance filter, double-buffered host transfers and buffer locks, and a
  match look-ahead bounded at 128 clk_i cycles.
- The buffer range check of *Stanger-TTCC interface*, which refuses a data
  write through a disabled buffer into the data of an enabled buffer, and
  output transfers that move data words only through a buffer enabled at
  their lock grant, so a read through a disabled buffer never returns two
  frames mixed.
- `make formal`: SymbiYosys proofs, run in parallel, that a single flipped
  sample never changes a decoded byte, that the guardian enables only inside
  the windows of its own slot table and schedule, that every clock
  correction lies within its limit and the offset midpoint between the good
  readings for 1 to 15 readings with up to k faulty, that no buffer lock
  is held by two transactions, that the message RAM codec leaves every
  clean word alone, corrects every single flip of the 39 bits and flags
  every double flip, and that buffer handoff is atomic on the
  whole message handler with 2 buffers and any data pointer, bounded at 41
  clocks after reset: no write reaches an enabled buffer's data without that buffer's
  lock, a sent frame and an output transfer see the message RAM as it stood
  at their lock grant, and the host reads an output half only after its
  transfer has ended. Their sizes and results are in *Stanger-TTCC verification*,
  section Proofs.
- AXI4-Lite register access with full backpressure, SLVERR rules, the
  configuration lock, two absolute timers and one relative timer, interrupt
  bits 0 to 22 on two lines, status vectors, and per-channel error counters.
- SECDED on the message RAM: every word carries 7 check bits of a Hsiao
  (39,32) code in two 1,024 x 8 check macros beside the data macros. A
  registered decode stage corrects single errors and flags double errors,
  corrected words are written back through a queue of 3 with the drop rule
  of *Stanger-TTCC interface*, a background scrub reads every word at least
  once in 100 ms, and the whole RAM is written with zero words after a
  clk_i reset before any client runs. An uncorrectable word has the outcome
  that the specification gives for its reader: a frame sent whole with its
  CRC inverted, a silent slot, a dropped commit, a skipped FIFO buffer, a
  marked output transfer or a refused data-only input transfer. Host
  registers give the corrected and uncorrectable counts, one record of each
  kind, two interrupt bits and an injection register that plants one or two
  flipped bits in the next write of any word.

## Release 1.0

Release 1.0 is the commit tagged `v1.0`. It contains every feature listed
under What works now except SECDED on the message RAM, which came after it.
The later work named at the end of Known issues is not part of it either. These checks were run on its RTL and testbench:

| Check | Result | Command |
|---|---|---|
| Lint, elaboration, the unit, top-level and cluster tests with the three targets, coverage, proofs and mutants | passed: 319 test runs passed and one known failure, 99.2% of lines and branches, 126 of 126 cover bins, 8 of 8 proofs, 30 of 30 mutants killed or proved equivalent, 85.4 minutes | `.ci/run` |
| Layout of each block | 11 of 11 blocks routed with no router violation and no negative slack, the guardian on an earlier tree with the same guardian RTL (see Layout) | `make pnr`, one block at a time |
| Full-size synthesis, timed after floorplan | 149,034 cells, setup +4.10 ns on clk_i and +4.33 ns on bg_clk_i at the slow corner | `make synth` |
| Netlist reset check and top-level test | passed, with the full-size netlist as node 0 beside an RTL node 1 | `make gls` |
| Model check of startup, integration and clique avoidance | 17 of 17 runs passed, the longest in 86 s with four threads at a load average of 16 | `make model` |

`.ci/run` ran on a commit that differs from the release only in its
documents, the gate-level script (`scripts/gls.sh`, outside CI) and three
line numbers of the mutant table. `make synth`, `make gls` and the layouts
of the engine units and the message handler ran on trees with the same RTL
of those blocks. `make model` was run on a tree with the same model and
scripts as the release, before the last RTL changes, which it does not
read. The guardian
layout was not run again, because its RTL has not changed since its
routed run. `make test-extra` (the armed precision and restart runs and the
16-byte noise run) was not run on the released tree. The armed figures and
the 16-byte noise figure in Measured results are from a later tree, with the
message RAM protection.

## Measured results

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Clock precision, 8 nodes, 6 sync nodes with one two-faced, clk_i across +-1,500 ppm with jitter, 200 cycles of 250 us, guardians unarmed | within 1 us | 204.8 ns | `make test-cluster TEST=precision` |
| The same with every guardian armed, empty payloads, D = 5 MT | within 1 us | 204.5 ns | `make test-cluster TEST=precision_armed`, one of the runs of `make test-extra` |
| Restart from reset, 1 ms cycles, 4 coldstart nodes, the leader crashed before its CAS | within 10 ms | 6.163 ms unarmed, 8.196 ms armed | `make test-cluster TEST=restart_before_cas` and `TEST=restart_before_cas_armed` (`make test-extra`) |
| The same, the leader crashed just after its CAS | within 10 ms | 7.208 ms unarmed, 9.243 ms armed | `make test-cluster TEST=restart_after_cas` and `TEST=restart_after_cas_armed` (`make test-extra`) |
| The same, the leader crashed after its first startup frame | within 10 ms | 7.234 ms unarmed, 9.270 ms armed | `make test-cluster TEST=restart_cycle0` and `TEST=restart_cycle0_armed` (`make test-extra`) |
| The same, the leader crashed in cycle 2 | within 10 ms | 6.105 ms unarmed, 8.139 ms armed | `make test-cluster TEST=restart_cycle2` and `TEST=restart_cycle2_armed` (`make test-extra`) |
| Frames accepted with each sample inverted at 1e-3, two nodes, 16-byte payloads | at least 99.9% of 5,000 frames | 5,005 of 5,005 (100%), no wrong content delivered | `make test-top TEST=noise`, one of the runs of `make test-extra` |
| The same with payloads of 0 to 254 bytes, four parts | at least 99.9% of 5,000 frames | 5,009 of 5,010 (99.98%), no wrong content delivered | `make test-top TEST=noise_254_a` to `_d` |
| Cycle start agreement, two nodes at +1,500 and -1,500 ppm with jitter | within 1 us | 206.9 ns | `make test-top TEST=drift` |
| Cells after synthesis, with the guardian | | 158,232 cells with the eight SRAM macros, 3.28 mm2 (release 1.0: 149,034 with six, 3.05 mm2) | `make synth` |
| Cells per unit in that synthesis (hierarchical) | | message handler 55,320, guardian 25,742, POC 18,273, membership 12,471, time base 11,073, host interface 11,232, media access 6,271, clock sync 6,157, frame processing 5,844, channel encoder 1,620 and 1,628, channel decoder 2 x 1,288, top level 22, reset synchronizer 3 | `make synth` |
| Setup slack at 80 MHz after floorplan, slow corner | no negative slack | +2.10 ns on clk_i (from a message RAM data macro through the decode to its register), +4.06 ns on bg_clk_i. The bounded paths between the clocks are not checked at this stage (see Layout) | `make synth` |
| Setup slack at 80 MHz after detailed placement, slow corner | no negative slack | -0.13 ns on clk_i, -0.87 ns on bg_clk_i, before the repair of the next stage | the flow's `place` target, then `scripts/timing_report.sh -r 3_detailed_place` |
| Slack at 80 MHz after clock tree synthesis and the flow's timing repair, setup at the slow corner, hold at the fast corner | no negative slack | setup +0.20 ns on clk_i, +0.05 ns on bg_clk_i, hold +0.20 ns on both | the flow's `cts` target, then `scripts/timing_report.sh -r 4_cts_final` |
| Layout of every block, routed | every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack at either corner | see Layout below | `make pnr`, one block at a time |
| Control outputs after reset from unknown state, Icarus with the PDK's cell models, full-size netlist with SECDED (158,232 cells) | every control output known | 2,449 samples (one in reset and 2,448 cycles after the release, past the end of the message RAM initialization), none unknown (with the resets left released, all 2,449 unknown, as the check requires) | the reset check of `make gls` (`dv/gls/tb_gls_reset.sv`) |
| Top-level test on the full-size netlist with SECDED, two_nodes_static with the netlist as node 0 beside an RTL node 1, from random register contents | passes | passed, 0 errors. 100 received frames checked against the model at the two hosts, 190 frames of both nodes checked on the wire, ECC_COUNT 0 in both nodes, 38.6 ms simulated | the top-level test of `make gls` |
| Line and branch coverage of the RTL (Verilator's statement and branch points), from the runs of `make test`, release 1.0 | 90% in every unit | 99.2% of line points (2,258 of 2,276) and 99.2% of branch points (1,375 of 1,386) over the design, every unit at 94.7% or more of its lines and 95.7% or more of its branches | `make coverage` after `make test` |
| Cover point bins of the test plan, release 1.0 | every bin hit | 126 of 126 bins hit | `make coverage` after `make test` |
| Proofs, release 1.0 | every proof passes | 8 of 8 pass, 263 s of processor time, in parallel with `make test` | `make formal` |
| Mutants, release 1.0 | every row killed or proved equivalent, at most two waived | 27 killed, 3 proved equivalent, none waived, 112 s with 8 jobs | `make mutants` |
| `.ci/run` on 8 cores (lint, elab, test, coverage, formal, mutants), release 1.0 | at most 30 minutes | 85.4 minutes, with four layout runs of two and three cores, `make synth` and `make gls` sharing the machine at a load average of 17 to 20. Builds 4,282 s of wall time and 3,624 s of processor time summed, test runs 26,936 s and 11,250 s, proofs 263 s of processor time. Missed | `.ci/run` |
| `.ci/run` held to two cores (`taskset -c 0,1`, STG_JOBS=2), release 1.0 | at most 100 minutes | Not measured. The processor time of the 8-core run gives at least 132 minutes. Missed | `.ci/run` |
| Build of the eight-node cluster testbench with coverage, in `make test` on 8 cores, release 1.0 | | 1,608 s, 1,681 s of processor time, beside the layout runs | `make test` |
| Line and branch coverage of the RTL, this tree with SECDED | 90% in every unit | 99.2% of line points (2,486 of 2,506) and 99.1% of branch points (1,515 of 1,528) over the design, every unit at 95.7% or more of its lines and 95.7% or more of its branches | `make coverage` after `make test`, in `.ci/run` |
| Cover point bins of the test plan, this tree | every bin hit | 143 of 143 bins hit | the same run |
| Mutants, this tree | every row killed or proved equivalent, at most two waived | 31 killed, 4 proved equivalent, none waived, 476 s | `make mutants`, the same run |
| `.ci/run` on 8 cores, this tree | at most 30 minutes | 83.2 minutes (4,993 s) on a clean clone of commit d0d90f2, whose RTL and tests are those of this tree, with nothing else running. 621 checks passed, among them 429 test runs and 9 of 9 proofs, and the known sr1_walk_no_sync and shadow_stops_seed105 failed as known. Missed | `.ci/run` |
| Proofs of the message RAM protection | every proof passes | msg_codec passes at depth 1 (complete, 3 s), msg_handoff passes at 41 clocks (186 s of processor time), msg_lock passes with the drop of a lock after a bad header read | `make formal PROOF=<name>`, each run alone |

### Layout

Each block is laid out by `make pnr` to the end of detailed routing and
checked by `scripts/timing_report.sh --signoff` on its final report. The
slacks are in ns, from the routed database with extracted parasitics, setup
and hold at both corners (slow: 1.08 V, 125 C; fast: 1.32 V, -40 C), and
recovery and removal at every asynchronous reset pin. The engine units and
the message handler have one clock (clk_i) and receive the synchronized
reset on rst_n_i, which is timed as a clk_i input, so their recovery and
removal figures are those of their own reset trees. Cells are counted after
the synthesis step of the same run.

Each block was laid out by `make pnr PNR_BLOCKS=<block>` on a clean copy
of the commit that the list below names. Each of these commits has the RTL
of its block, the constraints and the flow configuration of this tree.

- guardian: 7dfa5d7, with `PNR_CORES=4`.
- msg_handler: 25b1c1f, with `PNR_CORES=3`.
- media_access and chan_enc: 5f77f7a, with `PNR_CORES=2`.
- The seven other blocks: eb839b6, with `PNR_CORES=2`. Their RTL has not
  changed since.

The runs shared the 8-core machine with each other, with testbench builds
and with `make synth` and `make gls`, so the wall times are those of a
shared machine.

| Block | Cells after synthesis | Setup, slow | Setup, fast | Hold, slow | Hold, fast | Recovery / removal, slow | Recovery / removal, fast | Router DRC violations | Unrouted nets | Wall time | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| guardian | 26,046 | +5.152 (clk), +0.980 (bg_clk) | +7.288 (clk), +7.809 (bg_clk) | +0.340 (clk), +0.136 (bg_clk) | +0.163 (clk), +0.090 (bg_clk) | +5.947 / +0.664 | +7.632 / +0.258 | 0 | 0 of 26,338 | 7,966 s | passed |
| msg_handler | 22,057 | +0.017 | +3.285 | +0.311 | +0.196 | +5.369 / +0.869 | +7.369 / +0.482 | 0 | 0 of 25,172 | 3,069 s | passed |
| time_base | 10,772 | +1.399 | +5.726 | +0.286 | +0.193 | +5.686 / +0.628 | +7.435 / +0.500 | 0 | 0 of 10,680 | 3,584 s | passed |
| clock_sync | 6,470 | +2.762 | +4.578 | +0.353 | +0.194 | +5.725 / +0.499 | +7.462 / +0.434 | 0 | 0 of 6,807 | 2,110 s | passed |
| poc | 18,989 | +0.836 | +4.588 | +0.267 | +0.200 | +5.793 / +0.727 | +7.475 / +0.523 | 0 | 0 of 19,010 | 6,679 s | passed |
| host_if | 11,068 | +1.962 | +6.007 | +0.248 | +0.192 | +5.304 / +0.877 | +7.298 / +0.597 | 0 | 0 of 13,439 | 5,369 s | passed |
| membership | 12,858 | +1.870 | +5.924 | +0.405 | +0.193 | +5.340 / +1.115 | +7.312 / +0.691 | 0 | 0 of 14,137 | 5,022 s | passed |
| frame_proc | 5,769 | +1.597 | +5.860 | +0.282 | +0.192 | +5.691 / +0.633 | +7.442 / +0.503 | 0 | 0 of 6,987 | 2,327 s | passed |
| media_access | 6,676 | +0.552 | +3.105 | +0.262 | +0.195 | +5.673 / +0.613 | +7.433 / +0.471 | 0 | 0 of 7,090 | 1,338 s | passed |
| chan_dec | 1,277 | +6.250 | +7.628 | +0.271 | +0.190 | +6.396 / +0.479 | +7.704 / +0.475 | 0 | 0 of 1,526 | 584 s | passed |
| chan_enc | 1,651 | +4.731 | +7.044 | +0.394 | +0.196 | +5.940 / +0.651 | +7.521 / +0.530 | 0 | 0 of 2,078 | 478 s | passed |

The guardian has both clocks. Its bounded paths between them have +6.623
(slow) and +7.918 (fast) from clk_i to bg_clk_i, where the worst path runs
from rst_n_i to the reset pin of the bridge reset synchronizer, and +11.601
and +12.141 from bg_clk_i to clk_i, from the response handshake's data
register to its capture register. The fast-corner hold slack of +0.090 on
bg_clk_i, at a data pin of its SRAM macro, is positive but under the flow's
repair margin of 0.2. Its worst setup path on bg_clk_i runs from the time
base's rate numerator through the microtick increment to its rest position.
The guardian run shared the machine with `.ci/run`, `make gls` and
testbench builds at a load average of 9 to 24, which accounts for its wall
time.

The worst setup path of the message handler runs from its register bus
input (rbus_req_i) to the read enable of the host buffer macro, with
+0.017 ns at the slow corner. This is a port-to-macro path, which the input
delay of 30% of the period leaves 8.75 ns, and it is not in logic that the
last change touched. On the earlier layout the worst path ran from a data
macro through the bank select and the syndrome to the decode stage's output
register, with +0.662 ns. The four message RAM macros, the host buffer and the two
transient buffers are placed by `syn/msg_handler_macros.tcl` (the message
RAM macros side by side with the check macros between the data macros, pins
towards the core), because the flow's macro placer stacked the transient
buffers pin to pin and the global router then stopped on a known OpenROAD
fault (GRT-0183) at a buffer that repair placed over a macro edge.

The precision figure fell from 649.4 ns in the previous measurement of the
same test. Between the two runs the testbench's line delay model was
corrected (an edge overtaken by a later edge is now dropped) and plain nodes
check three cycles before they become active. Which of the two moved the
figure was not traced. The restart times grew by about 1 ms with the third
check cycle of plain nodes, and the armed runs need D = 9 MT. The slack from
`make synth` is measured before placement, with ideal clocks, and the
placement figure is taken before clock tree synthesis, so hold is not checked
there. The `make synth` figures are from commit 7dfa5d7, whose synthesized RTL
is that of this tree. Placement and clock tree
synthesis of the whole controller were run on an earlier tree, before the
last change of the POC (the steady set of plain nodes, the timed
pair and the drift allowance of the next cycle), which adds a 64-bit set
register and widens one compare, and before the media access held the lock
of an unsent frame until the encoder's fetch ends, which adds one term to a
release condition, and before the host registers passed the POC command on
unregistered, which puts an AND of six flops in front of the POC's command
logic. The same flow on the tree before the timed
candidate drop and the clique test voters left +0.10 ns (clk_i) and +0.45 ns
(bg_clk_i) of setup slack after clock tree synthesis. The worst paths after
clock tree synthesis run from the time base's running flag to an encoder's
vector register (clk_i) and from the guardian time base's slot count to its
slot register (bg_clk_i). The guardian time base has since been changed to
take its slot end from registered thresholds that the rate increment only
selects, which takes an adder and a compare off that path, and the guardian
registers to compute their schedule figures with one shared multiplier.
The guardian layout figures are from a tree with these changes, where its
worst path after clock tree synthesis runs from the sync unit's scan index
to the time base's rest position.

The full controller synthesizes to about 149,000 cells, past the 40,000 at
which a block is laid out whole, so `make pnr` lays out eleven blocks from the
one configuration (`syn/config.mk`, selected by STG_BLOCK) and SDC
(`syn/constraints.sdc`):

- The guardian, whole and at full size.
- The message handler with 32 of its 128 message buffers, which keeps every
  SRAM macro type and every path shape of the buffer logic (match, commit,
  FIFO, host transfer) at a quarter of the table.
- Each unit of the protocol engine alone, at full size with its submodules:
  time base, clock sync, media access, POC, membership, frame processing,
  channel decoder, channel encoder and host interface. The engine outside
  the message handler is past 40,000 cells, and each unit is well below it.

A unit laid out alone is timed at its own ports with the input and output
delays of the controller's pins (30% of the period each). Its rst_n_i
carries the output of the controller's reset synchronizer and gets the same
delays, which leave 3.75 ns for the synchronizer and the reset tree between
the units. Only the controller's raw reset pins and the guardian's
bg_rst_n_i, which enter reset synchronizers alone, are false paths. The
paths between units are not timed in any layout block, only by `make synth`
after floorplan, which leaves recovery and removal out because the reset
nets are not buffered before placement.

The two clocks are asynchronous. Every path from one to the other runs
through a synchronizer or the data of a handshake, which the destination
takes two to three of its periods after the request, so each such path is
bounded by one destination period (12.5 ns) without clock latency, and hold
is not checked across. The guardian block has both clocks, and its sign-off
report gives the worst of these paths each way. After floorplan the whole
controller's reset net from its synchronizer is not yet buffered, and the
worst of these paths runs on it to the guardian's bridge reset synchronizer,
so `make synth` leaves the bounded paths out at that stage and says so.

The message RAM read word of the encoder fetch is registered before
fetch_rsp_o, because without that register the message handler missed setup
by 1.47 ns at the slow corner on the path from a RAM bank through the bank
read mux to that port. In media access the path from tb_i and cfg_i through
the minislot grid and the start decision to tx_go_o, cas_go_o and
mts_sent_o had no margin when the unit was laid out alone (+0.02 ns after
the flow's `cts` target, which repairs setup only up to zero). The dynamic
segment now compares the frame with every room the clock can leave and
selects afterwards, takes the transmit action point from registered slot
state and registered minislot fields, and ORs the three starts, which
exclude each other. Function and cycle timing are unchanged, and assertions
in both modules check the equivalence and the invariants it relies on. The
32 buffers are set by the top-level parameter of the block (Buffers of
stg_msg_handler, MsgBuffers of stg_ttcc for the reduced controller), which
`syn/config.mk` passes to synthesis through the flow's VERILOG_TOP_PARAMS.
The SRAM macros get a Metal5 grid over their Metal4 supply bars, with VDD!
and VDDARRAY! on VDD and VSS! on VSS (`syn/pdn.tcl`).

After the flow's final report, `syn/signoff_report.tcl` writes the nets left
without wires, the worst setup and hold path of each corner and clock, the
worst recovery and removal path to the asynchronous reset pins, in a block
with both clocks the worst path from each clock to the other, the
source of every asynchronous reset and set pin, the connection of the VDD
and VSS grids and the Metal4 to Metal5 vias on each macro supply pin. It
finds the source by tracing each pin back through buffers and inverters to
a port, a tie cell or another cell. `scripts/timing_report.sh --signoff`
checks these figures together with the router's DRC count and takes the
clocks to expect from the routed block's constraints. It fails on a missing
figure, also a missing recovery, removal or crossing figure, and accepts a
block without SRAM macros only when its synthesized netlist has none
either.

`make gls` takes the full-size netlist of `make synth` and runs two checks.
The reset check (`dv/gls/tb_gls_reset.sv`) starts the netlist in Icarus with
the PDK's cell models (`-gno-specify`) and every register unknown, holds both
resets, releases them and checks for 2,448 cycles that txd_o, txen_n_o,
bgen_n_o, irq_o and the AXI valid and ready outputs are known. The check
runs past the 2,048 cycles of the message RAM initialization, because the
RAM is read only after it. A second run with the resets left released must
fail the same check. The top-level test
two_nodes_static then runs in Verilator from random register contents, with
the netlist as node 0 and the RTL as node 1 (`dv/gls/stg_dv_gls_node.sv`,
which `tb_top` takes under STG_NETLIST). It runs as in `make test-top`
(seed 1, 10 Mbit/s, 24 cycles in normal operation), so each host checks
every frame it receives from the other node against the reference model, and
the wire monitor checks every frame of both nodes against the schedule.
At the end each host reads ECC_COUNT, which must be 0 because nothing is
injected. Yosys first flattens the netlist over the cells' Liberty functions
and renames its top stg_ttcc_netlist. Verilator's gate optimization is turned
off for this build (`-fno-gate`), because it did not finish within 14
minutes on the netlist beside the testbench. Both checks use the PDK's
functional SRAM models of the macros that the flow configuration lists, for
the gate-level runs only. The netlist build of the top-level testbench leaves out the covergroups and proof checkers, which
bind to RTL modules, and the tests that read internal registers
(`dv/gls/include`).

`make gls` ran on a copy of commit 7dfa5d7, whose RTL is that of this tree,
with `STG_BUILD_JOBS=1` at `nice 5`, right after `make synth` in the same
copy, beside a layout run, `.ci/run` and testbench builds at a load average
of 9 to 24. It took the netlist of that `make synth` (158,232 cells) and
took 9,696 s in all, with these steps. Peak memory was not measured. On an
earlier tree at a load average of 3 to 5 the same steps took 2,233 s, with
467 s for a synthesis of its own.

| Step | Wall time |
|---|---|
| Netlist of `make synth` taken | 7 s |
| Reset check in Icarus, build and run | 607 s |
| Reset check with the resets left released | 300 s |
| Flattening of the netlist in Yosys | 689 s |
| Verilator translation of tb_top with the netlist node | 2,426 s |
| C++ compile, 1 job | 3,541 s |
| two_nodes_static, 38.6 ms simulated | 2,109 s |

## Known issues

Not built or not tested yet:

- The armed precision and restart runs of `make test-extra` were run on
  commit bb606ab, whose guardian counts at the learned rate outside a run
  as this tree's does. Its guardian ends a run one tick after the stop
  instead of at it, and clears the time base's phase at every new rate
  interval. All five passed with the figures in Measured results, which are
  the same as on the tree before the change. The cluster runs
  guardian_rate_late_2950 and guardian_rate_late_2600 passed on that commit
  as well. They were not run again on this tree. The 16-byte noise figure is
  from the tree with the message RAM protection before its last fixes (the
  FIFO skip with the read pointer still moving, the ECC_INJECT rewrite in
  the clock of a hit and the injection during the initialization), where
  all six runs of the list then passed (6,213 s with 2 jobs), and it was not
  run again after those fixes.
- The host model of the top-level tests abandons a transfer cut by the
  node's reset, and only the background monitors allow that loss and drop
  their sample. The buffer transfers of a node's own service loop still
  allow none, so a test that crashes a node during one of them stops with
  the loss as an error. A reset pulse shorter than one clock is not seen by
  the host model, and a transfer to a node whose clocks are stopped waits as
  long as they are.
- No top-level test drops a FIFO frame after a skip. ecc_fifo plants one
  bad buffer and pops every frame before the FIFO fills, so the reference
  model's drop at a full buffer behind a skipped one and at a second bad
  buffer is not run. The message handler unit tests ecc_fifo_reread,
  ecc_fifo_wrap and ecc_fifo_double cover those cases in the design.
- No layout block contains a path between two units of the engine. `make
  synth` times those paths after floorplan only, with ideal clocks and
  without wires (+2.10 ns on clk_i at the slow corner). The worst clk_i
  path of the whole controller after clock tree synthesis, measured on an
  earlier tree, ran from the time base to an encoder. The encoder registers
  taken off the start strobe, which are to remove that path, are timed
  only by `make synth`.
- The top-level test of `make gls` simulates the netlist without delays and
  with cell models written from the cells' Liberty functions, not with the
  PDK's Verilog models that the reset check uses in Icarus. It runs one
  test, two_nodes_static, and `make gls` is not part of CI.
- A unit laid out alone is timed at its own ports with the input and output
  delays of the controller's pins (30% of the period each), its reset input
  included. The reset tree between the units is budgeted, not laid out, and
  `make synth` does not time the recovery and removal of the whole
  controller. A path that crosses a unit from an input port to an
  output port therefore has 4.75 ns at 80 MHz. The worst setup path of media
  access is of that kind, from tb_i to tx_go_o, with +0.552 ns at the slow
  corner after routing. The message handler's worst path, from rbus_req_i
  to a macro pin, has +0.017 ns.
- `.ci/run` took 83.2 minutes on 8 cores on this tree, with nothing else
  running, against the 30 minutes of the requirements. Its builds summed 4,065 s of wall time and 6,596 s
  of processor time, its test runs 22,213 s and 22,172 s, and `make test`
  alone took 4,504 s, so the test runs bound it. The cluster list took
  15,274 s of it, with guardian_rate_late (1,617 s) and precision (1,495 s)
  the longest runs. An earlier run on the tree before the last guardian
  change took 63.4 minutes beside testbench runs of one or two jobs, with
  test runs of 13,271 s summed and `make test` at 3,418 s. The added cluster
  test and the five guardian unit tests account for about 1,800 s of the
  difference. The rest was not traced: precision and the four noise_254
  parts took the same time in both runs. On release 1.0 it took 85.4 minutes on 8 cores beside four
  layout runs, `make synth` and `make gls`, and about 15,800 s of processor time (builds,
  test runs, proofs and the mutant runs), so at least 132 minutes on 2
  cores, against 30 and 100 minutes. CI stops a run at 120 minutes, so a
  machine with 2 cores would not finish it. The run had 320 test runs, 319 passing and one
  known failure, with the message handler unit tests overlap and
  overlap_read and the top-level test overlap_write new. An earlier run of
  64.8 minutes beside a two-core layout run summed the wall time of the
  test runs and gave about 25,000 s.
  Earlier work ran the message handler's 128-entry searches only in the
  clocks that read them, held bg_clk_i in the unarmed tests and shortened
  the static exchange at 5 and 2.5 Mbit/s and nine dynamic and shadow
  cluster tests with every check kept (*Stanger-TTCC verification*, section
  Simulation speed). In an earlier run of 61.9 minutes
  the cost was the testbench builds (6,129 s, the two tb_top builds 4,893 s
  of it), the cluster list (9,764 s, precision 1,488 s alone), the two-node list
  (5,042 s, the four parts of the 0 to 254-byte noise target 3,443 s) and the
  unit lists, proofs and mutants. Cluster tests with three or four nodes cost
  about 7 s of processor time per node and simulated millisecond in the
  eight-node build against about 4.3 s in a build of their size, because the
  idle nodes take part in every time step; a node built as its own Verilator
  library gained too little to keep, and one eight-node build for both lists
  costs more than the build it saves. The host register read mux, the
  configuration fan-out and the per-clock membership loop of the FIFO are the
  largest remaining clk_i costs of a node.
- `make model` stays within its limit of 300 s per run with a margin of
  about three at a load average of 15. On a machine loaded twice as much an
  earlier version of the model ran past the limit, and a run that does not
  finish fails. The proof of normal operation in a cold start allows the
  faulty node four transmissions, not five, and no vector.

Failing tests, marked known in their test lists:

- sr1_walk_no_sync (guardian unit), a limit of the specification
  (*Stanger-TTCC protocol*, Bus guardian, Limits). With no sync frame on the
  bus only the prediction is checked, so a faulty engine can walk the windows
  by just under the tolerance every cycle, and a two-faced sync node can drag
  them by twice the tolerance (tr3_two_faced_follow).
- shadow_stops_seed105 (media access unit), the shadow_stops case with seed
  105 instead of 18. The StageFree assertion of media access fires about
  100 ns after a CAS restart that follows a schedule stop by 9 us, while the
  testbench's encoder model of the earlier frame may still be busy. Four
  other seeds from 100 to 140 fail that assertion as well, one reports a
  frame start off the action point and one a transmit request that differs
  from the model. Whether the testbench or the design is wrong was not
  traced.

Open issues in what is built:

- The guardian calls a frame the node's own when txen_n_o is low at the
  tick it decodes the header. A faulty engine that releases txen_n_o a few
  bits before the end of a header whose CRC ends in 1s has its frame taken
  as another node's, a candidate in UNSYNC or a startup frame of another
  node in PROVISIONAL, and can so bring its guardian to SYNC alone. This was
  found by a review of the guardian's rules and is not tested.
- The guardian's configuration rules bound the cycle tolerance from below
  and by C - N x S, but not against the window offset. With the figures of
  the example in *Stanger-TTCC protocol*, Bus guardian, Configuration, a
  faulty engine can start 420 ticks early in SYNC, agree with every
  deviation, and open its owner window while the previous slot's owner may
  still send. Found by the same review, not tested.
- While a start is overdue (C < p <= C + tol) in SYNC or PROVISIONAL, a frame
  is neither checked nor a candidate. After a CAS collision the guardian of
  the node that aborts can drop the winner's frame as it enters BLOCKED and
  then refuse the node's first start, which can lose that startup attempt.
  Found by the same review, not tested.
- The deviation majority of a synchronized guardian counts slots, not nodes.
  It holds while the sync frames of one faulty node that carry the right
  count are no more of the cycle's readings than the midpoint discards at
  each end, which the clock synchronization needs as well. A faulty node that
  sends more such frames, more than the tolerance off time and inside its own
  windows, has the node's correct cycle starts refused, so the guardian
  blocks the node's frames in every other cycle or more often (*Stanger-TTCC
  protocol*, Bus guardian, Limits). This was worked out from the
  specification, and no test runs it.
- While unsynchronized, and in the first cycle of a synchronized run, the
  guardian counts at its learned rate, a whole number of ticks per 1,024
  macroticks, which can be off by up to cycle_len / 1,000 + 1 microticks
  over a cycle. The margin and tolerance rules hold this only in the offset
  correction term that these counts do not need, so a configuration whose
  offset limit is smaller than that, with the margin or the tolerance at its
  lower bound, can have a correct start refused or a correct frame's edge
  cut by up to the difference (*Stanger-TTCC protocol*, Bus guardian,
  Limits). Worked out from the specification, not tested.
- The FIFO read pointer passes a buffer whose frame left by a data read or a
  configuration write in about five clk_i cycles. When the host reads or
  rewrites many members one after the other, a FIFO commit can wait for the
  ring up to about 8 us, close to the 9 us before its transient buffer is
  needed again. This was worked out from the RTL, not measured.
- SECDED covers the message RAM only. The two transient buffers and the
  halves of the input and output buffers (stg_ram_2p macros) carry no check
  bits, so a flipped bit there reaches a frame or the host unnoticed.

- While exactly two good nodes send vectors, as when a third node joins late,
  one vector of a faulty node that only one of them receives gives the two
  different memberships (finding 11 of the model check). No rule of
  resolution can remove this, so the specification states it as the fault
  hypothesis (three correct voters), and finding11_two_voters shows the case.
- A faulty coldstart node that keeps sending startup frames out of phase with
  the cluster keeps an aborted leader from integrating for as long as it
  sends, because each such frame drops the leader's kept frame
  (forged_startup shows 16 cycles of it). Behind an armed guardian with no
  accepted cycle start none of these frames reaches the bus, and the leader
  enters NORMAL_ACTIVE 3.93 cycles after its cycle 0 begins and stays there
  (`make test-cluster TEST=forged_startup_armed`). A faulty engine whose guardian is synchronized
  has its own frames cut after the header when their slot ID or cycle count
  is off the schedule (unit tests own_cycle and own_cycle_5m, and the cluster
  test guardian_own_cut with two cycles of such frames from a plain node).
  The model limits the faulty node to five transmissions and cannot show a
  faulty node that keeps sending.
- Without the bound on the faulty node's transmissions the model check splits
  the cluster into two cycle counts (finding 16 of *Stanger-TTCC
  verification*, section Model checking), with a faulty node that sends in
  two windows of one cycle and with cycle counts other than its guardian's.
  The specified guardian allows neither, but the model's guardian checks
  neither, so `make model` keeps five transmissions. The cluster test
  finding16_split shows the split without a guardian, which ends when active
  recovery restarts the node that is ahead, and finding16_armed shows none
  behind the armed guardian.
- In cycles of 128 static slots and more, a pair shifted by one slot whose
  sender also drifts toward the kept schedule still passes the timed test of
  the next cycle. Only the schedule fit then catches a node that integrated on
  it.
- The membership slot table (MEMBER_SLOT) is unchecked after reset, and the
  configuration check does not test it, so a node ID counts in any slot until
  the host writes the table. A node active alone has an empty M and never
  finds itself in a minority.
- With armed guardians the margin must cover the offset correction limit, the
  drift of a cycle and the precision, and it must stay below D. In cycles of
  250 us, eight static slots then fit only with D = 5 MT, empty payloads and
  an offset correction limit of at most 249 uT, which is how precision_armed
  runs. The unarmed precision test keeps payloads and D = 4 MT.
- A node that integrates inside the dynamic segment has no dynamic slots in
  that cycle.
- With a recovery of 0, a node that the clique test sends passive after the
  rest of its cluster crashed stays in NORMAL_PASSIVE on its old schedule,
  because passive recovery is off. It sends nothing, so the others can start
  again, but it leaves only through the return to active, the halt limit or
  a host command. The unit test passive_no_recovery shows this. The cluster
  test lone_recovery_0 runs a recovery of 0, but its plain node is active
  alone, so it shows active recovery and not this case.
- The time base spreads a negative offset correction over at most half of the
  NIT, so the configuration check demands a NIT of at least twice the offset
  correction limit plus 2 MT.
- A bad byte start followed by 11 high bits lets the decoder see idle inside a
  broken frame and restart on the following bits. This yields a coding error,
  never a good frame.
- The proofs are bounded and narrowed: the decoder's single-flip check at
  230 steps, one byte, and the guardian enable proof at 48 ticks of a
  two-slot schedule. The midpoint bound for 1 to 15 readings is shown in
  three parts (the lists, the counting step and the clock sync unit with free
  lists at 40 clocks), of which the first two use readings of 4 bits. The
  end-to-end midpoint proof through the real lists reaches 7 readings.
  The atomic handoff proof runs the message handler with 2 buffers,
  payloads of at most 2 words and any data pointer, bounded at 41 clocks.
  The first 16 clocks are the initialization of its 16-word message RAM, so
  25 clocks of traffic are checked, against 32 before the message RAM
  protection, and the proof takes a stand-in of the codec that reports
  every word clean (sound because the injection is tied off and the codec
  proof covers the code).
  abc pdr, run on an earlier harness with a fixed data range per buffer,
  closed only 4 of its 11 assertions without a bound, and was not run on
  the present one.

A second schedule table, selective wakeup, a global-time export with a
pulse-per-second output and a lockstep copy of the protocol engine are later
work.

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with read_slang built in and
SymbiYosys, on the PATH, together with GNU make, gcc, g++, python3, shuf and
ccache. `make synth` also needs the OpenROAD flow scripts (FLOW_HOME) and the
IHP SG13G2 PDK, as do `make pnr`
and `make gls`, which also needs Icarus Verilog 13.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the RTL file list |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | Every unit, top-level and cluster test of the CI lists, with RTL line and user coverage, and one summary line |
| `make test-extra` | The runs outside CI (`tests_extra.txt`): the armed precision and restart runs, two guardian cluster variants and the 16-byte noise run |
| `make test-unit UNIT=<name>` | One unit testbench, for example `UNIT=msg_handler`, and `TEST=<test>` for one test |
| `make test-top` | The two-node top-level tests, and `TEST=<test>` for one test of either list |
| `make test-cluster` | The cluster tests of up to eight nodes, and `TEST=<test>` for one test of either list |
| `make coverage` | Merges the coverage data of `make test` and reports it per unit, failing on a missing run, an unlisted short unit or an unhit cover bin without a reason |
| `make formal` | The SymbiYosys proofs of `dv/formal/proofs.txt` in parallel, with one summary line, and `PROOF=<name>` for one proof |
| `make model` | The rumur model of startup, integration and membership, outside CI |
| `make mutants` | The one-line RTL mutants, each run against its test |
| `make planted FAULT=<id>` | One deliberate test bug on a copy of the tree, expecting its assertion, outside CI |
| `make synth` | Full-size synthesis and timing after floorplan |
| `make pnr` | Layout of the guardian, the 32-buffer message handler and each unit of the protocol engine at 80 MHz, checked at both corners, outside CI (PNR_BLOCKS selects blocks, for example `PNR_BLOCKS=poc`, PNR_CORES sets the cores, 3 by default) |
| `make gls` | Reset check of the synthesized netlist in Icarus and one top-level test on it in Verilator, outside CI |
| `make ci` | lint, elab, test, coverage, formal and mutants, with one summary line |

The test command is:

```
make ci
```

`.ci/run` installs the Debian packages it needs, checks that verilator, slang,
yosys and sby are present, and then runs `make ci`. STG_JOBS sets the number
of jobs of every step (all cores by default). `make test` keeps its builds,
their compiles and its runs within that number and starts the longest runs
first, and `make ci` runs the proofs at a lower priority beside the tests.
