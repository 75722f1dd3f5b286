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

Lint, elaboration and one-line RTL mutants complete the flow. Proofs, model
checking and coverage are listed under `Planned`_.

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

A line of a test list gives the test name, optionally its expected run time in
seconds on an idle core (for example ``900s``, 30 when absent), and the
plusargs. ``make test`` builds the cluster and top-level testbenches first,
three builds at a time, and starts the lines of each list, longest first, as
soon as its testbench is built, so the long target tests start early and the
short ones fill the other cores. Every result line gives the wall time and the
processor time of the run, and the run ends with both summed over the tests. A
name prefixed ``known:`` marks a known failure. It still runs and prints
``KNOWN-FAIL`` without failing the run, and it prints ``FAIL`` once it passes,
so that the mark is removed. The number of known failures is printed on its
own line before the summary line ``test: N passed, M failed``.

=============================== ================================================================
Command                         What it runs
=============================== ================================================================
``make lint``                   Verilator ``-Wall --lint-only`` with the waiver file of the RTL,
                                and slang, on the shipped file list
``make elab``                   Yosys with read_slang on the whole design. It fails on a latch,
                                a combinational loop, an undriven or a multiply driven net
``make test``                   Checks the register offsets of *Stanger-TTCC interface*
                                against the C header and the RTL packages
                                (``scripts/check_regs.py``), builds every testbench and runs
                                every unit and top-level test list in parallel, then prints one
                                summary line
``make test-unit UNIT=<name>``  One unit test list. ``TEST=<test>`` runs one line of it
``make test-top``               The two-node top-level test list. ``TEST=<test>`` runs one line
                                of it
``make test-cluster``           The cluster test list, on the eight-node build. ``TEST=<test>``
                                runs one line of it
``make mutants``                Every row of the mutant table, each applied to a copy of the
                                design and run against its test
``make synth``                  Full-size synthesis with the SRAM macros in the OpenROAD flow,
                                timed after floorplan at the slow and fast corners
``make ci``                     lint, elab, test and mutants, with one summary line
=============================== ================================================================

``make synth`` needs the OpenROAD flow scripts and the IHP SG13G2 PDK, and is
not part of ``make ci``.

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

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
random_10m           Random frames on both channels, cancelled requests, then both channels
                     started on one clock
random_5m            The random case at 5 Mbit/s
random_2m5           The random case at 2.5 Mbit/s
slow_fetch_10m       Fetch answers up to 80 clocks late, frames still whole
underrun_10m         A withheld payload word aborts the frame at its byte start
underrun_5m          The underrun case at 5 Mbit/s
underrun_2m5         The underrun case at 2.5 Mbit/s
symbols_10m          CAS and wakeup patterns mixed with frames
symbols_2m5          The symbol case at 2.5 Mbit/s
loopback_10m         Encoder output through the channel decoder, every event as sent
loopback_5m          The loopback case at 5 Mbit/s
loopback_2m5         The loopback case at 2.5 Mbit/s
reset_10m            Resets at random points of the traffic, a frame sent right after the last
reset_2m5            The reset case at 2.5 Mbit/s
==================== ==========================================================================

Clock sync (clock_sync)
-----------------------

The model sorts every reading of a cycle and applies the midpoint, clamp,
damping and pairing rules directly. The closed-loop tests place the unit in a
cluster of modelled nodes with oscillator offsets and compare the skew.

======================== ======================================================================
Test                     Checks
======================== ======================================================================
directed                 Wild readings at both ends, clamps counted as failures, 3 readings
                         flagged only, no reading a failure with a zero offset
random_wide              600 cycles of random readings with faulty values, damping 2, the
                         midpoint inside the range of the non-faulty readings
random_tight             The random case with tight limits and no damping, many clamps
wrap_63_to_0             A rate from cycle 63 applies from cycle 0 unchanged, state cleared on
                         a stop and on entry to STARTUP
pure_offset              A node 45 uT off learns no rate and converges
pure_drift_fast          A node at +1,500 ppm learns its rate within 3 double cycles
pure_drift_slow          The drift case at -1,500 ppm
closed_loop_pair         Two nodes at opposite 1,500 ppm settle and learn their rates
closed_loop_pair_jitter  The closed loop with jitter
cluster_two_faced        Six sync nodes across the ppm range, one of them two-faced
symmetric_rounding       Two nodes reading x and -x keep a common rate of 0 over 150 double
                         cycles, while a floor-rounding control pair drifts
reset_mid_cycle          A reset inside a cycle, the unit restarting clean
======================== ======================================================================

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
are compared within 4 clocks, frame and symbol starts within 1 clock.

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
==================== ==========================================================================

Message handler (msg_handler)
-----------------------------

The model keeps every version of every buffer with the cycles in which it was
current, so it can judge any order that the locks allow and no mixed one.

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
random_a             Host, media access and frame processing traffic at once on many buffers
random_b             The random case with another seed
random_c             The random case with another seed
hot_a                The random traffic on two transmit and two receive buffers
hot_b                The hot case with another seed
hot_c                The hot case with another seed
==================== ==========================================================================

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
                     survivor miss each other for one cycle: this node stays in
                     NORMAL_ACTIVE, because a single other voter adds no rejection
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
cfg_check            Each configuration rule at its limit and one step past it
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
                     with the receiver at the far drift, followed by an odd frame in phase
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
halt_freeze          HALT waits for the cycle end, FREEZE does not
cluster_late_joiner  A joiner that hears only part of the first startup
==================== ==========================================================================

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
big_negative_offset_10m  An offset limit of 550 uT with a NIT of 15 MT: the configuration check
                         refuses it by rule 3 alone, refuses 521 uT the same way and passes
                         520 uT
offset_bound_10m         Offsets of -520 uT, the rule 3 bound for a NIT of 15 MT, in two cycles
                         of three, with rate corrections up to 88 uT
offset_bound_rate_10m    The bound case with rate corrections up to 6,000 uT (known failure,
                         see below)
======================== ======================================================================

Every time base test first runs the configuration check (stg_poc_cfg_check)
with its offset and rate limits, so that no test drives corrections that a
legal configuration cannot produce. On the layout itself rules 1, 3, 7 and 8
must hold, because its slots are too short for a static frame. The check must
then pass outright with the same rate, NIT and limits, static slots long enough
for a frame and no dynamic segment. The bound of rule 3 is computed in the
testbench from *Stanger-TTCC protocol*, section Configuration check, and the
failing rules are named by their numbers there.

offset_bound_rate_10m is marked as a known failure. Rule 3 takes the
NIT at its nominal length, but a rate correction of -6,000 uT per 250 MT cycle
shortens the 15 MT NIT to about 840 uT, less than twice the 520 uT offset that
the rule admits, and the assertion that the offset fits the NIT fails. A rate
limit that shortens the NIT by more than about one macrotick is not caught by
the configuration check.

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
In every other test the transceivers ignore bgen_n_o, and the long unarmed
target tests hold bg_clk_i (``+bg_clk_idle``) to save simulation time.

===================== =========================================================================
Test                  Checks
===================== =========================================================================
selftest              The testbench alone: CRC check values, the host model against a memory,
                      an oscillator offset, the star, the wire monitor and the noise rate
two_nodes_static      Startup from reset and static frames both ways on both channels, payloads
                      of 0 to 254 bytes, every delivered buffer against the model
two_nodes_static_5m   The static exchange at 5 Mbit/s
two_nodes_static_2m5  The static exchange at 2.5 Mbit/s
drift                 Oscillators at +1,500 and -1,500 ppm with jitter: cycle starts within
                      1 us, every correction against the wire, rates learned
host_rewrite          A transmit buffer rewrite issued from before its lock to its frame end,
                      old or new content whole at the receiver
host_read             A receive buffer read back to back around its commit, every read one
                      whole frame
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
===================== =========================================================================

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

The cluster tests marked as known failures in their lists, and the reason
for each, are listed in the README of the block. restart_cycle0 first missed
the restart target at 11.446 ms, because the coldstart nodes kept the lost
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

These tests run four nodes with their guardians armed and read GD_STATUS of
every live node through its host port. Each checks every frame on the wire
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
                         the driver monitor checks the wire
guardian_sr1             The plain node's clk_i held for 250 MT in normal operation while its
                         bg_clk_i runs on, in cycles of 338 MT, so that its engine withholds
                         one cycle start and then runs its schedule 250 MT late, with its key
                         slot frame on the action point of another node's slot. The engine
                         must try to send late, its guardian must end in UNSYNC with at least
                         one violation, the node must never drive outside its key slot window
                         of the cluster schedule, no frame of it may reach the wire after the
                         hold, no two nodes may drive at once, and every frame of the other
                         nodes is delivered to each of them
guardian_tr2             The plain node's engine configured as a coldstart node with a listen
                         timeout of 0.3 cycles, its guardian with the cluster's, and started
                         alone 5 cycles before the others. After each of its key slot frames
                         the testbench drives a frame in its spare slot from its pads. At the
                         end of the lone run its guardian must be BLOCKED, with at most 4 key
                         slot frames on the wire. The good nodes must then reach normal
                         operation, and no forged frame and no frame of the node outside its
                         key slot may reach the wire before good nodes have sent startup
                         frames in two consecutive cycles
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
passive_halt          Both receivers of node 0, which owns slot 1, held idle for good, with a
                      passive limit of 3 and a halt limit of 6. It goes passive at the end of
                      its first deaf cycle and enters HALT once its failed corrections reach
                      the halt limit, while the others stay active
three_node_crash      Three coldstart nodes, one crashed just after its slot. For 12 cycles the
                      other two must stay in NORMAL_ACTIVE, agree on M in every cycle with each
                      other and with the wire, drop the crashed node from M by the second cycle
                      after the crash, and send valid frames on both channels in every cycle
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
                      bring both back to NORMAL_ACTIVE within 40 cycles. The rules keep both
                      active (a stated limit), so the test is marked known
member_split_single   Four coldstart nodes, recovery 2, receivers held idle over chosen slots:
                      in cycle k - 2 node 0 misses node 2, node 1 misses node 0 and node 2
                      misses node 1, in k - 1 every node misses node 3, in k and k + 1 nodes
                      0 and 1 miss slots 3 and 4 and nodes 2 and 3 miss slots 1 and 2. Every
                      node must read M(k - 1) = {node 3}, and half a cycle after each of the
                      cycle ends of k and k + 1 no node of {0, 1} may be active beside a node
                      of {2, 3}
forged_startup_armed  forged_startup with every guardian armed and D = 9 MT. The faulty node is
                      configured and its guardian armed, then its engine is held in reset and
                      the testbench drives the faulty frames on its pads. No faulty frame may
                      reach channel A, and every good node must be in NORMAL_ACTIVE by the end
                      of cycle 5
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
===================== =========================================================================

In the four replays of faulty startups (forged_startup and the finding tests)
the testbench reads POC_STATUS and CYCLE_STATUS of every good node once per
cycle. Every two nodes in NORMAL_ACTIVE or NORMAL_PASSIVE must then be within
3 MT of one cycle count and macrotick, every two active nodes must hold the
same M for the same cycle, no CAS may reach an active node, and from the
bound of the test on every good node must be in NORMAL_ACTIVE. The bounds are
derived from *Stanger-TTCC protocol*, section Startup, in each test. The
faulty node's frames are timed from the leader's startup frame of cycle 0 on
the wire, or in finding7_senders, where the faulty node leads, from its own
CAS. A node that must not hear one of them has both receivers held idle
around it.

The tests membership_each_cycle, passive_return, recovery_noise,
deaf_sync_node, passive_halt and three_node_crash read POC_STATUS every 2 us, and once early in the static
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
shadow_takeover       Four nodes, with a master silent by a disabled buffer and by a crash:
                      the shadow's full-length frame, started at its takeover delay in the
                      shortest slot rule 11 allows, reaches every node, and the master takes
                      the slot back
shadow_lag            A master lagging by 0.9 us behind a 0.5 us line, against a shadow with the
                      shortest delay rule 12 allows: the master keeps the slot, no collision
mts                   Media test symbols requested in MTS_CTRL at the symbol window's action
                      point, flagged at every node, and refused outside normal operation
mts_short             A symbol window one macrotick too short, which the configuration check
                      accepts: no symbol is sent, requests stay pending, and the HALT command
                      drops them
===================== =========================================================================

The tests lookahead and dyn_cfg_check are in the top-level list. The other
dynamic segment, shadow and media test symbol tests need three nodes, so they
are in the cluster list (``make test-cluster``) with ``+nodes=3``. In these
tests a dynamic reference model, written from *Stanger-TTCC protocol*, section
Dynamic segment, walks the minislots of both channels and predicts every
dynamic frame, its minislot and stretched end, every deferral and the result
that each receiver commits.

shadow_takeover runs four nodes, so that three correct nodes keep vouching
for each other in M while the master is silent. Two survivors of three keep
normal operation too (three_node_crash), but with an empty M. Every dynamic test also reads ERROR_FLAGS of every node at its end and
fails when the transmit-lock-late flag (bit 6) is set, and the shadow tests
read and clear it once per checked cycle. A shadow test fails at once when
node 0 shows no new cycle for three cycle lengths, so a cluster that stops
ends the run with the state of every node instead of waiting for the cycle
watchdog.

Mutants
=======

The mutant table holds one-line faults in the RTL, drawn by a script with
shuf from the lines of each unit, half of them in control logic, with each
fault taken from a fixed list of operators. A row gives the file, line, old
and new text and the test that must catch it. ``make mutants`` applies each
row to a copy of the design and runs its test. A mutant that survives or times
out without a waiver fails the run, and at most two rows may carry a waiver,
each with its reason. A row leaves the table only when it no longer builds or
its line is gone, and later draws only add rows. A unit's share of the 30
mutants joins the table when its own tests first pass.

Model checking
==============

``make model`` checks coldstart, integration, membership and clique
avoidance in a rumur model of four nodes, one of them faulty. It installs
rumur from the Debian packages when it is missing, compiles each generated
verifier with ``-O2 -mcx16`` and runs it with four threads. Scenario 0 runs
once for each faulty node, and the four runs together cover the state space
of the scenario, because the faulty node is chosen in the start state and
never changes. ``make model`` fails on any error, on a verifier that does not
build and on a run that does not complete within 300 s. It is not part of
``make ci``.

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
300 s on the loaded machine. Its guardian lets it send only in its own slot of a
schedule that a good node runs, or one CAS after the listen timeout of idle
bus followed by its key slot for four cycles, which the guardian keeps only
when a good node runs in step with it. It sends at most five times (frames
and CAS together) in a run.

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
of scenario 0, a faulty node that sends more than five times or sends another node's ID (the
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
accepts a heard node that votes in the cycle itself)
and TEST_IN_M (a clique test only for a node in its own M(c - 1), which is
not specified). The committed model has the values of the specification.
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
*Stanger-TTCC protocol*, section Fault hypothesis. Findings 6 to 12 are
written as cases for the cluster testbench under `Replay cases`_.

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
   vector votes in cycle c (NEW_VOTERS_ACCEPTED) removes it. It has no
   cluster replay yet.
#. Scenario 0 with both of these, faulty coldstart node 0. Node 1 leads and
   votes alone in cycle 1, with a vector of the faulty node that only it
   receives, while node 2 is still in JOIN and sends no vector. In cycle 2
   the faulty node is silent, node 1 counts one rejection against its own
   acceptance and goes passive, node 2 fails JOIN, and a second schedule
   forms whose frames reach node 1 when it returns to NORMAL_ACTIVE. It has
   no cluster replay yet.
#. Scenario 0 with a single other voter of c - 1 rejected only when no other
   node is heard, faulty coldstart node 0. Node 2 leads, and in its first
   full normal cycle a vector of the faulty node reaches it alone. In the
   next cycle node 2 hears no other node, because node 1 is only joining,
   rejects the faulty node and goes passive, node 1 fails JOIN, and its CAS
   reaches node 2 when it returns to NORMAL_ACTIVE. Never rejecting a single
   other voter removes findings 12 to 15 in the runs listed under Results,
   and leaves two survivors of a
   three-node cluster that lose each other both active (a second fault, see
   *Stanger-TTCC protocol*, section Clique avoidance). It has no cluster
   replay yet.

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
======= ======== ============ =================================================

The leader is node 2 in cases 6, 10 and 11, and node 0 in the others. These are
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
======= =======================================================================

Results
-------

``make model`` gave these results with the committed model. The runs
shared the eight-core machine with several simulation builds (load average
35 to 53), so their times are far above those of an idle machine.

============================ ========== ========= ======== ==============================
Run                          States     Time (s)  Threads  Result
============================ ========== ========= ======== ==============================
Scenario 0, faulty node 0    about      over 420  4        No safety error in the whole
                             1,880,000                     state space. The liveness
                                                           check did not complete
Scenario 0, faulty nodes 1-3                               Not completed, cut off
Scenario 1, faulty node 0    275,165    144       2        Passes
Scenario 1, faulty node 1    215,980    93        2        Passes
Scenario 1, faulty node 2    156,795    15        2        Passes
Scenario 1, faulty node 3    97,646     10        2        Passes
Scenario 2                   1,601      0         2        Passes
============================ ========== ========= ======== ==============================

Scenario 0 therefore does not meet the limit of
300 s per run on this loaded machine, and ``make model`` fails on it. An
earlier model without the faulty node's vector in scenario 0 needed 102 s
for 753,834 states on a less loaded machine.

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


Formal proofs
    SymbiYosys proofs that a single flipped sample never changes a decoded
    bit, that the guardian stays within its windows, that the midpoint lies
    within the non-faulty readings and its bounds, and that buffer handoff is
    atomic, each also written as a concurrent assertion for Verilator.
    ``make formal`` runs two of them outside CI. The decoder check is bounded
    at 330 steps on the bit layer. The guardian window proof (abc pdr,
    unbounded) takes the window unit with every input free, the time base
    position, state, slot codes, permissions and flags, and shows that
    bgen_n_o is low exactly two ticks after the window condition of
    *Stanger-TTCC protocol*, section Windows, holds, and high otherwise. It
    does not cover the time base or the state machine that feed that unit.

Coverage
    Line, branch and cover-point coverage with every exclusion given a reason.

Transmit lock
    An assertion that no transmit lock is late in a legal configuration.
