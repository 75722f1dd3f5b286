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
bits of 1 with txen_n_o high. A CAS or wakeup pattern starts on the clk_i
cycle after its request, which can fall inside a microtick, and its bits end
on the microtick grid. At 5 and 2.5 Mbit/s its first bit can therefore be
short by up to one microtick less one clk_i cycle.

A dynamic frame keeps txd_o at 0 after the first bit of its frame end until
the first minislot action point at or after the end of that bit. txd_o rises
exactly one clk_i cycle after that action-point microtick, the closing 1 lasts
one bit, and txen_n_o then rises.

When the node enters HALT while a dynamic frame is on the line, the closing 0
of that frame ends at the first microtick at or after the end of its first bit
that is either a minislot action point or later than the first clk_i cycle in
HALT. txd_o rises exactly one clk_i cycle after that microtick, and the
closing 1 and txen_n_o follow as above, so the frame never ends later than it
would have with the schedule running.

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
give one, the smaller signed value is used. A sync node adds its own reading
of 0 when it starts a frame with the sync flag at the action point of its key
slot. The flag is set when the frame is prepared (see `Media access`_), so a
key slot frame without it, or one that is not started, gives no own reading.
A sync frame in the last static slot still counts in its own cycle. A cluster has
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
   stops, also when the node integrates again in the next clk_i cycle. The
   release of a sent frame follows one clk_i cycle after the event. A frame
   that was never started is first withdrawn from the encoder, and its lock is
   released one clk_i cycle later, once the encoder has no payload fetch in
   flight and sends nothing. A static
   buffer without the continuous bit loses its pending bit when its frame has
   been sent, and a dynamic buffer always does.

The membership flag of a static frame and its vector are set as given in
`Sending the vector`_. The flag is taken when the frame is prepared, so the
frames of a cycle carry the flag from slot 1 on. Dynamic frames always carry
the membership flag as 0 and no vector.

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
WAKEUP           READY, when the wakeup channel   WAKEUP, see `Wakeup`_, then READY
                 is enabled in LINE_CFG channels
RUN              READY                            STARTUP, with the correction-failed counter
                                                  cleared
ALLOW_COLDSTART  READY, STARTUP                   Coldstart is allowed from now on
HALT             STARTUP, NORMAL_ACTIVE,          HALT at the end of the cycle, at once when the
                 NORMAL_PASSIVE                   schedule is not running
FREEZE           every state but CONFIG           HALT at once
================ ================================ ==================================================

In HALT the schedule stops and the node starts nothing. Coldstart allowed is
cleared when the node enters CONFIG or HALT.

======================= ============================================================
State                   The node
======================= ============================================================
CONFIG                  accepts configuration writes and does nothing on the line
READY                   holds a checked configuration and waits for a command
WAKEUP                  listens, then sends the wakeup pattern on one channel
STARTUP                 starts or joins the cluster, see `Startup`_
NORMAL_ACTIVE           sends its frames and synchronizes
NORMAL_PASSIVE          receives and synchronizes, but sends nothing
HALT                    has stopped
======================= ============================================================

Wakeup
------

WAKEUP wakes one channel, the wakeup channel (POC_CFG wakeup_ch). The node
first listens on that channel and sends the wakeup pattern only when the
channel is quiet, so it never disturbs a running cluster or another node that
is already waking the channel.

#. The listen starts on the clock after the command and ends at the
   listen_timeout-th nominal macrotick after it (STARTUP_CFG), so it lasts
   listen_timeout macroticks less at most one. A listen timeout of 0 ends it
   on its first clock.
#. If the wakeup channel is active on any clock of the listen, the node sends
   nothing and WAKEUP ends at once with the outcome "aborted by traffic". A
   frame, a symbol, another node's wakeup pattern, noise and a stuck channel
   all abort it, and so does traffic that ended less than 11 bit times before
   the command, because the channel is not idle yet.
#. Otherwise the pattern starts on the clock after the listen and is sent on
   the wakeup channel alone (see `Transmit timing`_). It lasts 480 bit times,
   two low phases of 60 bits, each followed by a high phase of 180 bits in
   which the node does not drive the channel.
#. In each high phase the node watches the channel. It must be idle again 32
   bit times after the end of the node's own low phase, and stay idle until
   the node's next low phase starts or the pattern ends. Otherwise another
   node is sending its own pattern at a different time. The node has then
   detected a collision, drives nothing more for the rest of the pattern time,
   and so leaves out its second WUS when the collision is found in the first
   high phase.
#. WAKEUP ends 480 bit times after the pattern started, with the outcome
   "sent" or "collision", and the node returns to READY.

The echo of the node's own low phase must therefore reach its decoder within
about 20 bit times. Patterns that start within a few bit times of each other
merge on the wire into one pattern that wakes the cluster as well, and are
not reported as a collision.

=================== ====== ===================================================
Outcome             Result Duration of WAKEUP
=================== ====== ===================================================
Sent                1      Listen, then 480 bit times
Aborted by traffic  2      Until the first active clock of the listen
Collision           3      Listen, then 480 bit times
=================== ====== ===================================================

The outcome is written to WAKEUP_STATUS result and raises the wakeup_done
interrupt on the clock on which the node returns to READY. FREEZE in WAKEUP
enters HALT at once, drives nothing more of the pattern and reports no
outcome. The encoder stops the pattern at once, but the node still counts out
the pattern time, so a new WAKEUP is refused until 480 bit times after that
pattern started.

In every state the node flags each WUS that the decoder of a channel detects
(see `Syntax`_) as a received wakeup pattern on that channel, in WAKEUP_STATUS
and with the wakeup_rx interrupt. A pattern of two WUS thus flags twice. No
WUS on the wakeup channel is flagged from the start of the node's own pattern
until its 480 bit times have passed. A WUS during the listen is flagged and
aborts the wakeup as traffic.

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
    Cycle 0 starts 48 bit times after the clk_i edge at which txen_n_o falls
    for the CAS, at most 2 clk_i cycles later and, at 2.5 Mbit/s only, at most
    1 clk_i cycle earlier. The node's own CAS and any CAS overlapping it have
    then passed. The node then sends startup frames in
    its key slot in cycles 0 and 1. It aborts, stops its schedule and returns
    to LISTEN as soon as it receives a good startup frame from another node,
    a CAS, or a frame with an error flag on either channel (its own frames
    included). A startup frame that caused the abort is kept as the first
    frame of a pair for integration. Two colliding coldstart nodes start their
    cycles almost together, so the one with the lower key slot is heard first
    and wins.

Consistency check
    In each of cycles 2 and 3 the leader, still sending startup frames, must
    receive at least one valid startup frame from another node, and its
    schedule must fit (see Schedule fit below). It then enters NORMAL_ACTIVE at
    the start of the NIT of cycle 3 and sends its other frames from cycle 4.
    Otherwise it stops its schedule in the NIT of the failing cycle and
    returns to LISTEN.

Integration
    In LISTEN, INTEGRATION_LISTEN and COLLISION_RES the node keeps the first
    good startup frame from another node in a static slot (slot ID 1 to N) of
    an even cycle. A frame counts by the state in which the node judges it
    (see Candidate drop below), also when it began before RUN. A good startup
    frame from the same sender, in the same slot, with the next cycle count
    completes a pair when it lies on the kept
    frame's schedule by the timed test of the candidate drop below, and the node
    integrates on it as in `Macrotick generation`_, using the odd frame's
    slot ID, cycle count and sender action point. It stays in
    INTEGRATION_CHECK, sending nothing, until the NIT of that cycle. A kept
    frame is dropped when its pair has not come within cycle_len +
    static_slot_len + floor(cycle_len / 256) nominal macroticks, so that the
    frame of a leader lost in cycle 0 does not block the pair of the next
    leader, whose cycles also start at 0. The last term lets the tolerance of
    a late pair end before the kept frame is dropped.

Candidate drop
    A kept frame of slot s and cycle count c is also dropped by a good startup
    frame from another node (on either channel, fitting the local schedule or
    not) that does not lie on the kept frame's schedule. A frame of slot s'
    and cycle count c' lies on that schedule when all of these hold:

    * c' is c and s' is s or later, or c' is c + 1 and s' is s or earlier,
    * s' is a static slot (1 to N),
    * its timing error e, defined below, lies in -h <= e < h.

    The tolerance h is half a static slot, static_slot_len x ut_per_mt / 2
    microticks, for c' = c. For c' = c + 1 it is half a static slot plus the
    drift allowance min(floor(cycle_len x ut_per_mt / 256), h - 1)
    microticks, which is 3,906 ppm of the cycle, but at most one microtick
    less than half a slot. An odd frame from the kept sender in slot s that
    is not on time is thus no pair, and it drops the kept frame like any
    other frame that misses the schedule.

    The kept frame defines a schedule at the nominal rate. Its slot s begins
    D macroticks before its sender action point, slots follow every
    static_slot_len macroticks, and cycle c + 1 begins cycle_len macroticks
    after the start of cycle c. Both frames are placed by their sender action
    points (frame_ap in `Time stamp`_), the same point that integration uses.
    With A the action point of the kept frame and B that of the other frame,

        e = B - A - ((c' - c) x cycle_len + (s' - s) x static_slot_len) x ut_per_mt

    in microticks, with c' - c taken as 0 or 1. The other frame thus counts
    as sent in slot s' of cycle c' when its action point lies within half a
    static slot of the action point of that slot in the kept schedule. An
    even startup frame that arrives after the drop, or is the one that caused
    it, is kept in its place.

    The action point is used because every sender places it at the same
    offset in its slot, whatever its TSS length, channel or payload length,
    and the delay compensation removes the line delays. The frame end would
    vary with the length of the frame. Half a slot is the widest tolerance
    that still gives every moment exactly one slot of the kept schedule. A
    good frame misses the kept schedule by the precision, the offset
    correction of at most one NIT, and the drift of the receiving node, which
    is not synchronized yet, against the cluster since the kept frame. For
    oscillators within 1,500 ppm the drift is up to 3,000 ppm of that time.
    Over the static segment this is small, but over a whole cycle it exceeds
    half of a short static slot in long cycles (48 us in 16 ms cycles), which
    would drop the pair of a good leader. The drift allowance of the next
    cycle covers these 3,000 ppm. Rule 14 of `Configuration check`_ keeps the
    sum of the precision, the offset correction limit and the drift over the
    static segment (3,000 ppm of static_slots x static_slot_len) below half a
    static slot, and rule 16 keeps the sum with the drift over a whole cycle
    below the tolerance of the next cycle.

    A frame out of phase by one whole slot misses the kept schedule by twice
    half a slot. The drift allowance would reach half a static slot from
    cycle_len >= 128 x static_slot_len, and the window of the next cycle would
    then reach the action points of the neighbouring slots. The allowance
    therefore stops one microtick short of half a slot, so that a pair
    shifted by exactly one slot is always dropped. A pair shifted by one slot
    whose sender also drifts toward the kept schedule can still pass in such
    long cycles, and the schedule fit then catches a node that integrated on
    it, a coldstart node in JOIN after its first startup frame.

    The node judges each frame two clk_i cycles after its frame event, in the
    order of the frame events, so a drop, the keeping of the frame that caused
    it and a pair take effect in the order of the frames. The listen timeout
    does not end while a frame is being judged.

Joining
    A coldstart node with coldstart allowed enters JOIN from INTEGRATION_CHECK.
    It sends startup frames in its key slot in the next two cycles, and in
    each of them must receive at least one valid startup frame from another
    node, and its schedule must fit. It then enters NORMAL_ACTIVE at the
    start of the NIT of the second cycle. Otherwise it stops its schedule and
    returns to LISTEN.

Non-coldstart integration
    Any other node enters INTEGRATION_CONSISTENCY from INTEGRATION_CHECK. In
    each of the next three cycles it must receive valid startup frames from at
    least two different nodes, and its schedule must fit. Every node from
    which it receives a valid startup frame in the first of these cycles
    joins its steady set, and in the second and third cycles at least two of
    the different senders of valid startup frames must be members of that
    set. It then enters NORMAL_ACTIVE at the start of the NIT of the third
    cycle. Otherwise it stops its schedule in the NIT of the failing cycle
    and returns to INTEGRATION_LISTEN.

    The set is recorded in full, one bit per node ID. A node whose first
    cycle shows the senders 1, 2 and 3 passes a later cycle that shows 1 and
    3, and fails one that shows 3 and 4, even though it still sees two
    senders there. A set rather than a fixed pair of senders lets the node
    lose any one sender of its first cycle and still pass. When the leader
    crashes during the first check cycle of a non-coldstart node, that node
    still finds the joined coldstart nodes in its set and does not have to
    integrate again.

Schedule fit
    In CONSISTENCY_CHECK, JOIN and INTEGRATION_CONSISTENCY the node counts,
    in every cycle, two kinds of static slot. A fitting slot is one in which
    it received a valid startup frame from another node. A misfit slot is one
    in which, during the static segment, it received a frame from another
    node (a sender node ID other than its own) with correct CRCs and no
    coding or length error that is not valid for the slot, because its slot
    ID or cycle count differs from the local ones or it broke a slot
    boundary. A slot can count as both. The schedule fits in a cycle when the
    misfit slots are no more than the fitting slots, counted up to the start
    of the NIT. A node that has integrated on a schedule that the rest of the
    cluster does not run thus finds more frames against it than for it.

A node in STARTUP sends only in its key slot, and only as a coldstart node. A
node that led or joined keeps sending startup frames in NORMAL_ACTIVE. Sync
frames are sent by a sync node in NORMAL_ACTIVE and whenever it sends startup
frames. A startup frame always carries the sync flag, so configure every
coldstart node as a sync node too.

The candidate drop, the schedule fit, the third check cycle and the steady
set of other nodes are there for a faulty coldstart node. The model check
(see *Stanger-TTCC verification*, section Model checking) found the cases in
which one such node split the cluster without them. In the first, the faulty
node aborts the leader and then gives it an even and odd pair of startup frames with shifted cycle
counts. The leader integrates on them and passes JOIN on the faulty node's
frames alone, one cycle count behind the nodes that had integrated on it.
With the schedule fit, the startup frames of those nodes arrive in the
leader's slots with the wrong cycle count and outnumber the faulty node's
frames, so the leader fails JOIN and integrates again. In the second case,
the faulty node gives a non-coldstart node its second sender in both check
cycles while the coldstart nodes fail theirs, so that this node enters
NORMAL_ACTIVE alone and the coldstart nodes later start a second cluster
around it. The third check cycle comes after every coldstart node that
integrated with it has passed or failed its own check. A faulty node can
be only one of its two senders, so the node then needs a coldstart node
that runs the same schedule in normal operation.

A cycle with an equal number of fitting and misfit slots passes, because a
faulty node can place one misfit frame in any cycle of a correct leader or
joiner, which would otherwise fail a good startup. The schedule fit alone
still lets a leader that the faulty node aborted integrate on the faulty
node's pair and send one startup frame in JOIN, one cycle count behind the
nodes already in NORMAL_ACTIVE, before the fit fails it. The candidate drop
removes that case, because the startup frames of the running cluster arrive
between the faulty node's two frames and contradict them.

Slot IDs and cycle counts alone do not contradict a faulty node whose
schedule runs out of phase with the leader's by whole slots with the same
cycle counts, so the candidate drop also compares the times of the frames.
The pair is timed too, because a faulty node that sends the odd frame one
slot early would otherwise shift the integrating node by a slot (finding 10
of the model check). A faulty node can also give a non-coldstart node its second sender in each
of its three check cycles with a different good coldstart node each time,
while each of these fails its own check. The steady set removes this case,
because the faulty node can then be only one of the two members of the set
that each later cycle must show, and a good coldstart node that was not in
the first cycle does not count. These two cases are findings 6 and 7 of the
model check. With these rules the model check passes (see *Stanger-TTCC
verification*, section Model checking), within its limits: it moves one
static slot per step, lets the faulty node send at most five times, and so
cannot show a pair shifted by less than a slot or a faulty node that keeps
sending. In a cold start it lets the faulty node send at most one vector,
and it proves that every correct node reaches normal operation only in the
runs in which the faulty node sends no vector and at most four times.
Without the bound on its transmissions the model check finds a split into
two cycle counts (finding 16), in which the faulty node sends in two windows
of one cycle and with cycle counts that are not its guardian's. The guardian
rules below allow neither, so these startup rules rely on the guardian
against that case.

The startup rules alone do not bound how long a faulty coldstart node that
keeps sending delays an aborted leader. Each of its startup frames out of
phase drops the frame that the leader keeps, so the leader integrates only
once the faulty node falls silent. A bound can come only from the faulty
node's own guardian (see `Bus guardian`_). While the running cluster keeps
the bus busy, an unsynchronized guardian grants no startup window, and
without an accepted cycle start it opens no slot window, so none of those
frames reaches the bus. A faulty engine that gets a provisional start sends
in its key slot for at most four cycles, and then only after the bus has
been idle for the listen timeout, once per idle period, or for twice the
listen timeout after its guardian blocked. A faulty engine whose guardian
is synchronized to the running cluster can still send startup frames in its
own slot and on time but with another cycle count or slot ID. Its guardian
cuts such a frame after the header (see `Bus evidence`_), so it is never a
good frame and drops no kept frame. The frames that do reach the bus carry
the slot ID and cycle count of the running cluster's schedule and start inside
the node's window, so they lie on that schedule and drop no frame that the
aborted leader keeps from it.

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

Return to active
    A node in NORMAL_PASSIVE returns to NORMAL_ACTIVE after active_return
    (POC_CFG) consecutive good double cycles. A double cycle is an even cycle
    and the odd cycle after it. It is good when the node was in
    NORMAL_PASSIVE from the start of its even cycle, the clock corrections of
    both cycles were good, and the clique test found the node in the majority
    at both of its cycle ends (see `Clique avoidance`_). The count starts at 0
    on every entry into NORMAL_PASSIVE and falls back to 0 after a double
    cycle that is not good. The node returns at the cycle end of the odd
    cycle that completes the count, and it sends again from the next cycle. A node that sent startup frames when it went passive sends
    them again. An active_return of 0 never acts.

    Note that the frames of slot 1 of the next cycle are prepared in the NIT
    before the return. They are sent, but a frame of a key slot 1 then carries
    neither the sync nor the startup flag, and the null frame of a key slot 1
    is left out for that one cycle.

Passive recovery
    A node in NORMAL_PASSIVE counts the consecutive cycle ends of cycles in
    which it received no valid static frame from another node (a sender node
    ID other than its own) on either channel, counted as for R(c) in
    `Reception set`_. When the count reaches recovery (POC_CFG), the node
    stops its schedule and returns to the start of startup as on RUN, to
    LISTEN or INTEGRATION_LISTEN, with the correction-failed counter cleared.
    The count starts at 0 on every entry into NORMAL_PASSIVE. A recovery of 0
    turns passive recovery off. When recovery and the return to active fall on the same cycle
    end, recovery wins. A cluster in which one disturbed cycle sent every node
    passive thus restarts once the disturbance ends, instead of waiting
    silently for the halt limit.

Active recovery
    A node in NORMAL_ACTIVE counts the same silent cycle ends. When the count
    reaches recovery, the node returns to the start of startup exactly as in
    passive recovery, and this takes precedence over the clique test of the
    same cycle end. The count starts at 0 on every entry into NORMAL_ACTIVE.

    A node that stops hearing the others is usually sent passive by the
    clique test at its first silent cycle end, because M(c - 1) or W(c - 1)
    holds a node that is no longer heard (see `Clique avoidance`_). Passive
    recovery then restarts it, and its count starts at that cycle end. For
    example, a plain node whose first sending cycle still held the vectors of
    both coldstart nodes before they crashed goes passive at the end of the
    next cycle, and with a recovery of 3 it restarts at the end of the third
    cycle after that. With a recovery of 0 such a node stays in
    NORMAL_PASSIVE, where it sends nothing, until the return to active, the
    halt limit or a host command moves it.

    The clique test never stops a node active alone, whose M(c - 1) is empty
    and whose V(c - 1) holds at most one other node, such as a plain node that
    became active while the coldstart nodes crashed, before it received
    their vectors. With passive and halt limits of 0 it would keep sending,
    as would a sync node that is not a coldstart node, whose own sync reading
    keeps its corrections good. Its frames restart the listen timeout of
    every coldstart node, so no cluster could form again. With a recovery of
    0 active recovery therefore acts at the second consecutive silent cycle
    end in a node that sends no startup frames. Only a node active alone
    gets that far. A node that sends startup frames keeps its schedule with a
    recovery of 0, because the other nodes can integrate on them (in a
    two-node cluster whose partner restarts, for example). A coldstart node
    sends startup frames in normal operation only when it reached it through
    COLDSTART_CAS or JOIN. One that integrated before ALLOW_COLDSTART passes
    INTEGRATION_CONSISTENCY like any other node and sends none, so the bound
    applies to it.

A node that hears no other node has no sync reading, so each of its
corrections fails. If it entered NORMAL_PASSIVE at the passive limit, it
restarts at the cycle end of its recovery-th silent cycle, after passive_limit
+ recovery - 1 failed corrections. Rule 13 of `Configuration check`_ keeps this
below the halt limit.

Configuration check
===================

The READY command leaves CONFIG only when all of these hold, with
F the length in bits of a frame of the longest static payload with the vector
(see `Wire format`_):

#. static_slots x static_slot_len + minislots x minislot_len + symbol_window
   + nit_len = cycle_len
#. (static_slot_len - 2 x D) x ut_per_mt >= 8 x F
#. nit_len >= 2 and 2 x offset_limit x cycle_len <= (nit_len - 2) x (cycle_len
   x ut_per_mt - rate_limit)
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
#. passive_limit + recovery < halt_limit, when both recovery and halt_limit
   are not 0
#. 1,000 x ((static_slot_len - 2 x D) x ut_per_mt - 2 x offset_limit) > 6 x
   static_slots x static_slot_len x ut_per_mt
#. (static_slot_len - D) x ut_per_mt >= 8 x (F + 11)
#. 1,000 x ((static_slot_len - D) x ut_per_mt - offset_limit - 1) > 3 x
   cycle_len x ut_per_mt
#. the message RAM initialization after the last reset of rst_n_i has ended
   (*Stanger-TTCC interface*, section Initialization)

Rule 3 follows from `Macrotick generation`_. A negative offset correction
shortens the NIT by at most one microtick in two, so it needs twice its size,
and the 2 macroticks cover the time until the correction is ready. A rate
correction of -rate_limit shortens every macrotick of the cycle, and the last
nit_len - 2 macroticks of such a cycle last floor((nit_len - 2) x (cycle_len x
ut_per_mt - rate_limit) / cycle_len) microticks. The rule requires exactly
that these hold twice the offset limit. Rule 9 puts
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
never meets the master's frame. Rule 13 makes passive recovery come before the
halt (see `Error handling`_). A recovery of 0 turns passive recovery off, and
a halt limit of 0 never halts, so neither needs the rule.

Rule 14 makes the timed drop of an integration candidate sound (see
`Startup`_): the precision, the offset correction limit and the drift over the
static segment together stay below half a static slot. The check takes D for
the precision, because D = Q + d + 1 bounds Q, and 3,000 ppm (two oscillators
within 1,500 ppm) of the static segment for the drift, so the rule reads
D x ut_per_mt + offset_limit + 0.003 x static_slots x static_slot_len x
ut_per_mt < static_slot_len x ut_per_mt / 2, scaled by 2,000.

Rule 15 keeps 11 bits of channel idle between the frames of two adjacent
static slots at every receiver. Those frames are at least 2D - Q - d apart,
which is D + 1 macroticks when D = Q + d + 1. The rule leaves the extra
macrotick to the sampling across clock domains and asks that the frame and the
idle fit between the action point and the slot end. Rule 2 implies it when D
x ut_per_mt is at least 88 microticks, that is from D of 2, 3 and 5 MT at 10,
5 and 2.5 Mbit/s. A smaller D needs a longer slot than rule 2 gives.

Rule 16 does what rule 14 does for the pair of a startup frame and its odd
partner in the next cycle. The receiver is not synchronized yet, so it drifts by up to
3,000 ppm of the whole cycle against the sender, and the window of the next
cycle ends one microtick short of a whole slot from the action point when the
cycle is 128 static slots long or more (see `Startup`_). The rule reads D x
ut_per_mt + offset_limit + 0.003 x cycle_len x ut_per_mt < static_slot_len x
ut_per_mt - 1, scaled by 1,000. Below 128 slots it follows from rule 14. A
16 ms cycle at 10 Mbit/s with D of 2 MT needs static slots of about 51 MT.

The check does not test the other ranges of `Time hierarchy`_. Outside them
the behaviour is not specified.

These rules join the check when their parts are built:

* For the guardian, the margin and tolerance rules of `Bus guardian`_
  (section Configuration), which need the cluster's precision and oscillator
  spread and so stay with you.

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
the slot end. A takeover microtick that falls on the slot end, or on the clock
in which the schedule stops, starts nothing.

A shadow frame is a data frame when the buffer is pending and a null frame of
its length otherwise, like any static frame. It never carries the sync or
startup flag, in the key slot neither. The pending bit follows the static rule
of `Media access`_. With a shadow_delay of 0, shadow buffers never send.

Rules 11 and 12 of `Configuration check`_ size the slot and the delay. A
receiver treats a shadow frame like any other: it is valid when it starts
after the slot start and ends before the slot end.

Note that clique avoidance keeps the other nodes in normal operation while a
master is silent only when at least three correct nodes remain (see
`Resolution`_). In a cluster of three, M(c) holds only the silent master at
the end of the first cycle in which it is silent, and at the end of the
second cycle the two remaining nodes find themselves in a minority and go
passive.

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
The guardian opens a
shadow's window only at the action point plus the takeover delay minus its
margin, and only while its own monitor has seen the channel idle since the
slot start (see `Windows`_), so a faulty shadow cannot overwrite a healthy
master.

Membership and clique avoidance
===============================

Every node keeps a membership vector M, the set of nodes that the cluster
agrees took part in a cycle, and uses it to find out whether it has been cut
off together with a minority of the cluster. The rules follow *A Comparison of
Bus Architectures for Safety-Critical Embedded Systems*, section 2.6
(Services). Bit i of a vector stands for node ID i.

Reception set
-------------

During cycle c a node accumulates R(c), the set of sender node IDs (header
bits 11:6) of the valid frames it received in the static slots of cycle c on
either channel. A frame counts when it is the valid frame of its slot as
described in `Frame validity`_, so its slot ID and cycle count match the local
ones, and when its sender node ID may send in that slot. Null frames count.
The node's own frame counts when it is read back valid, which sets the node's
own bit. Frames in the dynamic segment, the symbol window and the NIT never
count.

The header carries the sender node ID, but a faulty node can put any ID in
it. Each node therefore holds a configured table of the membership slot of
every node ID (MEMBER_SLOT, see *Stanger-TTCC interface*). A frame with a
checked ID counts for R(c), for the votes and for the clique test only in
the static slot that the table gives that ID, and a checked ID with slot 0
never counts. A faulty node can then set or clear no bit but its own, and
its guardian keeps it in its own slots. An unchecked ID counts in every
static slot, which is the reset value, so you must write the table in
CONFIG, with every node of the cluster in its slot and every other ID checked
with slot 0, for the membership rules below to hold against a faulty node.
A node that sends in several static slots counts for membership only in the
one its entry gives. The table is keyed on the node ID rather than on the
slot because 64 node IDs need 64 entries, while the slot numbers go to 1,023.

Cycle end
---------

The membership cycle end of cycle c is 32 clk_i cycles after its NIT starts.
A valid static frame ends before its slot ends, so every frame of the static
segment counts in its own cycle, the last static slot included, even when the
NIT follows the static segment directly. The clock corrections of the cycle are
also known by then, and the NIT lasts at least 2 macroticks. At the cycle end,
on one clock:

#. M(c) is resolved from the votes of cycle c and shown to the host.
#. The clique test of cycle c runs (see `Clique avoidance`_).
#. R(c) is kept as the vector that the node sends in cycle c + 1.
#. The set of senders that voted in cycle c is kept as V(c) for the clique
   test of cycle c + 1.
#. R and the votes start empty for cycle c + 1.

The new M and the interrupts reach the host registers within a few clk_i
cycles of the cycle end, long before the next one. A state change that the cycle end causes (a minority, the return
to active or passive recovery) shows in POC_STATUS two clk_i cycles after it.

A cycle end happens only while the schedule runs. A cycle that the node did
not run from its start is partial. This is the cycle in which it integrated.
The cycle end of a partial cycle sets M(c) empty and runs no clique test. When
the schedule stops (passive recovery, an aborted startup, HALT or FREEZE), R,
the votes, V, M and the vector to send are cleared, and so is the count of full
cycles below. The node starts again as after reset.

Sending the vector
------------------

A full cycle in normal operation is a cycle that begins while the node is in
NORMAL_ACTIVE or NORMAL_PASSIVE. From the second full cycle in normal operation
on, every static frame that the node sends carries the membership flag and the
8-byte vector R(c - 1). Dynamic frames never carry them. Frames sent earlier, startup frames included, carry the flag
as 0 and no vector. For example, a leader enters NORMAL_ACTIVE in the NIT of
cycle 3. Cycle 4 is its first full cycle in normal operation, and from cycle 5
on its frames carry R(c - 1), the first of them R(4). A passive node sends
nothing, but its count goes on, so a node that returns to NORMAL_ACTIVE sends
the flag at once.

Resolution
----------

Each valid static frame of cycle c with the membership flag is a vote by its
sender. The node's own frame read back valid votes like any other, so every
node counts the same set of vectors. A sender votes once per cycle. When its
frames arrive on both channels or in several slots, only the first counts:
the frame of the earlier slot, in one slot the one whose frame end is decoded
first, and channel A when both end on the same clock. A correct sender sends
the same vector in all of them.

For every node i other than the sender, the vote is yes when bit i of the
vector is set and no otherwise. Nobody votes on itself. M(c) holds node i when
at least two votes on i are yes and more votes on i are yes than no. A tie
leaves i out, and a cycle without a vector gives an empty M(c). Resolution
therefore uses only the vectors received in cycle c, and a node that has just
integrated computes the same M as the others.

The quorum of two yes votes keeps a single faulty sender from deciding M on
its own. In the first full cycle in normal operation no correct node sends a
vector yet. A faulty node's vector that some nodes receive and others do not
would otherwise put a node into M at some of them only. From the second cycle
on, each correct node is vouched for by the other correct nodes, which needs
at least three correct nodes. A cluster of two nodes therefore always has an
empty M, and its nodes never find themselves in a minority.

The quorum does not protect a cycle in which exactly two correct nodes send
vectors, as when a third correct node has just integrated and sends none yet.
Each of the two then has one yes vote on the other, and one vector of a
faulty node that only one of them receives adds the second yes vote there
alone, so the two resolve different M. The model check found this case
(finding 11 of *Stanger-TTCC verification*, section Model checking).

Fault hypothesis
----------------

The membership invariant holds against one faulty node in every cycle in
which at least three correct nodes send their vectors and receive each
other. In a cycle with fewer correct voters the nodes still resolve M by the
rules above, but a single faulty vector that some correct nodes receive and
others do not can give them different M for that cycle. The next cycle in
which three correct nodes vote gives every correct node the same M again,
because resolution uses the vectors of one cycle only.

No rule of resolution that reads the vectors of one cycle can do better. A
correct node cannot tell the faulty node's vector from a correct one, so its
decision on node i must be the same whether the faulty vector, yes or no on
i, is received or not. Take two correct voters A and B. The only other vote
on A is B's yes, so the decision with one yes must equal the decision with
two yes and with one yes and one no. With three correct voters the decision
with two yes must equal the decision with three yes and with two yes and
one no. Together these make the decision the same for every set of votes,
which would leave M constant. A rule that is correct with three correct
voters (the quorum of two and the majority) therefore cannot be correct with
two. A node also cannot see how many of its voters are correct, so it has no
condition on which to go passive instead. Three correct voters are reached
in a cluster of four nodes from the second full normal cycle of the third
correct node on, and a cluster of three nodes survives the crash of one
only with this weaker agreement for its two survivors.

Clique avoidance
----------------

At the cycle end of every full cycle that finds the node in NORMAL_ACTIVE or
NORMAL_PASSIVE it counts

    accepted = 1 + number of nodes j in M(c - 1), V(c - 1) or V(c) with j in R(c)

    rejected = number of nodes j in M(c - 1) or in W(c - 1) with j not in R(c)

where W(c - 1) is V(c - 1) when it holds at least two nodes other than this
one. When V(c - 1) holds a single other node, W(c - 1) holds that node if it
is in E, and is empty otherwise. In both counts j runs over the other nodes
only, never the node itself. M(c - 1) is the
M of the previous cycle end. It is empty at the first cycle end after the
schedule starts and after a partial cycle. V(c - 1) holds the senders whose
vectors voted at this node in cycle c - 1 (see `Resolution`_), whatever those
vectors held, and is cleared with M. V(c) holds the senders whose vectors
vote at this node in cycle c itself. E holds every node that has been in M at
a cycle end since the schedule started. Each cycle end adds M(c) to it after
the clique test, and it is cleared with M when the schedule stops. With
M(c - 1) and V(c - 1) empty the node is always in the majority. The counts
use reception and not the content of the vectors.

=================================== ==========================================
Result                              Consequence
=================================== ==========================================
accepted > rejected                 Majority. In NORMAL_PASSIVE the cycle
                                    counts toward the return to active
accepted <= rejected, NORMAL_ACTIVE Minority. The node enters NORMAL_PASSIVE,
                                    so it sends nothing from the next cycle,
                                    and the minority interrupt is raised
accepted <= rejected,               Minority. The double cycle is not good
NORMAL_PASSIVE                      for the return to active
=================================== ==========================================

A node cut off with a few others by a channel or star fault thus stops, while
the majority carries on. The membership invariant (all non-faulty nodes hold
the same M at every cycle end) is checked among the nodes in NORMAL_ACTIVE.

A node heard in cycle c that voted in cycle c - 1 is accepted even when it is
not in M(c - 1), because the quorum can keep a live node out of M while a
silent node is still in it. Such a node that is not heard in cycle c is
rejected, so that the reference does not shrink to M alone while the quorum
keeps M small. A node whose V(c - 1) holds a single other node, however, may
hold the faulty node alone there: in its first full normal cycle, or as a
leader that votes before its joiners do. One vector of the faulty node
followed by silence towards that node would then send it passive while every
other node carries on. A single other voter is therefore rejected only when
it is in E. A node enters M, and so E, only when two other nodes vote yes on
it in one cycle. In the cases that the model check found (findings 12 to 15
of *Stanger-TTCC verification*, section Model checking) the faulty node was
never in M at the node that it sent passive, and the model check passes with
this rule. A node that votes in cycle c is accepted when heard, even outside
M(c - 1) and V(c - 1), so that a faulty voter alone in V(c - 1) cannot
outweigh it. A node sends a vector only from its second full cycle in normal
operation, so a node that has just integrated is not in V.

Take a cluster of nodes 1, 2 and 3 in which node 3 crashes at the start of
cycle c. Every vector of cycle c - 1 held all three nodes. At node 1, and in
the same way at node 2:

========= =========================== ======== ================================
Cycle end Votes received              M        Clique test at node 1
========= =========================== ======== ================================
c - 1     1, 2, 3, each {1, 2, 3}     {1,2,3}  Accepted 3, rejected 0
c         1 and 2, each {1, 2, 3}     {3}      Node 2 is in M(c - 1), so
                                               accepted 2, rejected 1 (node 3)
c + 1     1 and 2, each {1, 2}        empty    Node 2 is not in M(c) = {3} but
                                               is in V(c), so accepted 2,
                                               rejected 1 (node 3)
c + 2     1 and 2, each {1, 2}        empty    Accepted 2, rejected 0
c + k     1 alone, {1, 2}             empty    Node 2 is in V(c + k - 1) alone
                                               and in E, but not heard, so
                                               accepted 1, rejected 1
========= =========================== ======== ================================

In cycle c each of nodes 1 and 2 has a single yes vote, from the other, so
the quorum leaves both out of M(c), while the lagging vectors keep node 3 in
it. Without V, the test at cycle end c + 1 would count accepted 1 against
rejected 1, and both nodes would go passive. From cycle c + 1 on M stays
empty, as in a cluster of two nodes, until node 3 sends a vector again. V
holds only the other survivor, which was in M before the crash and so is in
E. If nodes 1 and 2 then lose each other in a later cycle c + k, each counts
accepted 1 against rejected 1 and goes passive, and passive recovery brings
both back through startup. Rejecting every single other voter instead lets
one faulty vector send a lone leader passive (findings 12 to 15 of
*Stanger-TTCC verification*, section Model checking), and rejecting none
leaves both survivors active alone.

The voters also count as rejected because of splits such as this one. In
cycle c - 2 nodes 1, 2 and 3 each missed one of the others (1 missed 3, 2
missed 1, 3 missed 2), and in cycle c - 1 nobody heard node 4, itself
included. Nodes 1 to 3 vote in c - 1. Each of them then has one yes and one
no vote, and node 4 three yes votes, so M(c - 1) = {4} at every node, while
V(c - 1) = {1, 2, 3}. In cycle c the cluster splits into {1, 2} and {3, 4}.
V(c - 1) holds two nodes other than each node, so every node accepts 2 and
rejects 2 and goes passive. With V on the accepted side only, node 1 would
accept 2 (itself and node 2) against 1 (node 4) and node 3 would accept 2
(itself and node 4) against 0, so both halves would stay active.

The model check of these rules (see *Stanger-TTCC verification*, section
Model checking) found a limit that these rules do not remove. A node that is
active alone, with an empty M and an empty V, never finds a rejection, so
clique avoidance cannot stop it. Failed clock corrections do not stop a lone
sync node either, because it has its own reading. Such a node leaves normal
operation through active recovery, which with a recovery of 0 spares a node
that sends startup frames (see `Error handling`_).

Note that the vectors lag reception by one cycle. A node that goes passive at
the cycle end of cycle c is still in M(c) and M(c + 1), so the others count it
as rejected at the cycle ends of cycles c + 1 and c + 2.

Host view
---------

MEMBERSHIP_LO and MEMBERSHIP_HI show M of the last cycle end. They change only
at a cycle end and when the schedule stops, and both halves change on the same
clock. The membership interrupt is raised when M changes, its clearing at a
schedule stop included. The minority interrupt is raised at every cycle end
that sends the node from NORMAL_ACTIVE to NORMAL_PASSIVE.

Bus guardian
============

The guardian decides, apart from the protocol engine, when the node may drive a
channel. It runs on bg_clk_i with its own copy of the schedule, its own time
base and its own monitor of both rxd_i, and it drives bgen_n_o from flops of
that domain. You configure it through the guardian registers (*Stanger-TTCC
interface*, section Guardian registers). They lock when you arm the guardian,
and only a reset of the bg_clk_i domain unlocks them.

In this section a tick is one bg_clk_i period and T is ticks_per_mt
(GD_LINE_CFG), the ticks of one nominal macrotick. The listen timeout, the
stuck limit and the babble limit count nominal macroticks of a free-running
prescaler of T ticks. The monitor samples rxd_i once every 1, 2 or 4 ticks for
rate code 0, 1 or 2 of GD_LINE_CFG, so a bit lasts b = 8, 16 or 32 ticks.
Other names below are the fields of the guardian registers: N is
static_slots, L is static_slot_len, D the action point, m the margin and tol
the cycle tolerance.

States
------

============ ==================================================================
State        The guardian
============ ==================================================================
UNARMED      holds its configuration writable and keeps both channels blocked
UNSYNC       has no checked schedule. Only the startup window can open
PROVISIONAL  runs on an unchecked cycle start. Only the key slot opens
SYNC         runs on checked cycle starts and opens every permitted window
BLOCKED      has seen a provisional start fail. Nothing opens, and no startup
             window or unchecked start is granted
============ ==================================================================

================= ================================================= =============
From              Event                                             To
================= ================================================= =============
UNARMED           Arm accepted                                      UNSYNC
UNSYNC, BLOCKED   Checked cycle start (see `Cycle start check`_)    SYNC
UNSYNC            Cycle start with both candidate sets empty while  PROVISIONAL
                  the startup window is open
PROVISIONAL       Accepted start of cycle 4, with startup frames    SYNC
                  from another node seen in cycles 2 and 3
PROVISIONAL       Accepted start of cycle 4 otherwise, or cycle     BLOCKED
                  starts missing
SYNC              Cycle starts missing                              UNSYNC
BLOCKED           Both channels idle for twice the listen timeout   UNSYNC
================= ================================================= =============

GD_STATUS shows the state. Each rule below names the states in which it
applies.

Rate learning
-------------

The engine side of the guardian sends a rate mark every 81,920 clk_i cycles,
that is every 1,024 nominal macroticks of the engine, counted from the release
of rst_n_i, in every state. The guardian counts the ticks R between two
consecutive marks and accepts R when

    \|R - 1,024 x T\| <= B_r, with B_r = floor(T x rate_bound x 1,074 / 2^20)

where 1,074 / 2^20 stands for 1,024 / 10^6 and rate_bound is in ppm
(GD_RATE_CFG). Marks are timed in every state, UNARMED included, against the
register values of the moment, and GD_RATE shows the last accepted R. An
interval that spans a reset of either domain is too short or too long and is
refused by the bound.

Until an interval has been accepted the guardian has no rate. It then opens no
window, not even the startup window, and refuses every cycle start. Because the
first interval ends with the second mark, this lasts up to 2 x 81,920 clk_i
cycles after both resets, so start the cluster at least 2.1 ms after reset.
Frames heard before the rate is known do not enter the candidate sets (see
`Bus evidence`_), so let the node integrate no earlier than one cycle after
that, or its first cycle start is refused.

Time base
---------

The guardian time base counts guardian microticks, nominally one per tick and
T to a macrotick. A digital differential analyzer produces them at the rate
the guardian has learned or measured. Every tick it adds a numerator to an
accumulator, and it emits one microtick for each time it can subtract the
denominator, so a tick carries 0, 1 or 2 microticks. In a run of SYNC and PROVISIONAL in which
a cycle length has been accepted (see `Cycle start check`_), the pair is
(cycle_len x T, M) of the last cycle length M accepted in that run. Otherwise
it is (1,024 x T, R) of the last accepted rate interval: in UNSYNC and
BLOCKED, and in a run until its first cycle length has been accepted. A run
that ends takes its cycle length with it, and GD_MEASURED only keeps showing
it. While unsynchronized the guardian thus counts at the rate of its node's
own oscillator, which no frame on the bus and no cycle start of the engine
can move. R is a whole number of ticks, so that rate can be off by up to one
tick in R, less than cycle_len / 1,000 + 1 microticks over a cycle (see
`Limits`_).

The position p counts microticks from the accepted cycle start, where it is 0.
With S = L x T and C = cycle_len x T:

======================= ==============================================
Part of the cycle       Position p
======================= ==============================================
Static slot s (1 to N)  (s - 1) x S <= p < s x S
Dynamic segment         N x S <= p < N x S + dynamic_len x T
Symbol window           the next symbol_window x T microticks
NIT                     from there to C
======================= ==============================================

The next cycle start is predicted at p = C. The position counts on past C
until the guardian accepts a cycle start or finds cycle starts missing.

Windows
-------

Each static slot has a code per channel in GD_SLOT_TABLE: closed, owner or
shadow. Slots above N never open. With t = shadow_delay x b, the takeover
delay in ticks, a window of static slot s is open on a channel while

==================== ============================================================
Code                 Window
==================== ============================================================
Owner                (s - 1) x S + D x T - m <= p < s x S - D x T + m
Shadow               (s - 1) x S + D x T + t - m <= p < s x S - D x T + m, and the
                     monitor saw the channel idle at every tick from
                     p = (s - 1) x S until the window opened
==================== ============================================================

The dynamic permission of a channel opens the whole dynamic segment, and the
symbol permission the whole symbol window. Because m is smaller than D x T,
the windows of adjacent slots never meet.

bgen_n_o of a channel is low exactly while the channel is not blocked for
babbling and one of these holds:

* the guardian is in SYNC and a window of the channel is open,
* the guardian is in PROVISIONAL and the owner window of the key slot
  (GD_WINDOW_CFG key_slot) is open on the channel,
* the startup window is open.

bgen_n_o follows these conditions 2 ticks later. It is high in every other
case, in UNARMED and in BLOCKED in particular, and high at once while the
bg_clk_i domain is in reset.

Note that the shadow rule needs the channel idle at the slot start. The
monitor calls a channel idle 11 bits after a frame has ended, so a slot that
follows a frame ending at its owner window's close needs D x T - m of at least
11 x b plus a few ticks.

Startup window
--------------

The idle timer starts at 0 when the guardian is armed. It counts nominal
macroticks while both channels are idle and restarts at 0 whenever either is
active. A channel flagged stuck counts as
idle, so a stuck channel does not prevent a coldstart. An idle period lasts
from the moment both channels are idle until either is active again.

In UNSYNC, once a rate has been learned, the startup window opens when the
idle timer reaches

    L_o = L - floor(L x rate_bound x 1,074 / 2^30) - 1 - l

and at most once in an idle period. L is the listen timeout (GD_LISTEN_CFG),
and l is 4, 5 or 7 for rate code 0, 1 or 2. It opens both channels, and
GD_STATUS startup_window shows it. It closes at the first of these:

* 480 x b ticks after the first tick at which the guardian sees txen_n_o low
  on either channel while it is open, which covers a CAS or a whole wakeup
  pattern,
* either channel becoming active before the engine has pulled txen_n_o low,
* a cycle start accepted as unchecked,
* the guardian leaving UNSYNC.

Traffic keeps the channels busy, so a faulty engine cannot use this window to
disturb a running cluster.

Set L to the engine's listen timeout (STARTUP_CFG). The engine sends its CAS
at the earliest L - 1 of its own macroticks after the last frame end, and the
guardian's idle timer starts 11 bits after that frame end and runs on the
guardian's oscillator. The second term of L_o, with the 1, is L x rate_bound /
10^6 rounded up, the drift between the two clocks over the listen timeout when
rate_bound covers both oscillators. l covers 12 bits of idle detection at rate
code 0, 1 or 2 and one macrotick of quantization on each side, so the window
is open when the engine's first CAS starts, and stays open past the cycle start
that follows it 48 bits later. Both oscillators within 1,500 ppm need a
rate_bound of at least 3,000. With a cycle of 1,000 MT at 10 Mbit/s, L =
1,100 and rate_bound 3,200, the window opens after 1,092 MT of idle. The
engine's CAS comes after at least 1,097.3 us with its clock 1,500 ppm fast, and
the window opens within 1,095 us of the frame end with the guardian 1,500
ppm slow.

Arming refuses a configuration in which L_o is smaller than cycle_len, because
a window that opens after a shorter idle time could open in the quiet part of
a running cluster's cycle, before its next frame.

Bus evidence
------------

The monitor on each channel filters and samples rxd_i as in `Frame
reception`_, with its own strobe realignment, and reads the header of every
frame. Only frames with a correct header CRC count. A frame is this node's own
when, at the tick the guardian decodes its header, txen_n_o (as the guardian
sees it) and bgen_n_o of that channel are both low. The time of a frame is
its first byte-start falling edge at rxd_i, and the guardian takes the
position p_e of that edge, corrected for its own filter latency to within 2
ticks.

The guardian counts cycles modulo 64 as the cluster does. A checked start in
UNSYNC or BLOCKED sets the count to the engine's count of the cycle that
starts, an unchecked start sets it to 0, the first cycle of a coldstart
leader, and an accepted start in SYNC or PROVISIONAL adds 1. No frame changes
the count.

In SYNC and PROVISIONAL every frame whose edge falls in the static segment is
checked against the guardian's own schedule, with s the slot that holds p_e:

#. A frame whose slot ID differs from s, or whose cycle count differs from the
   guardian's count, is a violation and is used for nothing else. When it is
   the node's own frame, the guardian also blocks that channel from the tick
   after the header until the next slot start or the end of the static
   segment. The frame is then cut after its header CRC, before its frame CRC
   and end sequence, so no receiver takes it as a good frame.
#. A sync frame that is not the node's own gives the deviation

       d = p_e - ((s - 1) x S + D x T + (tss_len + 3) x b)

   where a positive d means that the bus is late against the guardian. Only
   the first such frame of a slot counts, so a frame on both channels counts
   once. Up to 15 deviations are kept for the cycle, and later ones are
   dropped.
#. A startup frame that is not the node's own marks the cycle as one with a
   startup frame from another node.

d includes the delay from the sender's pins to this node's rxd_i, which the
guardian does not compensate.

In UNSYNC and BLOCKED every sync frame that is not the node's own, with a
slot ID from 1 to N, is a candidate. It gives the position p = (slot ID - 1) x
S + D x T + (tss_len + 3) x b at the frame's edge, so it predicts the next
cycle start at the time at which p counted on from there reaches C, and it
names the count of that cycle, its cycle count + 1 modulo 64.

The guardian sets its time base to the position of every candidate and counts
on from there with the windows closed, so the latest candidate replaces the
others in the time base. No candidate measures a cycle length or sets the
rate of the time base. A frame decoded before a rate has been learned is
loaded into the time base too, which carries it at one
microtick per tick until the rate is known. The guardian then steps the ticks
counted so far (from the candidate's edge) again at the learned rate, one a
tick, and adds or drops the microticks by which the two counts differ. A new
candidate or an accepted start ends this replay.

Once a rate is known, the guardian keeps two candidate sets, the current set
and the next set. Each holds the earliest and the latest start that its
candidates predict and the counts that they name. A candidate joins the
current set when that set is empty or when its prediction lies less than C/2
after the current set's earliest prediction (an earlier prediction joins as
well), and it joins the next set otherwise. C/2 is rounded down. When the
time passes the latest prediction of the current set by more than tol, the
current set lapses. The next set then becomes the current set, and the next
set is emptied. Predictions are counted in guardian microticks, the unit of
p, on a free-running count. A candidate enters a set within 40 ticks of the
tick at which the guardian decodes its header, and a cycle start taken before
then is checked without it. Both sets are emptied, and no candidate enters them, while
no rate is known and in every state other than UNSYNC and BLOCKED, so every
prediction is made at the learned rate R of the node's own oscillator.

Cycle start check
-----------------

The engine's cycle start (the time base's cycle start strobe) reaches the
guardian 2 to 5 ticks after the clk_i edge that shows it, together with the
engine's count of the cycle that starts, and the guardian takes it at that
tick. Its error is e = p - C, in microticks, at that tick.

============== ===================================================================
State          The cycle start is accepted when
============== ===================================================================
SYNC,          p >= N x S, \|e\| <= tol, and, if n deviations are kept for the
PROVISIONAL    cycle with n > 0, more than n / 2 of them meet \|e - d\| <= tol
UNSYNC,        one of the two candidate sets holds the engine's count, and the start
BLOCKED        lies from that set's earliest prediction - tol to its latest
               prediction + tol. This is a checked start, and the guardian enters SYNC
UNSYNC         both candidate sets are empty and the startup window is open. This is
               an unchecked start, and the guardian enters PROVISIONAL
============== ===================================================================

To tell a checked from an unchecked start, a candidate counts from the tick at
which its header is decoded, so a start with a candidate on its way into the
sets is a checked one. A cycle start that is not accepted while the guardian
is armed is a violation, and in UNARMED cycle starts are ignored. After every
cycle start in UNSYNC and BLOCKED, accepted or refused, the next set becomes
the current set and the next set is emptied. A refused start changes nothing
else.

An accepted start sets p to 0 as of the tick at which the guardian took it,
although the decision can take up to 20 ticks, and clears the deviations and
the startup mark of the cycle. When the previous accepted start was
in the same run of SYNC and PROVISIONAL, the ticks M' between the two are the
measured cycle length. It is accepted, and shown in GD_MEASURED, when

    \|M' - C\| <= B_c, with B_c = floor(cycle_len x B_r / 1,024)

Cycle starts are missing when p passes C + tol. SYNC then drops to UNSYNC,
PROVISIONAL to BLOCKED, and both channels are blocked.

A faulty engine that withholds or shifts its cycle start therefore cannot move
the windows onto other nodes' slots, because the bus contradicts it, and a
frame that the engine forges while it holds txen_n_o low over the header is
its own and moves nothing (see `Limits`_ for one that does not). An own frame with
another slot ID or cycle count is cut, so a synchronized faulty engine can put
on the bus only frames that lie on the cluster's schedule.

The candidate sets are sound under the single-fault hypothesis. Every
prediction is counted at the learned rate of the node's own oscillator, so a
candidate moves no prediction but its own. If the engine is faulty, every
candidate is correct. The current set then holds the
predictions of one cycle start of the cluster and its count, and the next set
at most those of the start after it, so a start is accepted only within tol
of a correct prediction and with the cluster's count. If another node is faulty,
the engine is correct, and the faulty node's candidates can only widen a set
or add counts, which eases the acceptance of a correct start. They can move a
correct candidate into the other set through their own predictions, but never
remove it. A set loses a candidate only when the time has passed all of its
predictions by more than tol, or at a cycle start of the engine, and a correct
engine starts at no time between a correct candidate's frame and the start
that it predicts. Both sets are checked because a faulty node heard first in
a cycle can otherwise fill the current set alone. A prediction more than C/2
before the next start sends every correct candidate to the next set, and a
second one less than C/2 after the first keeps the current set from lapsing
before that start. The guardian of a correct engine that has heard a correct
sync node at the learned rate in the cycle before a cycle start therefore
accepts that start, the first start after integration included.

Provisional start
-----------------

An unchecked start is cycle 0 of a provisional run. Each later accepted start
begins the next cycle. Only the key slot opens, as above. At the accepted
start of cycle 4 the guardian enters SYNC if it marked a startup frame from
another node in both cycle 2 and cycle 3, and BLOCKED otherwise. A coldstart
leader whose cluster forms thus keeps its guardian, while a faulty engine that
starts alone loses it after 4 cycles.

The idle timer restarts when the guardian enters BLOCKED, and BLOCKED leaves
for UNSYNC when the timer reaches twice the listen timeout. The startup window
then opens at once, because that idle period has not used it. A checked start
is accepted in BLOCKED as in UNSYNC.

Stuck and babbling channels
---------------------------

While the guardian is armed:

* a channel is flagged stuck when rxd_i (synchronized, before the glitch
  filter) has been low for more than the stuck limit in nominal macroticks,
  with no other effect,
* a channel is flagged babbling when the engine's txen_n_o, synchronized into
  bg_clk_i, has been low for more than the babble limit in nominal
  macroticks, and the channel stays blocked until you clear the flag.

Clearing a flag through GD_CTRL restarts its count, so a channel still low is
flagged again after another limit. Each flag raises its interrupt bit when it
is set, and each violation raises bg_violation and counts in GD_STATUS.

Configuration
-------------

Arming checks that m < D x T, that S = L x T >= 24, that L_o >= cycle_len
(see `Startup window`_) and, when any slot from 1 to 1,023 is marked shadow on
either channel, that t >= D x T + 2 x m (see *Stanger-TTCC interface*,
GD_CTRL). The 24 ticks hold the decision of an accepted start (up to 20
ticks, see `Cycle start check`_), the 2-tick read of the next slot's code from
the slot table, and 2 microticks for a rate above nominal. In a shorter slot 1
a start accepted late would open slot 2 with the code of slot 1. Every
schedule that fits a frame at T = 80 is far longer. The guardian does not check the rules below, and you must
keep them, or an armed guardian can cut a correct frame of its own node. All
figures are in ticks. With U the engine's ut_per_mt, an engine figure of x
microticks is x x T / U ticks, so let

* O be offset_limit (SYNC_LIMITS) in ticks,
* R be the spread of the cluster's oscillators over one cycle in ticks, for
  example 3,000 ppm of C when every oscillator is within 1,500 ppm,
* P be the precision of the cluster in ticks,
* E be the longest delay from the pins of any sender to this node's rxd_i in
  ticks.

The margin and the tolerance must then meet

#. 7 + O + R <= m < D x T
#. 7 + 2 x O + R + P + E <= tol < C - N x S

In a run, from its second cycle, the guardian runs every cycle at the length
it measured for the cycle before, and that length holds the offset
correction that the engine applied in its NIT. Within the static and dynamic
segments a correct engine therefore leaves the guardian's schedule by at most
one offset correction and one step of its rate correction, and a step is at
most R because a rate reading is the drift of another correct node over one
cycle. In the first cycle of a run the guardian counts at the learned rate of
the engine's oscillator, which holds no offset correction, and the engine
leaves it by its rate correction, at most R. The 7 ticks are the latency of
the cycle start (up to 5 ticks) and the 2 ticks by which bgen_n_o follows a window. Rule 1
makes m cover this at both edges of the window. A cycle start adds the offset
correction of its own cycle, so \|e\| <= 7 + 2 x O + R, and a sync frame of
another correct node adds at most P and E to its deviation, so \|e - d\| stays
within the left side of rule 2. In UNSYNC and BLOCKED a correct sync frame
of the cycle before predicts a correct engine's start within P and E of the
frame, the engine's rate correction over the rest of the cycle (at most R)
and the offset correction of the NIT, so within 7 + O + R + P + E with the
latencies. The upper bounds keep the windows of adjacent slots apart and let a cycle start be checked before the next cycle begins.

Since m must be smaller than D x T, D x T has to exceed 7 + O + R, which can
ask for a larger D than D = Q + d + 1 of `Action point and window offset`_
does. For example, at 10 Mbit/s (T = U = 80) with a cycle of 250 MT, 8
static slots of 30 MT, D = 4 MT, a NIT of 10 MT, offset_limit 160, oscillators
within 1,500 ppm (R = 60), a precision of 1 us (P = 80) and E up to 20, a margin
of 240 and a tolerance of 520 keep both rules (227 <= 240 < 320 and
487 <= 520 < 800). An offset_limit of 320 (4 MT) would need m >= 387 and so
D >= 5 MT, which does not fit 8 such slots into 250 MT.

The segments must add up to the cycle length as in `Configuration check`_,
and the guardian registers must describe the same schedule as the engine's.

Limits
------

Without bus evidence the guardian has only its own prediction, and it learns
the rate from the engine's starts. In a cycle in which it keeps no deviation,
a faulty engine can therefore start up to tol away from the prediction, and
because the next prediction runs at the rate measured over that cycle, it can
do so again in every such cycle and move its windows by up to tol per cycle.
The guardian does not bound this more tightly, because a correct sync node
that hears no other sync node changes its cycle length legally as well (its
rate damping moves the rate correction toward zero every double cycle). From
the first cycle with a sync frame of another node the bus checks the starts
again.

A two-faced sync node that shows this guardian frames shifted the same way as
a faulty engine's starts gives deviations that agree with the engine, so the
two together can drag the windows by up to twice tol.

The deviations in SYNC count slots, not nodes, because the guardian cannot
tell senders apart. A majority of them agrees with a correct start as long as
the faulty node's sync frames with the right count are no more of the cycle's
readings than the midpoint discards at each end (k of `Offset correction`_),
which the clock synchronization needs as well. A faulty node that sends more
of them, more than tol off time, leaves no majority for a correct start. The
start is refused, the guardian drops to UNSYNC when the next start goes
missing, and it enters SYNC again through the candidate sets, so the node's
frames are blocked in every other cycle or more often while the fault lasts.

These further limits of the present rules are known:

* A frame counts as the node's own only when txen_n_o is low as its header
  is decoded. A faulty engine that releases txen_n_o a few bits before the
  end of a header whose CRC ends in 1s, which the idle line then supplies,
  has that frame taken as another node's, as a candidate in UNSYNC or as a
  startup frame of another node in PROVISIONAL.
* The rules of `Configuration`_ do not bound tol against the window offset.
  With the figures of its example, a faulty engine can start 420 ticks early
  in SYNC, agree with every deviation, and open its owner window while the
  owner of the previous slot may still send.
* The learned rate R is a whole number of ticks, so a time counted at it can
  be off by up to cycle_len / 1,000 + 1 microticks over a cycle. The guardian
  counts at R in UNSYNC and BLOCKED and in the first cycle of a run, where
  its counts hold no offset correction of an earlier cycle, and rules 1 and
  2 of `Configuration`_ hold this error in the offset correction that those
  counts do not need, when O is at least that large. The rules do not require
  it, so with a smaller O and m or tol at its lower bound a correct start or
  frame can miss by up to the difference.
* While a start is overdue (C < p <= C + tol) in SYNC or PROVISIONAL, a
  frame is neither checked nor a candidate, so a guardian that enters
  BLOCKED after a CAS collision can miss the winner's frame and refuse the
  node's first start.

Resets
------

=============================== ================================================
Reset                           Guardian
=============================== ================================================
bg_rst_n_i alone                Both bgen_n_o go high at once. Every guardian
                                register returns to its reset value, the
                                guardian is UNARMED and forgets its rate, and
                                accesses to its registers answer SLVERR until
                                the bg_clk_i domain has left reset. The engine
                                carries on.
rst_n_i alone                   The guardian keeps its state and configuration.
                                Cycle starts stop, so SYNC drops to UNSYNC and
                                PROVISIONAL to BLOCKED after C + tol. Rate marks
                                restart from the release, and the interval
                                across the reset is refused. An access in flight
                                gets no response, and one accepted after the
                                reset completes normally.
=============================== ================================================
