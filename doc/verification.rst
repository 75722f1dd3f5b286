===========================
Stanger-TTCC verification
===========================

Stanger-TTCC is verified in simulation at two levels. Each unit with a
protocol of its own has a testbench that drives its ports clock by clock and
compares every output with a model written into that testbench. The cluster
testbench then runs up to eight complete nodes, with their own oscillators,
across behavioural transceivers and a star coupler per channel, and checks
what reaches the wire and the hosts against a slot-level reference model. Both
models are written from *Stanger-TTCC protocol* and *Stanger-TTCC interface*,
never from the RTL. Where a model and the RTL disagree, the specification
decides which one is fixed.

Lint, elaboration, coverage and one-line RTL mutants complete the flow, with
the SymbiYosys proofs of `Proofs`_ and the model check of `Model checking`_.

Running the tests
=================

Every testbench is built once with Verilator 5.052 (``--timing --assert``)
with random initial values (``--x-initial unique``), and each test runs with
``+verilator+rand+reset+2`` and the plusargs of its line in the test list, so
the design never relies on initial values. The RTL contains no X assignment,
so ``--x-assign fast`` is used. The model is compiled with ``-O2``, except a
source file over 4 MB, which is compiled with ``-O0``. Such a file holds the
inlined tests of a testbench and takes longer to optimize than the rest of the
model, while it takes a few percent of the simulation time. A test prints its
progress as it runs and ends with ``TEST PASSED``. It fails on ``$fatal``, on
an assertion error, on a non-zero exit, on a missing pass line and on a
wall-clock time-out of four times its expected run time plus 1,200 s, and at
least 3,600 s (3,600 s for ``make test-unit``, ``make test-top`` and ``make
test-cluster``). Every testbench has a cycle watchdog, and most tests end by
checking that the cases they aim at were exercised at least once, so such a
test fails when it checks nothing. Seeds are fixed in the test lists.

The concurrent assertions in the RTL are on in every run.

``make test`` builds with line and user coverage of the RTL
(``--coverage-line --coverage-user``, with coverage off for every file under
``dv/``) and each run writes its own data file,
``build/<testbench>/cov/<test>.dat``. ``STG_COVERAGE=0`` leaves coverage out.
``make coverage`` merges the files and reports them per unit.

A line of a test list gives the test name, optionally its expected run time in
seconds on an idle core (for example ``900s``, 30 when absent), and the
plusargs. Each testbench folder has ``tests.txt``, the list that CI runs, and
may have ``tests_extra.txt`` with runs outside CI, which ``make test-extra``
runs. The extra runs repeat targets that a CI test measures: the precision and
restart targets with every guardian armed, and the noise target with 16-byte
payloads. ``make test-unit``, ``make test-top`` and ``make test-cluster`` with
``TEST=<test>`` find a test in either list.

``make test`` writes one make rule per build and per run and runs them with
``STG_JOBS`` jobs (all cores by default). The runs are listed longest first, so
the builds of the long target tests start first, and each run starts as soon
as its testbench is built. The C++ compiles of a build take their jobs from
the same limit, so builds and runs never hold more than ``STG_JOBS`` cores.
Every result line gives the wall time and the processor time of the run, and
the run ends with both summed over the builds and over the tests. A name
prefixed ``known:`` marks a known failure. It still runs and prints
``KNOWN-FAIL`` without failing the run, and it prints ``FAIL`` once it passes,
so that the mark is removed. The number of known failures is printed on its
own line before the summary line ``test: N passed, M failed``.

``make ci`` runs lint and elab, starts ``make formal`` in the background at a
lower priority, so that the proofs take the cores that the runs leave idle,
runs ``make test``, ``make coverage`` and ``make mutants``, waits for the
proofs, and ends with the summary line ``N passed, M failed`` over every step.
A step that prints no summary line of its own counts as one check, passed only
when it exits with 0.

=============================== ================================================================
Command                         What it runs
=============================== ================================================================
``make lint``                   Verilator ``-Wall --lint-only`` with the waiver file of the RTL,
                                and slang, on the shipped file list
``make elab``                   Yosys with read_slang on the whole design. It fails on a latch,
                                a combinational loop, an undriven or a multiply driven net
``make test``                   Checks the register offsets of *Stanger-TTCC interface*
                                against the C header and the RTL packages
                                (``scripts/check_regs.py``), builds every testbench with
                                coverage and runs every ``tests.txt`` list in parallel, then
                                prints one summary line
``make test-extra``             The ``tests_extra.txt`` lists, outside CI
``make test-unit UNIT=<name>``  One unit test list. ``TEST=<test>`` runs one line of it
``make test-top``               The two-node top-level test list. ``TEST=<test>`` runs one line
                                of it or of its extra list
``make test-cluster``           The cluster test list, on the eight-node build. ``TEST=<test>``
                                runs one line of it or of its extra list
``make coverage``               Line, branch and cover point coverage from the data of the last
                                ``make test``, see `Coverage`_
``make formal``                 The SymbiYosys proofs
``make mutants``                Every row of the mutant table, each applied to a copy of the
                                design and run against its test, one row per job
``make synth``                  Full-size synthesis with the SRAM macros in the OpenROAD flow,
                                timed after floorplan at the slow and fast corners
``make pnr``                    Layout of the guardian and of the message handler with 32
                                buffers in the OpenROAD flow, checked by
                                ``scripts/timing_report.sh --signoff``
``make gls``                    Reset check of the synthesized netlist in Icarus and
                                two_nodes_static on the netlist in Verilator
``make ci``                     lint, elab, test, coverage, formal and mutants, with one summary
                                line
=============================== ================================================================

Simulation speed
----------------

Every oscillator edge of the cluster falls on its own simulation time step,
because the clocks are offset by up to +-1,500 ppm and carry jitter. A flat
Verilator model does three things for every node at every time step, whatever
node the step belongs to: it copies the sampled values of every concurrent
assertion (``_eval_sample``), it computes every trigger of the model
(``_eval_triggers__act``), and it tests every trigger bit to dispatch the
logic of the active region. The number of time steps grows with the number of
nodes, and so does the work of each step, so the cost per simulated
millisecond grows with the square of the node count. The testbench processes
are not the cause: the checks that join all nodes (the driver overlap check
on ``driving_flat`` and the star inputs) run only when a driver changes, and
the wire monitors and line delays run on edges of the lines, not of the
clocks.

The precision test with 20 cycles of 250 us after startup (``+cycles=20``)
was profiled with ``perf`` on the eight-node build (``-GMaxNodes=8``) with
eight nodes running. It spent 10.9% of its processor time in
``_eval_sample``, 8.9% in computing triggers, 6.8% in dispatching the active
region and 47% in the logic of the nodes. The table gives its processor time
per node and simulated millisecond, measured on a loaded machine, so the
figures compare with each other but not with an idle core. In the eight-node
build every test pays for all eight nodes at every step, even when it runs two
of them, which is why the cost per node does not fall with fewer nodes.

===== ==========================================
Nodes Processor time per node and simulated ms
===== ==========================================
2     4.98 s
4     4.73 s
8     4.46 s
===== ==========================================

A node compiled on its own as a Verilator library (``--lib-create``, without
``--timing``) evaluates its assertions and triggers only at its own events,
and its RTL is compiled once instead of once per node. It was tried and is not
used: its generated wrapper evaluates the node at both edges of both clocks
and at every change of an input. With it the precision run took 6.29 s (two
nodes), 5.13 s (four nodes) and 4.40 s (eight nodes) per node and simulated
ms, with coverage on and at a higher machine load, against 4.98 s, 4.73 s and
4.46 s flat. It gains only with many nodes, less than the measurement error
of this machine, and the simulated figures were the same. guardian_babble,
which forces the engine enable inside the node, passed with it.

The build of the cluster testbench took 1,833 s of processor time flat, of
which Verilator took 384 s and produced 68 MB of C++. As a library the node
took 5 s in Verilator and 7 MB of C++, and the testbench 280 s and 40 MB,
nearly all of it the inlined tests, so the tests and not the eight nodes are
most of the build.

Line and user coverage cost 11% of processor time in the ``time_base`` unit
test ``nominal_10m`` (8.9 s against 8.0 s).

Holding bg_clk_i removes half of the oscillator edges, and with them half of
the simulation time steps. The fixed cost of a step (assertion sampling,
trigger computation and dispatch over every node of the build) took about a
third of the samples of a ``perf`` profile of collision in the eight-node
build. The tests with unarmed guardians therefore hold it (see
`Top-level tests`_). The pairs below were run one after the other on the
binaries of the last full ``make test`` (coverage on) with the plusargs of
their test list line, on a machine loaded with about twenty other jobs, so
each pair compares only with itself. cut_frame and membership_crash, run the
same way with bg_clk_i held, passed with the results and simulated times of
that run, in 57.1 s and 238.7 s against 92.5 s and 293.9 s there (at a
different load).

=================================================== ========= ============= =============
Run                                                 Simulated bg_clk_i runs bg_clk_i held
=================================================== ========= ============= =============
two_nodes_static ``+cycles=3``, two-node build      13.5 ms   137.2 s       85.2 s
collision, four nodes in the eight-node build       3.6 ms    97.1 s        61.2 s
=================================================== ========= ============= =============

One build for both lists was measured and not taken. two_nodes_static
``+cycles=3`` took 228.5 s of processor time in the eight-node build against
137.2 s in the two-node build, at the same time and load. Running the
two-node list on the eight-node build would add about 0.67 of its 9,300 s
and save only the 1,800 s of the two-node build.

Polling was tried in place of two testbench waits: the cycle watchdog
checked node 0's cycle count every 10 us instead of at every clock edge, and
the receive noise process checked its threshold every 1 us while it was 0
instead of waiting on it. two_nodes_static ``+cycles=3`` took 87.0 s of
processor time with both against 82.0 s without, both built with
``STG_COVERAGE=0`` as ``make test-top`` builds and run at the same time, so
neither was kept.

The test lengths below were shortened, with every check kept. The 5 and
2.5 Mbit/s static exchange repeats the same schedule as the 10 Mbit/s run,
whose buffers cover every payload length and both channels in four cycles.
Both passed at the new length with bg_clk_i held, on a two-node build without
coverage (37.1 and 72.4 ms simulated, 36 delivered and 70 wire frames
checked each).

===================== ========== ========== ==================================================
Test                  Old length New length Reason
===================== ========== ========== ==================================================
two_nodes_static_5m   16 cycles  8 cycles   Two rounds of the four cycle classes of its
                                            buffers, so every buffer is sent, rewritten and
                                            sent again
two_nodes_static_2m5  12 cycles  8 cycles   The same
===================== ========== ========== ==================================================

The processor time of ``.ci/run`` after these changes was not measured. The
table computes it from the per-test figures of the last full 8-core run of
``.ci/run`` (builds with coverage), with the held bg_clk_i saving 26% of a
two-node run (an earlier measurement of two_nodes_static on the same binary,
158 against 117 us simulated per second, less than the pair above) and 37% of
a cluster run, and the shorter runs scaled by their simulated time. In
that run precision and three_sync stopped within seconds, so precision is
taken as 1,650 s and three_sync as 300 s, and guardian_reset_pair, which did
not exist then, as guardian_reset_bg.

============================================= ============= ===============
Part                                          Last full run After, computed
============================================= ============= ===============
Builds, two top-level and 11 unit testbenches 5,633 s       5,633 s
Two-node list                                 9,292 s       8,252 s
Cluster list                                  16,725 s      13,024 s
Unit lists                                    1,395 s       1,395 s
Proofs and mutants                            about 1,430 s about 1,430 s
Lint, elaboration and coverage                about 25 s    about 25 s
Total                                         34,500 s      29,760 s
On two cores, processor time halved           288 minutes   248 minutes
============================================= ============= ===============

The whole ``.ci/run`` was then measured on the merged tree, with the
message handler's enabled searches (below) and the shorter dynamic and shadow
cluster runs as well: 61.9 minutes on 8 cores and about 23,400 s of processor
time (time's user and system figures), of which the builds took 6,129 s, the
two-node list 5,042 s, the cluster list 9,764 s and the unit lists, proofs and
mutants the rest. The four noise parts took 853 to 864 s each, against about
1,400 s before. On two cores this gives at least 195 minutes, so the
100-minute target is missed by about 11,400 s of processor time. A layout
run on two cores shared the machine for the first 45 minutes of that run.

========================================== ============ ============
Run                                        Before       After
========================================== ============ ============
msg_handler unit test random_a (4 ms)      3.10 s       2.69 s
msg_handler unit test hot_b (4 ms)         4.94 s       3.26 s
two_nodes_static ``+cycles=3`` (13.5 ms)   90.8 s       76.1 s
========================================== ============ ============

``make synth``, ``make pnr`` and ``make gls`` need the OpenROAD flow scripts
and the IHP SG13G2 PDK, and are not part of ``make ci``.

Unit tests
==========

The unit testbenches model everything around the unit: the time base, decoder
events, the message handler, the encoder or the AXI manager, as the unit
needs. The tables give every line of every unit test list.

Channel decoder (chan_dec)
--------------------------

The model builds each frame, symbol or noise item bit by bit and drives it
onto rxd_i in real time, with the sender on another oscillator (up to
3,000 ppm), asymmetric edges, jitter and a shortened TSS. It predicts the
decoder events and the time stamp of every frame.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
directed_10m         Frames of length 0, 1 and 127, TSS lengths at and past their limits,
                     symbols and stray low phases, cut, corrupted, short and long frames
directed_5m          The directed cases at 5 Mbit/s
directed_2m5         The directed cases at 2.5 Mbit/s
random_10m           1,000 random frames, faults and symbols, half with one flipped sample
random_5m            The random mix at 5 Mbit/s
random_2m5           The random mix at 2.5 Mbit/s
flip_bit_10m         A flipped sample in every bit, decoded exactly while the edges allow
flip_bit_5m          The flipped-sample case at 5 Mbit/s
flip_bit_2m5         The flipped-sample case at 2.5 Mbit/s
noise_10m            Every sample inverted at 1e-3, no wrong frame reported good
noise_5m             The noise case at 5 Mbit/s
noise_2m5            The noise case at 2.5 Mbit/s
bursts_10m           Noise bursts over frames, no wrong frame reported good
bursts_2m5           The burst case at 2.5 Mbit/s
reset_10m            Resets inside a frame, just before one and well ahead of one
reset_2m5            The reset case at 2.5 Mbit/s
stamp_late_5m        Time stamps when the stamp steps at the start of a microtick clock
stamp_late_2m5       The late-stamp case at 2.5 Mbit/s
==================== ==========================================================================

Channel encoder (chan_enc)
--------------------------

The model decodes the line bit by bit and checks the exact bit timing, the
bytes and both CRCs against the request. A fetch responder answers payload
fetches after a random latency.

====================== ==========================================================================
Test                   Checks
====================== ==========================================================================
random_10m             Random frames on both channels, cancelled requests, then both channels
                       started on one clock
random_5m              The random case at 5 Mbit/s
random_2m5             The random case at 2.5 Mbit/s
slow_fetch_10m         Fetch answers up to 80 clocks late, frames still whole
underrun_10m           A withheld payload word aborts the frame at its byte start
underrun_5m            The underrun case at 5 Mbit/s
underrun_2m5           The underrun case at 2.5 Mbit/s
symbols_10m            CAS and wakeup patterns mixed with frames
symbols_2m5            The symbol case at 2.5 Mbit/s
loopback_10m           Encoder output through the channel decoder, every event as sent
loopback_5m            The loopback case at 5 Mbit/s
loopback_2m5           The loopback case at 2.5 Mbit/s
reset_10m              Resets at random points of the traffic, a frame sent right after the last
reset_2m5              The reset case at 2.5 Mbit/s
uncorrectable_10m      Random payload words answered as uncorrectable: each such frame keeps its
                       length and timing, carries the inverse of its CRC-32C and raises no
                       underrun, and the frame end reports the inverted CRC
uncorrectable_2m5      The uncorrectable case at 2.5 Mbit/s
uncorrectable_loopback The uncorrectable case through the channel decoder, which reports a
                       frame CRC error for exactly those frames
====================== ==========================================================================

Clock sync (clock_sync)
-----------------------

The model sorts every reading of a cycle and applies the midpoint, clamp,
damping and pairing rules directly. The closed-loop tests place the unit in a
cluster of modelled nodes with oscillator offsets and compare the skew.

========================= ======================================================================
Test                      Checks
========================= ======================================================================
directed                  Wild readings at both ends, clamps counted as failures, 3 readings
                          flagged only, no reading a failure with a zero offset
random_wide               600 cycles of random readings with faulty values, damping 2, the
                          midpoint inside the range of the non-faulty readings
random_tight              The random case with tight limits and no damping, many clamps
wrap_63_to_0              A rate from cycle 63 applies from cycle 0 unchanged, state cleared on
                          a stop and on entry to STARTUP
pure_offset               A node 45 uT off learns no rate and converges
pure_drift_fast           A node at +1,500 ppm learns its rate within 3 double cycles
pure_drift_slow           The drift case at -1,500 ppm
closed_loop_pair          Two nodes at opposite 1,500 ppm settle and learn their rates
closed_loop_pair_jitter   The closed loop with jitter
cluster_two_faced         Six sync nodes across the ppm range, one of them two-faced
symmetric_rounding        Two nodes reading x and -x keep a common rate of 0 over 150 double
                          cycles, while a floor-rounding control pair drifts
reset_mid_cycle           A reset inside a cycle, the unit restarting clean
own_reading_follows_frame Key slot 1 with four other sync nodes. The own reading of 0 is taken
                          only in cycles in which a sync frame is started, not when the node
                          may send sync frames but its key slot frame carries no sync flag (as
                          after a return to NORMAL_ACTIVE) or is not started, and an odd cycle
                          after such an even cycle has no own rate reading
========================= ======================================================================

Frame processing (frame_proc)
-----------------------------

The testbench places decoder events for planned frames in every static slot
and computes the slot results, the status bits, the transient buffer writes
and the sync and frame events from the rules alone.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
random_s1            Random mix of good, wrong, corrupted, cut, early, late and doubled frames,
                     symbols, noise and own frames, with backpressure on the slot result
random_s2            The random mix with 3 static slots
random_s3            The random mix with 8 static slots
random_ready         The random mix without backpressure
dr08                 A valid frame and a corrupt one in the same slot, in both orders
boundary             Frames that start early or end late across slot boundaries
own_slots            Own frames read back good, corrupted or under a foreign node ID
sync                 Sync frames in every slot, deviations on both channels
reset_a              A reset in the middle of a static slot
reset_b              The reset case with 3 static slots
reset_c              The reset case with another seed
reset_d              The reset case with another seed
dynamic              Dynamic slots of each channel as media access opens them, in step on both
                     channels or apart: good, misnumbered, corrupted and cut frames and symbols,
                     one result per channel or one for both, and received-MTS strobes for
                     symbols in the symbol window
own_crc              An own frame sent with its CRC inverted sets no tx_conflict in its slot,
                     while the rest of the status is as read back, and an own frame read back
                     wrong without that mark still sets it
==================== ==========================================================================

Host interface (host_if)
------------------------

A register model built from the register map predicts every response and
register value, the interrupt lines, the timers and the status vectors. The
testbench answers the register bus of the message handler with a random
latency. In the random tests a time base model runs cycles of random length
with a static segment end and macroticks every few clocks, and the timer
registers are written with settings that fire within those cycles.

The stimulus keeps to what the units around the host interface produce. The
time base shows position 0 while the schedule is stopped, slot results come
only while it runs and only for slots of the configured static segment, and
the membership vector changes only with its update strobe. What the host
reads in those cases is therefore checked at the top level as well.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
reset                Reset values of every register, and an access in the first cycle after
                     each reset
registers            Byte strobes, locked, read-only, unmapped, unaligned and guardian
                     accesses, commands, W1C clears, error and interrupt sources, channel
                     slot registers and error counters up to saturation, both absolute timers
                     and the relative timer, the membership and time holding registers,
                     wakeup status and media test symbol requests
same_cycle           A read and a write of one register accepted together, local, timer and
                     forwarded, with AW and W in either order
command_edge         400 POC_CMD writes of every code, a quarter of them FREEZE, with AW first,
                     W first or both together and B backpressure: each command with byte
                     lane 0 reaches the POC in the clock after its last handshake, and none
                     without it
random_a             300,000 random accesses with backpressure, status events, timers firing
                     in a running time base, timer writes in a firing clock and resets
random_b             The random case with another seed
random_c             The random case with another seed
header               The C register header compiles alone and matches the map and the
                     package types
timer_past_cycle_len An absolute timer set to macrotick 40 of a 40 MT cycle stays silent when
                     the time base shows macroticks 39 to 41
position_stopped     CYCLE_STATUS, TIME_LO and TIME_HI read 0 with the schedule stopped while
                     the time base shows a position
ecc                  ECC_CFG takes 3,900 and refuses 3,901 and 4,095, ECC_INJECT refuses bit
                     positions past 38 and equal pairs and clears armed on the done strobe,
                     but not on a strobe of the injection replaced by a write in the clock
                     of the hit, and a write of the address alone in the clock of the strobe
                     leaves it clear, the counts saturate and clear by byte lane, and each record
                     keeps the first error while its interrupt bit is set and takes a new
                     one in the clock of the clear
==================== ==========================================================================

The last two tests drive the time base past what it produces, so that the host
interface is shown to keep the rules of *Stanger-TTCC interface* on its own: a
timer macrotick that is not smaller than the cycle length never fires, and the
position registers read 0 whenever the schedule is stopped. At the top level
timer_rel reads the three position registers as 0 in CONFIG and after HALT.

Media access (media_access)
---------------------------

A clock-level model of the time base, the message handler, the encoder and the
POC predicts every match request, transmit request, start and release. In the
dynamic tests the testbench also plays both decoders, and a reference slot
count per channel, written from the slot counting rules, predicts every
dynamic slot start and stop, frame start, deferral and mute. The slot edges
are compared within 4 clocks, frame and symbol starts within 1 clock. Every
test also checks that the start of a frame with the sync flag is reported to
clock sync one clock after the action point, and never otherwise.
In the freeze tests the two real encoders take the place of the encoder model,
and their payload fetches are answered after 1 to 6 clocks.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
basic                Look-ahead requests, prepared frames, starts and lock releases
late_responses       One answer in four late, no frame and the late flag
key_slot_null        Key slots without a buffer send a null frame of length 0
backpressure         Match requests held while the message handler is not ready
schedule_stops       Schedule stops, and starts at random positions
quick_restarts       Schedule stops in which the run request stays high, as when the POC aborts
                     collision resolution and integrates in the next clock: every prepared frame
                     of the old schedule is released
rate_5m              The basic case at 5 Mbit/s
rate_2m5             The basic case at 2.5 Mbit/s
reset_midrun         Resets in mid-traffic, the schedule starting in the first clock after
dyn_quiet            Dynamic slots of the node's own frames only: requests per channel, starts at
                     minislot action points, stretched ends, latest-transmit deferrals and
                     releases that clear the pending bit
dyn_other            The dynamic case with frames of other senders in the slots
dyn_noise            The dynamic case with noise bursts and misnumbered or corrupted frames, each
                     muting its channel for the rest of the segment
dyn_5m               The dynamic case with other senders and noise at 5 Mbit/s
shadow               Shadow buffers in static slots: the start after the takeover delay, and
                     silence once the master's frame has been heard
mts                  Media test symbols at the symbol window's action point on the requested
                     channels
fetch_stops          Encoder payload fetches of up to 12 clocks, two words ahead of each
                     prepared frame, with schedule stops in the NIT after slot 1 is prepared, as
                     at a halt: no lock is released while a fetch of its buffer is in flight
shadow_end           The shadow case with the takeover delay reaching the slot end exactly: the
                     shadow never starts, and its lock is released unsent after the slot
shadow_stops         The shadow case with a schedule stop on the takeover microtick in about a
                     third of the shadow slots: no frame starts on a stop
underrun_fetch       About a third of the static frames end by an encoder underrun with a fetch
                     of 2 to 40 clocks still in flight: the sent frame's lock is released only
                     in the clock after that fetch is answered
shadow_halts         The shadow case with a POC halt on the takeover microtick in about a third
                     of the shadow slots: transmit permission and the run request fall in
                     that clock, the time base runs on for 1 to 3 clocks, and no frame starts
freeze_start_10m     The dynamic case with both real encoders, six times stopped 10 clocks after
                     a dynamic frame starts, with the POC in HALT from the stop or one clock
                     before: every dynamic frame, stopped or not, holds txen_n_o and busy_o and
                     ends its closing 0 and closing 1 at the clocks of Transmit timing, never
                     after its natural end, nothing starts after the stop, and 40 clocks after
                     the last frame both encoders are idle and every lock is released
freeze_middle_10m    The freeze case stopped in the middle of the frame
freeze_closing_10m   The freeze case stopped in the closing 0, in three of four frames inside its
                     stretch
freeze_last_bit_10m  The freeze case stopped in the last bit before the closing 0
freeze_start_5m      The freeze_start case at 5 Mbit/s
freeze_middle_5m     The freeze_middle case at 5 Mbit/s
freeze_closing_5m    The freeze_closing case at 5 Mbit/s
freeze_last_bit_5m   The freeze_last_bit case at 5 Mbit/s
freeze_start_2m5     The freeze_start case at 2.5 Mbit/s
freeze_middle_2m5    The freeze_middle case at 2.5 Mbit/s
freeze_closing_2m5   The freeze_closing case at 2.5 Mbit/s
freeze_last_bit_2m5  The freeze_last_bit case at 2.5 Mbit/s
==================== ==========================================================================

Message RAM codec (msg_codec)
-----------------------------

The testbench holds its own encoder and syndrome decoder, written from the
code table and the outcome table of *Stanger-TTCC interface*, section Message
RAM protection, and feeds stg_msg_codec one code word per clock. For every
word it checks the check bits, the word with no flip, each of the 39 single
flips, each of the 741 double flips and each of the 127 nonzero syndromes on
the check bits. No flip and a single flip must give the original data, with
corrected 0 and 1 respectively, and a double flip must give uncorrectable and
the data as read. Every output must also equal that of the testbench decoder.
The concurrent assertions encode_matches_table, clean_word_passes,
single_flip_corrected, double_flip_detected and decode_matches_table state the
same checks, and the test fails unless each of them held on every clock that
it applies to.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
directed             The all-zero and all-ones words, and every walking one and walking zero
random_s1            10,000 random words
random_s2            10,000 random words with another seed
==================== ==========================================================================

Message handler (msg_handler)
-----------------------------

The model keeps every version of every buffer with the cycles in which it was
current, so it can judge any order that the locks allow and no mixed one.
Its FIFO takes a member's frame out when a data read or a configuration write
of that member ends, and empties the ring when a configuration write changes
the members. A commit must then fill the buffer after the last one filled or
skipped, and overflow only when that buffer holds a frame.
The handoff checker of `Proofs`_ (stg_msg_handoff_check) is bound into the
handler in every test.

The ecc tests plant errors the way the host interface does. The testbench
arms ecc_ctrl_i for one word, has the handler write that word through a host
transfer or a commit, and clears armed when inject_done_o pulses. Every check
event on evt_o.ecc is recorded with its clock, address and client, and any
event in a test that planted nothing fails it. The count and record registers
of the host interface (stg_host_if_ecc) sit beside the unit, fed by its check
events, with IRQ_STATUS[21] and [22] played by the testbench. Only ecc_random
reads them.
event in a test that planted nothing fails it. The ecc_inject tests instead
drive the injection through a host interface placed beside the handler, and
write and read its ECC registers over AXI.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
basic                Transmission on both channels, the lowest receive buffer winning, and
                     unmatched frames in the FIFO
slverr               Refused registers, byte strobes on the host half, range and busy refusals
fifo                 Filling past capacity, pop order, a pop of the empty FIFO, the ring
                     wrapping and the channel filter
max_payload          254-byte payloads out and in on both channels, a commit behind a
                     64-word host transfer
reset                A reset in mid-traffic and an access on every port in the first clock
                     after it
sweep                A host transfer swept across the match and across the commit of its
                     buffer, and reconfiguration against both
overlap              Data writes through disabled buffers. A range over an enabled buffer's
                     data, alone or with a configuration that leaves the buffer disabled,
                     answers SLVERR with one refusal event, starts no transfer and changes no
                     message RAM word and no NEW_DATA or TX_PENDING bit. A range over
                     nothing, over another disabled buffer only or of length 0 is written,
                     and the enabled buffers then send and read back their own content
overlap_read         A data read through a disabled buffer whose range covers an enabled
                     receive buffer, swept across commits into that buffer. Both output
                     halves first hold whole frames of the receive buffer, and every read
                     through the disabled buffer must leave the data words of its half as
                     they were two transfers before. On the earlier RTL, which moved the
                     words, it fails on the checker's handoff_transfer_read_whole
random_a             Host, media access and frame processing traffic at once on many buffers
random_b             The random case with another seed
random_c             The random case with another seed
hot_a                The random traffic on two transmit and two receive buffers
hot_b                The hot case with another seed
hot_c                The hot case with another seed
ecc_fetch            Single errors in a data and a check bit and double errors in data and
                     check bits, fetched on both channels. Each word comes as many clocks
                     after its request as in a clean frame, with uncorrectable set only for
                     the double error, and one event per read names the word and the fetch
ecc_header           A single error in word 1 of a transmit buffer is corrected and written
                     back. A double error answers both channels with no buffer, although a
                     higher buffer matches too, and a configuration write then completes
                     with no release from media access
ecc_output           Corrected data words and header word 0, data as read with
                     OBF_STATUS[16] for double errors, the flag cleared by a clean transfer
ecc_input            A data write over a corrected word 1 lands whole. Over a double error it
                     writes no message RAM word and no pending bit and sets IBF_STATUS[16],
                     which the next clean transfer clears
ecc_config           A configuration and data write over a single or double error in word 0
                     or 1 reads nothing and leaves the buffer clean and sending
ecc_commit           A commit over a corrected word 1 lands whole with rx_done. Over a double
                     error a delivered, a null and an empty slot write no word of any buffer,
                     change no flag, raise no rx_done and put nothing in the FIFO
ecc_fifo             A FIFO buffer with a double error in word 1 is skipped on every round,
                     never popped, and leaves one buffer less before the FIFO is full. A
                     corrected word 1 in the next buffer is used. A pop of a frame with a
                     double error sets OBF_STATUS[16]
ecc_writeback        Two and four single errors in consecutive data words of one output
                     transfer, the first two read on consecutive clocks. A second read finds
                     every word clean
ecc_drop             A data write and a commit swept clock by clock across the scrub's read
                     of a corrected word, located by a double error the scrub passes first.
                     The stored word is followed each clock and must end as the write left
                     it. At least one offset must put the write between the read and its
                     write-back
ecc_scrub            At an interval of 3,900 clocks the scrub finds a single error planted
                     just behind it within 2,048 intervals and writes it back, and reports
                     a double error once in that sweep and leaves it
ecc_bits             Every one of the 39 code word bits flipped alone is corrected, and 39
                     random pairs are flagged with the data as read
ecc_init             init_busy stays high for 2,048 clocks after reset and in reset, a reset
                     halfway through starts it again, transfers issued during it end after
                     it with the words they wrote intact, and every other word reads 0
ecc_wb_full          Both channels fetch a frame of 16 corrected words as fast as the fetch
                     handshake allows while the match of the next slot reads a corrected word
                     1 on each channel, with the match started 0 to 11 clocks into the
                     fetches. Every word arrives corrected and no later than 2 clocks past
                     the slowest fetch of a clean frame, each read reports one corrected
                     event, every planted word then stores its good code word, and a second
                     frame and match read everything clean. At least one start must fill
                     the write-back queue and hold a read
ecc_header_release   A double error in word 1 of a transmit buffer matched on channel A while
                     the channel's current lock is held, with the release of that lock swept
                     over 24 clocks across the answer. At least one release must fall in the
                     clock of the answer, and every answer has no buffer. Two locks on the
                     channel then fetch and release a frame each, which the handoff checker
                     must pass
ecc_fifo_skip        Each case below only up to the first frame dropped after a skip, with the
                     ring restarted at its lowest member by taking a member out and back in
                     before the next case: a skip that fills the FIFO, a skip into a full
                     buffer, a skip that wraps into a full and into a free first member, a bad
                     first member, and two skips across the wrap. Every member then takes a
                     frame again
ecc_fifo_reread      A ring of four with a double error in word 1 of the second member. The
                     skip fills the FIFO, and the next commit finds the first member full
                     without reading the bad word. A skip into a full buffer drops the frame,
                     and the commits after it start behind the skipped buffer, so the bad
                     word is read again only when the ring next comes round to it
ecc_fifo_wrap        The bad member is the last one, so the skip wraps to the first member,
                     which is full, and the next commit starts at that member. When the first
                     member is bad as well, the frame is dropped without the overflow flag
                     and the next frame goes to the second member. A repair of the last one
                     lets later frames in
ecc_fifo_double      Two adjacent bad members drop the frame that meets them, without the
                     overflow flag, and later frames go on past them. A repair of the second
                     one lets later frames in, and a skip then meets a full buffer
ecc_random_a         Host transfers, fetches, header reads and commits into receive buffers
                     and the FIFO at once, with single and double errors at random code word
                     bits injected into words the traffic reads, and the scrub every 5
                     clocks. A model of the planted errors checks every word a client gets,
                     the uncorrectable flag of fetches, OBF_STATUS[16] and IBF_STATUS[16],
                     the outcome of a bad word 1 for each client, and every check event with
                     its word and client. Reads are counted exactly where a read is certain
                     and bounded where the number of reads or the scrub's order is free, and
                     ECC_COUNT, ECC_CORR_REC and ECC_UNCORR_REC must agree after every round,
                     which then clears both interrupt bits. Each FIFO commit starts at the
                     buffer after the last one filled or skipped, reads word 1 of every
                     buffer it skips exactly once and no word of a buffer it does not try,
                     and must store the frame in the buffer the model gives or drop it with
                     or without the overflow flag as the model says.
                     Up to two members hold an uncorrectable word 1 at once, a bad member is
                     repaired only while the FIFO is empty, and every run must reach a skip
                     into a full FIFO, two adjacent skips and the repair of a member that a
                     dropped frame went past. The scrub's walk, two quiet sweeps at interval
                     2 and output transfers over every word close the run
ecc_random_b         The random protection case with another seed and the scrub every 40
                     clocks
ecc_random_c         The random protection case with another seed and the scrub every 400
                     clocks
ecc_inject_rewrite   ECC_INJECT is armed for word 41 and rewritten for word 45 at 48 offsets
                     across the input transfer that writes word 41. After each, the register
                     reads armed for 45, word 41 reads back whole, corrected once at most,
                     and the next write of word 45 takes the flip, which its read reports as
                     one corrected count and record. At least one offset must put the
                     rewrite in the clock in which word 41 takes its injection
ecc_inject_init      ECC_INJECT is armed for a double flip of word 401 at 0, 300 and 1,200
                     clocks after a reset. It stays armed through the initialization, the
                     word reads clean after it, and the first input transfer of the word
                     takes the flip, also when issued during the initialization
ecc_pop              Four FIFO buffers, three with a double error in word 1. One frame is
                     stored, the next skips two buffers and is dropped, and a third is
                     handed over 0 to 59 clocks after a pop of the first begins. It must
                     skip only the third bad buffer and land in the good one, with the FIFO
                     count at 1, and the next pop must return it. The skips must reach from
                     before the end of the pop to past 10 clocks after it. On the earlier
                     RTL it fails at offset 0, where the frame is dropped with the overflow
                     flag while the pop runs
ecc_pop_later        The ecc_pop case at its first offset, then two more frames. The first
                     skips the two bad buffers after the good one and is dropped, and the
                     second skips the third and lands in the good buffer
fifo_join            Buffer 20 joins a FIFO of three members while the first two hold
                     frames, and later buffer 8 leaves while two hold frames. After each
                     write NEW_DATA of every member and FIFO_STATUS must read 0, and the
                     frames that follow must fill the members from the lowest one on,
                     overflow only at a full member and pop oldest first. On the earlier
                     RTL it fails at the NEW_DATA check after the join
fifo_rewrite         Configuration writes, with their own words, of FIFO members that hold
                     frames: the oldest of a full FIFO, then a middle and the newest frame,
                     then members between pops. Each must lower the count by one. The next
                     frame must go into the rewritten buffer, the one after must overflow at
                     the next full member, and the pops must return the other frames oldest
                     first, never a removed frame and never one twice. On the earlier RTL
                     it fails at the FIFO_STATUS count after the first rewrite
fifo_read            Data reads of FIFO members that hold frames: the middle, the newest
                     and the oldest of a full FIFO, and the oldest after a pop. Each read
                     must return that frame whole with new_data set and lower the count by
                     one, and the pops pass the buffers by. A header read and a data read
                     of a member without a frame change nothing. A commit that meets the
                     oldest frame in the next buffer must overflow with members free. On
                     the earlier RTL it fails at the FIFO_STATUS count after the first data
                     read
tbuf_overrun         The next frame writes the transient buffer of a channel at every clock
                     of a commit. The commit of a slot without a valid frame and of a null
                     frame on that channel, of a frame on the other channel, and of ten
                     words with the writes at words 10 to 63 must raise no tbuf_overrun, and
                     the buffers must read back whole. Writes to word 63 during the copy of
                     64 words must raise it at least once. On the earlier RTL it fails at
                     the slot without a valid frame
fifo_race            Buffer 20 joins a FIFO of three while a frame of 64 words is committed
                     into it, with the join command issued from 40 clocks before to 80
                     clocks after the handover. A commit that ended no later than the write
                     must have been stored and emptied. One that ended later must either
                     raise no fifo_not_empty and leave no frame, or land in buffer 2, the
                     lowest member. NEW_DATA, FIFO_STATUS and two more frames popped in
                     order are checked after each, and the sweep must reach all three
                     outcomes
fifo_pop_room        A FIFO of three members of 127 words, full with frames of 64 words,
                     and a pop accepted 16 to 130 clocks before the handover of a frame for
                     the FIFO, so that the pop holds the lock of the oldest member before
                     the commit can ask for it. Every frame must be stored in that member,
                     with FIFO_STATUS 0x003 and no fifo_overflow, and the pops that follow
                     must return the frames oldest first. The sweep must reach pops that end
                     before the handover and pops that end 20 clocks or more after it. On
                     the earlier RTL it fails at the first lead, 16 clocks, and with a lead
                     of 69 clocks, where the pop ends 9 clocks after the handover
fifo_pop_late        The same full FIFO, with the pop accepted 0 to 3 clocks after the
                     commit of the next frame holds the lock of the oldest member. The commit
                     must take that lock, and the frame must be dropped with fifo_overflow
                     before the pop ends, FIFO_STATUS 0x102, then 0x002 once the overflow
                     bit is cleared. On the earlier RTL it fails because the commit drops
                     the frame without taking the lock
leave_a              The random case with data reads and configuration rewrites of random
                     FIFO members among the host operations. At least one frame must leave
                     the FIFO that way
leave_b              The FIFO leave case with another seed
==================== ==========================================================================

The four ecc_fifo tests above keep their own model of the ring, written from
*Stanger-TTCC interface*, sections Matching and Uncorrectable words: a commit
starts at the buffer after the last one filled or skipped, skips one buffer
whose word 1 is uncorrectable, and drops the frame at a full buffer (with the
overflow flag) or at a second bad buffer (without it). A buffer skipped by a
commit that then drops the frame still moves the start of the next commit
past it. After every commit they check the
fifo_not_empty and fifo_overflow strobes, each uncorrectable read by the
commit (word and client, in order), NEW_DATA and FIFO_STATUS, and every pop
checks the buffer, the four header words and the data. How often a pop reads
the word 1 of a skipped buffer is left open, at most once per pop. At the end
the uncorrectable reads must add up to the count and the first must be the
read that the record holds.

Membership (membership)
-----------------------

The testbench drives the time base strobes, the POC state, the membership
slot table and the frame events as those units would, for clusters of 2 to
16 slots with node IDs anywhere from 0 to 63. Senders send on A, B or both,
with faulty vectors, vectors that differ between the channels, stray frames
under member and other node IDs, unscheduled events and cycles in which this
node hears almost nothing. In 60% of the random runs the table checks every
member in its slot and every other ID in no slot or in a random slot, and in
the rest it is left unchecked. Frame processing passes two frames that end
on one clock as two events on adjacent clocks, A first, so in 30% of the
slots in which a sender uses both channels the testbench puts its B event on
the clock after its A event with another vector, and only the A vector may
vote. Its own model
computes R(c), the votes, M(c) with the two-vote quorum, the clique test, the
vector and the flag, and checks every update at exactly 32 clocks after the
NIT starts. The testbench plays the POC, so a minority sends it to
NORMAL_PASSIVE on the next clock, and it returns to NORMAL_ACTIVE at random
odd cycle ends.

The directed tests drive the exact frames of a formed cluster, one node per
slot and every vector the true reception of its sender, with one fault from
the fifth cycle of each run. Besides the model's check of every update, each
run checks the outcome that *Stanger-TTCC protocol*, section Clique
avoidance, requires of that fault.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
coldstart            Schedules started at cycle 0, the flag from the second full normal cycle
integrate            Schedules joined in mid-cycle, an empty M and no clique test after the
                     partial cycle
random_a             3,000 cycles of random traffic, schedule stops at any point, the last
                     slot's event after the slot end when the NIT follows directly
random_b             The random case with another seed
random_c             The random case with another seed
long_runs            Runs of 200 cycles without a stop, minorities and returns to active
reset                Resets at random points of the traffic, the outputs cleared, and a schedule
                     started in the clock after the reset ends
crash3               Three nodes, one of the others stops sending: this node stays in
                     NORMAL_ACTIVE
split4               Four nodes split two against two: this node goes passive at the cycle end
                     of the first split cycle
deaf5                Five nodes, this node hears only one other: it goes passive at the cycle
                     end of that cycle
lone5                Five nodes, another node hears nobody, goes passive and falls silent:
                     this node stays in NORMAL_ACTIVE
join5                Three nodes formed, two more send their first frames, without a vector, as
                     the cluster splits into this node with the two new ones and the other
                     two: this node goes passive at the cycle end of that cycle
first                Four nodes, only one vector in the first full normal cycle, received in
                     every other run and lost in the rest: M of that cycle is empty, and holds
                     the whole cluster two cycles later
crash3lost           crash3, then four cycles later, with M empty, this node and the other
                     survivor miss each other for one cycle: this node goes passive at the
                     cycle end of that cycle, because its single other voter has been in M
split4single         Four nodes. A ring of missed frames among three nodes in cycle k - 2 and
                     the fourth node unheard in k - 1 leave M(k - 1) with the fourth node alone
                     while three nodes voted. The cluster splits two against two in k: this
                     node goes passive at the cycle end of k
==================== ==========================================================================

Protocol operation control (poc)
--------------------------------

The testbench runs one to three POC units, each with a time base and key slot
sender model, on a modelled bus with a phantom cluster that can send startup
frames.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
cmd_table            Every command code in every state against the command table
cfg_check            Each configuration rule at its limit and one step past it, rule 3 with
                     the offset limit and with the rate limit at the bound, rule 14 with the
                     offset limit at the bound, rule 15 against rule 2 at every rate with
                     D of 1 to 4 MT, where rule 15 must decide the slot length at least once,
                     and rule 16 in 16 ms cycles at every rate, where it must decide the slot
                     length at least once
wakeup               A listen of the listen timeout, one pattern of 480 bit times, then READY
wakeup_2m5           The wakeup case at 2.5 Mbit/s
listen_timeout       The listen timeout on a silent bus, without and with coldstart allowed
listen_restart       Frames and symbols restart the listen timeout
stuck_channel        A stuck channel delays the coldstart by the noise timeout and no more
abort_startup_frame  Collision resolution aborted by a startup frame, which then pairs
abort_cas            Collision resolution aborted by a CAS
abort_bad_frame      Collision resolution aborted by a frame with an error
no_abort             No abort on a frame without the startup flag
integration          A plain node integrates on a pair and checks two senders per cycle for
                     three cycles
integration_fail     The plain node fails its check when the second sender stops
integration_negative Pairs that must not integrate
candidate_drop       A startup frame outside the cycle counts of a kept frame and its pair
                     drops it, and one in phase between them keeps it
candidate_timing     A startup frame in the same or the next cycle at the tolerance limits
                     of the kept schedule, one slot out of phase and beyond the static
                     segment, against a model of the candidate rules
candidate_timing_2m5 The timing cases at 2.5 Mbit/s
pair_timing          The odd frame of the kept sender one slot early or late, and at the
                     limits of the next-cycle tolerance, in short cycles and in 16 ms cycles
                     of slots three times as long (over 128 slots, so the allowance is
                     capped) with the receiver at the far drift and one slot early or late,
                     followed by an odd frame in phase
pair_timing_2m5      The pair timing cases at 2.5 Mbit/s
steady_third         A third sender in the first plain check cycle, later cycles with the
                     first two pass
steady_third_late    The senders of the first cycle come after an empty slot 1, and a new
                     sender in slot 1 later does not join the steady set
steady_swap          Later check cycles with different pairs from the steady set of three
                     pass
steady_swap_last     One member of the steady set in the third check cycle fails it
steady_outside       One member of the steady set and one sender outside it fail the third
                     check cycle
cluster              Two nodes from reset to NORMAL_ACTIVE
cluster_collide      Two colliding coldstart nodes
cluster_three        Two coldstart nodes and a plain node
cluster_5m           The three-node case at 5 Mbit/s
cluster_2m5          The colliding case at 2.5 Mbit/s
join_fail            The leader disappears while the joiner checks
join_misfit          Two frames with a wrong cycle count in the joiner's first JOIN cycle,
                     against one fitting startup frame, fail the cycle
join_misfit_tie      One such frame against one fitting startup frame passes it
corr_fail            Failed corrections to passive and halt, limits of 0, saturation
active_recovery      An active node that stops hearing the phantom senders restarts to
                     INTEGRATION_LISTEN at its first silent cycle end with a recovery of
                     1, at the third with a recovery of 3, and at the second with a
                     recovery of 0, staying active before
recovery_coldstart   With a recovery of 0, a coldstart node that integrated without
                     ALLOW_COLDSTART, or got it only after integration, sends no startup
                     frames and restarts at its second silent cycle end, to
                     INTEGRATION_LISTEN or LISTEN. One that joined with the allowance
                     sends startup frames and stays active for 6 silent cycles
passive_no_recovery  With a recovery of 0, a passive node that hears nobody stays in
                     NORMAL_PASSIVE with its schedule running and sends nothing for 8
                     silent cycle ends
halt_freeze          HALT waits for the cycle end, FREEZE does not
init_busy            READY is refused with the configuration check flag while the message RAM
                     initialization runs, and taken once it has ended
cluster_late_joiner  A joiner that hears only part of the first startup
==================== ==========================================================================

Bus guardian (guardian)
-----------------------

The testbench runs the guardian with its engine side and its oscillator as
two clocks with their own ppm offsets, drives rxd_i from remote senders and
the node's own pad, and reaches the registers through the register bus of the
host interface. In a synchronized run the engine integrates in the first cycle
whose previous cycle begins at least 20 us after the guardian can have
learned its rate, so that the candidates of that cycle can check its first
start. The table gives the reset, listen, own-frame, slot length, cycle count,
candidate set, channel skew and time base lines of its list.

======================== ==========================================================================
Test                     Checks
======================== ==========================================================================
reset_sweep              24 rounds of a clk_i reset and 24 of a bg_clk_i reset, each 0 to 23
                         clocks into a read of GD_LINE_CFG and held 2 to 25 clocks, with a write
                         in the first clk_i cycle after the release that must answer OKAY (after
                         the bg_clk_i reset once SLVERR has ended) and read back. Then 24 rounds
                         of a bg_clk_i reset followed by a clk_i reset while a write to
                         GD_STATUS waits through the table clear. clk_i is released from 225 ns
                         before to 63 ns after the clear ends, and the write of GD_RATE_CFG in
                         the first cycle after the release must answer OKAY and read back, with
                         GD_STATUS 0
reset_sweep_ppm          The same at 5 Mbit/s with the engine at +1,500 ppm and the guardian at
                         -1,500 ppm
listen_link_10m          Engine at +1,500 ppm, guardian at -1,500 ppm, the listen timeout at the
                         shortest that arming accepts. After a frame on A the engine sends its
                         CAS listen_timeout - 1 of its macroticks after the frame end, and the
                         startup window must be open then, opened no earlier than its rule
                         allows, and grant the CAS whole. After a bg_clk_i reset, arming with
                         the listen timeout one macrotick shorter must answer SLVERR
listen_link_2m5          The same at 2.5 Mbit/s with cycles of 3,000 MT
own_cycle                From the third synchronized cycle the engine sends startup frames in its
                         key slot on both channels with the next cycle count. Each must be cut
                         (bgen_n_o high) before its last byte and counted as a violation, while
                         the node's other frames pass whole
own_cycle_5m             The same at 5 Mbit/s with cycles of 2,000 MT
arm_slot                 Arming with static slots of 23 ticks (static_slot_len x ticks_per_mt)
                         answers SLVERR, and with 24 ticks it arms
count_vote_10m           Four remote sync nodes, the last of which always sends the next cycle's
                         count. The model, fed with every remote frame and engine start in time
                         order, gives the state of each cycle: the first start is accepted,
                         because the correct candidates name the engine's count. GD_STATUS must
                         show SYNC in the middle of exactly the cycles that the model has in
                         SYNC, every own frame of those cycles must pass whole, none may be cut
                         after its header, and the violations at the end must be the model's
count_vote_5m            The same at 5 Mbit/s with cycles of 2,000 MT
late_candidate_10m       Cycle of 492 MT with 8 static slots of 35 MT, D of 4 MT, margin 174 and
                         tolerance 125 ticks. The own key slot is 4, the sync nodes of slots 1
                         and 6 are correct, and the one of slot 8, the last before the cycle
                         start, sends 155 ticks after its action point in every cycle. Checked
                         against the model as count_vote_10m
late_candidate_150_10m   The same with the frame 150 ticks late
late_candidate_216_10m   The same with the frame 216 ticks late
late_candidate_ahead_10m The same 155 ticks late and with the next cycle's count
late_candidate_cut_10m   The same 155 ticks late and cut after its header CRC
late_candidate_skip_10m  The same 155 ticks late, and the engine names the count of the cycle
                         after next at its second start. The first start is accepted, so the
                         second falls in SYNC, where the engine's count is not used
late_candidate_5m        Cycle of 1,142 MT with 13 static slots of 64 MT, D of 4 MT, margin 199
                         and tolerance 222 ticks, sync nodes in slots 2 and 9, and the one of
                         slot 13 250 ticks late
late_candidate_ahead_5m  The same with the frame 180 ticks late and the next cycle's count
count_flood_5m           The 5 Mbit/s cluster with the own key slot 6 and three correct sync
                         nodes. From the third cycle after the engine integrates, one node sends
                         sync frames with the next cycle's count, on time, in each of its four
                         static slots. The guardian must stay in SYNC, count each frame as a
                         violation and pass every own frame, checked against the model
count_flood_10m          The same in the 10 Mbit/s cluster with the own key slot 4
first_start_10m          Coldstart join in the 10 Mbit/s cluster: the coldstart node of slot 1 is
                         correct, and the one of slot 8, the last sync frame before the engine's
                         first start, sends 155 ticks late. The first start must be accepted,
                         in the model and in GD_STATUS, and own frames of that cycle must pass.
                         The run ends after that cycle, because the two deviations of the next
                         cycle leave no majority for a correct start
first_start_ahead_10m    The same with the faulty frame also naming the next cycle's count, for
                         4 more cycles, checked against the model
first_start_5m           The 5 Mbit/s cluster with coldstart nodes in slots 2 and 13, the one of
                         slot 13 250 ticks late
engine_first_count_10m   Faulty engine, three correct sync nodes: its first start names a count
                         7 ahead of the cluster's and must be refused. Later starts are correct
                         and checked against the model
engine_first_early_10m   The first start on time with the right count, but tol + 400 ns early,
                         outside every prediction, must be refused
engine_first_late_5m     The same tol + 400 ns late at 5 Mbit/s
anchor_candidate_5m      The 5 Mbit/s cluster with the sync nodes of slots 5 and 9 correct and
                         a faulty node in slot 1 that sends, in every cycle and with a count two
                         ahead, on A a header with slot ID 10 3.5 MT late and on B one with slot
                         ID 1 2 MT early. Its two predictions hold the current set until past
                         the start and send the correct candidates to the next set. The first
                         start must be accepted, checked against the model
channel_skew_10m         One remote sync node on both channels, B 12 microticks later than A,
                         the engine silent and no line jitter. No frame gives a cycle length, so
                         GD_MEASURED must read 0, as in the model, in every cycle after the rate
                         is learned, and the guardian must stay UNSYNC without violations
channel_skew_5m          The same at 5 Mbit/s with cycles of 2,000 MT and B 23 microticks later
channel_skew_2m5         The same at 2.5 Mbit/s with cycles of 3,000 MT and B 30 microticks later
rate_late_kept_10m       Cycle of 2,000 MT at 10 Mbit/s with 7 static slots of 54 MT, D of 13
                         MT, 29 minislots of 28 MT and a NIT of 801 MT, margin 769, tolerance
                         619 and rate_bound 3,200. The engine runs at +1,424 ppm, the guardian
                         at -1,423 ppm and the cluster at the engine's rate, 159,545 ticks a
                         cycle. Sync nodes in slots 2 and 5 send startup frames, the one of
                         slot 7 is correct, and the one of slot 1 sends 951 ticks after its
                         action point in odd cycles and on time in even ones, so its frames lie
                         495 ticks more than C apart after each even cycle. The guardian learns
                         its rate unarmed and is armed before the first frame, and the engine
                         starts at cycle 2. The first start must be accepted and the own frames
                         of its cycle must pass. State, GD_MEASURED and violations are checked
                         against the model
rate_late_kept_2600_10m  The same with the engine at +1,300 ppm, the guardian at -1,300 ppm and
                         the frame 910 ticks late
rate_late_kept_2950_10m  The same at +1,475 and -1,475 ppm with the frame 966 ticks late
length_drop_late_10m     The cycle of rate_late_kept_10m with nominal oscillators and correct
                         sync nodes in slots 2, 5 and 7 only. The first start enters SYNC, the
                         sync nodes fall silent for two cycles, and the engine starts the next
                         cycle 490 ticks late, which the run accepts as a cycle length of
                         160,490 ticks. It withholds the start after that, so the run ends, and
                         after the sync nodes have sent again it starts 760 ticks late. Counted
                         at the learned rate the predictions put that start outside tol, and
                         the model refuses it. Counted at the run's length they would lie 407
                         to 473 ticks later and within tol of it. State, GD_MEASURED (which
                         keeps 160,490 ticks), violations and the windows from the model's
                         starts are checked against the model
length_drop_early_10m    The same with that start 520 ticks early, which the predictions at the
                         learned rate accept and those at the run's length would not
======================== ==========================================================================

Time base (time_base)
---------------------

The model computes the position of every macrotick from the configuration and
the corrections, and checks every field and strobe at every macrotick.

======================== ======================================================================
Test                     Checks
======================== ======================================================================
coldstart_10m            Cycle 0 at once, corrections every cycle, the 63 to 0 wrap and a stop
coldstart_5m             The coldstart case at 5 Mbit/s with a static segment straight into the NIT
coldstart_2m5            The coldstart case at 2.5 Mbit/s with a small NIT
nominal_10m              The coldstart case without corrections
integrate_10m            Integration at many distances from the sender's action point
integrate_5m             The integration case at 5 Mbit/s
integrate_2m5            The integration case at 2.5 Mbit/s
integrate_edges_10m      Integration landing on both sides of every boundary after the static
                         segment
integrate_edges_2m5      The boundary landing case at 2.5 Mbit/s
reset_10m                A reset in mid-cycle, a coldstart and an integration in the first clock
                         after it
reset_2m5                The reset case at 2.5 Mbit/s
extreme_rate_10m         Rate corrections up to 6,000 uT per cycle
big_negative_offset_10m  An offset limit of 550 uT with a NIT of 15 MT and a rate limit of
                         6,000 uT: the configuration check refuses it by rule 3 alone, refuses
                         365 uT the same way and passes 364 uT, the bound with that rate limit
offset_bound_10m         Offsets of -517 uT, the rule 3 bound for a NIT of 15 MT and a rate
                         limit of 88 uT, in two cycles of three, with rate corrections up to
                         88 uT
offset_bound_rate_10m    Offsets of -364 uT with rate corrections of -6,000 uT in the same
                         cycles, the rule 3 bound with that rate limit
======================== ======================================================================

Every time base test first runs the configuration check (stg_poc_cfg_check)
with its offset and rate limits, so that no test drives corrections that a
legal configuration cannot produce. On the layout itself rules 1, 3, 7 and 8
must hold, because its slots are too short for a static frame. The check must
then pass outright with the same rate, cycle length, NIT and limits, two static
slots long enough for a frame (and for rules 14 and 15), and minislots of 2D in
the rest of the layout's static and dynamic segments. Tests marked as at the
bound must use exactly the rule 3 bound. The bound is computed in the
testbench from *Stanger-TTCC protocol*, section Configuration check, and the
failing rules are named by their numbers there.

Top-level tests
===============

The cluster testbench instantiates up to eight nodes, each with its own clk_i
and bg_clk_i oscillator (ppm offset and jitter), transceivers with asymmetric
edge delays, and an AXI4-Lite host model. A pulse shorter than the difference
of a transceiver's rising and falling delays is swallowed. A transceiver drives the line only
while both txen_n_o and bgen_n_o are low, as the pad does. A star coupler per
channel can delay one sender differently towards each receiver (a two-faced
node), truncate, hold the line low or high, and inject noise bursts, and noise
can be injected on every receiver. Each node has a role (coldstart, sync or
plain), and any node can babble (its engine outputs forced by the
testbench), crash (its reset held or its clocks stopped at a chosen moment),
or be two-faced. A wire monitor decodes every frame on both channels. The
reference model holds the schedule and every buffer version the hosts
committed, and predicts for every non-faulty node the frames on the wire, the
slot status and the delivered content. Its prediction of membership is kept
apart for when membership is built. Most tests also check every frame on the
wire against the schedule, and a driver monitor flags two nodes driving a
channel at once.

The testbench is built twice from one source. The two-node build (dv/top)
runs the tests below, and the eight-node build (dv/cluster) the cluster tests
of the next section, where a test activates the first nodes it needs with
``+nodes``. Every oscillator edge costs a whole simulation step of every node,
so a node costs more the larger the build is. The eight-node build therefore
leaves out receive noise.

Every test programs and arms the guardian of each node before it issues RUN,
as a production host does, and waits until GD_STATUS shows a learned rate
(about 2.1 ms after the reset release). The testbench derives the guardian
registers from the node's own configuration by the rules of *Stanger-TTCC
protocol*, section Bus guardian:

=============== ==============================================================
Register field  Value
=============== ==============================================================
Slot table      Owner for the key slot and the slot of every static transmit
                buffer, shadow for the slots a test marks as shadow
Dynamic permit  Set when the node has a transmit buffer in the dynamic segment
Rate bound      Twice the largest oscillator offset of the cluster plus 100 ppm
Margin          5 ticks of CDC latency, the offset correction limit, and the
                drift of one cycle at the rate bound, plus 2 ticks. The armed
                target tests and guardian_sr1 and guardian_tr2 add 80 ticks,
                the 1 us precision
Tolerance       5 ticks, the offset correction limit, the drift of one cycle,
                80 ticks of precision and the longest line delay to the node
Listen timeout  The engine's listen timeout
Stuck limit     One static slot
Babble limit    The longest of a static slot, the dynamic segment and a
                wakeup pattern of 480 bits
=============== ==============================================================

A test stops at once when the margin does not fit below D or the tolerance
does not fit behind the static segment, so the cluster tests use an action
point of 8 MT. Only the tests given ``+arm_guardians`` arm their guardians.
In every other test the transceivers ignore bgen_n_o, and nearly all of them
hold bg_clk_i (``+bg_clk_idle``) to save simulation time. two_nodes_static,
membership_each_cycle and the short register, configuration and wakeup tests
keep it running, so that an unarmed guardian on a running clock stays in the
CI runs.

===================== =========================================================================
Test                  Checks
===================== =========================================================================
selftest              The testbench alone: CRC check values, the host model against a memory,
                      an oscillator offset, the star, the wire monitor and the noise rate
two_nodes_static      Startup from reset and static frames both ways on both channels, payloads
                      of 0 to 254 bytes, every delivered buffer against the model
two_nodes_static_5m   The static exchange at 5 Mbit/s, 8 cycles
two_nodes_static_2m5  The static exchange at 2.5 Mbit/s, 8 cycles
drift                 Oscillators at +1,500 and -1,500 ppm with jitter: cycle starts within
                      1 us, every correction against the wire, rates learned
host_rewrite          A transmit buffer rewrite issued from before its lock to its frame end,
                      old or new content whole at the receiver
host_read             A receive buffer read back to back around its commit, every read one
                      whole frame
overlap_write         A disabled buffer whose range overlaps node 0's transmit buffer of slot 3,
                      one command through it in each of 11 cycles, issued about 4 us before
                      the lock, 20 us before the action point or in the frame. Data writes over
                      the start, the end or the last word of that range, over a receive
                      buffer, and with a configuration that leaves the buffer disabled answer
                      SLVERR, set ERROR_FLAGS[10] until it is written with 1, raise the error
                      interrupt and change neither half of the input buffer nor the stored
                      buffer. Writes beside the range, of length 0, moving off the range or
                      over an enabled buffer of length 0 answer OKAY and read back. Every
                      frame of slot 3 carries the last rewrite on both channels, and node 0
                      reads that rewrite back
cut_frame             Frames cut before their end, corrupted, truncated and followed by a
                      second frame, slot status and content against the model
wrap                  The 63 to 0 wrap with a rate correction in force
reset_clk             A clk_i reset of one node in its own frame, an access in the first cycle
                      after it, and its return, then a bg_clk_i reset of the other node
noise                 Every receive sample inverted at 1e-3 and injected cut and corrupted
                      frames, 5,000 frames with at least 99.9% accepted and no wrong content
noise_254_a           The noise case with payloads spread from 0 to 254 bytes, the longest
                      included, 1,250 frames with at least 99.9% accepted
noise_254_b           The long-payload noise case with another seed
noise_254_c           The long-payload noise case with another seed
noise_254_d           The long-payload noise case with another seed
timer_abs             Both absolute timers of both nodes in four rounds, continuous and
                      single-shot, repetitions 0 to 2 and 7, each timer on its own line and
                      the lines swapped: every firing against the model's cycles, and timed
                      at irq_o within its macrotick
timer_rel             The relative timer in CONFIG and in normal operation, continuous,
                      single-shot and counts of 0 and 1 on both lines, a write and a read of
                      each timer register accepted at one clock edge, then HALT of one node:
                      the position registers read 0 and an armed absolute timer stays silent
                      and enabled
reset_regs            A clk_i reset of one node for every new register and for SLOT_STATUS,
                      SYNC_STATUS, SYNC_FLAGS and all 16 sync frame ID words, the register read
                      at its reset value and another one written in the first cycle after the
                      release, then read back
cover_host            SLVERR for unmapped, unaligned and read-only addresses, for configuration
                      writes outside CONFIG and for guardian registers while the bg_clk_i domain
                      is in reset, OKAY for DYN_STATUS reads and W1C writes in every lane
cover_halt            One node without startup: SLVERR in the message handler region for an
                      unmapped, unaligned or read-only address, for IBF_CMD ranges below the
                      data section or overlapping another buffer (the buffer keeps its words)
                      and for FIFO_FILTER and FIFO_CFG outside CONFIG. READY written right
                      behind a DYN_CFG change reads READY 14 clocks after that write. HALT is
                      refused in READY, FREEZE is refused in CONFIG and halts at once from
                      READY, HALT halts at once from STARTUP before the first cycle, and
                      FREEZE in the wakeup pattern stops the pattern and reports no outcome
cover_irq             Two nodes with armed guardians and buffers whose irq_enable bit is set:
                      rx_done, tx_done and fifo_not_empty on the line they are routed to, the
                      received words and the FIFO frame against the sender's words. Then a
                      frame with the slot ID of slot 4 in slot 3 on channel A and one with a
                      broken header in slot 4 on channel B: one content error on A, one syntax
                      error on B, and one guardian violation at each node
ecc_cfg               ECC_CFG takes 3,900 and refuses 3,901 and 4,095 with SLVERR (SE-5),
                      ECC_INJECT refuses bit positions above 38 and a double flip of one bit,
                      a second arming replaces the first and a disarmed one plants nothing,
                      ECC_COUNT clears by byte lane, and the scrub at an interval of 1 corrects
                      a single error once and counts a double error at every sweep
ecc_obf               Output transfers of a data word with a double error in data bits, in
                      check bits and in both: the words as read, OBF_STATUS[16], ECC_COUNT and
                      the record naming the address and client 2, and a rewrite that repairs
ecc_records           One uncorrectable read, then 13 corrected ones: ECC_UNCORR_REC keeps the
                      first address, ECC_CORR_REC the first corrected one until IRQ_STATUS[21]
                      is cleared, and a written-back word reads clean (SE-3)
ecc_init              A clk_i reset 1,000 clocks into the initialization, a register read and
                      write in the first cycle after it, ECC_STATUS[0] high for 2,048 clocks
                      after the second release, an input transfer issued during it that waits
                      and completes, and READY refused with ERROR_FLAGS[1] until it ends
ecc_tx_single         A single flip in a payload word of a buffer sent on channel A and in a
                      check bit of one sent on both: the receiver gets the exact bytes, one
                      corrected fetch is counted, and the word reads clean afterwards
ecc_tx_double         A double flip in a payload word of static slot 3, of dynamic slot 7, and
                      of both in one cycle: the frame goes out whole with its CRC-32C inverted,
                      every receiver rejects it, later dynamic slots are delivered on both
                      channels, the sender shows no tx_conflict, and only ECC_COUNT,
                      ECC_UNCORR_REC and IRQ_STATUS[22] change (SE-2). Then every static
                      frame of node 0, its sync frame included, in one cycle: the vectors of
                      the next cycle leave node 0 out, its own included
ecc_tx_header         A single and then a double flip in word 1 of a transmit buffer: corrected
                      and sent whole, then the slot silent on both channels, a data write
                      refused with IBF_STATUS[16], and a configuration write that repairs the
                      buffer so that its next frame is delivered whole (SE-1)
ecc_rx_header         A single and then a double flip in word 1 of a receive buffer: the frame
                      delivered, then dropped with every other buffer of the node unchanged,
                      and repaired by a configuration write
ecc_fifo              A buffer joins the FIFO with an uncorrectable word 1: each commit that
                      meets it stores the frame in the next member, a pop never returns it,
                      and a configuration write repairs it (SE-1)
fifo_members          A FIFO of buffers 2, 5 and 8 with two frames held, then buffer 20 joins
                      and later buffer 5 leaves while members hold frames. Each change must
                      empty the FIFO and clear the members' new-data bits, the next frame
                      must go to the lowest member, and pops spread over the odd cycles return
                      every frame oldest first while the ring wraps, fills and drops
fifo_frame_out        The FIFO full and overflowing, then the configuration of the member that
                      holds the oldest frame written again with its own words, two cycles
                      without a pop, and pops until it is empty. Then the same with the member
                      of the second frame, which takes a new frame while an older one still
                      waits, and a data read of the member with the oldest frame, which
                      returns it with new_data set, and a second read with new_data clear.
                      FIFO_STATUS never counts more frames than members, pops return the
                      frames oldest first and pass the members whose frame was taken out, and
                      no frame comes out twice
fifo_pop_commit_far   A FIFO of three members of 127 words, full, and frames of 127 words from
                      node 0 in static slots 3, 4 and 5 of every cycle. Once a cycle a pop is
                      accepted 100, 90, 80, 75, 72, 71 or 70 clocks before the end of one of
                      these slots, in turn. The pop holds the lock of the oldest member when
                      the commit asks for it, so FIFO_STATUS reads 0x003 after the slot, the
                      overflow flag stays clear, the frame goes into the member just emptied
                      and comes out whole three pops later
fifo_pop_commit_near  The same with the pop accepted 69, 68, 65, 60, 55, 50, 45 and 40 clocks
                      before the slot end, so that it ends after the slot end
===================== =========================================================================

The message RAM tests plant errors through ECC_INJECT and a write of the
buffer through IBF_CMD. The reference model keeps each node's message RAM as
stored, check bits included, encodes and decodes with the code table of
*Stanger-TTCC interface*, section Message RAM protection, and predicts every
read that the specification requires: the outcome for the reader, the write
of a corrected word back, ECC_COUNT, both records, IRQ_STATUS[22:21],
IBF_STATUS[16] and OBF_STATUS[16]. Where the specification leaves the number
of reads open, the count is predicted as a range: a second header read for a
buffer sent on both channels, the second channel reading a word that the first
one corrected, the range check of IBF_CMD, a pop passing a skipped FIFO
buffer, and a null frame. The traffic tests run two nodes whose buffers match
the even cycles only. The host plants errors and writes in an odd cycle, the
even cycle is predicted in slot order, and the odd cycle after it checks the
wire, every delivery, each sender's own slot status from SLOT_STATUS read
throughout the cycle, the vectors of the next cycle, ERROR_FLAGS[9:6] and the
message RAM registers of both nodes.

The FIFO tests use the same model. It keeps the FIFO of a node as its members
in ascending number, the last member filled or skipped, and the members that
hold a frame, oldest first, as *Stanger-TTCC interface*, section Matching,
gives them. A member holds a frame while its new-data bit is set, so a data
read or a configuration write of that member takes the frame out, and a
configuration write that changes the members empties the FIFO and clears the
members' new-data bits. From this the model predicts FIFO_STATUS, the NEW_DATA
bits, ERROR_FLAGS[12] and the buffer and frame of every pop. Node 0 sends in
the even cycles only, so the host writes, reads and pops in the odd cycles, and
the commits of an even cycle are predicted in slot order.

A commit tests whether its FIFO buffer is free only once it holds that buffer's
lock, so the model takes a pop and a commit in the order in which they take the
lock. fifo_pop_commit aims the pop with the host delays off, after a NOP to
POC_CMD has timed the path from the call to the last handshake, and finds the
slot end of node 1 from its key slot frame, whose transmit enable falls one
clock after the action point microtick. Every pop is accepted before the slot
end and takes its lock a few clocks later, so the model pops first and then
commits. The test reads OBF_STATUS until the pop has ended, logs the clocks
around its end, and fails unless every pop lands on its aimed clock and at
least the number of pops that ``+late_pops`` gives ends after the slot end (four
in fifo_pop_commit_near).

overlap_write rewrites the transmit buffer half a cycle ahead of its action
point, well before the lock, so the model allows only that rewrite in the
frame. A byte of any command through the disabled buffer in a frame of slot 3
or in the read-back therefore fails the test, whenever the command was issued.

The noise target with long payloads simulates about 0.75 s of two nodes for
its 5,000 frames, because every static slot must hold the longest frame. It
runs as four parts of 1,250 frames on their own seeds, so that it shares the
cores of ``make test`` instead of setting its length, and the figure is the
sum of the four parts.

In about one cycle in four the noise test cuts or corrupts one frame on one
star after its header. The fault is placed only on a frame that starts after
11 bits of idle on that star, because a wait begun inside a frame would take
two data edges for the frame start and hit an unnamed frame. The test names
the frame by its intact header on the wire and fails when it cannot, so an
injected frame is never counted against the acceptance figure. A cut holds
the line high past the end of the longest frame, membership vector included.

The timer tests stop the host services once both nodes are in normal
operation, so that each host port serves the test alone. Every rise of an
interrupt line is timed where it happens, and the host then reads
CYCLE_STATUS and IRQ_STATUS and clears the timer bits. The reference model
lists the cycles in which an absolute timer must fire between its enable and
its disable. A firing within 2 MT of either write is optional, because the
write lands at an uncertain macrotick. An absolute timer passes when it fires
in exactly the listed cycles, each time on its own line, with the macrotick
read back at most 1 MT past the configured one, with every rise of irq_o
inside the configured macrotick, and with firings a whole number of nominal
cycles apart within 1 us at irq_o. The start of the configured macrotick is
taken from the node's own frame in its key slot, whose txen_n_o falls at the
action point, D macroticks after the slot start, and a rise may lead that
start by at most 25 ns (two clocks of the encoder register). A single-shot timer must
fire once and read back with its enable bit cleared. A relative timer passes
when its first firing comes between count - 1 and count macroticks after the
write, and every later one count macroticks after the previous within 1 us.
In CONFIG it counts nominal macroticks, and CYCLE_STATUS, TIME_LO and TIME_HI
must read 0 there.

Cluster tests
-------------

The cluster tests measure the targets of the cluster and its corner cases.
Each prints its figure and fails when the figure misses the target.

The precision test places the clk_i oscillators evenly across -1,500 to
+1,500 ppm in a shuffled order, with 40 ps of jitter, and makes one sync node
two-faced: its frames reach half of the receivers 400 ns early and the other
half 400 ns late, on both channels. The cycle start of each live node is taken
where the testbench sees it, as the start of its transmission at its own pins
less one clock and its slot offset. The slot offset is converted with the
node's own macrotick in that cycle, from its oscillator and the rate
correction it reported at the cycle start, because the offset corrections in
the NIT make the period between cycles a poor measure of the macrotick. The
measured cycles are the 200 that follow the moment every live node is in
normal operation, and the simulation stops after them.
From the same transmissions the test computes each reading that every live
node takes, and it checks in every cycle that the offset correction, read
from SYNC_STATUS, lies within the range of the non-faulty readings and within
its limit, that every odd cycle's rate step lies within the range of the
non-faulty rate readings, that the rate lies within its limit, and that
SYNC_FLAGS counts every sync frame sent.

The restart test releases every reset at once with 1 ms cycles and four
coldstart nodes. The coldstart node with the lowest key slot is started first,
so that it leads, and crashes at the point of its startup that the line
names. The figure is the time from the reset release to the last live node in
NORMAL_ACTIVE, host configuration included. The cluster then runs on with
exactly three live sync nodes, and every correction must be flagged as having
few readings but never counted as failed.

======================== ======================================================================
Test                     Checks
======================== ======================================================================
precision                Eight nodes, six sync nodes of which one is two-faced, 200 cycles of
                         250 us: live cycle starts within 1 us, every correction within its
                         limit and every midpoint within the non-faulty readings
restart_before_cas       Restart within 10 ms, the leader's reset held before its CAS, then 20
                         cycles with three live sync nodes
restart_after_cas        Restart with the leader's clocks stopped just after its CAS
restart_cycle0           Restart with the leader's reset held after its first startup frame
restart_cycle2           Restart with the leader's clocks stopped in cycle 2, while the others
                         join
three_sync               Six sync nodes configured, three crash in normal operation: 20 cycles
                         of corrections flagged as few readings, none failed, few_readings set
                         in ERROR_FLAGS, all live nodes active. Over 17 of those cycles every
                         offset correction lies within the three readings and no correction
                         is clamped, and the live cycle starts stay within 1 us
precision_armed          The precision case with every guardian armed, empty payloads, D of
                         5 MT and an offset correction limit of 240 uT
restart_before_cas_armed The restart case before the CAS with every guardian armed and D of
                         9 MT
restart_after_cas_armed  The restart case after the CAS with every guardian armed
restart_cycle0_armed     The restart case after the first startup frame with every guardian
                         armed
restart_cycle2_armed     The restart case in cycle 2 with every guardian armed
collision                Two coldstart nodes started together and blinded to the line around
                         the end of their listen timeout, as by a long wire, send their CAS at
                         once: the lower key slot leads from cycle 0 and the other joins from
                         cycle 2
stuck_from_start         Channel A held low from before the reset release: no CAS before the
                         noise timeout, startup on channel B, every slot on A with activity
                         alone
stuck_mid                Channel B held low for 8 cycles of normal operation and released: no
                         node leaves normal operation, status and delivery against the model
======================== ======================================================================

The armed variants run the same seeds as the unarmed ones, with the guardian
of every node programmed and armed before RUN and the transceivers gated by
bgen_n_o. The guardian window of a slot opens D x T - m after the slot
start, so the margin m must be smaller than D x T (T is 80 ticks). Here m
covers 5 ticks of CDC latency, the offset correction limit, the drift of one
cycle at the rate bound of 3,100 ppm, 80 ticks of precision and 2 ticks. In
cycles of 250 us the drift term is 63 ticks, so D of 5 MT (400 ticks) holds
the margin only with an offset correction limit of at most 249 uT, and eight
static slots of 2D plus the frame fit the cycle only with empty payloads. In
cycles of 1 ms the drift term is 249 ticks, and D of 9 MT (720 ticks) holds
the margin of 656 ticks with the offset correction limit of 320 uT. Both
choices keep D = Q + d + 1 with Q of 1 MT.

restart_cycle0 first missed the restart target at 11.446 ms, because the coldstart nodes kept the lost
leader's startup frame of cycle 0 as the first of a pair and did not join the
next leader. A kept frame whose pair does not come within a cycle is now
dropped (*Stanger-TTCC protocol*, section Startup).

These figures were measured with ``make test-cluster TEST=<test>`` and
``make test-top TEST=<test>``.

========================================== ============== ================== ==================
Figure                                     Target         Measured           Test
========================================== ============== ================== ==================
Precision, 8 nodes, 200 cycles of 250 us   within 1 us    198.4 ns           precision
Armed, 8 nodes, 200 cycles of 250 us       within 1 us    192.3 ns           precision_armed
Restart, leader lost before its CAS        within 10 ms   6.140 ms           restart_before_cas
Restart, leader lost after its CAS         within 10 ms   7.188 ms           restart_after_cas
Restart, leader lost after a startup frame within 10 ms   7.210 ms           restart_cycle0
Restart, leader lost in cycle 2            within 10 ms   6.082 ms           restart_cycle2
Armed, leader lost before its CAS          within 10 ms   8.197 ms           restart_before_cas_armed
Armed, leader lost after its CAS           within 10 ms   9.245 ms           restart_after_cas_armed
Armed, leader lost after a startup frame   within 10 ms   9.274 ms           restart_cycle0_armed
Armed, leader lost in cycle 2              within 10 ms   8.143 ms           restart_cycle2_armed
Noise at 1e-3, payloads of 0 to 16 bytes   99.9% of 5,000 5,005 of 5,005     noise
                                                          (100%), none wrong
Noise at 1e-3, payloads of 0 to 254 bytes  99.9% of 5,000 5,010 of 5,010     noise_254_a to
                                                          (100%), none wrong noise_254_d
========================================== ============== ================== ==================

Guardians in the cluster
------------------------

These tests run four or five nodes with their guardians armed and read
GD_STATUS of every live node through its host port. Each checks every frame on the wire
and every delivery against the reference model, outside the window named in
its line.

======================== ======================================================================
Test                     Checks
======================== ======================================================================
guardian_stuck           Channel B held low for 8 cycles of normal operation: every guardian
                         in SYNC with stuck_b set and no babble flag, traffic on channel A
                         delivered, and both stuck flags clear after GD_CTRL clears them
guardian_babble          The engine enable of the plain node, forced low inside the node for 6
                         cycles of normal operation: its guardian flags babble on both
                         channels, every other guardian stays in SYNC without a flag, and
                         the frames of the other nodes are delivered
guardian_reset_bg        The bg_clk_i domain of one node reset alone in mid-cycle: its
                         guardian registers answer SLVERR during the reset while POC_STATUS
                         answers OKAY, the node never drives, GD_STATUS reads 0 once the
                         release has passed the synchronizer, and after the host reprograms
                         and re-arms it the guardian returns to SYNC. From the reset until
                         one cycle after that, the receive checks accept any status and only
                         the driver monitor checks the wire. Then the bg_clk_i domain is reset
                         again, a write to GD_STATUS presented in the first cycle after the
                         release is retried until the guardian holds it through its table
                         clear, and clk_i is reset with it in flight and released 600 ns
                         before the clear ends. A read of GD_STATUS and a write of GD_RATE_CFG
                         in the first cycle after that release must answer OKAY with 0 and
                         read back, and the node must rejoin with its guardian in SYNC
guardian_sr1             The plain node's clk_i held for 250 MT in normal operation while its
                         bg_clk_i runs on, in cycles of 338 MT, so that its engine withholds
                         one cycle start and then runs its schedule 250 MT late, with its key
                         slot frame on the action point of another node's slot. The engine
                         must try to send late, its guardian must end in UNSYNC with at least
                         one violation, the node must never drive outside its key slot window
                         of the cluster schedule, no frame of it may reach the wire after the
                         hold, no two nodes may drive at once, and every frame of the other
                         nodes is delivered to each of them
guardian_listen_bound    The leader's engine at +1,500 ppm and its guardian at -1,500 ppm,
                         every listen timeout at the shortest that the guardians accept. A
                         3 us pulse on A after RUN restarts every listen and idle timer. On
                         each channel the leader's bgen_n_o must be low from before its next
                         CAS starts at txen_n_o until the CAS ends, and the CAS must reach
                         the star output whole, low for 30 bits of the leader's clock less
                         the bit that the star swallows, plus the transmitter's edge
                         asymmetry, within 1 ns. The cluster must then reach normal
                         operation with every guardian in SYNC
guardian_listen_past     The listen timeout one macrotick short of that bound: arming answers
                         SLVERR and the guardian stays UNARMED. At the bound it arms
guardian_tr2             The plain node's engine configured as a coldstart node with a listen
                         timeout of 0.3 cycles, its guardian with the cluster's, and started
                         alone 5 cycles before the others. After each of its key slot frames
                         the testbench drives a frame in its spare slot from its pads. At the
                         end of the lone run its guardian must be BLOCKED, with at most 4 key
                         slot frames on the wire. The good nodes must then reach normal
                         operation, and no forged frame and no frame of the node outside its
                         key slot may reach the wire before good nodes have sent startup
                         frames in two consecutive cycles
guardian_own_cut         In two cycles of normal operation the engine of the plain node sends
                         its key slot frame with the cycle count two ahead on one channel and
                         with the key slot of node 0 as its slot ID on the other, swapped in
                         the second cycle. Each of the 4 frames must reach the wire cut after
                         its header CRC (good header CRC, at most 8 bytes, no frame end), its
                         guardian must stay in SYNC and count exactly 4 violations, and
                         SLOT_STATUS of every good node must show the slot with activity and
                         a syntax error and without a valid frame on both channels, and
                         nothing delivered. The good nodes must stay in NORMAL_ACTIVE and read
                         the same M in every cycle, and M of the second forged cycle and of
                         the cycle after it must hold exactly the good nodes. From the fault
                         on, the model checks leave out the forging node's frames and slot
guardian_faulty_count    A sync node in slot 1 joins two coldstart nodes and a sync node in
                         slot 4, with its guardian armed and in UNSYNC. In the cycle in which
                         it integrates, the testbench sends the slot 4 frame in place of that
                         node's own, on time with good CRCs and the cycle count one ahead, so
                         the last candidate before the joiner's first cycle start names
                         another count than its engine's. The joiner's guardian must accept
                         that start through the correct candidates of the cycle, enter SYNC
                         and count no violation from then on. Every frame that the joiner
                         starts from its first cycle start must reach the wire whole
                         with the cluster's cycle count, and every other host reads its slot
                         against the model.
                         guardian_faulty_count_cut cuts the faulty frame after its header CRC
guardian_late_candidate  A sync node in key slot 4 joins two coldstart nodes and a sync node
                         at 10 Mbit/s (cycles of 492 MT, 8 static slots of 35 MT, D of 4 MT),
                         with its guardian armed (margin 174, tolerance 125 ticks), its rate
                         learned and in UNSYNC. From two cycles before its RUN, the testbench
                         sends the slot 8 sync frame of the faulty sync node in place of that
                         node's own, 155 ticks after its action point, with the cluster's
                         cycle count and good CRCs. The joiner's guardian must be in SYNC after
                         the second cycle start of the joiner's engine and in each of its first
                         6 cycles of normal operation. Every frame that the joiner starts must
                         reach the wire whole with the cluster's cycle count, every other good
                         host reads its slot against the model, and every good node stays in
                         normal operation. guardian_late_candidate_216 sends the faulty frame
                         216 ticks late, guardian_late_candidate_ahead with the next cycle
                         count and guardian_late_candidate_cut cut after its header CRC
guardian_count_vote      A sync node in key slot 6 runs NORMAL_ACTIVE behind its guardian in
                         SYNC with three other sync nodes at 5 Mbit/s (cycles of 1,142 MT, 13
                         static slots of 64 MT, D of 4 MT, margin 199, tolerance 222 ticks).
                         From cycle 8 on the engine of the faulty plain node sends in each of
                         its four static slots, on time, a frame with the sync flag and the
                         next cycle count, which its own guardian cuts after the header CRC.
                         Each of these headers must be on the wire. For 6 cycles the node's
                         guardian must stay in SYNC and the node in NORMAL_ACTIVE, every frame
                         that the node starts must reach the wire whole with the cluster's
                         cycle count, and every other good host reads its slot against the
                         model
guardian_rate_late       A sync node in key slot 6, not a coldstart node, joins a running
                         cluster of two coldstart nodes (slots 2 and 5) and two sync nodes
                         (slots 7 and 1) at 10 Mbit/s (cycles of 2,000 MT, 7 static slots of
                         54 MT, D of 13 MT, 29 minislots of 28 MT, NIT of 801 MT, margin 769,
                         tolerance 619 ticks, rate bound 3,200 ppm). Its bg_clk_i runs 2,847
                         ppm slower than its clk_i, and every other oscillator at that clk_i.
                         The testbench sends the slot 1 sync frame of the faulty node in place
                         of its own, on time in even cycles and 951 ticks after its action
                         point in odd ones, with good headers, counts and CRCs. The node's
                         guardian learns its rate unarmed, and GD_RATE must lie within 2 ticks
                         of the ratio of the two oscillators. It is armed in the dynamic
                         segment of an odd cycle, so that the first frame it hears is the
                         faulty node's on-time frame, and the node integrates on the startup
                         frames of the next two cycles. After the engine's first cycle start
                         the guardian must be in SYNC with no violation and GD_MEASURED 0. In
                         each of its first 13 cycles, after the key slot, it must be in SYNC
                         with no violation, and from the second cycle GD_MEASURED must lie
                         within 8 ticks of the engine's cycle (counted in clk_i cycles between
                         its transmit starts) or, before the node sends, within 40 ticks of
                         the cluster's cycle. Every frame that the node starts must pass
                         bgen_n_o and reach the wire whole with the cluster's cycle count,
                         every other good host reads its slot against the model, and every
                         faulty frame is on the wire as sent. guardian_rate_late_2950 runs the
                         guardian 2,950 ppm slow, and guardian_rate_late_2600 runs it 2,600
                         ppm slow with the faulty frame 900 ticks late, both runs of ``make
                         test-extra``, outside CI
======================== ======================================================================

guardian_sr1 holds the engine's clock rather than forcing the cycle start
that the guardian sees, because the held clock moves the engine's cycle
start, its schedule and its transmissions together, as a faulty time base
does, and needs no access inside the node. The late engine fails its clock
correction and leaves NORMAL_ACTIVE after one or a few cycles, so it tries
to send late only in those cycles. guardian_tr2 drives the forged frames at
the pads, where the transceiver still gates them with bgen_n_o, because an
engine that keeps to its configuration sends only startup frames before a
cluster is formed. The guardian does not see these frames on txen_n_o.
guardian_own_cut forces the header fields at the inputs of the node's
encoders, so that its engine sends whole frames with correct CRCs on its own
txen_n_o, which the guardian must see to take a frame as its own. The test
moves the forged frames out of the wire record once it has read the slot
results, because the reference model finds the frame of a slot by the slot
ID in its header and would take a forged slot ID for that slot's frame.

guardian_late_candidate and guardian_count_vote run five nodes, so that the
cluster keeps three correct sync nodes besides the faulty one. With only two,
a late sync frame would be one of two deviations at their synchronized
guardians, which would then refuse every cycle start, and one of three
readings at their engines, whose midpoint it would move by half its lateness,
further than an offset correction limit that the tolerance of 125 ticks
allows. Every oscillator lies within 100 ppm, and each test stops when its
margin or tolerance breaks rule 1 or 2 of *Stanger-TTCC protocol*, section Bus
guardian, Configuration, taken with a precision of 40 ticks (500 ns) and the
offset correction limit of the test (24 uT and 32 uT). guardian_late_candidate
holds the faulty node's transceiver and sends the late frame at the star, so
that its lateness does not depend on that node's guardian, and it stops when
the frame would not end inside that node's own owner window. A joiner that is
not a coldstart node sends nothing before NORMAL_ACTIVE, which it enters in
the NIT of the third cycle after the one in which it integrated, so the
guardian must be in SYNC two cycles before the joiner sends its first frame.
guardian_count_vote forces the sync flag and the cycle count at the encoder
inputs of the faulty node in the NIT before each cycle, as guardian_own_cut
does, so that its own guardian sees these frames as its own.

guardian_rate_late sends the faulty frames at the star, as
guardian_late_candidate does, and counts the lateness in ticks of the faulty
node's own guardian, whose oscillator runs at the cluster's rate. The test
stops before the cluster starts when the time from an on-time faulty frame
to the late one, in ticks of the node's guardian, lies more than B_c from C,
or when a cycle length that long would move the prediction of the slot 7
frame by no more than the tolerance. A guardian that takes its rate from
another node's frames refuses the engine's start only under both conditions,
so the test would miss that fault otherwise. With the guardian 2,600 ppm slow,
a frame 951 ticks late lies past C + B_c, so guardian_rate_late_2600 sends it
900 ticks late. The line delays are those of the cluster testbench, up to 13
ticks, and the node's guardian alone has a rate bound of 3,200 ppm. The nodes
of the cluster testbench are built with the full
count of 128 message buffers, so the test does not run with the 32 buffers
of the reduced controller.

Membership and wakeup in the cluster
------------------------------------

These tests are in the cluster list (``make test-cluster``) and run four nodes:
three coldstart nodes and a plain node, 300 us cycles and continuous transmit
buffers. Every host reads POC_STATUS and, early in the static segment of every
cycle, MEMBERSHIP_LO and MEMBERSHIP_HI, so each read gives M of the cycle
before. The reference model (Membership prediction in the slot-level model)
predicts, for fault-free traffic, which nodes sent in each cycle from the
times at which the hosts saw them enter and leave normal operation. From that
it gives the membership flag and vector of every frame on the wire and M at
every read. Times within a fifth of a cycle of a cycle boundary give no
prediction.

===================== =========================================================================
Test                  Checks
===================== =========================================================================
membership_agree      20 cycles of ordinary traffic. The flag and vector of every frame on
                      channel A and M at every node against the model, every pair of active
                      nodes holding the same M for the same cycle, no node passive. In
                      spare slot 6 the testbench sends a frame with a broken header CRC on
                      A and one with slot ID 7 on B, and in a later cycle a frame on A that
                      runs into slot 7. Every node must then read CHAN_ERR_A syntax 1 and
                      boundary 2 and CHAN_ERR_B content 1, and 0 after a clearing write
membership_crash      The plain node held in reset for 8 cycles, then configured and run again.
                      The vectors and M drop it from the cycle after its crash and hold it
                      again after its return
membership_passive    Both receivers of one node held idle for 3 cycles. It goes passive
                      alone, the others stay active, and it returns to active after one good
                      double cycle once it hears the others again
membership_recovery   Both channels held low for 1.2 cycles. Every node goes passive, restarts
                      after 2 silent cycles, and the cluster is back in NORMAL_ACTIVE with one M
forged_startup        Model finding 1 replayed. The testbench plays the faulty coldstart node
                      of slot 4 and sends startup frames one cycle count behind the leader up
                      to cycle 16. They drop every frame that the aborted leader keeps, so it
                      must pair cycles 18 and 19, join in 20 and 21, and be in NORMAL_ACTIVE
                      by the end of cycle 21
lone_plain            Model finding 2 replayed. The testbench plays the faulty coldstart node
                      of slot 3 and hides its startup frames from chosen receivers in cycles
                      1 to 3, then falls silent. Every good node must reach NORMAL_ACTIVE
                      within 30 cycles
finding6_phase        Model finding 6 replayed. The testbench plays the faulty coldstart node
                      of slot 1. Only the leader (node 2) and the plain node hear it in
                      cycles 2 and 3, in phase. Only node 1, run in cycle 1, hears it one
                      slot early with the leader's cycle counts 2 to 5. Every good node must
                      be in NORMAL_ACTIVE within 9 cycles of the last faulty frame. Without
                      the timed candidate drop node 1 integrates one slot early and runs a
                      second cluster
finding7_senders      Model finding 7 replayed. The testbench plays the faulty coldstart node
                      of slot 3, sends a CAS, leads cycles 0 to 4 and hides its frame of cycle
                      3 from node 1. Nodes 1 and 0 fail JOIN in turn, while the plain node
                      counts the faulty node and one of them in each of its check cycles.
                      Every good node must be in NORMAL_ACTIVE within 9.2 cycles of the last
                      faulty frame. Without the steady senders the plain node is active alone
finding8_passive      Model finding 8 replayed. The testbench plays the faulty plain node and
                      sends one frame in cycle 5 that only the formed pair (nodes 1 and 2)
                      receives. M(6) holds the faulty node alone at both. Neither may go
                      passive, because each hears the other, which voted in cycle 6, and node
                      0 must be in NORMAL_ACTIVE after joining in cycles 8 and 9 (checked
                      from 10.5 cycles on)
wakeup_sleeping       One node wakes channel A while the others wait in READY: two WUS on A,
                      none on B, outcome sent, the pattern flagged at every other node and not
                      at the sender
wakeup_traffic        WAKEUP into a running cluster: outcome aborted by traffic, no WUS on the
                      wire, no node of the cluster passive
wakeup_collision      A second node starts its wakeup in the first node's high phase. The first
                      reports a collision and leaves out its second WUS, the second reports sent
membership_each_cycle Five nodes with node IDs 5, 40, 63, 31 and 32, so that M fills both
                      registers. M of every active node is compared in every cycle with the
                      other nodes, with M resolved from the wire and with the model. The
                      membership interrupt must be set exactly in the cycles in which M
                      changed, the minority interrupt never. Nodes 31 and 32 crash in slot 1,
                      so both halves of M change at one cycle end. Node 0 reads MEMBERSHIP_LO
                      before that cycle end and MEMBERSHIP_HI after it, placed by the
                      membership interrupt, and must get the old vector whole. M holds both
                      nodes in the crash cycle and neither in the next. After its restart, a
                      node is in M of the second cycle after the one in whose NIT it became
                      active, and not in M of the first
passive_return        Both receivers of the plain node held idle for 17 or 18 cycles and
                      released in the NIT before an even cycle h, with an active_return of 2.
                      The node goes passive with the minority interrupt at the end of its first
                      deaf cycle, ERROR_COUNT counts each deaf cycle up to 15 and reads 0 from
                      h on, it sends nothing while passive, and it is in NORMAL_ACTIVE from the
                      cycle end of h + 3. The others stay active with the same M in every cycle
recovery_noise        Noise on both channels for one whole cycle, with a recovery of 2. Every
                      node goes passive at that cycle end with the minority interrupt and an
                      empty M, restarts at the cycle end of the first or second cycle after it,
                      reads M as 0 while its schedule is stopped, and the cluster is back in
                      NORMAL_ACTIVE within the 10 ms restart budget of the requirements, with
                      one M that the wire confirms and ERROR_COUNT 0
wakeup_channel_b      Node 1 wakes channel B. After each of the two WUS every other node shows
                      wus_rx_b and the wakeup_rx interrupt, cleared in between, and nothing on
                      A. The sender flags nothing of its own pattern and reports sent with the
                      wakeup_done interrupt, and every node stays in READY
deaf_sync_node        Both receivers of a coldstart node held idle for 10 cycles, with an
                      active_return of 1. It goes passive, and it must neither return to
                      NORMAL_ACTIVE nor send until it hears the cluster again, although its M
                      is empty and every clique test finds it in the majority
return_own_reading    Five nodes, node 0 a sync node in slot 1 and the others coldstart nodes,
                      with an offset correction limit of 1 MT and an active_return of 1.
                      Node 0's clk_i is held for 1.5 MT in the NIT before an even cycle c, so
                      its correction of c is clamped and it goes passive. It must send
                      nothing in c + 1 to c + 3, be in NORMAL_ACTIVE from the cycle end of
                      c + 3, and send its slot 1 frame of c + 4 without the sync and startup
                      flags. From c - 2 to c + 8, SYNC_FLAGS, SYNC_COUNT and the sync ID list
                      of every cycle must list exactly the valid sync frames of that cycle on
                      the wire, node 0's own only where its frame carried the sync flag
passive_halt          Both receivers of node 0, which owns slot 1, held idle for good, with a
                      passive limit of 3 and a halt limit of 6. It goes passive at the end of
                      its first deaf cycle and enters HALT once its failed corrections reach
                      the halt limit, while the others stay active
three_node_crash      Three coldstart nodes, one crashed just after its slot. For 12 cycles the
                      other two must stay in NORMAL_ACTIVE, agree on M in every cycle with each
                      other and with the wire, drop the crashed node from M by the second cycle
                      after the crash, and send valid frames on both channels in every cycle
lone_active           Two coldstart nodes and a plain node with passive and halt limits of 0
                      and a recovery of 3. Both coldstart nodes crash in the slot of the plain
                      node's first frame, when no vector on the wire holds it yet, so its M
                      stays empty, and they restart two cycles later. The test predicts the
                      plain node's cycle ends from the frames on the wire by the rules of
                      clique avoidance and recovery. Both coldstart nodes voted in that cycle,
                      so the plain node must enter NORMAL_PASSIVE with the minority interrupt
                      at the end of its first silent cycle and stop its schedule at the end
                      of the third cycle after that, each within 2% of a cycle before and 3%
                      after the cycle end. All three nodes must be in NORMAL_ACTIVE again
                      within 30 cycles of the crash
lone_active_entry     As lone_active, with the crash in the NIT in which the plain node
                      enters NORMAL_ACTIVE. No coldstart node voted in that cycle, so the
                      plain node is active alone, must stay in NORMAL_ACTIVE and must stop
                      its schedule at the end of its third silent cycle
member_foreign_id     Nodes 1 to 3 and the membership slot table in every node. The testbench
                      plays node 0 in slot 1 from cycle 12 to 23: in odd cycles under node ID
                      9, which no node has, with a vector that holds it, and in even cycles
                      under node 1's ID with a vector that leaves out node 2. Every read of M
                      at an active node from cycle 10 on must hold nodes 1 to 3 and nothing
                      else. Without the table M holds ID 9 and loses node 2
member_three_lost     Three coldstart nodes, recovery 2. One crashes after its slot, and six
                      cycles later, with M empty, the two survivors each miss the other's slot
                      for one cycle. Neither may be active 1.5 and 2.5 cycles after the start
                      of that cycle, both must have gone passive, and passive recovery must
                      bring both back to NORMAL_ACTIVE within 40 cycles. Each survivor
                      rejects the other, which has been in M since its schedule started
member_split_single   Four coldstart nodes, recovery 2, receivers held idle over chosen slots:
                      in cycle k - 2 node 0 misses node 2, node 1 misses node 0 and node 2
                      misses node 1, in k - 1 every node misses node 3, in k and k + 1 nodes
                      0 and 1 miss slots 3 and 4 and nodes 2 and 3 miss slots 1 and 2. Every
                      node must read M(k - 1) = {node 3}, and half a cycle after each of the
                      cycle ends of k and k + 1 no node of {0, 1} may be active beside a node
                      of {2, 3}
forged_startup_armed  forged_startup with every guardian armed and D = 9 MT. The faulty node is
                      configured and its guardian armed, then its engine is held in reset and
                      the testbench drives the faulty frames on its pads up to cycle 16. No
                      faulty frame may reach channel A, the leader must enter NORMAL_ACTIVE by
                      the end of its cycle 3 and never leave it, and every good node must be in
                      NORMAL_ACTIVE by the end of cycle 5
finding12_lone_voter  Model finding 12 replayed. Nodes 1 to 3 coldstart together and enter
                      NORMAL_ACTIVE at the NIT of cycle 3. The testbench plays node 0 in slot
                      1 and sends a vector {node 1} in cycle 4 to node 3 only and an empty
                      vector in cycle 5 to node 1 only. No good node may go passive up to
                      cycle 14, and every pair of active nodes must hold the same M from cycle
                      7 on
finding11_two_voters  The replay of model finding 11 under the fault hypothesis of
                      *Stanger-TTCC protocol*, section Fault hypothesis. Leader node 1 and node
                      2 form the cluster and node 0 runs in cycle 5. In cycle 6 the faulty plain
                      node sends a vector that holds node 1 alone, and only node 1 receives
                      it. M(6) must be {node 1} at node 1 and empty at node 2. From cycle 11 on,
                      with three correct voters, every pair of active nodes must hold the same
                      M, no node may go passive, and every good node must be active by cycle 12
finding13_new_voter   Model finding 13 replayed. Leader node 1 runs alone, and the testbench
                      plays the faulty coldstart node 0 of slot 1, whose startup frames of
                      cycles 2 and 3 reach the leader alone and pass its consistency check.
                      Nodes 2 and 3 run in cycle 1. The leader votes from cycle 5 and node 2
                      from cycle 7, which the wire must show. A vector {node 1} of the faulty
                      node reaches the leader alone in cycle 6, and the faulty node is silent
                      from then on. No good node may go passive, every good node must be
                      active by cycle 8, and the last M of every node must hold nodes 1 to 3
finding14_joining     Model finding 14 replayed, as finding13_new_voter with nodes 2 and 3 run
                      in cycle 3 and the faulty vector in cycle 5, the leader's first voting
                      cycle. In cycle 6 node 2 joins and sends no vector, and no other good
                      node sends, which the wire must show. The bound is cycle 10
finding15_lone_cycle  Model finding 15 replayed, as finding14_joining with node 2 as the
                      leader and the faulty vector in cycle 4, its first full normal cycle, in
                      which it does not vote yet. The leader must vote from cycle 5, and no
                      other good node may send in cycle 5, which the wire must show
finding16_split       Model finding 16 replayed without a guardian. Coldstart nodes 0 to 2
                      run together, and the faulty plain node 3 sends as in case 16 below.
                      Its slot 3 frame is played as a 2 us low burst in the header of node
                      2's frame at node 0 alone, which is the collision that node 0 sees.
                      Node 2 alone must send a CAS, and all three must enter NORMAL_ACTIVE
                      at the NIT of cycle 3 with node 0 two cycle counts (600 MT) ahead of
                      nodes 1 and 2, which the samples and the frames of cycles 4 and 5 must
                      show and nothing else. Node 0 must leave NORMAL_ACTIVE by active
                      recovery at the cycle end of cycle 5 and return at the NIT of cycle 9.
                      No node may go passive, and M must be empty up to cycle 8, {node 0}
                      in cycles 9 and 10 and nodes 0 to 2 from cycle 11
finding16_armed       finding16_split with every guardian armed and D = 9 MT. The faulty
                      node is configured and armed, then its engine is held in reset, and
                      the testbench drives every faulty transmission on its pads, the slot
                      3 frames without a receiver chosen. Its guardian must block every
                      frame bit and cut the CAS short of 26 bits, no faulty frame may reach
                      the bus, and every good node must enter NORMAL_ACTIVE at the NIT of
                      the leader's cycle 3, stay there on one cycle count, and hold nodes 0
                      to 2 in M from cycle 5. The test accepts any leader, although the cut
                      CAS closes the startup windows of the guardians of nodes 0 and 1, so
                      that node 2 leads (it did in the run)
===================== =========================================================================

In the replays of the model findings (forged_startup and the finding tests)
the testbench reads POC_STATUS and CYCLE_STATUS of every good node once per
cycle. Every two nodes in NORMAL_ACTIVE or NORMAL_PASSIVE must
then be within 3 MT of one cycle count and macrotick, every two active nodes
must hold the same M for the same cycle, no CAS may reach an active node, and
from the bound of the test on every good node must be in NORMAL_ACTIVE.
Because a split that ends within a cycle can fall between two samples, every
frame that a good node sends on either channel is also placed in the schedule
of each other good node that is in NORMAL_ACTIVE over the whole frame. That
schedule is taken from the receiver's own last frame on the same channel, at
most one and a half cycles earlier, and the frame must start within 3 MT of
the time that schedule gives its slot ID and cycle count. Each channel is
checked alone, because each carries its own frame of a slot, and each must
have at least one frame compared. This is the check of
the model that no frame of a good node reaches an active node outside its
schedule. The bounds are
derived from *Stanger-TTCC protocol*, section Startup, in each test. The
faulty node's frames are timed from the leader's startup frame of cycle 0 on
the wire, or in finding7_senders, where the faulty node leads, from its own
CAS. A node that must not hear one of them has both receivers held idle
around it.

The tests membership_each_cycle, passive_return, recovery_noise,
deaf_sync_node, passive_halt, three_node_crash, lone_active and lone_active_entry read POC_STATUS every 2 us, and once early in the static
segment of every cycle they read MEMBERSHIP_LO, MEMBERSHIP_HI, IRQ_STATUS,
ERROR_COUNT and POC_STATUS, then clear the membership and minority interrupt
bits. A cycle without such a read is an error. M from the wire is resolved by
the rules of *Stanger-TTCC protocol*, section Membership and clique avoidance,
from the first valid frame with the membership flag of each sender in that
cycle on either channel. It is compared only for nodes whose receivers were
not held idle in that cycle.

*Stanger-TTCC protocol*, section Error handling, does not say whether the
cycle end at which clique avoidance sends a node passive counts as its first
silent cycle for passive recovery, so recovery_noise accepts a restart at
either of the two cycle ends. The RTL restarts at the cycle end of the second
cycle after the disturbed one.

three_node_crash checks the fault-tolerance requirement that a cluster of
three survives one crash. Each survivor has one vote and neither stays in M,
so the two keep normal operation only because the clique test accepts the
nodes that voted in the previous cycle.

cfg_rules, in the top-level list, writes configurations through the register
port and issues READY: rule 3 with a rate limit of 6,000 uT at the offset
limit that the rule allows and one microtick more (which the nominal NIT would
still allow), rule 14 at its offset limit bound and one more, rule 15 at 5
and 2.5 Mbit/s with D of 1 MT at its shortest slot and one macrotick less
(which rule 2 would still allow), and rule 16 in a 16 ms cycle at 10 Mbit/s at
its shortest slot and one macrotick less. A refused READY must leave the node in
CONFIG with ERROR_FLAGS[1] set.

cfg_recovery, in the top-level list, checks rule 13 of the configuration
check (see *Stanger-TTCC protocol*, section Configuration check) with eleven
settings of passive_limit, halt_limit and recovery, at the limit and one step
past it, and with a recovery or a halt limit of 0. POC_CFG must read back as
written, and a refused READY must leave the node in CONFIG with
ERROR_FLAGS[1] set.

The M checks need MEMBERSHIP_LO and MEMBERSHIP_HI, and the wakeup outcomes
and flags need WAKEUP_STATUS. Where these registers answer SLVERR, the tests
still make every check of the wire and of POC_STATUS, and then fail with a
message that the register checks could not run.

Dynamic segment, shadow takeover and symbol window
--------------------------------------------------

===================== =========================================================================
Test                  Checks
===================== =========================================================================
lookahead             D of 1 MT, the shortest NIT and back-to-back host transfers on the buffer
                      of slot 1: its frame goes out from cycle 0 on in every cycle, and
                      ERROR_FLAGS[6] stays clear
lookahead_nit_min     The look-ahead case with the NIT at its 2 MT minimum, an offset limit of
                      0 and the error limits off, so slot 1 is asked for 3 MT ahead
dyn_lookahead         Minislots of 2 MT with D of 1 MT and mostly empty dynamic slots, 12 noise
                      bursts of 1 us in every dynamic segment on random receivers and
                      channels, and every host rewriting a buffer of a slot that no cycle
                      reaches: no transmit lock late, no fetch underrun, every node in
                      NORMAL_ACTIVE at the end. The hosts also rewrite their dynamic buffers
                      in every static segment, and every dynamic frame that the dynamic
                      model predicts from the bursts of its cycle is on the wire with the
                      content last written, in its minislot, and no other. No burst is placed
                      within one minislot of a frame's start or rising edge on its channel,
                      where a burst can leave a good frame or a frame CRC error alone and
                      need not mute
dyn_random_10m        Three nodes with random dynamic traffic, payloads of 0 to 254 bytes: every
                      frame on the wire in the predicted slot and minislot, its stretched end at
                      the sender's minislot action point, every receive buffer and DYN_STATUS
                      against the dynamic reference model
dyn_random_5m         The random dynamic case at 5 Mbit/s
dyn_random_2m5        The random dynamic case at 2.5 Mbit/s
dyn_sr4               Frames whose unstretched end falls on a minislot boundary, on a minislot
                      action point and just after one, from nodes at +1,500 and -1,500 ppm:
                      every node counts every dynamic slot the same
dyn_noise             1 us noise bursts on one receiver in empty minislots and on other nodes'
                      frames: the node mutes that channel, and no two nodes drive at once
dyn_cut               A dynamic frame cut before its end sequence in every cycle: never valid,
                      and every node mutes that channel for the rest of the segment
dyn_latest_pass       A frame that meets the latest-transmit check exactly is sent
dyn_latest_fail       The frame one microtick past the limit is deferred, stays pending and is
                      reported in DYN_STATUS
dyn_cfg_check         Rules 9 to 12 of the configuration check at their limits and one step past
dyn_one_channel       Node 39 with key slot 6, TSS of 12 bits, six static slots of 33 MT with D
                      of 2 MT, 14 minislots of 5 MT with their action point at 2 MT, a symbol
                      window of 8 MT, a NIT of 10 MT (a cycle of 286 MT) and delay
                      compensation of 57 and 44 microticks, with a receive buffer for every
                      dynamic slot ID. The other node sends a frame of 6 to 21 words in the
                      first dynamic slot on channel A alone, so channel B ends empty slots
                      while channel A receives. ERROR_FLAGS[9:6] must stay clear from the
                      startup on, read once a cycle, and the dynamic checks of dyn_random hold
shadow_takeover       Four nodes, with a master silent by a disabled buffer and by a crash:
                      the shadow's full-length frame, started at its takeover delay in the
                      shortest slot rule 11 allows, reaches every node, and the master takes
                      the slot back
shadow_takeover_armed shadow_takeover with every guardian armed, D of 9 MT and the takeover delay
                      widened until rule 12 holds for the guardian margin: the shadow's guardian
                      opens its window after the delay, and the checks of shadow_takeover hold
shadow_lag            A master lagging by 0.9 us behind a 0.5 us line, against a shadow with the
                      shortest delay rule 12 allows: the master keeps the slot, no collision
media_shadow_stop     Four nodes with the master's buffer disabled and frames of 8 words: the
                      shadow is frozen so that its schedule stops on its takeover microtick,
                      and it never starts a transmission after the stop. The takeover
                      microtick is the key slot transmit start minus one clock plus the gap to
                      the takeover transmit start, measured at the pins and equal in the two
                      cycles before. The last FREEZE handshake is placed one clock before it,
                      after a NOP in the same cycle has timed the AXI path. Two attempts must
                      land, and the log gives the microtick and the stop clock of each. The
                      shadow is brought back to normal operation between attempts
mts                   Media test symbols requested in MTS_CTRL at the symbol window's action
                      point, flagged at every node, and refused outside normal operation
mts_short             A symbol window one macrotick too short, which the configuration check
                      accepts: no symbol is sent, requests stay pending, and the HALT command
                      drops them
mts_armed             mts with every guardian armed and its symbol window permitted, D of 7 MT
                      and minislots that keep their action point D from both ends
freeze_dyn_10m        Two nodes, TSS of 11 bits, D of 4 MT, minislots of 8 MT with their action
                      point at 4 MT, and a frame of 27 words from node 0 in the first dynamic
                      slot on channel A (664 bits up to its closing 0). FREEZE takes effect 10
                      clocks after the frame start, in its middle, in the middle of its closing
                      0, one clock before the action point that would end the closing 0, and
                      in its closing 1. POC_STATUS must show HALT, txen_n_o and txd_o must be
                      high by the end the frame would have had, node 0 must start nothing
                      more, a configuration write of the buffer must end within 128 clocks of
                      that end, and node 1 must deliver the frame whole exactly when it is
                      whole on the line. Node 0 then returns to normal operation
freeze_dyn_5m         The same at 5 Mbit/s
freeze_dyn_2m5        The same at 2.5 Mbit/s
freeze_dyn_both       The same at 10 Mbit/s with the frame on both channels
===================== =========================================================================

The tests lookahead, dyn_cfg_check, dyn_one_channel and freeze_dyn are in the
top-level list. The other dynamic segment, shadow and media test symbol tests
need three nodes, so they are in the cluster list (``make test-cluster``) with
``+nodes=3``. In these tests a dynamic reference model, written from *Stanger-TTCC protocol*, section
Dynamic segment, walks the minislots of both channels and predicts every
dynamic frame, its minislot and stretched end, every deferral and the result
that each receiver commits.

freeze_dyn takes the end that the frame would have had from the configuration
alone. The frame starts one clock after the action point of minislot 0, which
lies N x L + minislot_ap - D macroticks after that of node 0's key slot (slot
1), whose own transmit enable gives the grid. The first bit of the closing 0
ends 8 x 664 microticks after the frame start, the closing 0 is held to the
first minislot action point at or after that, and the closing 1 takes one bit
more from the clock after it. The grid is allowed one microtick and the rate
correction in use, read from SYNC_STATUS. The lock of a sent frame is released
one clock after the frame ends and a host transfer holds a lock for under 80
clocks, so the configuration write must be seen done 128 clocks after the
later of that end and its command. When node 0 still holds a channel after a
point, the test resets node 0 to free the channel, so that the later points
still run, and brings it back with its whole configuration.

shadow_takeover runs four nodes, so that three correct nodes keep vouching
for each other in M while the master is silent. Two survivors of three keep
normal operation too (three_node_crash), but with an empty M. Every dynamic test also reads ERROR_FLAGS of every node at its end and
fails when the transmit-lock-late flag (bit 6) is set, and the shadow tests
read and clear it once per checked cycle. A shadow test fails at once when
node 0 shows no new cycle for three cycle lengths, so a cluster that stops
ends the run with the state of every node instead of waiting for the cycle
watchdog.

media_shadow_stop aims at the stop through the host port, so it covers the
command path from POC_CMD to the schedule as well as the media access. It
failed while the host registers held the command strobe for one more clock
than any other write, so that a FREEZE reached the POC two clocks after its
last handshake and the shadow started its frame in the clock of the aimed
stop. The host interface test command_edge checks the strobe clock on its
own and fails on the old strobe, and the media access test shadow_halts puts
the POC halt itself on the takeover microtick. The takeover at the slot end or
on a stop inside the media access is shown failing before its fix by the
media access unit tests shadow_end and shadow_stops.

Several dynamic and shadow tests ran more cycles than their checks need, so
their stimulus was shortened through the ``+cycles`` plusarg of their line in
the cluster list. No check was dropped, and every threshold that counts
checked items scales with the cycles. The figures before are the processor
times of their last full CI run. Of the new forms only dyn_cut has been run
so far, and it passed in 240 s of processor time. media_shadow_stop, with
frames of 8 words and two aimed attempts instead of six, took 99 s instead of
1,458 s.

===================== ============== ============================= ===========================================
Test                  Before         Now                           Reason
===================== ============== ============================= ===========================================
shadow_takeover       4 checked      2 checked cycles per phase    Each phase holds one steady sender of slot
                      cycles per     (12 cycles instead of 20      3, so every checked cycle repeats the one
                      phase, 720 s   after startup)                before. The first checked cycle shows the
                                                                   change of sender, the second that it holds
shadow_takeover_armed The same,      The same                      As shadow_takeover
                      830 s
shadow_lag            8 checked      4 checked cycles              The lag of the master is fixed, and the
                      cycles, 368 s                                oscillators are nominal, so every cycle
                                                                   meets the same timing
dyn_random_10m        8 checked      4 checked cycles              Four cycles cover every cycle class of a
                      cycles, 385 s                                buffer that repeats every 1, 2 or 4 cycles,
                                                                   and the buffers of 0 and 254 bytes send in
                                                                   every cycle
dyn_random_5m         6, 496 s       4                             As dyn_random_10m
dyn_random_2m5        5, 535 s       4                             As dyn_random_10m
dyn_sr4               8 checked      4 checked cycles, after the   The slot lengths repeat in every cycle once
                      cycles, 541 s  same 6 settling cycles        the rate correction has settled
dyn_noise             8 checked      4 checked cycles              The six disturbed cycles of a 4-cycle run
                      cycles, 441 s                                still place bursts on all three nodes, on
                                                                   both channels, in empty minislots and on
                                                                   frames
dyn_cut               8 checked      4 checked cycles              The cut alternates between the channels, so
                      cycles, 359 s                                each channel is still cut in two checked
                                                                   cycles
===================== ============== ============================= ===========================================

The test cover_sync (``+test=cover_sync``) keeps all seven testbench senders
on the bus and sends frames without the sync flag where a cycle needs fewer
readings, so that clique avoidance never sends a node passive. An earlier form
that let four senders of M(c - 1) fall silent sent both nodes passive one
failure early. The testbench sends, in each
cycle, sync frames from node IDs
that no node has, in slots 3 to 9 at the action point of node 0's schedule,
either on time or 64 uT late, with an offset correction limit of 16 uT and a
rate correction limit of 8 uT. While both nodes send, every node must count
itself, the other node and each sender, and an on-time cycle must give an
offset within 8 uT and no flag. In a late cycle the late readings hold the
(k+1)-th smallest and largest reading of every class, so the offset must read
+16 uT with the clamp flag, the correction-failed counter must count up by
one a cycle, and the node must be in NORMAL_PASSIVE from the second failure
and in HALT at the sixth.

Stop commands, lone recovery and the listen rule
------------------------------------------------

These cluster tests in ``dv/top/tb_top_spec.svh`` were written from
*Stanger-TTCC interface* and *Stanger-TTCC protocol* alone, apart from the
tests of the units' owners, and predict each outcome from the rules cited.

===================== =========================================================================
Test                  Stimulus and expected result
===================== =========================================================================
freeze_sweep_before   Four nodes with the master's buffer disabled, every oscillator exact.
                      FREEZE is aimed so that the schedule stops 2, 1 and 0 clocks before the
                      shadow's takeover microtick, taking the stop one clock after the last
                      handshake (Host port). The takeover microtick is the key slot transmit
                      start minus one clock plus the gap to the takeover start, equal in two
                      cycles. Nothing may start on either channel after the stop, and the
                      node must be in HALT. Each offset must be hit exactly
freeze_sweep_after    The same with the stop 1 and 2 clocks after the takeover microtick, where
                      the frame must start exactly one clock after the microtick on both
                      channels and nothing after it, then a HALT aimed on the microtick, which
                      takes effect at the cycle end: the frame starts, nothing follows it up
                      to and past the next key slot, and the node ends in HALT
lone_recovery_0 to _3 Two coldstart nodes and a plain node, passive and halt limits of 0 and
                      the recovery of the name. Both coldstart nodes crash in the NIT in which
                      the plain node enters NORMAL_ACTIVE. From the vectors of its last startup
                      cycle on the wire the test predicts, by the clique test and the active
                      and passive recovery rules, the cycle end at which the plain node leaves
                      NORMAL_ACTIVE, whether for NORMAL_PASSIVE or STARTUP, and when it returns
                      to STARTUP, each within 0.05 cycles. The leader is restarted two cycles
                      after the crash and must send its CAS between L - 1 and L + 5 MT after
                      the last activity, and every node must be in NORMAL_ACTIVE again within
                      5.5 cycles after the CAS, or 6.5 cycles after the plain node's return to
                      STARTUP when that is later. With a recovery of 0 and a minority, the
                      plain node must stay in NORMAL_PASSIVE
listen_edge_slow      The leader's engine at +1,500 ppm and its guardian at -1,500 ppm, its
                      listen timeout the shortest whose L_o covers the cycle, the other nodes'
                      20 MT longer. A 3 us pulse restarts every listen. The leader's CAS must
                      leave its transceiver low for 30 bits of its own clock on both channels
                      (one guardian tick shorter fails), and its startup frame of cycle 0 must
                      reach the star output whole on both channels
listen_edge_fast      The same with the engine at -1,500 ppm and the guardian at +1,500 ppm
rewrite_random        Two nodes (top-level list). In each of 24 cycles node 0's buffer of slot
                      3 is rewritten one to three times, issued at random from 3 us before its
                      lock to the end of its frame. Node 1 must deliver bytes that equal the
                      wire and exactly one content that the model allows for the lock, and
                      never a content issued after the latest lock (1.6 us after the previous
                      slot start, with 1 us for the line)
===================== =========================================================================

With the master silent on every run of freeze_sweep, the sweep measures the
takeover microtick in cycles without a stop, so it needs exact oscillators,
and every aimed offset must land on its clock or the test fails. The
lone_recovery tests read the voters of the plain node's last startup cycle
from the membership flags on the wire. In the runs so far there were none,
so the plain node was active alone and only active recovery acted. The
clique test case with two voters is predicted by the same code but was not
reached by these seeds. The CAS of listen_edge is timed at the leader's own
transceiver output, because the star model swallows the first bit of every
transmission after idle, so a whole CAS shows 29 bits at the star output.

Coverage
========

``make test`` builds every testbench with ``STG_COVERAGE=1``, that is with
Verilator's line and user coverage of the RTL files and with the testbench
files left out, and every run writes its own data file
(``build/<testbench>/cov/<test>.dat``). ``make coverage`` merges the data of
the last ``make test`` with ``verilator_coverage`` and reports, per RTL file
and for the whole design, the share of source lines in the blocks that
Verilator instruments and the share of branch arms (each arm of an if, a case
and a conditional operator) that were reached in at least one instance. The
target is 90% of lines and of branches in every unit. A unit short of it
fails the run unless the exclusion file lists it with its reason, and then it
is printed as a known failure. The run also fails in these cases:

* there is no data, or a run of a CI test list (``tests.txt`` of every
  testbench, known failures apart) left no data file,
* ``verilator_coverage`` is missing or fails, or a line of the merged data
  cannot be read,
* a module of the design with procedural blocks or continuous assignments has
  no coverage point,
* an exclusion matches no coverage point,
* a cover point bin has no hit and no reason in the exclusion file,
* a bin or a unit marked short in the exclusion file reaches its target, so
  that a mark never outlives its reason.

It ends with ``coverage: N passed, M failed``. Because every CI run must have
left its data, you run it after a whole ``make test``, not after single
tests. ``python3 scripts/coverage.py --unhit`` also lists every line and
branch not reached, and ``build/coverage/unhit.txt`` keeps that list.

Exclusions
----------

Every exclusion is a line of ``dv/coverage_exclusions.txt`` with the RTL
file, the text of the source line and the reason. It removes every point on
the lines of that file that hold the text. Only code that the product cannot
reach is excluded: functions that only build parameters or feed an assertion,
functions folded during elaboration because they are called with constants,
and the default of a case that lists every legal value. A unit that stays
below the target is listed there too, on a line that starts with ``short``,
with the reason. The rate scaling items of the configuration check are
reached by every rate, but Verilator 5.052 counts no hit on a case item that
returns from a function, so stg_poc_cfg_check is listed short for its lines
with that reason.

Cover points
------------

The cover points are covergroups in ``dv/common/stg_dv_cover*.sv``, bound
into every stg_ttcc of the two-node and cluster builds and into the
guardian's synchronization unit, the lock unit and the RAM arbiter of the
message handler and the timer and status units of the host interface. The
group of the RAM arbiter is also bound in the message handler unit build. Each group samples when its
event occurs, from unit ports and the event structs of stg_pkg, never on
every clock. Verilator returns 0 from ``get_coverage()`` and ignores
``binsof``, so the crosses are plain and the hits are read from the data
files.

=============== ============================================================= =======================
Group           Bins                                                          Sampled at
=============== ============================================================= =======================
cg_poc          The 7 POC states, and the 15 transitions that *Stanger-TTCC   A change of POC state
                protocol* gives under States and commands, Startup and Error
                handling
cg_startup      The 8 startup sub-states                                      A change of sub-state
cg_frame_err    Coding, header CRC, frame CRC and length errors of the        Decoder frame end and
                decoder, and syntax, content, boundary and transmit conflict  slot result
                bits of the slot status, each crossed with the channel
cg_sync         No reading, and 1 to 3, 4 to 6 and 7 or more readings, each   Each clock correction
                class crossed with an offset clamp and with a rate clamp
cg_wrap         The wrap from cycle 63 to 0 with a rate correction computed   A change of cycle count
                in cycle 63, and with that correction not 0
cg_irq,         The 21 interrupt sources of IRQ_STATUS                        Each source event
cg_timers,
cg_chan_err
cg_axi          Read and write crossed with OKAY and SLVERR, the response     Each B and R handshake
                crossed with the local, message handler and guardian
                regions, and an unmapped address
cg_guardian     The states UNSYNC, PROVISIONAL, SYNC and BLOCKED and the 8    A change of guardian
                transitions of *Stanger-TTCC protocol*, Bus guardian, States  state
cg_violation    A violation at a refused cycle start, and one of a frame      Each violation
                whose slot ID differs from the guardian's slot
cg_buffer       The buffer free, held by a transmission, or asked for by a    A host transfer asking
                receive commit, when a host transfer asks for its lock        for a buffer lock
cg_wb           A write-back written, the write-back queue full (the queued   Each write-back, each
                write-backs and the reads in flight leave no room), and a     clock without room
                read held because of it
cg_ecc_read     A corrected and an uncorrectable read by each of the five     Each message RAM read
                clients: encoder fetch, transmit header read, host transfer,  with an error
                receive commit and scrub
cg_ecc_status   IBF_STATUS[16] and OBF_STATUS[16] read as 1, a configuration  Host reads and writes,
                write after a refused data write, and a FIFO commit that      and each uncorrectable
                skips a buffer                                                commit
=============== ============================================================= =======================

A violation within 24 bg_clk_i ticks of a cycle start counts as a refused
start, because the guardian decides on a start within 20 ticks, and any other
as a frame violation.

Measured coverage
-----------------

The figures below come from ``make coverage`` after the ``make test`` of a
``.ci/run`` on 8 cores, with the data of 293 runs in 13 builds. reset_clk
failed in that run and left no data file (its failure came from a first form
of the active recovery rule with a recovery of 0, since narrowed to nodes that
cannot coldstart), so its cycles are missing from the data.

==================== ================= ================= ========
Unit                 Lines             Branches          Excluded
==================== ================= ================= ========
stg_cdc_handshake    100.0% (8/8)      100.0% (8/8)      0
stg_ram_1p           100.0% (1/1)      100.0% (4/4)      0
stg_ram_2p           100.0% (1/1)      100.0% (8/8)      0
stg_rst_sync         100.0% (1/1)      100.0% (2/2)      0
stg_sync             100.0% (1/1)      100.0% (2/2)      0
stg_chan_dec         100.0% (28/28)    100.0% (38/38)    0
stg_chan_dec_bit     100.0% (57/57)    100.0% (40/40)    0
stg_chan_enc         98.3% (118/120)   100.0% (88/88)    0
stg_clock_sync       97.4% (76/78)     96.3% (52/54)     0
stg_clock_sync_sort  100.0% (21/21)    100.0% (12/12)    0
stg_crc16            100.0% (3/3)      100.0% (2/2)      0
stg_crc32c           100.0% (3/3)      100.0% (2/2)      0
stg_frame_proc       100.0% (68/68)    100.0% (38/38)    0
stg_frame_proc_chan  100.0% (55/55)    100.0% (48/48)    0
stg_guardian         94.7% (18/19)     100.0% (8/8)      0
stg_guardian_mon     100.0% (21/21)    100.0% (14/14)    0
stg_guardian_pulse   100.0% (8/8)      100.0% (2/2)      0
stg_guardian_regs    99.3% (137/138)   100.0% (60/60)    0
stg_guardian_sync    97.1% (100/103)   98.4% (63/64)     0
stg_guardian_time    100.0% (110/110)  96.9% (62/64)     0
stg_guardian_watch   100.0% (26/26)    100.0% (12/12)    0
stg_guardian_window  100.0% (18/18)    100.0% (4/4)      0
stg_host_if_axi      100.0% (47/47)    100.0% (38/38)    0
stg_host_if_regs     100.0% (148/148)  100.0% (52/52)    59
stg_host_if_status   100.0% (33/33)    100.0% (24/24)    0
stg_host_if_timers   100.0% (20/20)    100.0% (12/12)    0
stg_media_access     98.2% (166/169)   98.8% (79/80)     0
stg_media_access_dyn 95.5% (64/67)     96.9% (31/32)     0
stg_membership       100.0% (37/37)    100.0% (38/38)    0
stg_msg_arbiter      100.0% (7/7)      100.0% (4/4)      0
stg_msg_commit       100.0% (72/72)    100.0% (48/48)    0
stg_msg_fetch        100.0% (20/20)    100.0% (12/12)    0
stg_msg_fifo         100.0% (22/22)    100.0% (22/22)    0
stg_msg_handler      100.0% (11/11)    100.0% (0/0)      0
stg_msg_host         100.0% (116/116)  95.7% (44/46)     0
stg_msg_locks        100.0% (42/42)    100.0% (18/18)    0
stg_msg_match        100.0% (47/47)    100.0% (40/40)    0
stg_msg_prio_enc     100.0% (13/13)    100.0% (14/14)    0
stg_msg_table        100.0% (26/26)    100.0% (26/26)    0
stg_msg_xfer         100.0% (82/82)    100.0% (54/54)    0
stg_poc              97.8% (133/136)   98.4% (120/122)   1
stg_poc_candidate    100.0% (18/18)    100.0% (22/22)    0
stg_poc_cfg_check    100.0% (29/29)    100.0% (8/8)      0
stg_poc_wakeup       100.0% (25/25)    100.0% (26/26)    0
stg_time_base        100.0% (135/135)  100.0% (46/46)    0
stg_time_base_init   100.0% (47/47)    100.0% (24/24)    0
stg_ttcc             100.0% (6/6)      100.0% (4/4)      0
design               99.2% (2245/2263) 99.2% (1375/1386)
==================== ================= ================= ========

Lines count the statement blocks that Verilator instruments and branches its
branch points, and the excluded column counts the points removed by the
exclusion file. The design reaches 99.2% of line points and 99.2% of branch
points, and every unit reaches 90% of both. stg_poc_cfg_check reaches all of
its lines since its rate scaling functions assign a result in each case item
and return once (Verilator 5.052 counts no hit on a case item that returns
from a function).

All 126 cover point bins were hit. The tests cover_halt and cover_irq reach
the nine bins that no test reached before: an SLVERR from the message handler
region, HALT commanded in READY, STARTUP or WAKEUP (cover_halt), a header CRC
error on channel B, the FIFO, receive and transmit interrupt sources, and a
guardian violation of a frame in a foreign slot (cover_irq). The receive and
transmit sources need a buffer with its irq_enable bit set, which no earlier
test configured. cover_irq and the five bins it reaches were still marked
known in that run, so the run reported them as passing known failures; the
marks are removed since.

Mutants
=======

The mutant table holds one-line faults in the RTL, drawn by a script with
shuf from the lines of each unit, half of them in control logic, with each
fault taken from a fixed list of operators. A row gives the file, line, old
and new text and the test that must catch it. ``make mutants`` applies each
row to a copy of the design and runs its test, one row per job (``STG_JOBS``)
with one core for its build. Each row names the single test of its unit's list
that kills it in the shortest time, and the copy is built with the coverage
setting of ``make test`` and Verilator run on paths relative to the copy, so
that ccache reuses every compile of ``make test`` that the mutated line leaves
unchanged. A build error or a wall-clock time-out is never a kill, and the
cycle watchdog of a testbench is. A mutant that survives or times
out without a waiver fails the run, and at most two rows may carry a waiver,
each with its reason. A row leaves the table only when it no longer builds or
its line is gone, and later draws only add rows. A unit's share of the 30
mutants joins the table when its own tests first pass.

Deliberate test bugs
====================

Some assertions guard a limit that no legal configuration reaches, so no
mutant or regular test shows them firing. The table ``dv/faults/planted.tsv``
lists deliberate test bugs for them: one-line RTL faults, each with the test
that must fire a named assertion. They are test bugs on purpose and never
part of the design. ``make planted FAULT=<id>`` copies the RTL, the
testbenches and the scripts to ``build/planted/<id>``, applies the fault
there, builds the testbench of the row's suite and runs its test. It passes
only when the named assertion fires, and it fails when the fault does not
apply, the testbench does not build, or the test passes or fails otherwise.
``TEST=<test>`` runs another line of the suite's list. A row whose suite is
formal runs its proof instead of a testbench. P03 puts back a defect that is
fixed, to show that the widened handoff proof finds it. ``make planted`` is
not part of ``make ci``.

==== ====================================== ================ ============================
ID   Fault                                  Test             Assertion
==== ====================================== ================ ============================
P01  An input transfer writes a data word   lookahead        match_latency_bound
     only every other clock, so it holds
     its buffer's lock for twice as long
P02  The commit releases its lock when its  msg_handoff      handoff_commit_write_locked
     copy ends, before it writes the        (proof)
     received header and the status word
P03  The range check compares a data write  msg_handoff      handoff_transfer_write_owned
     through a disabled buffer with the     (proof)
     data section only, as before the
     overlap test covered data writes
==== ====================================== ================ ============================

Model checking
==============

``make model`` checks coldstart, integration, membership and clique
avoidance in a rumur model of four nodes, one of them faulty. It installs
rumur from the Debian packages when it is missing, compiles each generated
verifier with ``-O2 -mcx16`` and runs it with four threads. Scenarios 0 and
1 run once for each faulty node, and the four runs together cover the state
space of the scenario, because the faulty node is chosen in the start state
and never changes. Scenario 0 runs three times for each faulty node: twice
for the safety properties with the faulty node's vector, each run with half
of its vector codes, and once for every property, normal operation
included, without the vector (see below). ``make model`` fails on any
error, on a verifier that does not build and on a run that does not complete
within 300 s. It is not part of ``make ci``.

The model is a model of the messages. One step is one static slot or the
NIT, and every good node that runs a schedule moves one position per step.
Node n owns static slot n + 1. Nodes 0 to 2 are coldstart nodes and node 3
is a plain node. Each good node handles every message kind in every state
explicitly, and a message that its state does not expect stops the check.
The two channels are merged into one, because every startup and membership
rule reads a frame valid on either channel. Fields that a state does not use
are left undefined, so that states differing only in them are one state.

The faulty node sends any header (cycle count and startup flag), with or
without a vector that holds any set of the good nodes, and each good node
independently receives it as sent or not at all. Its own bit in the vector
is left 0, because nobody votes on itself and no rule reads it. Scenario 0
is cut down to shorten its runs: there only a frame without the startup
flag carries a vector, and at most one frame in a run (COLD_VECTORS), which
is what findings 11 and 13 need. With every frame free to carry any vector,
the run with faulty node 0 passed 1,270,000 states without completing in
300 s on a loaded machine. The proof of normal operation (rumur's liveness
check) takes several times the safety check of the same states, because it
runs over the explored states again and again until nothing more is proved.
With the one vector it did not complete in 420 s on that machine. Scenario 0
therefore proves normal operation only in its runs without the faulty node's
vector (COLD_VECTORS = 0) and with at most four transmissions of the faulty
node (FAULT_BUDGET = 4). It checks the safety properties in its runs with the
vector and five transmissions (CHECK_PROGRESS = false), and splits these by
the vector code, with the codes 1 to 4 (the bit of the highest good node
clear) in one run and 5 to 8 in the other (VECTOR_FIRST, VECTOR_LAST). The
two halves together take every code. They share every state in which the faulty node
has not sent its vector yet, which is most of them, so each half explores
about four fifths of the states of a run with every code (1,332,117 and
1,343,001 states against 1,607,212 with faulty node 3), and a finer split by
the code would shorten a run only a little. Two cuts remove only repeated
states. The faulty node sends its vector only on a frame that fits the
schedule of a good node, because no other node reads it. Once the faulty
node has sent five times, its guardian and vector count are left undefined,
because nothing reads them again.

The faulty node's guardian lets it send only in its own slot of a
schedule that a good node runs, or one CAS after the listen timeout of idle
bus followed by its key slot for four cycles, which the guardian keeps only
when a good node runs in step with it. This guardian checks neither the
cycle count of a frame nor that only one window opens in a cycle, so it lets
through more than the guardian of *Stanger-TTCC protocol*, section Bus
guardian.

The faulty node sends at most five times in every run, frames and CAS
together (FAULT_BUDGET), and four times in the proof of normal operation.
That proof also passed with five transmissions in copies outside ``make
model`` run with two threads (434,406 states in 232 s with faulty node 0 and
611,756 states in 174 s with faulty node 3, at a load average of 13), which
is too close to the limit to put into ``make model``. A sixth transmission
doubles the states of a cold start run (3,253,799 against 1,607,212 for the
safety properties with faulty node 3 and every vector code, 381 s against
190 s with two threads at a load average of 13 to 17), which would take a
run past the limit. Without
a bound the check fails (finding 16), in the traced case on frames that only
the coarse guardian of the model lets through. The bound stays until the
model's guardian has the windows and the cycle count check of the
specification.

================ ==============================================================
Scenario         Start
================ ==============================================================
0                Every node reset, the good nodes started by their hosts within
                 3 steps of each other, any node faulty
1                Every good node in its first full cycle of NORMAL_ACTIVE after
                 a startup in which only the coldstart nodes sent, any node
                 faulty
2                A formed cluster without a faulty node, in which one node is
                 reset once at any step and restarted by its host
================ ==============================================================

================================ ===============================================
Property                         Holds when
================================ ===============================================
At most one cluster              Every good node in NORMAL_ACTIVE or
                                 NORMAL_PASSIVE is at the same slot and cycle
Same membership                  Every good node in NORMAL_ACTIVE holds the same
                                 M after every step that follows a cycle end at
                                 which at least three good nodes had sent their
                                 vector (GOOD_VOTERS, the fault hypothesis)
Normal operation                 From every reachable state some continuation
                                 brings every good node to NORMAL_ACTIVE (rumur
                                 liveness)
No deadlock                      No reachable state in which every step leaves
                                 the state unchanged
Message table                    No CAS reaches a node in NORMAL_ACTIVE, and no
                                 frame of a good node reaches a node in
                                 NORMAL_ACTIVE outside its schedule
================================ ===============================================

A frame of a good node may reach a node in NORMAL_PASSIVE outside its
schedule. This is expected, because a passive node sends nothing, frame
processing treats the frame as invalid for the slot, and passive recovery
brings the node back to startup (finding 8).

The model follows *Stanger-TTCC protocol*, sections Startup and Membership
and clique avoidance, including the timed candidate drop, the schedule fit,
the three check cycles of a non-coldstart node with the steady senders,
the own vector voting, the empty M and the missing clique test after a
partial cycle, and the clique test in NORMAL_PASSIVE. It counts misfit frames
and the candidate drop per step, which is per slot, so a frame counts as in
the slot of its step. It decides these points, which the specification
leaves open:

* A kept even startup frame whose pair has not arrived one cycle later is
  dropped, so the next even startup frame can be kept. Kept for good, an
  unpaired startup frame of the faulty node would block integration
  (KEEP_FIRST_FOREVER in the model).
* A startup frame from the kept sender with the next cycle count completes
  the pair only at the slot and cycle count that the kept frame's schedule
  gives for its time. Otherwise it drops the kept frame like any other
  startup frame that does not fit it (finding 10).
* A coldstart node in collision resolution aborts on a good startup frame
  from another node whatever its slot and cycle count.
* A CAS reaching a node that checks or joins is ignored.

It leaves out clock synchronization (no correction ever fails, so the passive
and halt limits never act), noise, stuck channels and the noise timeout, the
dynamic segment, the symbol window, wakeup, a fault on one channel only, a
faulty frame received with an error flag, a faulty node in scenario 2, a
vector on a startup frame of the faulty node or a second vector in one run
of scenario 0, any vector and a fifth transmission of the faulty node in the
proof of normal operation in scenario 0 (a vector or a fifth frame that keeps
good nodes from ever reaching normal operation would be missed there, while
every safety property is checked with both), a faulty node that sends more
than five times or sends another node's ID (the
membership slot table keeps such a frame from counting), good nodes started more than 3 steps apart, more than one
reset, cycle counts beyond 4, and the times of frames within a slot. The
error outcome is left out because it made the check run past its time limit.
Its effects on a good node are an abort of collision resolution and a restart
of the listen timeout, which a faulty startup frame with an odd cycle count
also has.

There is no pipeline model, because no rule reads protocol state and writes
it later within a step. Frame events change R(c) and the vote counts during
the static segment. M, the minority flag and the vector of the next cycle
are written at the cycle end, and the startup decisions at the start of the
NIT. The NIT separates the last frame event of one cycle from the first of
the next, so the only ordering the RTL must keep is that the frame event of
the last static slot is counted before M is resolved.

Switches in the model turn the rules on and off to repeat the findings:
STARTUP_FIT (the schedule fit), FIT_EQUAL_FAILS (a tie fails the cycle),
PLAIN_CHECKS (check cycles of a non-coldstart node), CANDIDATE_FIT (the
candidate drop, 1 for the untimed form), STEADY_SENDERS (two senders
of the first check cycle in every later one of a non-coldstart node), JOIN_OTHERS (other
nodes that CONSISTENCY_CHECK and JOIN need in each cycle), QUORUM,
SENDERS_AGREE (the membership invariant only among the active nodes that
sent their own vector), GOOD_VOTERS (good voters that the membership
invariant needs), FAULTY_VECTORS (a vector from the faulty node in every
scenario), VOTERS_ACCEPTED (the clique test also accepts the nodes that voted
in the previous cycle), VOTERS_REJECTED (and rejects those of them not heard,
when they are at least two other nodes), NEW_VOTERS_ACCEPTED (the clique test
accepts a heard node that votes in the cycle itself),
ESTABLISHED_REJECTED (a single other voter of c - 1 that is not heard is
rejected when it has been in M since the schedule started) and TEST_IN_M (a
clique test only for a node in its own M(c - 1), which is not specified).
The committed model has the values of the specification.
With VOTERS_ACCEPTED and TEST_IN_M both false, scenario 0 fails at finding 9,
and either of them removes it.

Findings
--------

Findings 1 to 7 are counterexamples of earlier sets of rules, and each rule
that removes one is now in the specification. Finding 8 was a wrong check of
the model, finding 9 is removed by the voters of the previous cycle in the
clique test (*Stanger-TTCC protocol*, section Clique avoidance), and finding
10 fixed the reading of the timed candidate drop. Findings 12 to 15 came from earlier forms of the rejected voters and
are removed by the present rules. Finding 11 cannot be
removed by a rule of resolution and is stated as the fault hypothesis of
*Stanger-TTCC protocol*, section Fault hypothesis. Finding 16 lies beyond
the bound on the faulty node's transmissions and rests on the model's coarse
guardian. Findings 6 to 15 are written as cases for the cluster testbench
under `Replay cases`_.

#. Scenario 0, faulty coldstart node 3 in slot 4. Nodes 0 to 2 coldstart
   together, node 0 leads and nodes 1 and 2 integrate. In cycle 1 the faulty
   node sends a startup frame with cycle count 0, which aborts node 0, and
   then startup frames with counts 1 and 2 one cycle apart. Nodes 1 and 2
   join each other and reach NORMAL_ACTIVE. Node 0 integrates on the faulty
   pair, passes JOIN on the faulty node's frames alone and runs one cycle
   count behind. The schedule fit fails that JOIN. The cluster test
   forged_startup replays this with the testbench as the faulty node and
   checks that the active nodes run one cycle count. The POC unit tests
   join_misfit and join_misfit_tie check the schedule fit.
#. Scenario 0, faulty coldstart node 2. Node 1 leads, node 0 joins and node
   3 integrates. The faulty node aborts node 1 with a startup frame that only
   node 1 receives, and gives node 3 its second sender in each check cycle.
   Node 3 reaches NORMAL_ACTIVE while node 0 fails JOIN, is active alone
   with an empty M, and the CAS of nodes 0 and 1 reaches it. The third check
   cycle removes this. The cluster test lone_plain replays it.
#. Scenario 1, any faulty node, with M(c) holding i when more votes on i
   are yes than no. In the first full normal cycle no good node sends a
   vector yet, and the faulty node sends a vector that only node 0 receives.
   Node 0 resolves M = {0} and the others resolve an empty M. The two-vote
   quorum of *Stanger-TTCC protocol*, section Resolution, removes this case
   (QUORUM). With a quorum of 1 the counterexample returns.
#. Scenario 0 with a first form of the schedule fit, in which a tie failed
   the cycle, and two check cycles, faulty node 1. A single misfit frame
   that only node 2 receives fails its JOIN against its one fitting frame,
   node 0 then fails its consistency check, and the faulty node gives plain
   node 3 its second sender, as in finding 2. This led to letting a tie pass
   and to the third check cycle.
#. Scenario 0 with the schedule fit and three check cycles, faulty plain
   node 3. Nodes 0 and 2 send their CAS together with the faulty node's,
   node 0 leads and nodes 1 and 2 integrate on it. The faulty node aborts
   node 0 with a startup frame of cycle count 0 and later gives it a pair
   of counts 0 and 1 while nodes 1 and 2 run the real schedule. Node 0 sends
   its first JOIN frame one cycle count behind them, which reaches them in
   NORMAL_ACTIVE before the schedule fit fails node 0 at the end of that
   cycle. The candidate drop removes this: the startup frames of nodes 1 and
   2 between the faulty pair drop node 0's kept frame. The POC unit test
   candidate_drop checks the rule.
#. Scenario 0 with the untimed candidate drop (CANDIDATE_FIT = 1), faulty
   coldstart node 0. The faulty node sends its CAS one slot before the
   leader, node 2, so its guardian runs the key slot one slot ahead of node
   2. Node 1 keeps the faulty node's startup frame of cycle count 2, and node
   2's startup frame, which arrives with the same cycle count in a later
   slot, lies between it and its pair by slot and cycle count alone. The
   faulty node sends the odd frame one slot early, node 1 integrates one slot
   ahead of node 2, and its first JOIN frame reaches node 2 in NORMAL_ACTIVE
   outside node 2's schedule. The timed candidate drop removes this case,
   because the early odd frame is not where the kept frame's schedule puts
   it.
#. Scenario 0 with the timed candidate drop, faulty coldstart node 2. Node
   1 joins and fails, then node 0 joins and fails, and the faulty node gives
   plain node 3 its second sender in each of its three check cycles, with a
   different good coldstart node each time. Node 3 enters NORMAL_ACTIVE
   alone and node 1's CAS reaches it. Requiring in each later check cycle
   startup frames from at least two of the nodes that sent in the first one
   (STEADY_SENDERS) removes this case. A first form of the rule required the
   first two senders of the first check cycle in each later one. It removed
   the finding too, but a plain node then integrated again whenever the
   leader crashed in its first check cycle, which took the restart after a
   leader crash in cycle 2 past 10 ms.
#. Scenario 0 with both of these rules, faulty plain node 3. Nodes 0 to 2
   send their CAS together, node 0 leads, and a startup frame of the faulty
   node aborts it, so that nodes 1 and 2 form the cluster and node 0
   integrates later on node 1. In the first full normal cycle a frame of the
   faulty node that only nodes 1 and 2 receive puts it into their next M,
   which holds no other node, because each of them has only the vote of the
   other. When the faulty node falls silent, both find one rejection against
   one acceptance and go passive. Node 0 fails its second cycle of JOIN,
   restarts, and its frames reach the passive nodes outside their schedule.
   That was the only check that failed, and it was wrong for a passive node,
   so the message table now accepts such a frame in NORMAL_PASSIVE.
#. Scenario 0 after that change, faulty plain node 3. Nodes 0 and 2 form the
   cluster, and node 1 joins two cycles later. A frame of the faulty node
   that only nodes 0 and 2 receive puts it into M = {1, 3}. When it falls
   silent, node 1 finds itself in the minority and goes passive, and one
   cycle later nodes 0 and 2, whose M holds only node 1, follow. A frame of
   the faulty node that only node 1 receives keeps it from passive recovery
   while nodes 0 and 2 restart. Node 1 returns to NORMAL_ACTIVE alone after
   one double cycle with an empty M, and the faulty node's CAS reaches it.
   The shortest trace with faulty coldstart node 2 is the same case with all
   three good nodes in M = {2}. The runs with faulty nodes 0 and 1 also fail
   with a CAS or a frame that reaches an active node, and their traces were
   not followed. In the traced cases a good node that is not in its own
   M(c - 1), because too few nodes vote yet, goes passive on the silence of
   the faulty node. A clique test only for a node in its own M(c - 1)
   (TEST_IN_M) removes the finding in all four runs, and so does the rule
   that the specification adopted, in which the clique test also accepts
   the nodes heard in cycle c that voted in cycle c - 1 (VOTERS_ACCEPTED).
   That rule came from a cluster of three nodes, in which the quorum keeps
   both survivors of a crash out of M while the silent node stays in it.
   The specification takes it rather than TEST_IN_M, because TEST_IN_M also
   keeps active a node whose own frames reach no one while it hears only a
   minority. A change to
   passive recovery and the return to active instead, in which both count
   only cycles with another node of M(c - 1) received, removed it for faulty
   node 3 only. With faulty node 1 it sent nodes 0 and 2 back to startup
   while plain node 3 was still active, and node 0 then integrated on the
   faulty node and reached node 3 outside its schedule.
#. Scenario 0 with all rules, reading the timed candidate drop so that a
   frame from the kept sender with the next cycle count completes the pair
   whatever its time, faulty coldstart node 1. This is finding 6 in slot 2:
   the faulty node sends its CAS one slot before the leader, node 2, and its
   odd frame one slot early, which completes node 0's pair. Node 0
   integrates one slot ahead of node 2, and its first JOIN frame reaches node
   2 in NORMAL_ACTIVE outside its schedule. The model therefore takes the
   pair only at its expected time.
#. Scenario 0 with a vector from the faulty node allowed, faulty plain node
   3, in a copy of the model outside ``make model``. Node 2 leads, a startup
   frame of the faulty node aborts it, and nodes 0 and 1 form the cluster,
   which node 2 joins two cycles later. In the second full normal cycle of
   nodes 0 and 1 only they send vectors, and the faulty node sends a frame
   with the vector {0} that only node 0 receives. Node 0 counts two yes
   votes on itself and resolves M = {0, 2}, and node 1 counts one and
   resolves M = {2}, so the active nodes hold different memberships. While
   exactly two good nodes vote, a single faulty vote decides the quorum. The
   specification shows that no rule that resolves M from the vectors of one
   cycle can keep two correct voters equal, and requires the invariant only
   after cycles with three correct voters. ``make model`` now lets the faulty
   node send any vector in every scenario and checks the invariant under
   that hypothesis (GOOD_VOTERS = 3).
#. Scenario 1 with the voters of the previous cycle counted as rejected at
   every node, faulty coldstart node 0. In the first full normal cycle no
   good node votes, and the faulty node sends a vector that only node 3
   receives, so V(0) at node 3 holds the faulty node alone. In cycle 1 the
   faulty node sends a frame that only node 1 receives, and node 3 counts
   accepted 1 against rejected 1 and goes passive. At the end of cycle 2
   node 1, whose V(1) holds the faulty node, hears only node 2 of nodes 2, 3
   and the faulty node and goes passive too, node 2 follows, nodes 1 and 2
   restart, and node 3 returns to NORMAL_ACTIVE alone, where the CAS of node
   2 reaches it. Never rejecting a single other voter of c - 1 removes this
   case. The cluster test finding12_lone_voter
   replays it.
#. Scenario 0 with that rule, faulty coldstart node 0. Node 1 leads, node 2
   joins one cycle later and node 3 is still integrating. In cycle 2 node 1
   votes alone, with a vector of the faulty node that only it receives, so
   V(2) at node 1 holds the faulty node, and node 2 votes for the first time
   in cycle 3. The faulty node's silence in cycle 3 counts one rejection
   against node 1's own acceptance, because node 2 is in neither M(2) nor
   V(2). Node 1 goes passive, node 2 follows a cycle later, node 1 returns
   to NORMAL_ACTIVE alone after its good double cycle, and the faulty node's
   CAS reaches it. This was found with the voters rejected only at a node
   whose own vector voted in c - 1. Accepting a node heard in cycle c whose
   vector votes in cycle c (NEW_VOTERS_ACCEPTED) removes it. The cluster
   test finding13_new_voter replays it.
#. Scenario 0 with both of these, faulty coldstart node 0. Node 1 leads and
   votes alone in cycle 1, with a vector of the faulty node that only it
   receives, while node 2 is still in JOIN and sends no vector. In cycle 2
   the faulty node is silent, node 1 counts one rejection against its own
   acceptance and goes passive, node 2 fails JOIN, and a second schedule
   forms whose frames reach node 1 when it returns to NORMAL_ACTIVE. The
   cluster test finding14_joining replays it.
#. Scenario 0 with a single other voter of c - 1 rejected only when no other
   node is heard, faulty coldstart node 0. Node 2 leads, and in its first
   full normal cycle a vector of the faulty node reaches it alone. In the
   next cycle node 2 hears no other node, because node 1 is only joining,
   rejects the faulty node and goes passive, node 1 fails JOIN, and its CAS
   reaches node 2 when it returns to NORMAL_ACTIVE. Never rejecting a single
   other voter removes findings 12 to 15, but leaves two survivors of a
   three-node cluster that lose each other both active. Rejecting a single
   other voter only when it has been in M at a cycle end since the schedule
   started (ESTABLISHED_REJECTED) removes both, because the faulty node of
   these findings was never in M at the node that it sent passive. The
   cluster test finding15_lone_cycle replays it.
#. Scenario 0 without the bound on the faulty node's transmissions, faulty
   plain node 3, in a copy of the model outside ``make model``. Nodes 0 to 2
   start together. The faulty node sends its CAS to nodes 0 and 1 only, one
   slot before node 2's CAS, so its guardian runs the key slot one slot
   ahead of node 2, which leads. In node 2's cycle 0 a startup frame of the
   faulty node in slot 4 with cycle count 2 reaches node 0 alone, which keeps
   it. In cycle 1 node 1 integrates on node 2's pair, and the faulty node
   sends count 3 in slot 4 to node 0 alone, so node 0 integrates on this
   pair two cycle counts ahead of nodes 1 and 2, in step with their slots.
   From cycle 1 to cycle 3 the faulty node also sends a frame in its
   guardian's key slot, which is node 2's slot 3, to node 0 alone, so that
   node 0 loses node 2's frame in the collision, and in cycles 2 and 3 a
   startup frame in slot 4 with node 0's cycle count. Node 0 then counts one fitting slot against one misfit
   slot (node 1) and passes JOIN, while nodes 1 and 2 fit each other against
   one misfit slot (node 0). All three enter NORMAL_ACTIVE on two cycle
   counts after eight transmissions of the faulty node, and the check stops
   on the first property. The case needs two windows of the faulty node in
   one cycle and frames whose cycle count is not the guardian's, which the
   guardian of *Stanger-TTCC protocol*, section Bus guardian, does not give
   (in PROVISIONAL only the key slot opens, and a frame with another cycle
   count is cut after its header). The model's guardian checks neither, so
   ``make model`` keeps the bound of five transmissions, with which the check
   passes. The same copy fails with faulty coldstart node 1 after nine
   transmissions, in which nodes 0 and 2 integrate and join one slot apart
   on startup frames of the faulty node sent in two windows of each cycle,
   and with faulty coldstart node 0 after ten, when plain node 3 enters
   NORMAL_ACTIVE while both good coldstart nodes have returned to LISTEN and
   the frames of node 2's new startup reach it off its schedule. These two
   traces were not followed further, and faulty node 2 was not run without
   the bound. The cluster tests finding16_split and finding16_armed replay
   the traced case without a guardian and behind the armed guardian.

Reading the rules for the model also showed that frame processing keys R(c)
on the node ID in the header, which nothing checks against the slot, so a
faulty node can mark another node as received.

Replay cases
------------

Each finding from 6 on is written as a case that the cluster testbench can
play, with the testbench as the faulty node sending on the star. Nodes have
the configuration of the model: four nodes, node n in static slot n + 1,
nodes 0 to 2 coldstart and sync nodes, node 3 a plain node, a listen timeout
of 1.2 cycles, a recovery of 2 cycles and an active_return of 1. Times are given in the schedule of
the leader, cycle k having cycle count k, and a frame of the faulty node is
a frame in its own slot with the sync flag set when the startup flag is. A
receiver that is not listed must not get the frame on either channel. A CAS
of the faulty node is sent only when the bus has been idle for the listen
timeout, as its guardian allows.

======= ======== ============ =================================================
Finding Faulty   Good nodes   Faulty transmissions (when, header, receivers)
                 node         started
======= ======== ============ =================================================
6       0        3 first, 1   CAS one slot before node 2's CAS, to node 1.
                 and 2 one    Startup frames: cycle 1 slot 1, count 0, to node
                 slot later   1. Cycle 2 slot 1, count 2, to nodes 1 and 2.
                              Cycle 2 NIT, one slot before slot 1 of cycle 3,
                              count 3, to node 1. Cycle 3 slot 1, count 3, to
                              node 2
7       2        0, 1 and 3   Startup frames: cycle 1 slot 3, count 0, to node
                 together     0. Cycle 2 slot 3, count 2, to nodes 1 and 3.
                              Cycle 3 slot 3, count 3, to node 3. Cycle 4 slot
                              3, count 4, to node 3
8       3        0, 1 and 2   Startup frames: cycle 1 slot 4, count 0, to node
                 together     0. Cycle 2 slot 4, count 0, to node 0. Then a
                              normal frame in cycle 4 slot 4, count 4, to
                              nodes 1 and 2
9       3        0, 1 and 2   Startup frame in cycle 0 slot 4, count 1, to
                 together     node 1. Normal frames: cycle 4 slot 4, count 4,
                              to nodes 0 and 2. Cycle 8 slot 4, count 8, to
                              node 1. A CAS after cycle 9, to node 1
10      1        3 first, 0   CAS one slot before node 2's CAS, to node 0.
                 and 2 one    Startup frames: cycle 1 slot 2, count 0, to node
                 slot later   0. Cycle 2 slot 2, count 2, to nodes 0 and 2.
                              Cycle 3 slot 1, count 3, to node 0. Cycle 3 slot
                              2, count 3, to node 2
11      3        2 first, 0   CAS one slot before node 2's CAS, to node 0.
                 one slot and Startup frame in cycle 1 slot 4, count 0, to
                 1 two slots  node 2. Normal frame with the membership vector
                 later        {0} in cycle 5 slot 4, count 5, to node 0
13      0        1 first, 2   Startup frames: cycle 2 slot 1, count 2, and
                 and 3 in     cycle 3 slot 1, count 3, to node 1. Normal frame
                 cycle 1      with the vector {1} in cycle 6 slot 1, count 6,
                              to node 1
14      0        1 first, 2   Startup frames as in 13. Normal frame with the
                 and 3 in     vector {1} in cycle 5 slot 1, count 5, to node 1
                 cycle 3
15      0        2 first, 1   Startup frames: cycle 2 slot 1, count 2, and
                 and 3 in     cycle 3 slot 1, count 3, to node 2. Normal frame
                 cycle 3      with the vector {2} in cycle 4 slot 1, count 4,
                              to node 2
16      3        0, 1 and 2   CAS one slot before node 2's CAS, to nodes 0
                 together     and 1. Startup frames in slot 4: cycle 0, count
                              2, cycle 1, count 3, cycle 2, count 4, cycle 3,
                              count 5, each to node 0. Plain frames with slot
                              ID 4 in slot 3 of cycles 1 to 3, colliding with
                              node 2's frame at node 0 alone
======= ======== ============ =================================================

The leader is node 2 in cases 6, 10, 11, 15 and 16, node 1 in cases 13 and 14,
and node 0 in the others. These are
the outcomes that the rules give, worked through by hand from the traces:

======= =======================================================================
Finding Outcome
======= =======================================================================
6       Node 1 drops the kept frame of count 2 on the early frame of count 3
        and never integrates on the faulty node. Node 2 enters NORMAL_ACTIVE
        at the NIT of cycle 3, and every good node reaches NORMAL_ACTIVE on
        node 2's schedule. No node in NORMAL_ACTIVE receives a frame of a
        good node with a content or boundary error
7       Node 3 passes its first check cycle with nodes 1 and 2 and fails in
        cycle 4, where node 1 is missing, so it is not active at the NIT of
        cycle 4. Every good node later reaches NORMAL_ACTIVE in one cluster,
        and no CAS reaches a node in NORMAL_ACTIVE
8       M(5) is {3} at nodes 1 and 2. At the end of cycle 6 each of them
        hears the other, which voted in cycle 5, so it counts accepted 2
        against rejected 1 (node 3). Nodes 1 and 2 stay in NORMAL_ACTIVE,
        and node 0 enters NORMAL_ACTIVE at the NIT of cycle 7. Without the
        voters of the previous cycle both go passive at the end of cycle 6,
        node 0 fails JOIN in cycle 7 and restarts, and its frames are
        invalid at nodes 1 and 2 until passive recovery restarts them
9       M(5) is {1, 3}. At the end of cycle 6 node 1 hears nodes 0 and 2,
        which voted in cycle 5, and counts accepted 3 against rejected 1,
        and nodes 0 and 2 each count accepted 3 (node 1 and the other voter)
        against rejected 1. Every good node stays in NORMAL_ACTIVE, so the
        bus is never idle and the CAS is not sent. Without the voters of the
        previous cycle node 1 goes passive at the end of cycle 6, nodes 0
        and 2 follow at the end of cycle 7 and restart at the end of cycle
        9, when node 1 returns to NORMAL_ACTIVE alone
10      Node 0 drops the kept frame of count 2 on the early frame of count 3
        and never integrates on the faulty node. Every good node reaches
        NORMAL_ACTIVE on node 2's schedule
11      Nodes 0 and 1 enter NORMAL_ACTIVE at the NIT of cycle 3 and node 2 at
        the NIT of cycle 5. The rules give M(5) = {0, 2} at node 0 and {2} at
        nodes 1 and 2, which the fault hypothesis allows, because only nodes
        0 and 1 voted in cycle 5. The cluster test finding11_two_voters plays
        the same case from a formed pair (leader node 1 with node 2, node 0
        run in cycle 5, the faulty vector {node 1} in cycle 6 to node 1
        alone) and checks both M(6) and the agreement from the cycle in which
        three correct nodes vote
13      Node 1 enters NORMAL_ACTIVE at the NIT of cycle 3 and votes from cycle
        5, nodes 2 and 3 integrate on cycles 2 and 3, and node 2 votes from
        cycle 7. At the end of cycle 7 node 1 accepts node 2, which votes in
        cycle 7, and rejects nobody, because V(6) holds the faulty node as its
        only other voter. No node goes passive, every good node is active from
        the NIT of cycle 6, and M is empty at every node until three good
        nodes vote in cycle 8, which gives M(8) = {1, 2, 3}
14      Node 1 votes alone in cycles 5 to 8. At the end of cycle 6 it hears
        node 2 in JOIN, which neither was in M(5) or V(5) nor votes, and the
        faulty node is silent. It counts accepted 1 against rejected 0 and
        stays active. Node 2 is active from the NIT of cycle 7 and node 3 from
        that of cycle 8, and M(10) = {1, 2, 3}
15      At the end of cycle 5 node 2 hears no other node, V(4) holds the
        faulty node alone, and it counts accepted 1 against rejected 0 and
        stays active. Node 1 is active from the NIT of cycle 7 and node 3 from
        that of cycle 8
16      Node 0 keeps the faulty frame of count 2 in place of node 2's frame,
        pairs it in cycle 1 and passes JOIN with one fitting slot (the faulty
        node) against one misfit slot (node 1). Nodes 1 and 2 each count the
        other against node 0. All three enter NORMAL_ACTIVE at the NIT of
        cycle 3, node 0 two cycle counts ahead. The model check stops there.
        Once the faulty node is silent, node 0 receives no valid frame, and
        with a recovery of 2 active recovery returns it to LISTEN at the
        cycle end of cycle 5. It integrates on node 1's frames of cycles 6
        and 7, joins in cycles 8 and 9 and is active from the NIT of cycle 9.
        Nodes 1 and 2 never receive a valid frame of node 0 before cycle 8,
        so M is empty up to cycle 8, {0} in cycles 9 and 10, when only nodes
        1 and 2 vote and both hold node 0, and {0, 1, 2} from cycle 11
======= =======================================================================

Results
-------

The runs below are one ``make model`` on an eight-core machine shared with
other simulation builds, run at a lower priority (nice 10) with four threads
and a time limit raised to 900 s so that a slow run would still give its
time. No run came near 300 s. The load average is the one-minute figure at
the end of each run, sampled every 20 s.

=================================== ========== ========= ============ ========
Run                                 States     Time (s)  Load average Result
=================================== ========== ========= ============ ========
Scenario 0, faulty node 0, safety   1,082,204  21        2.5          Passes
low
Scenario 0, faulty node 0, safety   1,082,624  62        10.0         Passes
high
Scenario 0, faulty node 0, liveness 156,554    64        15.4         Passes
Scenario 0, faulty node 1, safety   1,266,673  47        13.4         Passes
low
Scenario 0, faulty node 1, safety   1,266,963  88        16.6         Passes
high
Scenario 0, faulty node 1, liveness 187,933    28        16.2         Passes
Scenario 0, faulty node 2, safety   1,314,289  65        14.8         Passes
low
Scenario 0, faulty node 2, safety   1,314,449  69        14.8         Passes
high
Scenario 0, faulty node 2, liveness 204,999    37        13.3         Passes
Scenario 0, faulty node 3, safety   1,332,117  87        13.9         Passes
low
Scenario 0, faulty node 3, safety   1,343,001  93        14.9         Passes
high
Scenario 0, faulty node 3, liveness 233,038    41        14.0         Passes
Scenario 1, faulty node 0           388,993    31        14.0         Passes
Scenario 1, faulty node 1           305,336    24        14.8         Passes
Scenario 1, faulty node 2           221,679    20        14.5         Passes
Scenario 1, faulty node 3           138,062    17        14.2         Passes
Scenario 2                          2,093      0         14.2         Passes
=================================== ========== ========= ============ ========

Times vary with the load by a factor of three or more for the same states
(21 s and 62 s for the two safety halves of faulty node 0). A previous
version of the model at a load average of about 30 did not complete the
safety halves of faulty node 0 in 300 s, so the limit holds with a margin
of about three at a load of 15 and may still fail on a machine loaded twice
as much.

Proofs
======

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/proofs.txt``,
each under its own wall-clock limit, as many at a time as ``STG_JOBS`` gives
(all cores when it is unset). A line of the list gives the proof name, its
``.sby`` file and the limit in seconds, and a name prefixed ``known:`` marks a
known failure as in the test lists. Each proof prints one line with its result,
wall time and processor time, and the run ends with the processor time of all
proofs and ``formal: N passed, M failed``. A proof
passes only when every task of its file ends in PASS, so a counterexample, an
induction that does not close, an unreached cover statement, an error or the
time limit fails it. ``make formal PROOF=<name>`` runs one proof.

Yosys reads the RTL with read_slang and without the RTL's own assertions. The
proofs take immediate assertions only, so each property is stated once in the
formal harness as a plain Boolean and once more as a concurrent assertion
that runs in the Verilator tests, either in the RTL or in a checker that is
bound into the unit (or, for the decoder, into its unit testbench) and listed
in the file lists of the testbenches that run it. Every harness starts from reset and keeps the inputs that the
property is about free, and it states each assumption it makes about the
other inputs.

The results below come from one run of the whole ``make formal`` with
``STG_JOBS=2``, on an eight-core machine that other jobs loaded about three
and a half times over, so the wall times are several times the processor
times. The processor time covers the solvers. The run took 551 s of wall time
and 505 s of processor time for eight proofs (7 passed, and
guardian_enable_short known, since removed, see guardian_enable below).
The guardian's unsynchronized cycle start check has changed since that run.
guardian_window and guardian_enable were then run again alone, each with
``make formal PROOF=<name>``, and pass in 1 s and 16 s of processor time.

===================== ============================= ============================ ================= ======== ======== ============
Proof                 Unit and size                 Kind and depth               Engines           Wall (s) CPU (s)  Result
===================== ============================= ============================ ================= ======== ======== ============
chan_dec_flip         Decoder bit layer, two        Bounded, 230 clocks          abc bmc3, cover   461      199      Passes
                      copies, one byte                                           smtbmc yices
guardian_window       Guardian window unit          Unbounded                    abc pdr, cover    5        2        Passes
                                                                                 smtbmc yices
guardian_enable       Guardian, 2 slots of 24 ticks Bounded, 48 ticks            abc bmc3          165      46       Passes
clock_sync_mid        Clock sync, up to 15          Selection bounded, 40        smtbmc yices,     174      124      Passes
                      readings a cycle              clocks; end to end bounded,  bitwuzla for the
                                                    21 clocks; limits unbounded  end-to-end task
                                                    (k-induction)
clock_sync_sort       Extreme-reading lists, depth  Unbounded, any number of     abc pdr, cover    48       17       Passes
                      3, readings of 4 bits         readings                     smtbmc yices
clock_sync_select     Counting step, 1 to 15        Single step                  abc bmc3, cover   25       9        Passes
                      readings of 4 bits                                         smtbmc yices
msg_lock              Buffer locks, 4 buffers       Unbounded                    abc pdr           8        3        Passes
msg_handoff           Message handler, 2 buffers,   Bounded, 41 clocks, the      abc bmc3          See      186      Passes
                      payloads of 2 words           first 16 the initialization                    below
msg_codec             Message RAM codec, any word   Complete at depth 1, no      smtbmc bitwuzla,  2        3        See below
                      and any one or two flips      state                        cover smtbmc
                                                                                 yices
===================== ============================= ============================ ================= ======== ======== ============

Single flipped sample (chan_dec_flip)
    Two copies of the decoder bit layer (stg_chan_dec_bit, with the input
    synchronizer) see the same clean line, and one of them sees one sample
    inverted at a free position. The line is idle for 12 bits after reset and
    changes only at bit boundaries, and high runs of exactly 11 bits are
    excluded, because a flip there decides whether the channel went idle. The
    proof shows that both copies decode the same bytes, may shift a byte by
    at most one sample, and report the same number of errors, end sequences
    and symbols. The depth of 230 clocks holds the idle prefix, a 3-bit TSS,
    the frame start and one whole byte, and a cover trace decodes that byte
    in both copies at clock 195, also with the flip after clock 150. The
    proof does not reach a second byte or the end sequence. The CRC and frame layers above the bit layer are left
    out. The concurrent form is the checker stg_chan_dec_flip_sva, bound into
    the decoder unit testbench. It runs a second decoder on the line before the
    flips and, while at most one sample has differed since both copies were
    last idle, asserts flip_same_bytes, flip_no_drift and flip_same_events
    with the same tolerances as the proof. It stands down on a second flip, and
    when the clean copy goes idle alone, which is the 11-bit case that the
    proof excludes. In the random, noise and stamp_late tests it compares
    2,000 to 18,000 bytes after a single flip per test (the flip_bit tests
    flip every bit, so it stands down there). With the majority vote changed
    to 2 of 5 in a scratch copy of the RTL, random_10m fails on
    flip_same_bytes.

Guardian windows (guardian_window)
    The window unit alone, with every input free, the time base position,
    state, slot codes, permissions and flags. bgen_n_o is low exactly two
    ticks after the window condition of *Stanger-TTCC protocol*, section
    Windows, holds, and high otherwise. The concurrent form is the assertion
    bgen_in_window in stg_guardian_window.

Guardian enables in the configured windows (guardian_enable)
    The guardian's watch, time base, synchronization, candidate set and window
    units (stg_guardian_watch, _time, _sync, _sets and _window) run on a small schedule of
    2 static slots of 24 ticks with the owner window from tick 2 to 22 and the
    shadow window from tick 4, 2 ticks each of dynamic segment, symbol window
    and NIT, 2 ticks to the macrotick, a rate interval of 4 ticks and a
    tolerance of 1 tick. The slot table, the key slot and the dynamic and
    symbol permissions are chosen freely once. The engine's inputs (cycle
    start, rate mark and txen_n, as they arrive in the bg_clk_i domain), the
    arm command, the flag clears and the outputs of both bus monitors (idle,
    low, frame edge and header) are free, except that a header is decoded at
    most 2 ticks after its frame's first byte-start edge, as a whole frame
    always lies inside its slot in a real schedule. The proof shows that
    bgen_n_o of a channel is low only two ticks after a tick at which the
    guardian was in UNSYNC (the startup window), in SYNC inside an owner or
    shadow window that the slot table gives to its own slot count and
    position, or inside a permitted dynamic segment or symbol window, or in
    PROVISIONAL inside the owner window of the key slot. It is bounded at 48
    ticks. Cover traces of the same harness on slots of 8 ticks, a schedule
    that arming now refuses, reached an enable in PROVISIONAL at tick 9, in a
    static slot in SYNC at tick 13 and in the dynamic segment in SYNC at tick
    23. No cover trace is run on the 24-tick slots, where SYNC comes later, so how much of SYNC
    the 48 ticks hold there is not shown. An earlier run of the same harness
    at 64 ticks passed 56 of them before it was stopped. It leaves out that the guardian's slot
    and macrotick counts follow the cluster, the register interface, the
    derivation of the window edges from the configuration, the clock domain
    crossings and the bus monitors, the idle condition of a shadow window
    (shown by guardian_window) and the length and timing of the startup
    window. The guardian unit and top-level tests cover those. The concurrent
    form is the checker stg_guardian_enable_check, bound into stg_guardian,
    which keeps its own copy of the slot table from the table's write port.

    The same harness with static slots of 8 ticks (4 MT of 2 ticks) failed,
    because an accepted cycle start restarts slot 1 as of the tick at which
    the start was taken, up to 20 ticks earlier, so slot 1 could end before
    the slot table read for slot 2 arrived, and slot 2 opened with the code
    of slot 1. Arming now refuses static slots under 24 ticks (*Stanger-TTCC
    protocol*, Bus guardian, Configuration; guardian unit test arm_slot), so
    that proof ran on a schedule that cannot be armed and was removed from
    ``make formal``. guardian_enable runs at the 24-tick minimum.

Clock correction limits and midpoint (clock_sync_mid, clock_sync_sort, clock_sync_select)
    The midpoint bound is shown in three parts, because one proof over 15
    readings of 16 bits through the real lists did not finish. Each part
    states what the next one assumes.

    clock_sync_sort takes the extreme-reading list (stg_clock_sync_sort,
    depth 3) alone, a smallest and a largest list side by side, with readings,
    clear and insert free. A free threshold is fixed for the run, and the
    harness counts the readings since the last clear and those below, at or
    below, above and at or above the threshold. Whenever a list is not busy,
    entry j is valid exactly when more than j readings arrived, and it lies
    below the threshold exactly when more than j readings do (and the same
    for at or below, and mirrored for the largest list). As this holds for
    every threshold, entry j is the (j + 1)-th smallest or largest reading,
    for any number of readings. The proof is unbounded (abc pdr) at a reading
    width of 4 bits. At 6 bits abc pdr had no result after 5 minutes, and at
    16 bits after 10 minutes, and both runs were stopped. The list's compare and insert logic has the same form at every
    width, but no proof covers the wider lists. With stage 1 of a scratch copy
    never displacing its entry, the proof fails at clock 7.

    clock_sync_select is the counting step, free of RTL. For 1 to 15 readings
    with free values, free faulty flags and at most as many faulty readings as
    the discard rule drops, and two picks that are the (t + 1)-th smallest and
    largest in the sense that clock_sync_sort proves (t is the discard count),
    both picks lie between the smallest and largest good reading, and so does
    their midpoint halved toward zero and clamped to any offset limit, against
    the good range clamped the same way. It is a single-step check (abc bmc3)
    at a reading width of 4 bits. A single run at 6 bits also passed, in 116 s
    of processor time, which is why the list keeps 4 bits. Runs at 8 and 16
    bits had no result after a few minutes and were stopped. With one more faulty reading allowed than
    the rule drops, the check fails as it must.

    clock_sync_mid takes the clock sync unit (stg_clock_sync) from a free
    schedule that starts once, has a static segment with its end, a NIT of at
    least 20 clocks and cycle starts, and takes up to 15 readings a cycle, one
    a clock, from frame events and the node's own reading of 0, which a sync
    frame started at the key slot's action point gives one clock later, as
    media access reports it. The configuration is free and fixed. The harness
    keeps its own record of the readings and marks each as faulty by a free
    choice. Its tasks are:

    - selection (bounded, 40 clocks): the two lists are replaced by free
      entries that are chosen at every clear and held for the cycle, and
      readings and offset limit are not narrowed. Each offset correction
      equals the midpoint, halved toward zero and clamped, of the entries that
      the discard rule picks for the harness's own count of the cycle's
      readings (1 at each end for 4 to 6, 2 for 7 or more), and is 0 without
      readings. few_readings is set exactly for 1 to 3 readings. The entries
      and the sum of the two picks keep their full width here. A cover trace
      reaches a correction from 15 readings at clock 28, so every count from
      0 to 15 lies inside the 40 clocks. With clock_sync_sort and
      clock_sync_select this gives the midpoint bound for 1 to 15 readings.
      With a discard count of 1 for 7 or more readings in a scratch copy of
      the RTL, the task fails at clock 20.
    - bmc (bounded, 21 clocks): the same bound end to end through the real
      lists, with readings narrowed to -4 to 3 and the offset limit to 0 to 7
      or to values above 32,760. When at most k readings are faulty (k from
      the table of *Stanger-TTCC protocol*, section Offset correction) the
      offset correction lies between the smallest and the largest good
      reading, each clamped to the offset limit, and is 0 without readings.
      Within 21 clocks the first cycle takes up to 7 readings (a cover trace
      ends at clock 20 with 7 readings, 2 of them faulty).
    - limits (unbounded, k-induction): every offset correction lies within
      plus or minus the offset limit and every rate correction within plus or
      minus the rate limit, capped at 32,767.

    The parts leave out the rate midpoint against the rate readings, later
    cycles past the bound of each task (every cycle starts from cleared
    lists), the clear on entry to STARTUP and on a stop of the
    schedule, and that the lists have settled at the compute clock, which the
    RTL asserts as lists_settled_at_compute in simulation. The concurrent form
    of the whole bound is the checker stg_clock_sync_check, bound into
    stg_clock_sync, which keeps every reading of the cycle and counts, for the
    offset, at least k + 1 clamped readings on each side of it. The RTL also
    asserts the list order, offset_midpoint_bounded, offset_within_limit and
    rate_within_limit.

Buffer locks (msg_lock)
    The buffer lock unit (stg_msg_locks) with the host, commit and transmit
    requests and releases free, narrowed to 4 buffers. The requests follow
    the unit's rules: a request is held until it is granted, only a held lock
    is released, and a channel holds at most two transmit locks. The harness
    keeps its own record of the locks each transaction holds from the grants
    and releases, and the proof (abc pdr, unbounded) shows that no buffer is
    ever held by two of the host, the commit and a transmitter. This is the
    rule that *Stanger-TTCC interface* builds the atomic handoff on, and
    msg_handoff below shows the handoff itself. The concurrent forms are the
    assertions
    host_commit_exclusive, host_transmit_exclusive and
    commit_transmit_exclusive in stg_msg_locks.

Atomic buffer handoff (msg_handoff)
    The whole message handler (stg_msg_handler) with 2 buffers, a maximum
    payload of 8 bytes (2 data words) and a message RAM of 16 words, of
    which words 8 to 15 are the data section. The host side (register
    accesses and commands) and the protocol side (match requests, transmit
    lock releases, encoder fetches, transient buffer writes and slot results)
    are free, except for the rules that the units around the handler keep:
    every request is held until it is answered, a release or a fetch names a
    lock of its channel that a match answer has reported (media access and
    the encoders learn of a lock only from that answer), a release never
    comes while a fetch of that buffer waits, media access asks for a match
    only while each channel holds at most one lock, a delivered frame is
    never a null frame, and an encoder fetches only data words inside the
    length that the match answer reported. The size is narrowed as well.
    Commands name buffer 0 or 1, and a configuration write gives any pointer
    and a length of at most 4, the largest payload of this size. The two
    data ranges can therefore overlap each other or lie outside the data
    section wherever the range check of *Stanger-TTCC interface* lets them,
    so data writes and reads through a disabled buffer over an enabled
    buffer's range are part of the proof.

    The proof marks words instead of tagging data. It marks every message RAM
    word that an input transfer or a commit writes until that transaction
    releases its lock, and gives every lock holder at its grant the marked
    words, adding every word written while it holds the lock. A read of a word
    in that set, or a message RAM access by a client that holds no lock,
    fails the proof, so a sent frame and an output transfer see the message
    RAM exactly as it stood at their lock grant, made of whole transactions
    only. A write by an input transfer or a commit into the data range of an
    enabled buffer other than the one whose lock it holds also fails the
    proof, so no write reaches an enabled buffer's data without that
    buffer's lock. Words are marked by the RAM word that an address reaches,
    so a range that runs past the last word is marked where it wraps to.
    The same marking on the host buffer halves shows that an input
    transfer never reads a word that the host wrote after its command, and
    that the host never reads a word of the output half that was written
    after the half was handed to it. Because the handler never branches on
    the contents of the message RAM or the host buffer RAM, the data values
    play no part in the proof.

    The handler writes its 16 message RAM words during the first 16 clocks
    after reset, so the proof is bounded at 41 clocks (abc bmc3), which
    leaves 25 clocks of traffic. Before the message RAM protection the bound
    was 32 clocks of traffic. In a scratch run each step from 38 on took
    about 60% longer than the one before it, and with the real codec in
    place of the stand-in below a step took about twice as long. The
    injection is tied off, so every word that the proof reads
    was written through the encoder, and the msg_codec proof shows that such
    a word decodes clean and unchanged. The harness therefore reads a
    stand-in of the codec (``dv/formal/msg/msg_codec_clean.sv``) that stores
    no check bits and reports every word clean, which keeps the
    exclusive-OR trees out of the solver. The write-back queue, the scrub
    and the two-clock read pipeline are the real ones. ``make formal
    PROOF=msg_handoff`` took 186 s of processor time at a load of about 8,
    and 189 s after the change to the checker below.

    Because every word reads clean, no match answer in the proof drops the
    transmit lock that an uncorrectable word 1 leaves behind, and the
    checker's handling of that drop is exercised in simulation only. The
    checker applies the drop, a release and a grant of one channel in that
    order within one clock, each to the lock record that the step before
    left. It once took the release from the record as it stood before the
    drop, so a drop and a release of the channel's other lock in one clock
    brought the dropped lock back. That lock then covered reads of a buffer
    that held no lock, and the next two grants overwrote a real lock, whose
    fetch failed handoff_fetch_read_locked. The unit test
    ecc_header_release reaches that clock. In a clock without both events
    the record is the same as before the change.

    The figures below are from the proof before the message RAM
    protection, at 32 clocks, and were not run again on the present
    handler, whose reads take one clock more and whose traffic starts 16
    clocks later. A cover run of the same
    harness (``msg_handoff_cover.sby``, outside ``make formal``, 328 s wall
    and 285 s of processor time at a load of about 14) reaches at clock 24
    an output transfer that reads a data word while a commit into the same
    buffer waits for its lock, at clock 27 a fetch of a data word of a buffer that a complete
    input transfer configured while a second input transfer to that buffer
    waits for its lock, and at clock 31 a data write through a disabled
    buffer that is refused because its range overlaps an enabled buffer. On
    the harness with a fixed data range for each buffer, a run of abc bmc3
    on a scratch copy that asserted the opposite of the fetch cover found
    such a fetch of a data word that an input transfer had written, at
    clock 29. The same kind of run for an output transfer that meets a
    commit after an earlier commit had written the buffer's data found no
    such trace within 35 clocks, so that case lies past the bound.
    The times in the table come from ``make formal PROOF=msg_handoff`` run
    alone, at a load of about 16 on eight cores, and not from the whole run
    above.

    Leaving the pointer free showed a gap of the harness. At clock 27 the
    proof failed handoff_fetch_read_whole, because the harness then let an
    encoder fetch data word 1 of a buffer of length 0, which read a header
    word that an input transfer was writing. The encoder fetches only
    ceil(length / 2) words of the length in the match answer, so the harness
    now states that rule, and the failure says nothing about the RTL.

Message RAM codec (msg_codec)
    The harness encodes a free 32-bit word with stg_msg_codec, inverts no
    bit, one bit or two distinct bits of the 39-bit code word at free
    positions, and decodes the result with the same codec. It holds its own
    copy of the code table and the syndrome table of *Stanger-TTCC
    interface*, section Message RAM protection. The proof shows that the
    check bits are those of the table, that a word with no flip is passed
    unchanged and clean, that a single flip is corrected to the word, and
    that a double flip is flagged uncorrectable, not corrected, with the data
    as read. A second copy of the codec decodes a free data word with free
    check bits, and its outputs must equal those of the harness's own
    decoder for every syndrome. The codec has no state, so depth 1 covers
    every input and the proof is complete. Cover traces reach a corrected
    check bit flip, a double flip of a data bit and a check bit, and one of
    the weight-3 syndromes that no data bit has, flagged uncorrectable. The
    concurrent forms are the assertions encode_matches_table,
    clean_word_passes, single_flip_corrected, double_flip_detected and
    decode_matches_table of the codec unit testbench.

    Yosys does not read the codec as it stands, because read_slang does not
    support the ``$onehot`` call in its decode logic, so ``make formal
    PROOF=msg_codec`` ends in an error and ``make elab`` fails as well. The
    times in the table come from a scratch copy in which that call was
    rewritten with ``$countones``, where the proof passes. On scratch copies
    with the columns of data bits 0 and 1 swapped in the table of the
    package, and with a flipped check bit reported uncorrectable, the proof
    fails, on the check bits and on the single flip respectively.

    The runs past the bound, all on the harness with a fixed data range for
    each buffer, showed one more gap of the harness. At clock 36 the
    scratch run above failed handoff_header_read_locked, because the harness
    then let media access release a lock that the match unit had granted
    but not yet reported, and the match unit read the header of the released
    buffer. Media access learns of a lock only from the match answer, so the
    harness now states that rule, and the failure says nothing about the
    RTL. With the rule, a run of the proof to 40 clocks passed 36
    clocks before it was stopped. A run of abc pdr, on the harness before
    the rule, proved 4 of the 11 assertions without a bound and had not
    closed the other 7 after 1,500 s, when it was stopped.

    With the commit releasing its lock when its copy ends, before it writes
    the received header and the status word (planted fault P02, ``make
    planted FAULT=P02``), the proof fails on handoff_commit_write_locked at
    clock 26, and the msg_handler unit test basic fails on the same
    assertion when the fault is applied to a scratch copy.

    With the range rule from before the overlap test covered data writes
    (planted fault P03, ``make planted FAULT=P03``), the proof fails on
    handoff_transfer_write_owned at clock 29. Once one buffer is enabled, a
    configuration and data write that leaves the other buffer disabled over
    the first buffer's range writes a data word under the lock of the
    disabled buffer. A run of the same copy with the two ownership
    assertions removed failed on handoff_fetch_read_whole at clock 30,
    where a frame of an enabled buffer
    fetched a word that such a write through the other, disabled buffer had
    written after the frame's lock grant. On a copy with the old rule the
    msg_handler unit test overlap fails at its first refusal, where the
    command answers OKAY.

    An output transfer moves data words only through a buffer that is
    enabled when it takes its lock. Before that rule, an output transfer
    through a disabled buffer whose range covered an enabled receive buffer
    held the lock of the disabled buffer only and could read words while a
    commit into the receive buffer wrote them. A scratch run of the proof to
    44 clocks on that RTL failed handoff_transfer_read_whole at clock 32, one
    clock past the bound, where an output transfer through disabled buffer 0
    read a word that a commit into enabled buffer 1 had written and still
    held under its lock. The msg_handler unit test overlap_read fails on
    that RTL.

    It leaves out buffers past the second, payloads past 2 words and
    lengths past 4, and the output header registers, which the transfer
    writes only in the shadow half by construction. The concurrent form is
    the checker stg_msg_handoff_check itself, with the same thirteen
    properties as
    assertions, bound into stg_msg_handler in the msg_handler unit testbench
    and in the top-level and cluster builds.

Layout and gate-level checks
============================

The layout is checked block by block, because the full controller is past the
size at which the flow lays out a block whole. ``make pnr`` takes eleven
blocks through the flow at 80 MHz with the slow and fast corners: the
guardian at full size, the message handler with 32 message buffers, and each
unit of the protocol engine alone at full size. After the final report,
``syn/signoff_report.tcl`` writes one sign-off report per block, and
``scripts/timing_report.sh --signoff`` fails the block on any of the
following:

- a missing report, a missing section or a line it cannot parse,
- a signal net without wires,
- a DRC violation left by the detailed router,
- negative setup or hold slack at either corner on a clock of the block's
  constraints, or such a corner and clock without a figure,
- negative recovery or removal slack at the asynchronous reset pins, or a
  corner without these figures. A block laid out alone times its rst_n_i,
  which carries the synchronized reset, as a clk_i input, so every block has
  them,
- in the guardian, which has both clocks, negative slack on the paths from
  one clock to the other, each bounded by one period without clock latency,
  or a corner and direction without a figure,
- a VDD or VSS grid that check_power_grid finds unconnected,
- an SRAM macro whose VDD!, VDDARRAY! or VSS! pin is on the wrong net or has
  no Metal4 to Metal5 via on its supply bars, or a block without macros whose
  synthesized netlist has one.

The gate-level checks run on the full-size synthesized netlist. The reset
check (``dv/gls/tb_gls_reset.sv``) runs in Icarus with the PDK's cell models
and ``-gno-specify``, so every register starts unknown. It holds both resets
for 16 clk_i cycles, releases bg_rst_n_i three bg_clk_i cycles after rst_n_i,
and checks on every falling clk_i edge for 400 cycles that the following
outputs are 0 or 1: txd_o, txen_n_o, bgen_n_o, irq_o, s_axi_awready,
s_axi_wready, s_axi_bvalid, s_axi_arready and s_axi_rvalid. It also checks
them once while the resets are held. The same run with ``+no_reset`` leaves
the resets released and must fail, which shows that the check sees unknown
outputs. The top-level test two_nodes_static then runs in Verilator as in the
two-node list (seed 1, 10 Mbit/s, 24 cycles in normal operation), with the
netlist as node 0 and the RTL as node 1, started from random register
contents. The netlist is flattened by Yosys over the cells' Liberty
functions, and the build turns off Verilator's gate optimization. That build
leaves out the covergroups and proof checkers, which bind to RTL modules, and
takes the headers in ``dv/gls/include`` in place of the tests that read
internal registers, which refuse to run there. The SRAM macros use the PDK's
functional models in both runs, which are not used anywhere else.

==================================== ============================================================
Check                                Result
==================================== ============================================================
Reset check, full size (149,034      Passed, 401 samples, none unknown. With ``+no_reset`` it
cells)                               failed as it must, all 401 samples unknown
two_nodes_static, netlist node 0     Passed, 0 errors, 100 received frames checked against the
beside RTL node 1                    model at the two hosts and 190 frames on the wire, 38.6 ms
                                     simulated
One XNOR of node 0's channel A       two_nodes_static failed with 22 errors, the RTL node
CRC-32C changed to XOR in a copy     reporting syntax errors on channel A
of the netlist (deliberate test
bug)
==================================== ============================================================

The reset check and the netlist test figures come from ``make gls`` on the
released tree. The deliberate test bug was applied once, by hand, to a copy
of the netlist of an earlier tree whose encoder RTL is the same, and is not
part of ``make gls``. The layout figures of every block are in the README,
in its Layout table.

Planned
=======

These cases are specified but cannot be tested yet, because the part they
need is not built.

Bus guardian
    A top-level test with guardian and engine oscillators at opposite ppm
    extremes and 1 ms and 16 ms cycles. A babbling engine behind an
    unsynchronized guardian in normal traffic and in startup, and a whole
    wakeup pattern passing.

Membership
    A faulty sender received by half the cluster and a partition by a star
    fault.


Transmit lock
    An assertion that no transmit lock is late in a legal configuration.
