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
- Membership: the reception set, vectors in frames from the second full cycle
  in normal operation, per-node votes with a quorum of two, clique avoidance,
  and the membership registers and interrupts.
- The return from NORMAL_PASSIVE to NORMAL_ACTIVE after good double cycles,
  passive recovery of a cluster that went passive as a whole, and wakeup with
  listening, abort by traffic and collision detection.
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

MEASURED_TABLE

## Known issues

KNOWN_ISSUES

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
