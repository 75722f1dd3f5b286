=====================
Stanger-TTCC protocol
=====================

A Stanger-TTCC cluster is up to 64 nodes sharing two channels (A and B), each a
star. Time is divided into cycles of up to 16 ms, numbered 0 to 63, and every
cycle into a static segment, a dynamic segment, a symbol window and the network
idle time (NIT). In the static segment each slot belongs to one sender, which
starts its frame at a fixed action point inside the slot. Every node keeps its
own copy of the cluster time and corrects it each cycle with a fault-tolerant
midpoint of the deviations it measures on sync frames. A local bus guardian on
its own oscillator limits when the node may drive a channel.

This document is the protocol that every node follows, written so that you can
build a reference model from it. The registers named here are described in
*Stanger-TTCC interface*. Parts that are specified but not built yet say so.

Time hierarchy
==============

The microtick is the sample period of the line. It is one, two or four clk_i
periods (80 MHz) for 10, 5 or 2.5 Mbit/s, so a bit always lasts 8 microticks.
The nominal macrotick is 1 us, that is 80, 40 or 20 microticks (ut_per_mt).
Rate code 3 is not refused and behaves as 10 Mbit/s.

A free-running 24-bit microtick count, the stamp, runs from reset in every
state. Every time stamp is in this count. Differences of stamps are taken
modulo 2^24 and read as signed numbers.

============================== ================= ==============
Parameter                      Range             Unit
============================== ================= ==============
Static slots N                 2 to 1,023        slots, IDs 1 to N
Static slot length             4 to 2,047        MT
Action point offset D          1 to 63           MT
Minislots                      0 to 2,047        minislots
Minislot length                2 to 63           MT
Minislot action point          1 to 31           MT
Symbol window                  0 to 255          MT
NIT                            2 to 1,023        MT
Cycle length                   at most 16,000    MT
TSS length                     3 to 15           bits
============================== ================= ==============

The cycle length must equal the sum of its segments. Static slot s (1 to N)
covers macroticks (s - 1) x L to s x L - 1 of the cycle, where L is the static
slot length. The dynamic segment, the symbol window and the NIT follow in that
order.

Action point and window offset
------------------------------

A sender starts its static frame at the action point, D macroticks after its
own slot start, and must finish at least D macroticks before its slot ends.
Every receiver accepts a frame only if the frame starts after its own slot
start and ends before its own slot end. D is chosen as

    D = Q + d + 1

where Q is the precision of the cluster in macroticks, d is the pipeline from
the transmitter's action point to the receiver's decoder in macroticks, rounded
up, and 1 accounts for sampling across clock domains. With this offset no two
senders overlap and no receiver sees a frame outside its own slot, as long as
the cluster keeps its precision. The rule is taken from *Formal Verification of
a Time-Triggered Bus Interface*, section 1 (Introduction, control of bus
contention).

Macrotick generation
--------------------

Macroticks are produced by a digital differential analyzer, without a divider.
At every microtick the cycle length in macroticks is added to an accumulator.
When the accumulator reaches cycle_ut, that value is subtracted and a macrotick
is emitted, where

    cycle_ut = cycle_len x ut_per_mt + rate correction

The accumulator is cleared at every cycle start, so macrotick i of the cycle
falls ceil(i x cycle_ut / cycle_len) microticks after the cycle start until
the NIT begins. The rate correction is thus spread evenly over the cycle. It
is an absolute value in microticks per cycle, and the latest one computed
before a cycle start applies from that cycle start. It is 0 after reset, after
a coldstart, after an integration and after the schedule stops.

The offset correction (signed, microticks) lengthens or shortens the NIT of the
cycle in which it was computed. It applies from the first NIT microtick at or
after the correction is ready, and a second accumulator spreads it over the
NIT. A positive offset holds the macrotick back one microtick at a time. A
negative offset takes away at most one microtick in every two, so it needs
twice its size in NIT microticks, which the configuration check makes sure of.

While the schedule is not running, macroticks come at the nominal rate, so
timers counted in macroticks work in every state.

Integration sets the position of the schedule from a received frame. If the
sender's action point of slot s in cycle c was at local stamp A, the node sets
its cycle count to c and its position in the cycle to (s - 1) x L + D
macroticks plus the microticks elapsed since A, counted at the nominal rate.
The new position is loaded 32 microticks after the node decides to integrate,
already advanced by those 32 microticks. The decision must come less than 2^18
microticks after A, which always holds because it follows the end of the
sender's frame in the same slot.

Wire format
===========

Bits are NRZ, idle high, with the most significant bit of every byte first.

================================== ==============================================
Element                            Bits on the wire
================================== ==============================================
Transmission start sequence (TSS)  TSS length bits of 0
Frame start                        0, 1
Each byte                          byte start 1, 0, then 8 data bits
Frame end                          0, 1, then idle
CAS and MTS                        30 bits of 0
Wakeup symbol (WUS)                60 bits of 0, then 180 bits of 1
Wakeup pattern                     2 WUS
Channel idle                       11 consecutive bits of 1
================================== ==============================================

The bytes of a frame are the header (5), the header CRC (2), the membership
vector (8, only when the membership flag is set), the payload (2 x length) and
the frame CRC (4).

=========== ===================================================================
Header bits Field
=========== ===================================================================
39          Sync flag
38          Startup flag, set only together with the sync flag
37          Null flag, the payload is present but carries no valid data
36          Membership flag, the 8-byte membership vector follows the header CRC
35:25       Slot ID
24:19       Cycle count
18:12       Payload length in 16-bit words, 0 to 127
11:6        Sender node ID, 0 to 63
5:0         Reserved, sent as 0 and ignored on receive
=========== ===================================================================

The header is sent as bits 39 to 32 first and bits 7 to 0 last.

* The header CRC is CRC-16/CCITT-FALSE (polynomial 0x1021, initial value
  0xFFFF, no reflection, no final XOR, check value 0x29B1) over the 5 header
  bytes. It is sent high byte first.
* The frame CRC is CRC-32C as catalogued (polynomial 0x1EDC6F41 reflected,
  initial value and final XOR 0xFFFFFFFF, check value 0xE3069283) over every
  byte from the first header byte to the last payload byte, header CRC and
  vector included. It is sent least significant byte first.
* Payload byte 4i + j is bits [8j+7:8j] of data word i of the buffer.
* Bit i of the 64-bit membership vector stands for node ID i. Bits 63 to 56
  are sent first.
* A null frame carries 2 x length bytes of 0.
* In the dynamic segment the 0 of the frame end is stretched, see `Dynamic
  segment`_.

A frame with a payload of P 16-bit words and the vector lasts

    F = tss_len + 2 + 10 x (19 + 2P) + 2 bits

that is 8F microticks. Without the vector a frame is 80 bits shorter. With
P = 127 and a 15-bit TSS this is 2,749 bits, or 274.9 us at 10 Mbit/s.

For example, a startup frame (sync and startup set) of node 5 in slot 1, cycle
0, with a length of 2 and data word 0 equal to 0x44332211, is sent as these
bytes:

    c0 02 00 21 40 | b2 cf | 11 22 33 44 | dc a4 35 4d

The header CRC is 0xB2CF and the frame CRC is 0x4D35A4DC.

Transmit timing
---------------

The encoder starts a frame at the action point. txen_n_o falls, and txd_o
starts the TSS, exactly one clk_i cycle after the action-point microtick. Each
bit lasts 8 microticks. txen_n_o rises at the end of the closing 1 of the frame
end, and txd_o stays high. A CAS is 30 bits of 0 with txen_n_o low. A wakeup
pattern is sent as two times 60 bits of 0 with txen_n_o low followed by 180
bits of 1 with txen_n_o high.

A dynamic frame keeps txd_o at 0 after the first bit of its frame end until
the first minislot action point at or after the end of that bit. txd_o rises
exactly one clk_i cycle after that action-point microtick, the closing 1 lasts
one bit, and txen_n_o then rises.

The encoder fetches the payload from the message buffer while it sends. If a
payload word has not arrived when the byte start of its first byte is due, the
frame is aborted at that bit. txen_n_o and txd_o go high, and the fetch
underrun flag of the channel is set (ERROR_FLAGS[7] or [8]). This cannot
happen in a legal configuration.

Frame reception
===============

Each channel has its own decoder. rxd_i is synchronized and sampled once per
microtick. A glitch filter takes the majority of the last 5 samples. The bit
strobe falls on sample 5 of 8 counted from the last realignment, and the
strobe is realigned on the falling edge that begins the TSS and on every
byte-start falling edge (the edge inside 1, 0), never on any other edge.

Syntax
------

The decoder measures the low phase that follows an idle channel in bits, up to
the first strobed 1.

=============================== =====================================================
Low phase L (bits)              Meaning
=============================== =====================================================
2 to tss_len + 2                TSS and frame start, a frame follows
26 to 34, then a 1              CAS or MTS
50 to 70, then a 1              Low phase of a WUS
any other length                Noise, no event except channel activity
=============================== =====================================================

The frame range allows for a TSS shortened by the star coupler or by
asymmetric edges. After the frame start's 1, every byte must arrive as 1, 0 and
8 data bits. The number of bytes is 5 + 2 + 8 (with the membership flag) +
2 x length + 4, from the header. After the last byte the decoder expects 0
then 1. Anything else is a coding error, so a frame cut before its end
sequence is a coding error even with correct CRCs. While the schedule runs in
the dynamic segment, the 0 of the end sequence may last any number of bits,
and the frame ends at the 1 that follows.

A frame ends at its end sequence or at its first error, with four error flags:
coding, header CRC, frame CRC and length. A length error is an end sequence at
a different byte count than the header gives, bytes after the expected end
included. A frame is good when all four flags are 0. After every frame, symbol
or error, the decoder waits for channel idle before it accepts the next TSS.

A channel is idle after 11 consecutive bit times (88 samples) of filtered 1,
and active otherwise. After reset a channel is active until it has been idle
once.

Time stamp
----------

The time stamp of a frame is the stamp at which its first byte-start falling
edge was at the rxd_i pin. The decoder subtracts its own fixed latency, so the
stamp is exact to within 1 microtick. The sender's action point, as seen
locally, is then

    frame_ap = tstamp - 8 x (tss_len + 3) - delay_comp

with the delay compensation of the channel in microticks. The 3 bits are the
frame start and the leading 1 of the byte start. The delay compensation must
cover the line, transceiver and star delays and the one clk_i cycle of the
transmitter's output register.

Frame validity
==============

Frame processing works on each channel in every static slot and in every
dynamic slot of that channel while the schedule runs. A dynamic slot has the
boundaries and the slot ID that the channel's own slot count gives it (see
`Dynamic segment`_). Frames in the symbol window and the NIT are never
delivered.

#. A frame violates the start boundary if the channel was active at the slot
   start and has not been idle between the slot start and the frame start. A
   channel that is merely active at the slot start is no error, because the
   idle detection after the previous frame can run past the slot start. A
   frame violates the end boundary if it has not ended by the slot end, and
   it then counts as a boundary error in the next slot too. Either is a
   boundary error, and the frame is valid in neither slot.
#. The first frame in the slot whose header CRC is correct is the slot's
   frame. Only its payload is written to the channel's transient buffer,
   packed into 32-bit words as in `Wire format`_, with a partial last word
   written at the frame end with zero upper bytes. Any later frame start in
   the slot is a content error and writes nothing.
#. The slot's frame is valid when its four error flags are 0, its slot ID
   equals the local slot, its cycle count equals the local cycle count and it
   has no boundary error.

The status of each channel in the slot has these bits.

================ ==================================================================
Bit              Set when
================ ==================================================================
valid_frame      The slot's frame is valid
syntax_err       Any frame that ended in the slot had an error flag, or a CAS,
                 MTS or WUS was seen in the slot
content_err      The slot's frame had a wrong slot ID or cycle count, or a
                 later frame started in the slot
boundary_err     A frame broke a slot boundary
tx_conflict      The node sent in this slot on the channel, and the slot's
                 frame is not a valid frame with the node's own ID
activity         The channel was active at any time in the slot
================ ==================================================================

The chosen channel is A if A holds a valid frame, otherwise B if B does. At
every static slot end the slot result is formed: delivered when the chosen
frame is valid and not a null frame, the chosen channel (A when none) and the
chosen header (0 when none). Null frames are valid frames. They update the slot
status and count for clock synchronization and membership, but their payload
is never delivered.

At a dynamic slot end the result is formed in the same way. When both channels
end a dynamic slot with the same slot ID at the same minislot end, one result
covers both. Otherwise each channel's slot gives its own result, in which the
other channel's status is 0, and channel A's result goes first when both end
together. Frames in dynamic slots never count for clock synchronization or
membership, and the frame event that frame processing reports for them is not
marked as scheduled.

Clock synchronization
=====================

The node corrects its clock with the fault-tolerant midpoint of Welch and
Lynch, keeping only the readings it needs, as described in *A Comparison of Bus
Architectures for Safety-Critical Embedded Systems*, section 2.3 (Clock
Synchronization).

Readings
--------

Every valid sync frame in a static slot from another node gives a deviation

    deviation = frame_ap - local_ap

where local_ap is the stamp of the local action point of that slot. A positive
deviation means that the sender is late against the local clock, that is, the
local clock is ahead. Deviations saturate to 16 bits signed. When both channels
give one, the smaller signed value is used. A sync node that sends its sync
frame adds its own reading of 0, taken at the action point of its key slot. A
sync frame in the last static slot still counts in its own cycle. A cluster has
at most 15 sync nodes.

Offset correction
-----------------

The 3 smallest and the 3 largest readings of the cycle are kept as they
arrive. At the end of the static segment, with n readings:

=========== ===== ======================================
n           k     Flag
=========== ===== ======================================
0           none  missing sync, the offset is 0
1 to 3      0     few readings
4 to 6      1
7 or more   2
=========== ===== ======================================

The midpoint is the sum of the (k+1)-th smallest and the (k+1)-th largest
reading, halved and rounded toward zero, so that a set of readings and its
negation give opposite midpoints. The offset correction is the midpoint clamped
to plus or minus the offset limit, and is added to this cycle's NIT, so a node
that is ahead waits.

Rate correction
---------------

The cycles of a pair are 2m (even) and 2m + 1 (odd). In the even cycle the
node keeps the deviation of every sync slot (up to 15) and the offset
correction it applied in that cycle. In the odd cycle each sync frame whose
slot was kept gives a rate reading

    rate reading = odd deviation - even deviation + even-cycle offset correction

The last term puts back what the node's own offset correction removed, so the
pair measures the drift and not the residue. A sync node adds its own rate
reading of 0 when it took its own reading in both cycles of the pair.

At the end of the odd cycle's static segment the rate midpoint is formed from
the rate readings by the same k rule and rounding. Then:

#. the rate correction is increased by the midpoint,
#. it is moved toward zero by the rate damping (SYNC_CFG), never past zero,
#. it is clamped to plus or minus the rate limit, or 32,767 when the limit is
   larger.

The new rate applies from the next cycle start. An odd cycle without a rate
reading leaves the rate correction unchanged, damping included. Cycles 63 and
0 belong to different pairs, so a rate correction computed in cycle 63 applies
from cycle 0 unchanged.

Symmetric rounding and damping exist because a biased rounding would move every
node's rate the same way each double cycle. The cluster would stay precise
while its common cycle length walked to the rate limit. Damping leaves a small
steady difference between the nodes, a few microticks for a damping of 1, so
use the smallest value that holds the common rate.

Failures and flags
------------------

A correction fails when the cycle had no reading, when the offset was clamped,
or, in an odd cycle, when the rate was clamped. Fewer than 4 readings only
raises the few-readings flag. Each cycle ends with either a failed or a good
correction, which the POC counts.

The corrections and flags of a cycle are ready 15 clk_i cycles after the end of
its static segment. All clock synchronization state, the rate correction
included, is cleared when the node enters STARTUP and when the schedule stops.

Media access
============

Media access sends the node's frames in the static and dynamic segments from
the message buffers, and its media test symbols in the symbol window. It looks
one slot ahead.

#. At the start of static slot s it asks the message handler for the buffers
   of slot s + 1 in this cycle. At the start of the last static slot it asks
   for dynamic slot N + 1 when there are minislots, and at the start of the NIT
   for slot 1 of the next cycle (cycle count modulo 64). The dynamic requests
   are described in `Dynamic segment`_.
#. When the node sends its coldstart CAS, media access asks for slot 1 of
   cycle 0 at once, so that the answer is ready for the first action point.
   A schedule started by integration asks for nothing until its next slot
   start or NIT start, because the node sends nothing in the cycle in which it
   integrates.
#. The message handler locks the matching transmit buffers, reads their length
   and pending bit, and answers within the bound of `Media access look-ahead
   latency`_. For each channel with a buffer, the frame is prepared with the
   slot ID, cycle count, buffer length and the node ID. The null flag is set
   when the buffer is not pending. The sync and startup flags are set only in
   the key slot, sync while the node sends sync frames and startup while it
   sends startup frames (startup implies sync). For the request made at the
   CAS, the node counts as sending startup frames.
#. In the key slot without a matching buffer, while the node sends startup or
   sync frames, a null frame of length 0 is sent on the configured channels.
   It takes no buffer lock.
#. At the action point each prepared frame is started, provided the node is in
   NORMAL_ACTIVE, or the slot is the key slot and the node sends startup or
   sync frames. A frame of a shadow buffer waits for its takeover delay (see
   `Shadow takeover`_).
#. An answer that arrives on or after the clock of the slot's action point is
   late. Nothing is sent in the slot, not even the null frame of a key slot,
   the buffer lock is released at once, and the transmit-lock-late flag is set.
#. The buffer lock is released when the frame ends, or at the slot end for a
   prepared frame that was never started (for a dynamic slot, the end of that
   slot on the frame's channel, which is also where a frame that is not
   pending, deferred or muted gives its lock back), or at the end of the
   dynamic segment for a dynamic slot that never came, or when the schedule
   stops. The release follows one clk_i cycle after the event. A static
   buffer without the continuous bit loses its pending bit when its frame has
   been sent, and a dynamic buffer always does.

The membership flag of a static frame is driven by membership (see
`Membership and clique avoidance`_). Dynamic frames always carry the
membership flag as 0 and no vector.

Media access look-ahead latency
-------------------------------

Every match request is answered at most 128 clk_i cycles (1.6 us) after media
access first presents it to the message handler, whatever host transfers,
receive commits and encoder fetches run at the time. Media access presents a
request on the clock after its slot start, NIT start or CAS, or, when an
earlier request is still open, on the clock after the message handler takes
that one. While a match request is waiting or its buffers are being
looked up, the message handler grants no new buffer lock to a host transfer,
so at most one host transfer, already holding a lock, can delay it. A host
transfer of 64 words holds its lock for under 80 clk_i cycles. Two requests
issued on the same clock (channels A and B in the dynamic segment) are
answered in order, and the bound holds for the second one too. An assertion in
the message handler checks the bound on every request.

Every request is issued well ahead of its action point, so in a configuration
that passes the check no answer is ever late:

=============================== ==========================================
Request                         Lead time to the action point, at least
=============================== ==========================================
Static slot s + 1               One static slot plus D, 5 MT
Slot 1 of the next cycle        NIT plus D, 3 MT
Slot 1 of cycle 0 (coldstart)   48 bit times plus D
Dynamic slot N + 1              One static slot plus the minislot action
                                point, 5 MT
Dynamic slot n + 1 on a channel One minislot plus the minislot action
                                point, 3 MT
=============================== ==========================================

The shortest case is 3 MT, or 240 clk_i cycles, with D = 1 MT, a NIT of 2 MT,
or minislots of 2 MT. A coldstart that asked for slot 1 of cycle 0 only when
its schedule started would have D alone, which is shorter than the bound for
D = 1 MT.

Protocol operation control
==========================

States and commands
-------------------

After reset the node is in CONFIG. The host moves it with commands written to
POC_CMD. A command not allowed in the current state changes nothing and sets
the command-refused flag. NOP is allowed in every state and does nothing. The
codes 8 to 15 are always refused.

================ ================================ ==================================================
Command          Allowed in                       Outcome
================ ================================ ==================================================
NOP              every state                      Nothing
CONFIG           READY, HALT                      CONFIG
READY            CONFIG, while no check runs      The configuration check runs. Pass: READY. Fail:
                                                  the node stays in CONFIG and the
                                                  config-check-failed flag is set 3 clk_i cycles
                                                  after the command
WAKEUP           READY                            WAKEUP for 480 bit times while the wakeup pattern
                                                  is sent on the configured channels, then READY
RUN              READY                            STARTUP, with the correction-failed counter
                                                  cleared
ALLOW_COLDSTART  READY, STARTUP                   Coldstart is allowed from now on
HALT             STARTUP, NORMAL_ACTIVE,          HALT at the end of the cycle, at once when the
                 NORMAL_PASSIVE                   schedule is not running
FREEZE           every state but CONFIG           HALT at once
================ ================================ ==================================================

In HALT the schedule stops and the node sends nothing. Coldstart allowed is
cleared when the node enters CONFIG or HALT.

======================= ============================================================
State                   The node
======================= ============================================================
CONFIG                  accepts configuration writes and does nothing on the line
READY                   holds a checked configuration and waits for a command
WAKEUP                  sends the wakeup pattern
STARTUP                 starts or joins the cluster, see `Startup`_
NORMAL_ACTIVE           sends its frames and synchronizes
NORMAL_PASSIVE          receives and synchronizes, but sends nothing
HALT                    has stopped
======================= ============================================================

Startup
-------

Startup follows the scheme in *A Comparison of Bus Architectures for
Safety-Critical Embedded Systems*, section 2.5 (Startup and Restart), with
shortened phases so that a cluster restarts within 10 ms.

On RUN, and on every return to the start of startup, a coldstart node
(NODE_CFG coldstart) with coldstart allowed enters LISTEN, and every other
node enters INTEGRATION_LISTEN. ALLOW_COLDSTART given to a coldstart node in
INTEGRATION_LISTEN moves it to LISTEN.

=== ========================== ================================================================
Sub Name                       The node
=== ========================== ================================================================
0   IDLE                       is not in STARTUP
1   LISTEN                     listens for the listen timeout, and integrates on a pair
2   COLDSTART_CAS              sends the CAS
3   COLLISION_RES              leads cycles 0 and 1 with its startup frames
4   CONSISTENCY_CHECK          leads cycles 2 and 3 and looks for other coldstart nodes
5   INTEGRATION_LISTEN         waits for a pair of startup frames
6   INTEGRATION_CHECK          runs the cycle in which it integrated up to its NIT
7   JOIN                       coldstart node, sends startup frames for two cycles
8   INTEGRATION_CONSISTENCY    other node, checks two cycles of startup frames
=== ========================== ================================================================

Listen timeout and noise timeout count nominal macroticks. Every decision that
ends a cycle of startup is taken at the start of the NIT, so that the transmit
flags are settled before the look-ahead for slot 1 of the next cycle.

Listen
    The listen timer runs in LISTEN. It restarts on every frame start, header,
    frame end (with or without an error), CAS, WUS and complete frame on
    either channel. A noise timer counts while either channel is active and
    nothing of this has formed, and restarts whenever one forms or both
    channels are idle. When the listen timer has reached the listen timeout
    and either both channels are idle or the noise timer has reached the noise
    timeout, the node sends a CAS on its configured channels (COLDSTART_CAS).
    A stuck channel therefore delays the coldstart by the noise timeout at
    most.

Collision resolution
    Cycle 0 starts 48 bit times after the CAS starts, so the node's own CAS and
    any CAS overlapping it have passed. The node then sends startup frames in
    its key slot in cycles 0 and 1. It aborts, stops its schedule and returns
    to LISTEN as soon as it receives a good startup frame from another node,
    a CAS, or a frame with an error flag on either channel (its own frames
    included). A startup frame that caused the abort is kept as the first
    frame of a pair for integration. Two colliding coldstart nodes start their
    cycles almost together, so the one with the lower key slot is heard first
    and wins.

Consistency check
    In each of cycles 2 and 3 the leader, still sending startup frames, must
    receive at least one valid startup frame from another node. It then enters
    NORMAL_ACTIVE at the start of the NIT of cycle 3 and sends its other
    frames from cycle 4. Otherwise it stops its schedule in the NIT of the
    failing cycle and returns to LISTEN.

Integration
    In LISTEN, INTEGRATION_LISTEN and COLLISION_RES the node keeps the first
    good startup frame from another node in a static slot of an even cycle. A
    good startup frame from the same sender, in the same slot, with the next
    cycle count completes a pair, and the node integrates on it as in
    `Macrotick generation`_, using the odd frame's slot ID, cycle count and
    sender action point. It stays in INTEGRATION_CHECK, sending nothing, until
    the NIT of that cycle.

Joining
    A coldstart node with coldstart allowed enters JOIN from INTEGRATION_CHECK.
    It sends startup frames in its key slot in the next two cycles, and in
    each of them must receive at least one valid startup frame from another
    node. It then enters NORMAL_ACTIVE at the start of the NIT of the second
    cycle. Otherwise it stops its schedule and returns to LISTEN.

Non-coldstart integration
    Any other node enters INTEGRATION_CONSISTENCY from INTEGRATION_CHECK. In
    each of the next two cycles it must receive valid startup frames from at
    least two different nodes. It then enters NORMAL_ACTIVE at the start of
    the NIT of the second cycle. Otherwise it stops its schedule and returns
    to INTEGRATION_LISTEN.

A node in STARTUP sends only in its key slot, and only as a coldstart node. A
node that led or joined keeps sending startup frames in NORMAL_ACTIVE. Sync
frames are sent by a sync node in NORMAL_ACTIVE and whenever it sends startup
frames. A startup frame always carries the sync flag, so configure every
coldstart node as a sync node too.

Error handling
--------------

The correction-failed counter counts only in NORMAL_ACTIVE and NORMAL_PASSIVE.
It increases by 1 at every failed correction and returns to 0 at every good
one. It saturates at 15 and is cleared by RUN. As soon as a failed correction
brings it to a limit:

* a node in NORMAL_ACTIVE at the passive limit or above enters NORMAL_PASSIVE,
* a node in NORMAL_ACTIVE or NORMAL_PASSIVE at the halt limit or above enters
  HALT, which takes precedence over the passive limit.

A limit of 0 never acts.

The return from NORMAL_PASSIVE to NORMAL_ACTIVE is not built yet, so a passive
node stays passive until the halt limit or a host command ends it, and
POC_CFG active_return has no effect. As specified, a node in NORMAL_PASSIVE returns to NORMAL_ACTIVE at the
end of an odd cycle once it has seen the configured number of consecutive good
double cycles, counted from its entry into NORMAL_PASSIVE. A double cycle is
good when the corrections of both its cycles were good and, with membership,
the node ended it in the majority clique.

Passive recovery
    A node in NORMAL_PASSIVE that has received no valid frame from another node
    on either channel for a configured number of consecutive cycles stops its
    schedule and returns to the start of startup. A cluster in which one
    disturbed cycle sent every node passive thus restarts once the
    disturbance ends, instead of waiting silently for the halt limit. This
    rule belongs to the return from NORMAL_PASSIVE and has no register field
    yet.

Configuration check
===================

The READY command leaves CONFIG only when all of these hold, with
F the length in bits of a frame of the longest static payload with the vector
(see `Wire format`_):

#. static_slots x static_slot_len + minislots x minislot_len + symbol_window
   + nit_len = cycle_len
#. (static_slot_len - 2 x D) x ut_per_mt >= 8 x F
#. nit_len >= 2 and 2 x offset_limit <= (nit_len - 2) x ut_per_mt
#. static_slots >= 2
#. 1 <= key_slot <= static_slots, when the node is a coldstart or a sync node
#. 3 <= tss_len <= 15
#. D >= 1
#. cycle_len <= 16,000
#. minislot_ap >= D and minislot_len - minislot_ap >= D, when minislots is
   not 0
#. (2 x minislot_len - 2 x D) x ut_per_mt >= 88, when minislots is not 0
#. (static_slot_len - 2 x D) x ut_per_mt >= 8 x (F + shadow_delay), when
   shadow_delay is not 0
#. 8 x shadow_delay >= D x ut_per_mt + 2 x bg_margin, when shadow_delay is
   not 0

Rule 3 follows from `Macrotick generation`_. A negative offset correction
shortens the NIT by at most one microtick in two, so it needs twice its size,
and the 2 macroticks cover the time until the correction is ready. Rule 9 puts
every minislot action point D away from both ends of its minislot, so that all
nodes see the rising edge of a dynamic frame in the same minislot. Rule 10
lets the channel reach idle (11 bits, 88 microticks) between the end of one
dynamic frame and the start of the next, which comes at least two minislots
later. Rules 11 and 12 hold for every static slot, because any of them can
have a shadow. Rule 11 lets a full-length shadow frame started after its
takeover delay end D before the slot end. Rule 12 makes the takeover delay
cover D and twice the guardian margin (MA_CFG bg_margin, microticks), so a
master that lags by the precision is heard before the shadow decides, and the
shadow's guardian window, which opens at the takeover delay less the margin,
never meets the master's frame. The check does not test the other ranges of
`Time hierarchy`_. Outside them the behaviour is not specified.

These rules join the check when their parts are built:

* For passive recovery, the recovery count is at least 1 and the passive limit
  plus the recovery count is less than the halt limit, so recovery comes
  before the halt.
* For the guardian, the window margin is smaller than D and covers the CDC
  latency, the offset correction limit and the residual drift within a cycle.

Dynamic segment
===============

The dynamic segment begins at macrotick N x L of the cycle and holds M
minislots (DYN_CFG minislots) of ML macroticks (minislot_len). Minislot m, for
m from 0 to M - 1, starts at macrotick N x L + m x ML, and its action point is
at macrotick minislot_ap of the minislot. Senders arbitrate by slot ID: the
slot ID counts up on every channel as the minislots pass, and a node sends in
a dynamic slot only when it holds a pending buffer for that ID.

Slot counting
-------------

Each channel has its own dynamic slot count. Slot N + 1 begins with minislot 0,
and every slot begins at the start of a minislot.

#. Activity begins in a slot at the first filtered 0 on the channel after the
   slot began.
#. A slot without activity in its first minislot ends at the end of that
   minislot, so an empty slot lasts one minislot.
#. Otherwise the activity ends at the end of the first frame that starts in
   the slot, at its end sequence or at the error that ends it. Activity that
   starts no frame (noise or a symbol) ends when the channel is next idle.
#. A slot with activity ends at the end of the minislot after the one in which
   its activity ended, as the node saw it. The next slot, with the next ID,
   begins there.
#. After slot 2,047 has ended, the channel has no slot for the rest of the
   segment. The remaining minislots pass unused.

The closing 0 of a dynamic frame is stretched to the sender's next minislot
action point (see `Transmit timing`_), so its rising edge lies at least D from
either end of a minislot (rule 9 of `Configuration check`_), and every node
ends the slot at the same minislot end. The node's own frames count through its
receiver like any other.

Transmission
------------

At the start of static slot N, media access asks for slot N + 1 on both
channels. At the start of every dynamic slot on a channel it asks for the next
slot ID on that channel, up to 2,047. When both channels begin slots with the
same ID on the same clock, one request covers both. A request that covers one
channel takes a lock for that channel only.

A node starts a frame on channel c at the action point of the first minislot
of dynamic slot s when all of these hold:

#. the lowest-numbered enabled transmit buffer that matches s, the cycle count
   and channel c (see *Stanger-TTCC interface*, section Matching) is pending
   at that action point,
#. the node is in NORMAL_ACTIVE,
#. the channel has had no activity since slot s began,
#. the channel is not muted (see below),
#. the match answer arrived before the action point, otherwise the
   transmit-lock-late flag is set as in `Media access`_,
#. the frame passes the latest-transmit check.

A buffer that is not pending sends nothing, because the dynamic segment has no
null frames. A dynamic frame carries the sync, startup and membership flags as
0, the buffer's length and the node ID. Its buffer loses the pending bit when
the frame ends, one bit after the rising edge of its end sequence, whatever
its continuous bit. A buffer that serves both channels is therefore sent on
both when both channels reach its slot in step. When they are out of step, the
later channel sends it only if its action point comes no later than the
minislot action point at which the earlier channel's frame rose.

The latest-transmit check makes sure that the slot, including the stretched
end and the minislot after it, ends before the dynamic segment ends. For a
payload of P words, the frame up to the end of the first bit of its closing 0
has

    B = tss_len + 3 + 10 x (11 + 2P)

bits. A frame whose slot begins with minislot m passes when

    8 x B + R + 1 <= (M - m - 2) x ML x ut_per_mt

where R is SYNC_LIMITS rate_limit, with values above 32,767 taken as 32,767.
The term R + 1 covers macroticks shortened by the rate correction and the
rounding of the macrotick grid. A frame that fails the check is not sent. The
buffer stays pending for a later cycle, and the deferred flag of the channel
and the buffer number are set in DYN_STATUS.

Muting
------

A channel is muted for the rest of the dynamic segment when activity on it in
a dynamic slot does not end as a frame with a correct header CRC, without a
coding or length error, whose slot ID equals the channel's slot count. A muted
channel sends nothing more until the segment ends, and its muted flag is set in
DYN_STATUS. Receiving goes on. A noise burst on one receiver thus cannot
make the node send in a slot that the others count differently. A frame CRC
error alone does not mute, since the frame still ended on its edge.

Reception
---------

Frame processing applies `Frame validity`_ to every dynamic slot of a channel,
with that channel's slot boundaries and slot count. The slot results go to the
message handler, which commits them to receive buffers or the FIFO as for
static slots.

Shadow takeover
===============

A shadow buffer backs up a master's static slot: a transmit buffer with the
shadow bit set (see *Stanger-TTCC interface*, section Buffer words) for a
static slot that another node owns. The shadow stays silent while the master
sends, and sends its own frame in the slot when the master is silent, which
is the master/shadow rollover of *A Comparison of Bus Architectures for
Safety-Critical Embedded Systems*, section 2.6 (Services).

When the lowest matching transmit buffer of a static slot on a channel is a
shadow, the node does not start at the action point. It waits 8 x shadow_delay
microticks (MA_CFG, bit times) from the action-point microtick. If the channel
has had no filtered 0 since the slot start, and the node is in NORMAL_ACTIVE,
it then starts the frame, with txen_n_o falling exactly one clk_i cycle after
that microtick. Otherwise it sends nothing in the slot and releases the lock at
the slot end.

A shadow frame is a data frame when the buffer is pending and a null frame of
its length otherwise, like any static frame. It never carries the sync or
startup flag, in the key slot neither. The pending bit follows the static rule
of `Media access`_. With a shadow_delay of 0, shadow buffers never send.

Rules 11 and 12 of `Configuration check`_ size the slot and the delay. A
receiver treats a shadow frame like any other: it is valid when it starts
after the slot start and ends before the slot end.

Symbol window
=============

The symbol window follows the dynamic segment. Its action point is D
macroticks after its start.

The host requests a media test symbol (MTS) for channel A or B through
MTS_CTRL. In NORMAL_ACTIVE the node sends an MTS, 30 bits of 0 like a CAS, on
every channel with a request, starting at the symbol window's action point,
when the window is long enough:

    (symbol_window - 2 x D) x ut_per_mt >= 240

A request is cleared when its MTS starts. In a window that is too short, or of
length 0, requests stay pending until the node leaves NORMAL_ACTIVE, which
drops them.

On reception, a low phase of the CAS and MTS class (see `Syntax`_) that the
decoder reports while the schedule runs in the symbol window sets the
channel's received-MTS flag in MTS_CTRL. A CAS, MTS or WUS in a static or
dynamic slot is a syntax error in that slot's status on the channel. In the
NIT, symbols have no effect on frame processing.

Membership and clique avoidance
===============================

Membership is not built yet. Frames carry the membership flag as 0 and no
vector, no node goes passive for a minority clique, and the rules below are
specified for when it is built. They follow *A Comparison of Bus Architectures
for Safety-Critical Embedded Systems*, section 2.6 (Services).

During cycle c a node accumulates R(c), the set of node IDs from which it
received at least one valid static frame on either channel, null frames
included. Its own bit is set when its own frame was read back valid. A node
sets the membership flag and carries R(c - 1) only from its second full cycle
in normal operation, so a vector is never a partial view.

Resolution uses only the vectors received in cycle c. For each node i the
vectors from senders other than i vote, and M(c) holds i when more of them hold
i than lack it. A tie leaves i out, and with no vector M(c) is empty. Nobody
votes on itself. M is updated at the end of the cycle, at once for the host.

Clique avoidance counts reception. At the end of every cycle a node in
NORMAL_ACTIVE counts as accepted itself and each member of M(c - 1) from which
it received a valid frame in cycle c, and as rejected each other member of
M(c - 1). If accepted is not greater than rejected, the node is in a minority
clique and enters NORMAL_PASSIVE.

Bus guardian
============

The guardian is not built yet, and bgen_n_o is held low. The rules below are
specified for when it is. The guardian runs on bg_clk_i with its own copy of
the schedule, configured by the host through its own registers, which lock
when the host arms it. Only a guardian reset unlocks them.

Windows
-------

A window for a permitted static slot is open from D minus the margin after the
slot start to D minus the margin before the slot end. Dynamic segment and
symbol window permissions open those segments whole. bgen_n_o of a channel is
low only inside an open window for that channel, and never before the guardian
is armed and synchronized, except for the startup window below.

Before its first cycle start the guardian opens one window, long enough for a
CAS or a wakeup pattern (480 bits), only after its own monitor of rxd_i has
seen both channels idle for its listen timeout, and only once per idle period.
Traffic keeps the channels busy, so a faulty engine cannot use this window to
disturb it.

Synchronization
---------------

The guardian decodes frames on both channels itself, on bg_clk_i. Each frame
with a correct header CRC in a static slot gives an estimate of the cycle
start: its first byte-start falling edge, less (slot ID - 1) x L + D
macroticks and (tss_len + 3) bits.

#. A synchronized guardian accepts a cycle start from the engine only when it
   lies within the tolerance of its own predicted cycle start and, when the
   guardian decoded a frame in the cycle before, within the tolerance of the
   estimate from the last such frame. A cycle start outside either is counted
   as a violation and ignored.
#. An unsynchronized guardian accepts a cycle start only when it agrees with
   the estimate from a frame decoded within the last cycle length. It accepts
   a cycle start without this check only after its own monitor has seen both
   channels idle for its listen timeout, once per idle period, which is the
   case of a coldstart.
#. The guardian measures each accepted cycle in its own ticks, checks it
   against the nominal length within a configured ppm bound, and drives its
   macrotick from a DDA at the measured rate. Until it has measured a cycle it
   runs at the nominal rate.
#. Missing cycle starts for a cycle length plus the tolerance drop the
   guardian to unsynchronized.

A faulty engine that withholds or shifts its cycle start therefore cannot move
the windows onto other nodes' slots, because the bus itself contradicts it.

Stuck and babbling channels
---------------------------

The guardian flags a channel stuck when rxd_i has been low for longer than
the stuck limit. It flags a channel babbling when the engine has held
txen_n_o low for longer than the longest frame, and then keeps that channel
blocked until the host clears the flag.
