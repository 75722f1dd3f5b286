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
 | Host interface: registers, configuration lock, interrupts                 |
 +-------+-------------------------------------------+-----------------------+
         | commands, configuration, status           | register bus
 +-------v----------------+          +---------------v----------------------+
 | Protocol operation     |          | Message handler: 8 KB message RAM,   |
 | control: states,       |          | match table, buffer locks, FIFO,     |
 | startup, error counter |          | input and output buffers             |
 +---+--------------^-----+          +----+--------------+-------------^----+
     | run,         | correction          | match,       | payload     | slot
     | integrate    | good or failed      | lock         | words       | result
 +---v---------+  +-+------------+   +----v---------+    |   +---------+--------+
 | Time base   |<-+ Clock sync   |   | Media access |    |   | Frame processing |
 | uT, MT,     |  | midpoints of |   | static       |    |   | slot checks,     |
 | DDA, slots  |  | offset, rate |   | schedule     |    |   | channel choice   |
 +---+---------+  +-----^--------+   +----+---------+    |   +--^-----------+---+
     |                  |                 | start        |      |           |
     |                  +---------------- | ------------ | ---- | ----------+
     |                    sync deviations |              |      | frame events
     |                               +----v--------------v-+ +--+-----------+
     +--> time to every unit         | Encoder A, B        | | Decoder A, B |
                                     +---+-----------+-----+ +------^-------+
                                         |           |              |
                                    txd_o[1:0]  txen_n_o[1:0]   rxd_i[1:0]

 Bus guardian on bg_clk_i: own registers, rate-learned time base, bus monitor
 and slot table, drives bgen_n_o[1:0]
```

## What works now

These features are shown by the unit and top-level tests described in
*Stanger-TTCC verification*.

- Cluster startup from reset: coldstart with CAS and collision resolution,
  integration on a pair of startup frames, joining, and the consistency checks
  up to NORMAL_ACTIVE, including two colliding coldstart nodes.
- Static frames exchanged between two nodes on both channels at 10, 5 and
  2.5 Mbit/s, with payloads of 0 to 254 bytes, checked against a slot-level
  reference model.
- Frame coding and decoding with the 5-sample majority filter, strobe
  realignment on byte starts, CRC-16 header and CRC-32C frame checks, symbols,
  and rejection of cut, truncated and corrupted frames.
- Slot, cycle and boundary checks with per-channel slot status, the first
  frame with a good header standing in a slot, and the choice of channel.
- Clock synchronization with the fault-tolerant midpoint, offset correction
  every cycle and rate correction every double cycle, symmetric rounding,
  damping, limits and flags. Two nodes with oscillators 3,000 ppm apart stay
  synchronized, and the cycle count wraps from 63 to 0 with a rate correction
  pending.
- Message buffers with a parallel match table, a receive FIFO with an
  acceptance filter, double-buffered host transfers with a range check, and
  buffer locks, so a frame carries one committed buffer content whole and a
  host read returns one frame whole.
- AXI4-Lite register access with full backpressure, SLVERR rules, the
  configuration lock, W1C flags and interrupts on two lines.
- The configuration check, the POC commands and states, and the
  correction-failed counter moving a node to passive and halt.
- A reset of the clk_i domain alone in mid-traffic, with the node rejoining
  the cluster and an access in the first cycle after the reset.

## Measured results

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Cycle start agreement, two nodes at +1,500 and -1,500 ppm with jitter | within 1 us | 198 ns | `make test-top TEST=drift` |
| Cycle start agreement across the 63 to 0 wrap, +-500 ppm | within 1 us | 120 ns | `make test-top TEST=wrap` |
| Frames accepted with each sample inverted at 1e-3, two nodes, both channels | at least 99.9% of 5,000 frames | 5,004 of 5,004 (100%), no wrong content delivered | `make test-top TEST=noise` |
| Frames accepted by one decoder with each sample inverted at 1e-3 | at least 99.9% | 100% of 2,750 frames | `make test-unit UNIT=chan_dec` |
| Clock precision, 8 nodes, one two-faced sync node, 200 cycles of 250 us | within 1 us | not yet measured | |
| Restart from reset, 1 ms cycles, 4 coldstart nodes, one crashed | within 10 ms | not yet measured | |
| Setup slack at 80 MHz after floorplan, slow and fast corners | no negative slack | +4.09 ns slow, +7.75 ns fast | `make synth` |
| Standard cells and area after floorplan, plus five SRAM macros | | 83,406 cells, 1.53 mm2 of cells and 0.48 mm2 of macros | `make synth` |

The slack from `make synth` is measured before placement, with ideal clocks and
no wire load. A placement and clock tree run outside `make synth` left
+0.03 ns of setup slack at the slow corner, so the commit mux of the message
handler and the integration path of the time base must be pipelined before
layout.

## Known issues

The following is not built yet, and the tests that need it are planned.

- Bus guardian tests. The guardian is built, but its unit testbench is not
  complete, and the cluster testbench does not program it. An unarmed guardian
  holds bgen_n_o high, so the top-level tests pass only with the testbench's
  +ignore_bgen option. The guardian's events do not reach the interrupt bits
  16 to 18 yet.
- Membership and clique avoidance. Frames carry the membership flag as 0 and
  no vector, and the minority input of the protocol operation control is tied
  off, so no node goes passive for a minority clique.
- Dynamic segment. Its length counts in the cycle, and nothing is sent or
  received in it.
- Shadow takeover of a silent master's static slot. The shadow delay has no
  effect.
- Return from NORMAL_PASSIVE to NORMAL_ACTIVE, and recovery of a cluster that
  has gone passive as a whole. A passive node stays passive.
- Absolute and relative timers, and the interrupt sources of membership,
  received wakeup and the guardian.
- The 8-node precision target and the restart target. The cluster testbench
  has two nodes so far.
- The SymbiYosys proofs of the midpoint bounds and of buffer handoff, the rumur
  model of startup and clique avoidance, and coverage. `make formal` runs the
  decoder's single-flip check and the guardian window proof, outside CI.

In what is built, these issues are open.

- The cluster tests membership_agree, membership_crash, membership_passive,
  membership_recovery and wakeup_traffic are marked known. Every node runs
  the startup, but none reaches normal operation, and 12 ms after reset
  every node reads POC_STATUS 0 (CONFIG). The cause is not traced.
- `make model` fails. A faulty coldstart node can make a coldstart node join
  one cycle count behind the others, or bring a plain node into
  NORMAL_ACTIVE alone (findings 1 and 2 of the model check). The cluster test
  forged_startup replays the first case and passes. Its leader joins two
  cycles after the others in the same cycle count, so the replay does not
  reach the model's state, and why was not traced. The cluster test
  lone_plain replays the second case and fails as predicted: the plain node
  stays active alone and the coldstart nodes stay in STARTUP, so it is marked
  known.

- `make ci` takes about 17 minutes on 8 cores, of which `make test` takes
  about 11, longer than the ten minutes aimed at. The two-node static test at
  2.5 Mbit/s alone simulates 50 cycles of 4.5 ms and takes about 10 minutes,
  and the noise test about 7.
- The full layout flow (`make pnr`) does not exist yet. The power grid of the
  SRAM macros (VDD!, VDDARRAY! and VSS! joined from Metal4 by Metal5 stripes)
  is not connected by the flow's default grid.
- The media test symbol register (MTS_CTRL) is not built, and a write to it
  answers SLVERR. The cluster tests mts and mts_short therefore fail and are
  marked known. The engine's side of the media test symbol is checked by the
  unit tests media_access mts and frame_proc dynamic.
- The time base spreads a negative offset correction over at most half of the
  NIT, so the configuration check demands a NIT of at least twice the offset
  correction limit plus 2 MT.
- A bad byte start followed by 11 high bits lets the decoder see idle inside a
  broken frame and restart on the following bits. This yields a coding error,
  never a good frame.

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
| `make test-top` | The top-level cluster tests, and `TEST=<test>` for one test |
| `make mutants` | The one-line RTL mutants, each run against its test |
| `make synth` | Full-size synthesis and timing after floorplan |
| `make ci` | lint, elab, test and mutants |

The test command is:

```
make ci
```

`.ci/run` installs the Debian packages it needs, checks that verilator, slang
and yosys are present, and then runs `make ci`.
