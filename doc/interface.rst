=========================
Stanger-TTCC interface
=========================

Stanger-TTCC is one node controller of a time-triggered cluster. It drives two
channels (A and B), each through a transceiver and a star coupler, keeps the
cluster time by fault-tolerant midpoint synchronization, and moves frames
between the wire and 128 message buffers in 8 KB of message RAM. Your software
reaches it through an AXI4-Lite subordinate port and two interrupt lines. A
local bus guardian on its own oscillator decides, apart from the protocol
engine, when the node may drive a channel.

This document gives what you see at the ports and registers. The frame format,
the timing and the protocol rules that these registers configure are in the
*Stanger-TTCC protocol* specification.

Ports
=====

============= ===== ===== ========= ==================================================
Port          Dir   Width Domain    Description
============= ===== ===== ========= ==================================================
clk_i         in    1               Protocol and host clock, 80 MHz
rst_n_i       in    1     async     Protocol and host reset, active low
bg_clk_i      in    1               Guardian oscillator, 80 MHz, asynchronous to clk_i
bg_rst_n_i    in    1     async     Guardian reset, active low
s_axi_awvalid in    1     clk_i     Write address valid
s_axi_awready out   1     clk_i     Write address ready
s_axi_awaddr  in    16    clk_i     Write byte address
s_axi_awprot  in    3     clk_i     Accepted and ignored
s_axi_wvalid  in    1     clk_i     Write data valid
s_axi_wready  out   1     clk_i     Write data ready
s_axi_wdata   in    32    clk_i     Write data
s_axi_wstrb   in    4     clk_i     Write byte strobes
s_axi_bvalid  out   1     clk_i     Write response valid
s_axi_bready  in    1     clk_i     Write response ready
s_axi_bresp   out   2     clk_i     Write response, OKAY (0) or SLVERR (2)
s_axi_arvalid in    1     clk_i     Read address valid
s_axi_arready out   1     clk_i     Read address ready
s_axi_araddr  in    16    clk_i     Read byte address
s_axi_arprot  in    3     clk_i     Accepted and ignored
s_axi_rvalid  out   1     clk_i     Read data valid
s_axi_rready  in    1     clk_i     Read data ready
s_axi_rdata   out   32    clk_i     Read data
s_axi_rresp   out   2     clk_i     Read response, OKAY (0) or SLVERR (2)
irq_o         out   2     clk_i     Interrupt lines 0 and 1, active-high level
rxd_i         in    2     async     Receive data, index 0 is channel A, index 1 is B
txd_o         out   2     clk_i     Transmit data, high when idle
txen_n_o      out   2     clk_i     Transmit enable from the protocol engine, active low
bgen_n_o      out   2     bg_clk_i  Guardian enable, active low
============= ===== ===== ========= ==================================================

The pad enables a channel's line driver only while both txen_n_o and bgen_n_o
of that channel are low. bgen_n_o comes from flops of the bg_clk_i domain. It
is high in reset and while the guardian blocks the channel (*Stanger-TTCC
protocol*, section Bus guardian).

rxd_i is synchronized inside the block. txd_o and txen_n_o come straight from
flops.

Clocks and resets
=================

Everything except the guardian runs on clk_i. The microtick, the sample period
of the line, is one, two or four clk_i periods for 10, 5 or 2.5 Mbit/s, so a bit
is always 8 microticks. The guardian runs on bg_clk_i. Every signal between the
two domains passes a synchronizer or a handshake inside the block.

Each domain has its own active-low reset. Asserting a reset takes effect at once
(asynchronously). Its release is synchronized to its own clock inside the block,
so the domain leaves reset a few clock cycles after the reset pin rises. You can
reset either domain alone, at any time, including in mid-traffic.

============================ ==================================================================
Reset                        Outcome
============================ ==================================================================
rst_n_i alone                The protocol engine, the message handler and the host port
                             reset. Every register outside the guardian returns to its
                             reset value and the POC enters CONFIG. The message handler
                             then writes every message RAM word with zero data (see
                             `Initialization`_), so every buffer must be written again
                             before use. txd_o and txen_n_o
                             go high and irq_o low at once. All AXI ready and valid
                             outputs are low during reset, and a transfer in flight when
                             the reset came gets no response. The guardian keeps its
                             state and registers, sees no more cycle starts, and so
                             drops from SYNC to UNSYNC and blocks both channels.
bg_rst_n_i alone             The guardian becomes unarmed, drives both bgen_n_o high at
                             once and loses its configuration and its learned rate. AXI
                             accesses to the guardian registers answer SLVERR until the
                             bg_clk_i domain has left reset, and the rest of the host
                             port and the protocol engine carry on.
============================ ==================================================================

bg_clk_i must run. While it is stopped, bgen_n_o keeps its value, and an access
to the guardian registers waits until bg_clk_i runs again or bg_rst_n_i is
asserted. Meanwhile the port accepts no further access of the same kind (read
or write), and no access of the other kind to the message handler (0x0400 to
0x04FF and 0x1000 to 0x13FF) or to the guardian completes.

The host port accepts a transfer from the first clk_i cycle after the internal
release of rst_n_i, and a transfer presented in that cycle completes normally.

Host port
=========

The host port is an AXI4-Lite subordinate with a 16-bit byte address and 32-bit
data. Keep in mind the following rules.

* The port takes one write and one read at a time. Each has its own handshake
  and full backpressure, and a read and a write can be in progress together.
* The write address and the write data can come in either order or together.
  A new write is accepted only after the B response of the previous one has
  been taken, and a new read only after the R response has been taken.
* A read returns the value the register held at the clock edge that accepted
  the read. A write takes effect one clock after its last handshake, so a
  write, or an event, in that same cycle shows only in later reads. In
  particular, a read and a write of one register accepted in the same cycle
  return the old value.
* WSTRB is honoured on RW registers, on IBF_DATA and on the W1C bits, where a
  bit is cleared only if its byte lane is enabled. POC_CMD issues a command
  only when byte lane 0 is enabled, and otherwise answers OKAY and does
  nothing. IBF_CMD and OBF_CMD act on every write, whatever WSTRB holds.
* PROT is ignored.
* For the registers below 0x0400, RVALID rises 2 clocks after the read address
  handshake, and BVALID 2 clocks after the later of the write address and
  write data handshakes.
* Registers from 0x0400 to 0x04FF and from 0x1000 to 0x13FF sit in the message
  handler. An access reaches the message handler 2 clocks after the handshake,
  and the response follows 1 clock after the message handler answers. A
  partial write to IBF_DATA takes one clock more. An IBF_CMD that writes a
  configuration or data answers about 11 clocks later than the other
  registers, because the buffer range is checked first.
* Registers from 0x0800 to 0x0BFC sit in the guardian, in the bg_clk_i
  domain. The response comes about 12 clk_i plus 6 bg_clk_i cycles after the
  handshake. An arming write takes a few bg_clk_i cycles more, and up to 165
  more when it closely follows a configuration write (see GD_CTRL).
* While rst_n_i is in reset, AWREADY, WREADY and ARREADY are low.

The port answers SLVERR, and nothing changes, in these cases:

* an address that is not a multiple of 4,
* an address that no register occupies,
* a write to a read-only register, even with no byte lane enabled,
* a write to a configuration register while the POC is not in CONFIG, even
  with no byte lane enabled,
* a write to IBF_CMD or OBF_CMD while the shadow half of that buffer is busy,
* a write to IBF_CMD whose buffer range fails the check in `Buffer range`_.

A read that answers SLVERR returns 0. A read of a write-only register answers
OKAY and returns 0.

Registers
=========

Every register is 32 bits wide. Bits not listed read 0 and ignore writes. The
reset value is 0 unless stated. Configuration registers (marked CONFIG) can be
written only while POC_STATUS shows CONFIG, and read at any time.

Register map
------------

=============== ================ ============ ===========================================
Offset          Name             Access       Content
=============== ================ ============ ===========================================
0x0000          ID               RO           Block identity
0x0004          POC_CMD          WO           Protocol command
0x0008          POC_STATUS       RO           POC state and startup sub-state
0x000C          ERROR_FLAGS      W1C          Sticky error flags
0x0010          CYCLE_STATUS     RO           Macrotick, cycle count and segment
0x0014          ERROR_COUNT      RO           Correction-failed counter
0x0018          CHANNEL_STATUS   RO           Channel idle
0x001C          SLOT_STATUS      RO           Result of the last static slot
0x0020          MEMBERSHIP_LO    RO           Membership vector, nodes 0 to 31
0x0024          MEMBERSHIP_HI    RO           Membership vector, nodes 32 to 63
0x0028          WAKEUP_STATUS    RO, W1C      Wakeup outcome and received wakeup patterns
0x002C          CHAN_ERR_A       RO, clear    Error counters of channel A
0x0030          CHAN_ERR_B       RO, clear    Error counters of channel B
0x0034          MTS_CTRL         RW, W1C      Media test symbol request and reception
0x0038          TIME_LO          RO           Microtick in the cycle
0x003C          TIME_HI          RO           Macrotick and cycle copied by a TIME_LO read
0x0040          ECC_CFG          RW           Message RAM scrub interval
0x0044          ECC_STATUS       RO           Message RAM initialization
0x0048          ECC_COUNT        RO, clear    Corrected and uncorrectable reads
0x004C          ECC_CORR_REC     RO           First corrected read since IRQ_STATUS[21] was cleared
0x0050          ECC_UNCORR_REC   RO           First uncorrectable read since IRQ_STATUS[22] was cleared
0x0054          ECC_INJECT       RW           Error injection into one message RAM write
0x0100          NODE_CFG         RW, CONFIG   Node ID, coldstart, sync node, key slot
0x0104          LINE_CFG         RW, CONFIG   Rate, TSS length, channels, delay compensation
0x0108          CYCLE_CFG        RW, CONFIG   Cycle length, static slots
0x010C          STATIC_CFG       RW, CONFIG   Static slot length, action point, payload
0x0110          DYN_CFG          RW, CONFIG   Minislots
0x0114          SEG_CFG          RW, CONFIG   Symbol window, NIT
0x0118          SYNC_LIMITS      RW, CONFIG   Offset and rate correction limits
0x011C          SYNC_CFG         RW, CONFIG   Rate damping
0x0120          STARTUP_CFG      RW, CONFIG   Listen and noise timeouts
0x0124          POC_CFG          RW, CONFIG   Error limits
0x0128          MA_CFG           RW, CONFIG   Shadow delay
0x012C          MEMBER_SLOT      RW, CONFIG   Membership slot of one node ID
0x0200          IRQ_STATUS       W1C          Interrupt status
0x0204          IRQ_ENABLE       RW           Interrupt enables
0x0208          IRQ_LINE         RW           Interrupt line select
0x0210          TIMER0_CFG       RW           Absolute timer 0
0x0214          TIMER1_CFG       RW           Absolute timer 1
0x0218          REL_TIMER_CFG    RW           Relative timer
0x021C          REL_TIMER_COUNT  RO           Macroticks left on the relative timer
0x0300          SYNC_STATUS      RO           Last corrections
0x0304          SYNC_FLAGS       RO           Readings and flags of the last cycle
0x0308          CHAN_SLOT_A      RO           Last static slot with a status on channel A
0x030C          CHAN_SLOT_B      RO           Last static slot with a status on channel B
0x0310          SYNC_COUNT       RO           Sync frames listed for the last even and odd cycles
0x0314          OFFSET_HISTORY   RO           Offset corrections of the last even and odd cycles
0x0320..0x033C  SYNC_ID_EVEN0..7 RO           Sync frame slot IDs of the last even cycle
0x0340..0x035C  SYNC_ID_ODD0..7  RO           Sync frame slot IDs of the last odd cycle
0x0400..0x040C  NEW_DATA0..3     RO           New-data bits
0x0410..0x041C  TX_PENDING0..3   RO           Transmit-pending bits
0x0420          FIFO_STATUS      RO, W1C      FIFO fill and overflow
0x0424          FIFO_FILTER      RW, CONFIG   FIFO slot ID filter
0x0428          FIFO_CFG         RW, CONFIG   FIFO channels and null rejection
0x042C          DYN_STATUS       RO, W1C      Deferred dynamic frames and muted channels
0x0800..0x082C  GD_*             see below    Guardian control, status and configuration
0x0A00..0x0BFC  GD_SLOT_TABLE    RW, unarmed  Guardian static slot permissions
0x1000          IBF_CFG          RW           Input buffer, configuration word
0x1004          IBF_PTR          RW           Input buffer, length and pointer word
0x1008          IBF_CMD          WO           Input transfer command
0x100C          IBF_STATUS       RO           Input buffer status
0x1100..0x11FC  IBF_DATA         RW           Input buffer, 64 data words
0x1200          OBF_CFG          RO           Output buffer, configuration word
0x1204          OBF_PTR          RO           Output buffer, length and pointer word
0x1208          OBF_HDR          RO           Output buffer, received header word
0x120C          OBF_SLOT_STATUS  RO           Output buffer, slot status word
0x1210          OBF_CMD          WO           Output transfer command
0x1214          OBF_STATUS       RO           Output buffer status
0x1300..0x13FC  OBF_DATA         RO           Output buffer, 64 data words
=============== ================ ============ ===========================================

Control and status
------------------

**ID** (0x0000)

====== ======= ====== =========== =========================================
Bits   Field   Access Reset       Description
====== ======= ====== =========== =========================================
31:0   id      RO     0x53540100  Block identity
====== ======= ====== =========== =========================================

**POC_CMD** (0x0004)

====== ======= ====== ===== ================================================
Bits   Field   Access Reset Description
====== ======= ====== ===== ================================================
3:0    command WO     0     0 NOP, 1 CONFIG, 2 READY, 3 WAKEUP, 4 RUN,
                            5 ALLOW_COLDSTART, 6 HALT, 7 FREEZE
====== ======= ====== ===== ================================================

The write always answers OKAY. A command is issued only when byte lane 0 is
enabled. NOP is taken in every state and does nothing. A command that the
current state does not allow, and any of the codes 8 to 15, changes nothing
and sets ERROR_FLAGS[0]. A command has been taken, and either acted on or
refused, before its B response is sent, except READY as below. Like every
write, a command takes effect one clock after its last handshake. A FREEZE
stops the schedule in that clock, so no frame starts at an action point or a
shadow takeover microtick in it, and every read of POC_STATUS accepted from
the B handshake on returns HALT with running 0. A frame, CAS or MTS that has
started runs to its end (a dynamic frame as in *Stanger-TTCC protocol*,
section Transmit timing), and its transmit lock is released when it ends.
HALT from a running schedule takes effect at the end of the cycle. The next
cycle starts, and raises cycle_start, before the schedule stops. The room of
the dynamic segment is derived by shift and add from DYN_CFG and the rate, and
this ends 13 clk_i cycles after the last write that changes them. A READY
command issued earlier is held until then and taken at once after, so you can
read READY in POC_STATUS at the latest 17 cycles after the handshake of such a
write.

**POC_STATUS** (0x0008)

====== ================= ====== ===== ===========================================
Bits   Field             Access Reset Description
====== ================= ====== ===== ===========================================
3:0    state             RO     0     0 CONFIG, 1 READY, 2 WAKEUP, 3 STARTUP,
                                      4 NORMAL_ACTIVE, 5 NORMAL_PASSIVE, 6 HALT
7:4    startup           RO     0     Startup sub-state, 0 outside STARTUP
8      running           RO     0     The schedule is running
9      coldstart_allowed RO     0     ALLOW_COLDSTART has been given since the
                                      node last entered CONFIG or HALT
====== ================= ====== ===== ===========================================

The startup sub-states are listed in *Stanger-TTCC protocol*, section Startup.
The state, startup and coldstart_allowed fields come from the POC and change
together. The running bit follows the time base, which stops one clock after
the POC drops its run request.

**ERROR_FLAGS** (0x000C)

Each bit is set by its event and cleared by writing 1 to it.

====== ===================== ====== ===== ===================================================
Bits   Field                 Access Reset Set when
====== ===================== ====== ===== ===================================================
0      cmd_refused           W1C    0     A POC command was refused
1      config_check_failed   W1C    0     READY was refused by the configuration check
2      few_readings          W1C    0     A cycle had 1 to 3 sync readings
3      missing_sync          W1C    0     A cycle had no sync reading
4      offset_clamped        W1C    0     An offset correction was clamped
5      rate_clamped          W1C    0     A rate correction was clamped
6      tx_lock_late          W1C    0     A transmit lock was not granted by the action point
7      fetch_underrun_a      W1C    0     A frame on channel A was aborted for a missing word
8      fetch_underrun_b      W1C    0     A frame on channel B was aborted for a missing word
9      transient_overrun     W1C    0     A transient buffer word was overwritten before its
                                          commit copied it
10     ibf_refused           W1C    0     IBF_CMD was refused, for a busy shadow or its range
11     obf_refused           W1C    0     OBF_CMD was refused because the shadow was busy
12     fifo_overflow         W1C    0     A frame was dropped because the FIFO was full
13     correction_failed     W1C    0     A clock correction failed
====== ===================== ====== ===== ===================================================

Flags 2 to 5 are taken from the clock synchronization status once per
correction. Flag 6 is set by a late answer to media access and by a late lock
in the message handler alike. Flags 6 to 9 are never set in a legal
configuration. They exist to make an internal overrun visible.

**CYCLE_STATUS** (0x0010)

====== =========== ====== ===== ===========================================
Bits   Field       Access Reset Description
====== =========== ====== ===== ===========================================
13:0   macrotick   RO     0     Macrotick in the cycle
21:16  cycle       RO     0     Cycle count, 0 to 63
25:24  segment     RO     0     0 static, 1 dynamic, 2 symbol window, 3 NIT
====== =========== ====== ===== ===========================================

All fields read 0 while the schedule is not running (POC_STATUS[8] is 0),
whatever position the time base last held.

**ERROR_COUNT** (0x0014)

====== ================ ====== ===== ==========================================
Bits   Field            Access Reset Description
====== ================ ====== ===== ==========================================
3:0    correction_fails RO     0     Consecutive failed clock corrections,
                                     saturating at 15
====== ================ ====== ===== ==========================================

**CHANNEL_STATUS** (0x0018)

====== ====== ====== ===== ==================================================
Bits   Field  Access Reset Description
====== ====== ====== ===== ==================================================
0      idle_a RO     0     Channel A has been high for at least 11 bit times
1      idle_b RO     0     Channel B has been high for at least 11 bit times
====== ====== ====== ===== ==================================================

**SLOT_STATUS** (0x001C)

This register holds the result of the last slot, static or dynamic, updated at
every slot result while the schedule is running (*Stanger-TTCC protocol*,
section Frame validity).

====== ========= ====== ===== ===================================================
Bits   Field     Access Reset Description
====== ========= ====== ===== ===================================================
10:0   slot_id   RO     0     Slot number
16:11  status_a  RO     0     Channel A status, bits as in `Channel status`_
22:17  status_b  RO     0     Channel B status
23     delivered RO     0     A valid frame that is not a null frame was chosen
24     channel   RO     0     Chosen channel, 0 A, 1 B (0 when none)
30:25  cycle     RO     0     Cycle count of the slot
====== ========= ====== ===== ===================================================

**MEMBERSHIP_LO** (0x0020) and **MEMBERSHIP_HI** (0x0024)

Bit i of MEMBERSHIP_LO is node i, and bit i of MEMBERSHIP_HI is node 32 + i,
of the membership vector M of the last cycle end (*Stanger-TTCC protocol*,
section Membership and clique avoidance). Both reset to 0 and are cleared when
the schedule stops. A read of
MEMBERSHIP_LO also copies the upper half into a holding register, and
MEMBERSHIP_HI returns that copy, so read LO first and then HI to get one
vector whole even when a cycle ends between the two reads.

**WAKEUP_STATUS** (0x0028)

====== =========== ====== ===== ===============================================
Bits   Field       Access Reset Description
====== =========== ====== ===== ===============================================
1:0    result      RO     0     Outcome of the last WAKEUP: 0 none, 1 sent,
                                2 aborted by traffic, 3 collision
8      wus_rx_a    W1C    0     A wakeup symbol was received on channel A
9      wus_rx_b    W1C    0     A wakeup symbol was received on channel B
====== =========== ====== ===== ===============================================

The result is written when a WAKEUP ends and keeps its value until the next
one ends. A WAKEUP ended by FREEZE writes nothing. The node's own wakeup
pattern does not set wus_rx_a or wus_rx_b (*Stanger-TTCC protocol*, section
Wakeup).

**CHAN_ERR_A** (0x002C) and **CHAN_ERR_B** (0x0030)

====== ========= ====== ===== ==================================================
Bits   Field     Access Reset Description
====== ========= ====== ===== ==================================================
7:0    syntax    RO     0     Slots with syntax_err set on the channel
15:8   content   RO     0     Slots with content_err set on the channel
23:16  boundary  RO     0     Slots with boundary_err set on the channel
====== ========= ====== ===== ==================================================

Each counter counts slot results, static and dynamic, while the schedule runs
and saturates at 255. A write clears the counters whose byte lanes are enabled,
whatever the data, and answers OKAY. Byte lane 3 clears nothing. A slot end in
the clock in which a clearing write takes effect is counted after the clear, so
that counter then reads 1. Each increment sets IRQ_STATUS[20]. A saturated
counter does not increment and sets nothing.

**MTS_CTRL** (0x0034)

====== =========== ====== ===== ===============================================
Bits   Field       Access Reset Description
====== =========== ====== ===== ===============================================
0      request_a   W1S    0     Send a media test symbol on channel A in the
                                next symbol window. Reads 1 until it is sent
1      request_b   W1S    0     The same for channel B
2      refused     W1C    0     A request was written while the node was not
                                in NORMAL_ACTIVE, and was dropped
8      mts_rx_a    W1C    0     A media test symbol was received on channel A
                                in the symbol window
9      mts_rx_b    W1C    0     The same for channel B
====== =========== ====== ===== ===============================================

Pending requests are dropped when the node leaves NORMAL_ACTIVE. The media
access sends a symbol for each set request_a or request_b bit and clears the
bit when the symbol has been sent. A write of 1 to a request bit in the clock
in which its symbol is reported sent leaves the bit set, so the new request is
served in a later symbol window. A reception in the clock of a W1C write sets
its bit. A write sets and clears bits only through byte lanes 0 and 1.

**TIME_LO** (0x0038) and **TIME_HI** (0x003C)

TIME_LO returns in bits 20:0 the microtick in the cycle, 0 while the schedule is
not running. A read of TIME_LO also copies CYCLE_STATUS, as it stands at the
same instant, into a holding register that TIME_HI returns. Read TIME_LO first
and TIME_HI second to get the cycle count, macrotick and microtick of one
instant. TIME_HI has the layout of CYCLE_STATUS and resets to 0.

Message RAM protection registers
--------------------------------

These registers control and report the check code of the message RAM, which
`Message RAM protection`_ describes. They can be written in every POC state.

**ECC_CFG** (0x0040)

====== ============== ====== ===== ================================================
Bits   Field          Access Reset Description
====== ============== ====== ===== ================================================
11:0   scrub_interval RW     0     clk_i cycles from one scrub read request to the
                                   next, 1 to 3,900. 0 turns the scrub off
====== ============== ====== ===== ================================================

A write of a scrub_interval above 3,900 answers SLVERR and changes nothing, so
the scrub reads every word at least once in 100 ms whenever it runs. A new
interval counts from the next scrub request.

**ECC_STATUS** (0x0044)

====== ========= ====== ===== ===================================================
Bits   Field     Access Reset Description
====== ========= ====== ===== ===================================================
0      init_busy RO     1     The message RAM initialization is running
====== ========= ====== ===== ===================================================

**ECC_COUNT** (0x0048)

====== ============= ====== ===== ================================================
Bits   Field         Access Reset Description
====== ============= ====== ===== ================================================
15:0   corrected     RO     0     Reads that corrected one bit
31:16  uncorrectable RO     0     Reads that found an uncorrectable word
====== ============= ====== ===== ================================================

Each count saturates at 65,535 and counts every read of every client,
the scrub included, so a word read twice with the same error counts twice. A
write clears corrected when byte lane 0 or 1 is enabled, and uncorrectable when
byte lane 2 or 3 is enabled, whatever the data, and answers OKAY. A read in
the clock in which a clearing write takes effect is counted after the clear.

**ECC_CORR_REC** (0x004C) and **ECC_UNCORR_REC** (0x0050)

====== ======= ====== ===== ======================================================
Bits   Field   Access Reset Description
====== ======= ====== ===== ======================================================
10:0   address RO     0     Message RAM word address of the recorded read
14:12  client  RO     0     Client that read it: 0 encoder fetch, 1 transmit header
                            read, 2 host transfer, 3 receive commit, 4 scrub
31     valid   RO     0     The record holds a read
====== ======= ====== ===== ======================================================

ECC_CORR_REC records corrected reads and ECC_UNCORR_REC uncorrectable ones. A
record takes the address and client of a read that finds its IRQ_STATUS bit
(21 or 22) clear, which is the read that sets the bit, and keeps them while the
bit stays set. Clearing the bit clears valid and leaves address and client as
they were. A read in the clock in which the clearing write takes effect is the
first since the clear, so it sets the bit again and is recorded. A stream of
corrected reads therefore never overwrites the record of an uncorrectable one,
and each record names the first error since you last cleared its bit.

**ECC_INJECT** (0x0054)

====== ======= ====== ===== ========================================================
Bits   Field   Access Reset Description
====== ======= ====== ===== ========================================================
10:0   address RW     0     Message RAM word address
21:16  bit_a   RW     0     Code word bit to flip, 0 to 38
29:24  bit_b   RW     0     Second code word bit to flip when double is set, 0 to 38
30     double  RW     0     Flip bit_b as well
31     armed   RW     0     Write 1 to arm, 0 to disarm. Reads 1 until applied
====== ======= ====== ===== ========================================================

While armed, the next write granted to that address, whoever makes it, stores
the code word with bit_a, and with double also bit_b, inverted. Bits 0 to 31
are the data bits and 32 to 38 the check bits c0 to c6. armed then falls, so
the injection is applied once. The initialization writes after a reset are not
grants and take no injection, so an injection armed while ECC_STATUS[0] is 1
waits for the first granted write to its address. Writing the register while
armed replaces the pending injection. A write that leaves byte lane 3 disabled
keeps armed as it stands after any injection applied in that clock, so it never
arms an applied injection again. A write with bit_a above 38, or with double set and bit_b
above 38 or equal to bit_a, answers SLVERR and changes nothing. Use it to plant
single and double errors in any buffer word: arm it, then write the buffer
through IBF_CMD.

Protocol configuration
----------------------

The meaning of each parameter, and the configuration check run by the READY
command, are given in *Stanger-TTCC protocol*. Every register in this group is
RW while the POC is in CONFIG.

**NODE_CFG** (0x0100)

====== ========= ===== ======================================================
Bits   Field     Reset Description
====== ========= ===== ======================================================
5:0    node_id   0     Node ID, 0 to 63, sent in every frame
8      coldstart 0     The node may start the cluster
9      sync_node 0     The node sends sync frames in its key slot
25:16  key_slot  0     Static slot of startup and sync frames, 1 to the
                       number of static slots
====== ========= ===== ======================================================

**LINE_CFG** (0x0104, reset 0x00000350)

====== ============ ===== ======================================================
Bits   Field        Reset Description
====== ============ ===== ======================================================
1:0    rate         0     0 10 Mbit/s, 1 5 Mbit/s, 2 2.5 Mbit/s, 3 is kept
                          and acts as 10 Mbit/s
7:4    tss_len      5     TSS length in bits, 3 to 15
9:8    channels     3     Bit 0 channel A, bit 1 channel B. Channels of
                          the key slot's null frame, the CAS and WAKEUP.
                          Buffers and MTS_CTRL requests use the channels
                          they name, and both channels always receive
23:16  delay_comp_a 0     Delay compensation of channel A, microticks
31:24  delay_comp_b 0     Delay compensation of channel B, microticks
====== ============ ===== ======================================================

**CYCLE_CFG** (0x0108)

====== ============ ===== =========================================
Bits   Field        Reset Description
====== ============ ===== =========================================
13:0   cycle_len    0     Cycle length, macroticks, at most 16,000
25:16  static_slots 0     Number of static slots, 2 to 1,023
====== ============ ===== =========================================

**STATIC_CFG** (0x010C)

====== =============== ===== ===================================================
Bits   Field           Reset Description
====== =============== ===== ===================================================
10:0   static_slot_len 0     Static slot length, macroticks
21:16  action_point    0     Action point offset D, macroticks, 1 to 63
30:24  static_payload  0     Longest static payload, 16-bit words
====== =============== ===== ===================================================

**DYN_CFG** (0x0110)

====== ============ ===== ===================================================
Bits   Field        Reset Description
====== ============ ===== ===================================================
10:0   minislots    0     Number of minislots, 0 to 2,047
21:16  minislot_len 0     Minislot length, macroticks, 2 to 63
28:24  minislot_ap  0     Minislot action point, macroticks, 1 to 31
====== ============ ===== ===================================================

See *Stanger-TTCC protocol*, section Dynamic segment, and rules 9 and 10 of its
configuration check.

**SEG_CFG** (0x0114)

====== ============= ===== ===================================================
Bits   Field         Reset Description
====== ============= ===== ===================================================
7:0    symbol_window 0     Symbol window, macroticks
25:16  nit_len       0     Network idle time, macroticks, 2 to 1,023
====== ============= ===== ===================================================

**SYNC_LIMITS** (0x0118)

====== ============ ===== ===================================================
Bits   Field        Reset Description
====== ============ ===== ===================================================
15:0   offset_limit 0     Offset correction limit, microticks, 0 to 32,767
31:16  rate_limit   0     Rate correction limit, microticks. Values above
                          32,767 act as 32,767 in the corrections and the
                          latest-transmit check. Rule 3 of the
                          configuration check takes the field as written
====== ============ ===== ===================================================

**SYNC_CFG** (0x011C)

====== ========= ===== ===================================================
Bits   Field     Reset Description
====== ========= ===== ===================================================
3:0    rate_damp 0     Rate damping, microticks per double cycle
====== ========= ===== ===================================================

**STARTUP_CFG** (0x0120)

====== ============== ===== ===================================================
Bits   Field          Reset Description
====== ============== ===== ===================================================
15:0   listen_timeout 0     Listen timeout, nominal macroticks
31:16  noise_timeout  0     Noise timeout, nominal macroticks
====== ============== ===== ===================================================

**POC_CFG** (0x0124)

====== ============= ===== ===================================================
Bits   Field         Reset Description
====== ============= ===== ===================================================
3:0    passive_limit 0     Failed corrections that make the node passive,
                           0 never acts
7:4    halt_limit    0     Failed corrections that halt the node, 0 never
                           acts
11:8   active_return 0     Good double cycles before a passive node
                           returns to active, 0 never acts
15:12  recovery      0     Cycles without a valid frame from another node
                           after which an active or passive node restarts.
                           0 turns passive recovery off, and an active node
                           that sends no startup frames then restarts after 2
16     wakeup_ch     0     Channel that WAKEUP wakes, 0 A, 1 B. WAKEUP is
                           refused when LINE_CFG does not enable it
====== ============= ===== ===================================================

**MA_CFG** (0x0128)

====== ============ ===== ===================================================
Bits   Field        Reset Description
====== ============ ===== ===================================================
7:0    shadow_delay 0     Shadow takeover delay, bit times after the action
                          point, 0 disables shadow takeover
20:8   bg_margin    0     Guardian window margin in microticks, used only
                          by the configuration check (rule 12)
====== ============ ===== ===================================================

**MEMBER_SLOT** (0x012C)

The node keeps a table of 64 entries, one per node ID, that gives the static
slot in which a frame with that sender node ID counts for membership (see
*Stanger-TTCC protocol*, section Reception set). A write is merged by byte
lanes into the word that a read returns, like any register, and the merged
word selects the entry named by its node_id and stores its checked and slot
fields there. A read returns node_id and the fields of the selected entry,
which is the last word written. A write of byte lane 2 alone therefore
copies the previously selected entry into the one it names, so write all
four lanes to change an entry. Every entry is 0 after reset.

====== ============ ===== ===================================================
Bits   Field        Reset Description
====== ============ ===== ===================================================
9:0    slot         0     Static slot of the node ID. With checked set and
                          slot 0 the ID never counts
15     checked      0     The ID counts only in its slot. When 0 the ID
                          counts in every static slot
21:16  node_id      0     Entry written, and entry that reads return
====== ============ ===== ===================================================

Interrupts
----------

IRQ_STATUS (0x0200, W1C), IRQ_ENABLE (0x0204, RW) and IRQ_LINE (0x0208, RW)
share one bit layout. A status bit is set by its event and cleared by writing
1 to it. IRQ_LINE routes a bit to irq_o[0] when 0 and to irq_o[1] when 1. Each
line is high while any status bit routed to it is both set and enabled.

An event sets its status bit at the first clk_i edge after the clock in which
the event occurs, and irq_o follows the three registers at that same edge. The
line therefore rises one clock after the event when the bit is enabled, and
falls at the edge at which the W1C write, or the IRQ_ENABLE or IRQ_LINE write,
takes effect. irq_o comes straight from flops.

====== ================= ===========================================================
Bit    Source            Set when
====== ================= ===========================================================
0      cycle_start       A cycle starts while the schedule is running
1      rx_done           A delivered frame is committed into a receive buffer whose
                         irq_enable bit is set
2      tx_done           A frame is sent from a buffer whose irq_enable bit is set
3      fifo_not_empty    A frame is committed into the FIFO, on every commit
4      poc_state         The POC state changes, to any state
5      error             An ERROR_FLAGS bit goes from 0 to 1. A bit cleared and set
                         again in one cycle counts as newly set
6      ibf_done          An input transfer completes
7      obf_done          An output transfer completes, or a FIFO pop finds the
                         FIFO empty
8      correction_failed A clock correction fails
9      timer0            Absolute timer 0 fires
10     timer1            Absolute timer 1 fires
11     rel_timer         The relative timer fires
12     membership        M changes at a cycle end, or is cleared when the schedule
                         stops
13     minority          Clique avoidance sends the node from NORMAL_ACTIVE to
                         NORMAL_PASSIVE
14     wakeup_rx         A wakeup symbol from another node is received on either
                         channel
15     wakeup_done       A WAKEUP ends, with its outcome in WAKEUP_STATUS
16     bg_violation      The guardian counts a violation
17     bg_stuck          The guardian flags a channel stuck
18     bg_babble         The guardian flags a channel babbling
19     sync_flags        A cycle ends with few_readings, missing_sync or a clamp
20     chan_error        A CHAN_ERR_A or CHAN_ERR_B counter increments
21     ecc_corrected     A message RAM read corrected one bit
22     ecc_uncorrectable A message RAM read found an uncorrectable word
====== ================= ===========================================================

All three registers reset to 0.

Timers
------

The node has two absolute timers and one relative timer. An absolute timer
fires at one macrotick of the cycle, in the cycles that its cycle base and
repetition select. The relative timer fires after a number of macroticks. Each
timer is single-shot or continuous, and each sets its own bit in IRQ_STATUS
when it fires (bits 9, 10 and 11). The timer registers can be written in every
POC state.

**TIMER0_CFG** (0x0210) and **TIMER1_CFG** (0x0214)

====== ========== ====== ===== ==================================================
Bits   Field      Access Reset Description
====== ========== ====== ===== ==================================================
13:0   macrotick  RW     0     Macrotick in the cycle at which the timer fires
21:16  cycle_base RW     0     Cycle count of the first cycle that fires
26:24  repetition RW     0     r, the timer fires every 2^r cycles
30     continuous RW     0     Stay enabled after firing
31     enable     RW     0     The timer is armed. A single-shot timer clears
                               this bit when it fires
====== ========== ====== ===== ==================================================

A timer selects cycle c when (c & (2^r - 1)) equals (cycle_base & (2^r - 1)),
as in `Matching`_, and a repetition of 7 behaves as 6. The timer fires when the
time base starts its macrotick in a selected cycle while the schedule runs
(POC_STATUS[8]). Macrotick m starts at the clk_i edge after which CYCLE_STATUS
shows m, and the timer's IRQ_STATUS bit is set at the next edge, one clock
later, with irq_o as described in `Interrupts`_. A write of a macrotick that
is not smaller than cycle_len is accepted, and the timer stays armed but never
fires, because no cycle reaches that macrotick.

* The schedule runs in STARTUP once the node has started or integrated, and in
  NORMAL_ACTIVE and NORMAL_PASSIVE, so the timers fire there alike. In startup
  the cycle count is the one the node has started or taken on integration.
* When the node integrates, its time base is loaded in mid-cycle. The
  macrotick it is loaded with does not fire a timer, and the timers fire from
  the next macrotick on.
* While the schedule does not run (CONFIG, READY, WAKEUP, HALT, and STARTUP
  before the node starts or integrates) an absolute timer never fires. It
  keeps its register, so a single-shot timer that has not fired stays enabled
  and fires at its next selected macrotick once the schedule runs again.
* A write takes effect one clock after its last handshake, like every write.
  A write that takes effect at the edge at which macrotick m starts decides
  the firing at m from the new value. A write that takes effect one edge
  later leaves that firing to the old value, so a timer due at m still fires.
  The written value then stands, enable bit included. A timer enabled by a
  write fires at its next selected macrotick, which can be in the running
  cycle.

**REL_TIMER_CFG** (0x0218)

====== ========== ====== ===== ==================================================
Bits   Field      Access Reset Description
====== ========== ====== ===== ==================================================
23:0   count      RW     0     Macroticks from the start to the firing. 0 acts
                               as 1
30     continuous RW     0     Start again from count after firing
31     enable     RW     0     The timer runs. A single-shot timer clears this
                               bit when it fires
====== ========== ====== ===== ==================================================

**REL_TIMER_COUNT** (0x021C)

====== ========== ====== ===== ==================================================
Bits   Field      Access Reset Description
====== ========== ====== ===== ==================================================
23:0   left       RO     0     Macroticks left until the timer fires, the firing
                               one included. It reads 0 while the timer is
                               disabled, and after a start with count 0
====== ========== ====== ===== ==================================================

Every write to REL_TIMER_CFG that leaves enable set starts the timer again:
REL_TIMER_COUNT takes the count from the clock edge at which the write takes
effect, and the timer fires at the count-th macrotick start from that edge
on, a macrotick starting at that edge included. Each macrotick start lowers REL_TIMER_COUNT by 1, and the one that finds
1 (or 0) fires the timer instead. A continuous timer then reloads count, so it
fires every count macroticks. A single-shot timer clears enable and
REL_TIMER_COUNT. A write that clears enable stops the timer and clears
REL_TIMER_COUNT. The IRQ_STATUS[11] latency is that of the absolute timers.

The relative timer counts in every POC state. While the schedule runs it counts
the corrected macroticks of the time base. While it does not run, the time base
still makes macroticks at the nominal rate (*Stanger-TTCC protocol*, section
Macrotick generation), and the timer counts those. One macrotick can be
shorter or longer than nominal where the schedule starts or stops, and the
load on integration is no macrotick start. A write that takes effect one edge
after macrotick m starts leaves the firing at m to the old register, as for the
absolute timers.

Clock synchronization status
----------------------------

The clock synchronization registers change once per cycle, when the
corrections of the cycle are ready (*Stanger-TTCC protocol*, section Failures
and flags).

**SYNC_STATUS** (0x0300)

====== ====== ====== ===== ===========================================================
Bits   Field  Access Reset Description
====== ====== ====== ===== ===========================================================
15:0   offset RO     0     Offset correction of the last cycle, signed microticks
31:16  rate   RO     0     Rate correction in use, signed microticks per cycle
====== ====== ====== ===== ===========================================================

**SYNC_FLAGS** (0x0304)

These flags describe the last offset computation. Unlike ERROR_FLAGS, they are
replaced every cycle.

====== ============== ====== ===== =========================================
Bits   Field          Access Reset Description
====== ============== ====== ===== =========================================
3:0    readings       RO     0     Number of sync readings, saturating at 15
4      few_readings   RO     0     1 to 3 readings
5      missing_sync   RO     0     No reading
6      offset_clamped RO     0     The offset correction was clamped
7      rate_clamped   RO     0     The rate correction was clamped, always 0
                                   after an even cycle
====== ============== ====== ===== =========================================

**CHAN_SLOT_A** (0x0308) and **CHAN_SLOT_B** (0x030C)

Each holds the last static slot in which its channel had a status that is not
0, that is, activity, a frame or an error on that channel. It is updated at the
static slot end, like SLOT_STATUS, and keeps its value through slots in which
the channel saw nothing.

====== ======== ====== ===== =====================================================
Bits   Field    Access Reset Description
====== ======== ====== ===== =====================================================
10:0   slot_id  RO     0     Slot number
16:11  status   RO     0     Channel status, bits as in `Channel status`_
22:17  cycle    RO     0     Cycle count of the slot
====== ======== ====== ===== =====================================================

**SYNC_COUNT** (0x0310), **SYNC_ID_EVEN0..7** (0x0320 to 0x033C) and
**SYNC_ID_ODD0..7** (0x0340 to 0x035C)

These list the slot IDs of the sync frames whose deviations entered the clock
synchronization in the last even and the last odd cycle, in the order the
readings were taken. The own reading of a sync
node is listed under its key slot. A list holds at most 15 entries. Entry 2i
is in bits 9:0 of word i and entry 2i + 1 in bits 25:16, and entries past the
count read 0. A list and its count are replaced together, at the same moment
as SYNC_FLAGS is taken into ERROR_FLAGS, which is the start of the next cycle
or the stop of the schedule.

====== ========== ====== ===== =====================================================
Bits   Field      Access Reset Description
====== ========== ====== ===== =====================================================
3:0    even       RO     0     Entries in the even list
11:8   odd        RO     0     Entries in the odd list
21:16  even_cycle RO     0     Cycle count of the even list
29:24  odd_cycle  RO     0     Cycle count of the odd list
====== ========== ====== ===== =====================================================

**OFFSET_HISTORY** (0x0314)

====== ====== ====== ===== ===========================================================
Bits   Field  Access Reset Description
====== ====== ====== ===== ===========================================================
15:0   even   RO     0     Offset correction of the last even cycle, signed microticks
31:16  odd    RO     0     Offset correction of the last odd cycle, signed microticks
====== ====== ====== ===== ===========================================================

OFFSET_HISTORY is updated with the sync lists. Together with SYNC_STATUS it
gives the corrections that the node measured and applied in both cycles of the
last pair. The values are after the limits of SYNC_LIMITS, and SYNC_FLAGS
tells whether a limit acted in the last cycle.

Buffer status and FIFO
----------------------

**NEW_DATA0..3** (0x0400, 0x0404, 0x0408, 0x040C) are read-only. Bit j of
NEW_DATAi is the new-data bit of buffer 32i + j. It is set when a delivered
frame is committed into the buffer, and cleared by an output transfer that
reads the buffer's data and by a configuration write to the buffer.

**TX_PENDING0..3** (0x0410 to 0x041C) are read-only with the same layout, and
show the transmit-pending bit of each buffer. It is set by an input transfer
with set_pending, and cleared by a configuration write to the buffer, when a
static buffer without the continuous bit has been sent, and when a dynamic
buffer has been sent.

**FIFO_STATUS** (0x0420)

====== ======== ====== ===== ===============================================
Bits   Field    Access Reset Description
====== ======== ====== ===== ===============================================
7:0    frames   RO     0     Frames in the FIFO
8      overflow W1C    0     A frame was dropped since this bit was cleared
====== ======== ====== ===== ===============================================

**DYN_STATUS** (0x042C)

====== =============== ====== ===== ===============================================
Bits   Field           Access Reset Description
====== =============== ====== ===== ===============================================
0      deferred_a      W1C    0     A pending dynamic frame on channel A failed the
                                    latest-transmit check and stays pending
1      deferred_b      W1C    0     The same for channel B
8      muted_a         W1C    0     Channel A was muted for the rest of a dynamic
                                    segment
9      muted_b         W1C    0     The same for channel B
22:16  deferred_buffer RO     0     Buffer of the last deferred frame
====== =============== ====== ===== ===============================================

The rules that set these bits are in *Stanger-TTCC protocol*, section Dynamic
segment. A write answers OKAY in every POC state and clears only the W1C bits
written with 1 in an enabled byte lane.

**FIFO_FILTER** (0x0424, RW, CONFIG)

====== ========== ===== ===============================================
Bits   Field      Reset Description
====== ========== ===== ===============================================
10:0   slot_value 0     Slot ID value
26:16  slot_mask  0     Slot ID mask, a 1 bit is compared
====== ========== ===== ===============================================

**FIFO_CFG** (0x0428, RW, CONFIG)

====== =========== ===== ===============================================
Bits   Field       Reset Description
====== =========== ===== ===============================================
0      channel_a   0     Frames chosen from channel A may enter
1      channel_b   0     Frames chosen from channel B may enter
2      reject_null 0     No effect, because null frames never enter the
                           FIFO
====== =========== ===== ===============================================

Input and output buffers
------------------------

**IBF_CFG** (0x1000, RW) and **IBF_PTR** (0x1004, RW) are the configuration
word and the length and pointer word of the host half of the input buffer, in
the layouts of `Buffer words`_. Both halves reset to 0. **IBF_DATA** (0x1100
to 0x11FC, RW) are its 64 data words, which are not reset. A write with only
some byte lanes enabled changes only those bytes.

**IBF_CMD** (0x1008)

====== =========== ====== ===== ===========================================================
Bits   Field       Access Reset Description
====== =========== ====== ===== ===========================================================
6:0    buffer      WO     0     Target buffer
8      write_cfg   WO     0     Write words 0 and 1 of the buffer from IBF_CFG and IBF_PTR
9      write_data  WO     0     Write the buffer's data from IBF_DATA
10     set_pending WO     0     Set the buffer's transmit-pending bit
====== =========== ====== ===== ===========================================================

IBF_CMD reads 0.

**IBF_STATUS** (0x100C)

====== =========== ====== ===== ==================================================
Bits   Field       Access Reset Description
====== =========== ====== ===== ==================================================
0      shadow_busy RO     0     The shadow half is being moved into the message RAM
14:8   buffer      RO     0     Target buffer of the last accepted command
16     ecc_error   RO     0     The last completed input transfer wrote nothing,
                                    because word 1 of its buffer was uncorrectable
====== =========== ====== ===== ==================================================

**OBF_CFG**, **OBF_PTR**, **OBF_HDR** and **OBF_SLOT_STATUS** (0x1200 to
0x120C, RO) are the four header words of the buffer in the host half of the
output buffer. Both halves of these four registers reset to 0. **OBF_DATA**
(0x1300 to 0x13FC, RO) are its 64 data words, which are not reset.

**OBF_CMD** (0x1210)

====== ========= ====== ===== ===========================================================
Bits   Field     Access Reset Description
====== ========= ====== ===== ===========================================================
6:0    buffer    WO     0     Source buffer, ignored for a FIFO pop
8      read_hdr  WO     0     Read the four header words
9      read_data WO     0     Read the buffer's data
10     fifo_pop  WO     0     Read the oldest FIFO frame, header and data
====== ========= ====== ===== ===========================================================

OBF_CMD reads 0.

**OBF_STATUS** (0x1214)

====== =========== ====== ===== ==================================================
Bits   Field       Access Reset Description
====== =========== ====== ===== ==================================================
0      shadow_busy RO     0     The shadow half is being filled
14:8   buffer      RO     0     Buffer whose content is in the host half
15     fifo_empty  RO     0     The FIFO was empty at the last pop. Only a pop
                                    changes this bit
16     ecc_error   RO     0     A word moved into the host half by its transfer
                                    was uncorrectable
====== =========== ====== ===== ==================================================

Guardian registers
==================

The guardian registers live in the bg_clk_i domain. An access crosses to it
through a handshake and takes about ten clk_i and bg_clk_i cycles longer than
an access to the other registers. While the bg_clk_i domain is in reset, every
access to 0x0800 to 0x0BFC answers SLVERR and changes nothing, and the rest of
the host port works as usual. The host port learns that the domain has left
reset through a synchronizer, so these accesses answer SLVERR until about 4
clk_i cycles after its internal release. After a reset of rst_n_i alone, an
access waits a few cycles for the handshake to restart and then completes
normally. An access in flight when rst_n_i is asserted gets no response, and
a write then takes effect whole or not at all. Its answer never reaches a
later access, even when it was waiting through the table clear that follows
a reset of the bg_clk_i domain. Unlisted offsets in the range answer SLVERR, and
so does a write to a read-only register. A read of GD_CTRL returns 0. Every
guardian register resets to 0, and only a reset of the bg_clk_i domain resets
them. The rules they configure are in *Stanger-TTCC protocol*, section Bus
guardian.

The configuration registers (GD_LINE_CFG to GD_RATE_CFG and GD_SLOT_TABLE) are
RW while the guardian is unarmed, and WSTRB is honoured on them. Once armed they
are read-only: a write answers SLVERR and changes nothing, even with no byte
lane enabled, and only a reset of the bg_clk_i domain unlocks them and returns
the guardian registers to their reset values.

=============== ================ ============ ===========================================
Offset          Name             Access       Content
=============== ================ ============ ===========================================
0x0800          GD_CTRL          WO           Arm, clear flags
0x0804          GD_STATUS        RO           State, flags and violation count
0x0808          GD_MEASURED      RO           Length of the last accepted cycle
0x080C          GD_RATE          RO           Length of the last accepted rate interval
0x0810          GD_LINE_CFG      RW, unarmed  Rate, TSS length, ticks per macrotick
0x0814          GD_CYCLE_CFG     RW, unarmed  Cycle length, static slots
0x0818          GD_STATIC_CFG    RW, unarmed  Static slot length, D, takeover delay
0x081C          GD_SEG_CFG       RW, unarmed  Dynamic segment and symbol window
0x0820          GD_WINDOW_CFG    RW, unarmed  Window margin, key slot
0x0824          GD_LISTEN_CFG    RW, unarmed  Listen timeout, stuck limit
0x0828          GD_LIMIT_CFG     RW, unarmed  Babble limit, cycle tolerance
0x082C          GD_RATE_CFG      RW, unarmed  Rate bound
0x0A00..0x0BFC  GD_SLOT_TABLE    RW, unarmed  Permission of every static slot
=============== ================ ============ ===========================================

**GD_CTRL** (0x0800)

====== ============= ====== ==================================================
Bits   Field         Access Description
====== ============= ====== ==================================================
0      arm           WO     Arm the guardian. Ignored when it is armed already
8      clear_babble  WO     Clear the babble flag of channel A and unblock it
9      clear_babble  WO     Clear the babble flag of channel B and unblock it
10     clear_stuck   WO     Clear the stuck flag of channel A
11     clear_stuck   WO     Clear the stuck flag of channel B
====== ============= ====== ==================================================

A bit acts only when its byte lane is enabled, and a write answers OKAY unless
arming fails. Clearing a flag that is not set does nothing. Arming checks the
configuration first. The write answers SLVERR and the guardian stays unarmed
in these cases:

* the margin is not smaller than D x ticks_per_mt,
* the idle time after which the startup window opens (L_o in *Stanger-TTCC
  protocol*, section Bus guardian, Startup window) is shorter than
  cycle_len,
* a slot from 1 to 1,023 is marked shadow on either channel and the takeover
  delay in ticks (shadow_delay x 8 x 2^rate) is shorter than D x ticks_per_mt
  plus twice the margin,
* the static slot is shorter than 24 ticks (static_slot_len x
  ticks_per_mt).

The clear bits of the same write act in either case.

The guardian computes its schedule figures from the configuration registers
with one shared multiplier, one figure after the other, and starts again after
every write to GD_LINE_CFG through GD_RATE_CFG. This takes 165 bg_clk_i
cycles (about 2.1 us). An arming write that arrives earlier waits until the
figures are ready, so its response can come up to 165 bg_clk_i cycles later
than usual. A write to GD_SLOT_TABLE does not restart the computation.

**GD_STATUS** (0x0804)

====== ============== ====== ===== ================================================
Bits   Field          Access Reset Description
====== ============== ====== ===== ================================================
2:0    state          RO     0     0 UNARMED, 1 UNSYNC, 2 PROVISIONAL, 3 SYNC,
                                   4 BLOCKED
8      stuck_a        RO     0     Channel A was low for longer than the stuck limit
9      stuck_b        RO     0     Channel B was low for longer than the stuck limit
10     babble_a       RO     0     Channel A is blocked for babbling
11     babble_b       RO     0     Channel B is blocked for babbling
12     startup_window RO     0     The startup window is open
13     rate_known     RO     0     A rate interval has been accepted
31:16  violations     RO     0     Violations counted, saturating at 65,535
====== ============== ====== ===== ================================================

**GD_MEASURED** (0x0808) and **GD_RATE** (0x080C) hold in bits 20:0 the
bg_clk_i ticks of the last accepted cycle and of the last accepted interval of
1,024 nominal engine macroticks. Both read 0 until the first is accepted.

**GD_LINE_CFG** (0x0810): rate in 1:0 (as LINE_CFG, code 3 behaves as 0),
tss_len in 7:4, ticks_per_mt in 14:8 (bg_clk_i ticks per nominal macrotick, 80
for 1 us).

**GD_CYCLE_CFG** (0x0814): cycle_len in 13:0 (macroticks), static_slots in
25:16.

**GD_STATIC_CFG** (0x0818): static_slot_len in 10:0 (macroticks),
action_point (D) in 21:16 (macroticks), shadow_delay in 31:24 (bit times).

**GD_SEG_CFG** (0x081C): dynamic segment length in 13:0 (macroticks), symbol
window in 23:16 (macroticks), and the permissions dynamic A (24), dynamic B
(25), symbol A (26) and symbol B (27).

**GD_WINDOW_CFG** (0x0820): margin in 12:0 (bg_clk_i ticks), key_slot in
25:16.

**GD_LISTEN_CFG** (0x0824): listen timeout in 15:0 and stuck limit in 31:16,
both in nominal macroticks. Set the listen timeout to the engine's
(STARTUP_CFG). The guardian opens its startup window that much earlier than
the listen timeout as the drift at the rate bound and its idle detection
need, so that the engine's CAS finds it open with both oscillators at their
bounds. The rule is in *Stanger-TTCC protocol*, section Bus guardian, Startup
window.

**GD_LIMIT_CFG** (0x0828): babble limit in 15:0 (nominal macroticks) and cycle
tolerance in 31:16 (bg_clk_i ticks).

**GD_RATE_CFG** (0x082C): rate bound in 15:0, in ppm of the nominal rate.

**GD_SLOT_TABLE** (0x0A00 to 0x0BFC) holds four bits for every static slot.
Bits 4j + 3 to 4j of word w belong to slot 8w + j + 1, with channel A in the
lower two bits and channel B in the upper two: 0 closed, 1 owner, 2 shadow,
3 closed. The word of slot 1,024 exists, and that slot never opens. After a
reset of the bg_clk_i domain the guardian clears the table to closed in its
first 128 bg_clk_i cycles, and an access in that time waits.

Message buffers
===============

The message RAM holds 2,048 words of 32 bits. Words 0 to 511 are the header
section, four words for each of the 128 buffers, so buffer b occupies words
4b to 4b + 3. Words 512 to 2,047 are the data section, which the buffers share
through their pointers. You never address the message RAM directly. You reach
it through the input and output buffers.

A buffer's data start at its pointer and take ceil(length / 2) words, where
length is the payload length in 16-bit words from word 1. Payload byte 4i + j
is bits [8j+7:8j] of data word i, and a partial last word carries zero upper
bytes.

Buffer range
------------

IBF_CMD checks the data range of the buffer before it accepts a command that
writes a configuration or data. The range starts at the pointer and takes
ceil(length / 2) words, with the pointer and length of the command when it
also writes the configuration, and otherwise with those stored in the buffer.
A command that fails answers SLVERR, sets ERROR_FLAGS[10], does not swap the
halves and changes nothing.

* A configuration write that enables the buffer needs a pointer of at least
  512 and pointer + ceil(length / 2) <= 2,048.
* A data write with a length that is not 0 needs the range inside the data
  section in the same way.
* A configuration write that enables the buffer, and every data write, must
  not overlap the range of any other enabled buffer when the length is not 0.
  Two ranges overlap when they share a word, and a range of length 0 overlaps
  nothing.
* A command that leaves the buffer disabled and writes no data is not
  checked.

The overlap test holds whether the target buffer is enabled or not, so a data
write through a disabled buffer, alone or together with its configuration,
never reaches the data of an enabled buffer, which only a transfer holding
that buffer's lock may write. The ranges of disabled buffers are not compared,
so a data write can cover words that another disabled buffer points to. The
range of an enabled buffer never overlaps that of another enabled buffer, so
the overlap test never refuses a data write alone through an enabled buffer.
A command is checked only while the shadow half is free, so the check sees
the configuration that every earlier command wrote.

A busy shadow half is tested first, so a command that finds the shadow busy is
refused for that reason whatever its range.

Buffer words
------------

Word 0, configuration. You write it through IBF_CFG.

====== ============ ========================================================
Bits   Field        Description
====== ============ ========================================================
31     enable       The buffer takes part in matching
30:27  reserved     Write 0
26     shadow       A transmit buffer of a static slot is the shadow of
                    the slot's master
25     irq_enable   The buffer raises rx_done or tx_done
24     fifo         The buffer is part of the receive FIFO
23     continuous   A transmit buffer stays pending after it is sent
22     transmit     1 transmit buffer, 0 receive buffer
21     channel_b    The buffer serves channel B
20     channel_a    The buffer serves channel A
19:17  repetition   r, the buffer matches every 2^r cycles
16:11  cycle_base   Cycle count of the first match
10:0   slot_id      Static slot (1 to N) or dynamic slot (N + 1 to
                    2,047) of the buffer
====== ============ ========================================================

Word 1, length and pointer. You write it through IBF_PTR.

====== ============ ========================================================
Bits   Field        Description
====== ============ ========================================================
31:21  reserved     Write 0
20:10  pointer      Word address of the data, 512 to 2,047
9:7    reserved     Write 0
6:0    length       Payload length, 16-bit words, 0 to 127
====== ============ ========================================================

Word 2, received header. The node writes it when it commits a delivered frame,
and clears it on a configuration write.

====== ============ ========================================================
Bits   Field        Description
====== ============ ========================================================
31     startup      Startup flag of the frame
30     sync         Sync flag of the frame
29:24  node_id      Sender node ID
23:17  length       Received payload length, 16-bit words
16:11  cycle        Cycle count of the frame
10:0   slot_id      Slot ID of the frame
====== ============ ========================================================

Word 3, slot status. The node writes it at the end of every slot that a
receive buffer matches, keeps the transmit-pending bit of a transmit buffer in
it, and clears it on a configuration write.

====== =============== =====================================================
Bits   Field           Description
====== =============== =====================================================
31     new_data        New-data bit of the buffer when it was read
30     tx_pending      Transmit-pending bit of a transmit buffer
29:22  reserved        0
21     length_mismatch The received length differs from the configured one
20:15  cycle           Cycle count of the slot
14     channel         Chosen channel, 0 A, 1 B
13     membership      Membership flag of the chosen frame
12     null_frame      Null flag of the chosen frame
11:6   status_b        Channel B status
5:0    status_a        Channel A status
====== =============== =====================================================

Channel status
--------------

Each of status_a and status_b, in word 3 and in SLOT_STATUS, has this layout.
The rules that set the bits are in *Stanger-TTCC protocol*, section Frame
validity.

==== ============ ===================================================
Bit  Field        Set when
==== ============ ===================================================
5    valid_frame  The slot held a valid frame on the channel
4    syntax_err   A coding, CRC or length error, or a symbol in the slot
3    content_err  Wrong slot ID or cycle count, or a later frame in the slot
2    boundary_err A frame crossed a slot boundary
1    tx_conflict  The node sent, and the slot's frame is not a valid
                  frame with the node's own ID
0    activity     The channel was active during the slot
==== ============ ===================================================

Matching
--------

A buffer matches slot s in cycle c when it is enabled, its slot_id is s, and
(c & (2^r - 1)) equals (cycle_base & (2^r - 1)). A repetition of 7 behaves as 6,
because the cycle count has 6 bits.

* For transmission, the lowest-numbered enabled transmit buffer that matches
  and serves a channel is sent on that channel. One buffer can serve both.
  In a static slot, a pending buffer is sent as a data frame, a buffer that is
  not pending as a null frame of its configured length. After a data frame,
  the pending bit of a buffer without the continuous bit is cleared. In a
  dynamic slot, only a pending buffer is sent, and its pending bit is cleared
  after the frame whatever its continuous bit.
* When that lowest matching transmit buffer of a static slot has the shadow
  bit, the node sends on the channel only as a shadow, after its takeover
  delay (*Stanger-TTCC protocol*, section Shadow takeover). The shadow bit has
  no effect on receive buffers and in dynamic slots.
* For reception, the chosen frame of the slot goes to the lowest-numbered
  enabled receive buffer, not in the FIFO, that matches and serves the chosen
  channel. The node copies min(ceil(received length / 2), ceil(configured
  length / 2)) data words, then writes word 2 and word 3, and sets the
  new-data bit. For a null frame it writes word 3 alone, to a buffer that
  serves the chosen channel. For a slot without a valid frame on either
  channel it writes word 3 alone to the lowest matching receive buffer that
  serves either channel. The new-data bit is left as it stood in both
  cases.
* A delivered frame that no receive buffer takes goes to the FIFO when
  (slot ID & slot_mask) equals (slot_value & slot_mask) and its chosen channel
  is enabled in FIFO_CFG. Otherwise it is dropped. The copy into a FIFO buffer
  uses that buffer's configured length.

The FIFO is the ring of enabled receive buffers with the fifo bit, in
ascending number. A member holds a FIFO frame while its new-data bit is set,
and FIFO_STATUS[7:0] counts these frames. A frame goes into the buffer after
the last one filled or skipped (see Message RAM protection). When that buffer
still has its new-data bit set the FIFO is full, so the new frame is dropped
and FIFO_STATUS[8] and ERROR_FLAGS[12] are set. Every frame stored sets
IRQ_STATUS[3].

A data read or a configuration write of a member that holds a frame removes
that frame from the FIFO. The count falls by one and a pop passes that buffer
by. A configuration write that changes which buffers belong to the FIFO
empties it. The new-data bits of the members are cleared, FIFO_STATUS[7:0]
returns to 0 and the next frame goes into the lowest-numbered member.

A configuration write through IBF_CMD also updates the match table at once.
It first clears the buffer's new-data and pending bits and sets words 2 and 3
to 0. A set_pending in the same command sets the pending bit again after the
data. Every word is 0 after the initialization that follows a reset, so you
must write the configuration of every buffer you use before you read it or
send from it.

Message RAM protection
======================

Every message RAM word is stored with 7 check bits of a Hsiao (39,32) code, so
one flipped bit is corrected and any two flipped bits are detected. The check
bits sit in macros of their own at the same word address as the data, so the
address map does not change. Bits 0 to 31 of a code word are the data bits d0
to d31, and bits 32 to 38 are the check bits c0 to c6. Each check bit is the
exclusive OR of the data bits in its row of the table. Every data bit enters
exactly three check bits, and no two data bits enter the same three, so data
word 0 has check bits 0.

===== =========== ==========================================================
Check Mask        Data bits
===== =========== ==========================================================
c0    0x00001FFF  0 to 12
c1    0x007FE00F  0, 1, 2, 3, 13 to 22
c2    0x1F81E0F0  4, 5, 6, 7, 13, 14, 15, 16, 23 to 28
c3    0x638E2311  0, 4, 8, 9, 13, 17, 18, 19, 23, 24, 25, 29, 30
c4    0xACB24D22  1, 5, 8, 10, 11, 14, 17, 20, 21, 23, 26, 27, 29, 31
c5    0xD5549644  2, 6, 9, 10, 12, 15, 18, 20, 22, 24, 26, 28, 30, 31
c6    0xFA691888  3, 7, 11, 12, 16, 19, 21, 22, 25, 27, 28, 29, 30, 31
===== =========== ==========================================================

Reading a word
--------------

On every read the 7 check bits are computed again from the stored data and
compared with the stored check bits. The 7-bit difference, the syndrome,
decides the outcome.

=============================================== ==============================
Syndrome                                        Outcome
=============================================== ==============================
0                                               Clean
Equal to the column of data bit j (its three    Corrected, data bit j is
check bits)                                     inverted
One bit set, check bit i                        Corrected, the data are used
                                                as read
Any other value                                 Uncorrectable, the data are
                                                used as read
=============================================== ==============================

Every corrected read increments ECC_COUNT[15:0] and sets IRQ_STATUS[21], and
every uncorrectable read increments ECC_COUNT[31:16] and sets IRQ_STATUS[22].
ECC_CORR_REC and ECC_UNCORR_REC hold the first of each since its bit was
cleared. A corrected word is written back with good check bits (see
`Write-back`_). An uncorrectable word is never written back, and what its
reader does with it is given in `Uncorrectable words`_.

The message RAM port grants one access per clk_i cycle with fixed priority:
encoder fetch (channel A before B), transmit header read, write-back, host
transfer, receive commit, scrub. A reader receives its word two clk_i cycles
after its grant, checked and corrected.

Write-back
----------

A corrected read, by any client including the scrub, queues a write of the
corrected word to its address. The queue holds more entries than there can be
reads in flight, so back-to-back corrected reads lose no write-back, and a
waiting write-back is granted ahead of host transfers, commits and the scrub.
A write-back is dropped when a write to the same address was granted after
the read that found the error, because the newer word stands. A write-back is
a write like any other for ECC_INJECT.

The queue has 3 entries. A read of any client is granted only while the
queued write-backs and the reads in flight, at most 2, number 3 or fewer.
Otherwise the waiting write-back goes first, so a read waits at most one
clk_i cycle for room and no write-back is ever lost.

Scrub
-----

While ECC_CFG.scrub_interval is not 0, the scrub reads one word every
scrub_interval clk_i cycles, walking the addresses from 0 to 2,047 and
starting again at 0. The walk starts at address 0 after a reset. Writing an
interval of 0 withdraws a waiting request, and the walk carries on from the
next address when the scrub is turned on again. The interval is counted from one scrub request to the
next, and a request waits at the lowest priority until it is granted, so at
the largest interval of 3,900 cycles every word is read at least once in
2,048 x 3,900 cycles (99.8 ms) on a RAM that is not saturated. The scrub
takes no buffer lock. A corrected word found by the scrub is written back, and
an uncorrectable one is counted and flagged only.

Initialization
--------------

After the internal release of rst_n_i the message handler writes every word,
from address 0 to 2,047, with zero data and its check bits (all 0), one word
per clk_i cycle, 2,048 cycles (25.6 us at 80 MHz). ECC_STATUS[0] is 1 while
it runs. No client is granted meanwhile:

* Registers answer as usual from the first cycle after the reset.
* An IBF_CMD or OBF_CMD is accepted, or refused, as usual. Its transfer waits
  for the end of the initialization and then completes.
* READY is refused by the configuration check (*Stanger-TTCC protocol*,
  section Configuration check), so no frame is sent or committed before the
  initialization ends.

A reset during the initialization starts it again from address 0. After it,
every buffer reads as disabled with zero words and the match table is empty.

Uncorrectable words
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Reader
     - Outcome
   * - Encoder fetch of a payload word
     - The word is used as read and the frame is sent at its full length and
       timing with its CRC-32C inverted, so every receiver rejects it while
       slot and minislot counting stay aligned. No underrun flag is set. The
       node's own read-back of that frame sets no tx_conflict. The other
       status bits show what was read back, and because the frame is not
       valid the node's own membership bit is not set.
   * - Transmit header read of word 1 under the transmit lock
     - The channel is treated as if no buffer matched the slot, so nothing
       is sent from that buffer, and the lock is released. When the buffer
       serves both channels, both are treated so. In the key slot
       the startup or sync null frame of *Stanger-TTCC protocol*, section
       Media access, is sent as without a buffer.
   * - Receive commit, which reads word 1 of its target buffer under the
       buffer's lock before it writes
     - Nothing is written, the new-data bit is left as it stood and no
       rx_done is raised.
   * - Receive commit into the FIFO, reading word 1 of the next FIFO buffer
     - That buffer is skipped. The frame goes to the next FIFO buffer after
       it, under the usual full test. A skipped buffer holds no frame, the
       FIFO count does not include it, and a pop never returns it. The next
       commit starts after the skipped buffer, also when this frame is
       dropped because that next buffer is full, so the skipped buffer is
       read again only when the FIFO next comes round to it. When word 1 of
       that next buffer is uncorrectable as well, it is skipped too and the
       frame is dropped, without the overflow flag, so a commit never walks
       the whole ring. The next commit starts after both, so two adjacent
       bad buffers never stop the FIFO.
   * - Output transfer
     - The words are moved as read and OBF_STATUS[16] is set when the halves
       swap.
   * - Input transfer that writes the configuration
     - Words 0 and 1 come from the command and are never read, so a rewrite
       from the host repairs a buffer whose header words went bad.
   * - Input transfer of data without the configuration, which reads word 1
       of its buffer first
     - Nothing is written, the pending bit is not set, and IBF_STATUS[16] is
       set when the transfer ends. IRQ_STATUS[6] is set as usual. A command
       with set_pending alone reads nothing and sets the pending bit.
   * - Scrub
     - Counted and flagged only.

The transient buffers of the two channels and the two halves of the input and
output buffers are not protected.

Host transfers
==============

Each of the input and output buffers has a host half and a shadow half. You
read and write only the host half. A transfer moves the shadow half to or from
the message RAM while you fill or read the next host half. Every transfer holds
the lock of its buffer from its first to its last RAM access, so it never meets
a transmission or a receive commit of the same buffer halfway.

Writing a buffer
----------------

1. Write IBF_CFG and IBF_PTR if you change the configuration, and IBF_DATA
   with the payload.
2. Write IBF_CMD with the buffer number and the parts to write.
3. The halves swap at once. What you filled becomes the shadow and moves into
   the message RAM. The new host half holds whatever it held before, so you
   must write every word you need again. IBF_STATUS[0] is set.
4. When the transfer ends, IBF_STATUS[0] falls and IRQ_STATUS[6] is set.

The transfer writes the configuration first, with the clearing described in
`Matching`_, then ceil(length / 2) data words, and last the pending bit. The
length and the pointer are those of word 1 as it stands after a configuration
write in the same command. A command with none of bits 8 to 10 set writes
nothing to the buffer, but it is otherwise a transfer. The halves swap and
IRQ_STATUS[6] is set when it ends.

Reading a buffer
----------------

1. Write OBF_CMD with the buffer number and the parts to read.
2. OBF_STATUS[0] is set while the message handler fills the shadow half. The
   host half still shows the previous result.
3. When the shadow is full, the halves swap, OBF_STATUS[0] falls,
   OBF_STATUS[14:8] shows the buffer and IRQ_STATUS[7] is set.
4. Read OBF_CFG, OBF_PTR, OBF_HDR, OBF_SLOT_STATUS and OBF_DATA.

A header read moves the four header words. A data read moves ceil(length / 2)
words, with length from word 1, and clears the buffer's new-data bit in the
same locked transaction. Data words past that count, and header words that the
command did not read, keep what that half held before, which is not the
previous result. OBF_SLOT_STATUS returns word 3 with bits 31 and 30 taken from
the buffer's new-data and pending bits as they stood when the header was read,
ahead of the clear. The first data read after a commit therefore shows
new_data = 1, and a second read of the same frame shows 0.

Data is moved only through a buffer that is enabled when the transfer takes
its lock. Through a disabled buffer a data read moves no data words, because
the transfer holds only that buffer's lock, which does not keep a commit out
of a range that an enabled buffer shares. All data words of the half then keep
what they held before, and the new-data bit is cleared as usual.

A FIFO pop (bit 10) reads the oldest FIFO frame, all four header words and its
data, clears its new-data bit and removes it from the FIFO. OBF_STATUS[14:8]
then shows the FIFO buffer that held it. When the FIFO is empty, the pop moves
nothing, the halves do not swap, OBF_STATUS[15] is set and IRQ_STATUS[7] is set
at once. Any pop that finds a frame clears OBF_STATUS[15].

Refused commands
----------------

A write to IBF_CMD or OBF_CMD while its shadow half is busy answers SLVERR. The
halves do not swap, the transfer in progress carries on, and ERROR_FLAGS[10]
(input) or ERROR_FLAGS[11] (output) is set. Wait for IBF_STATUS[0] or
OBF_STATUS[0] to fall, or for the done interrupt, before the next command.

Requests that meet
==================

The table gives the outcome wherever two requests can meet on one address or
resource. Where it says the order is free, either order can occur and your
software must accept both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - AXI read and write of one register accepted in the same cycle
     - The read returns the old value and the write takes effect. The same
       holds for an event that changes a register in the cycle of a read.
   * - W1C write in the same cycle as a new event that sets the same bit
     - The event wins and the bit stays set, so no event is lost. Bits not
       written with 1 keep their value.
   * - Input transfer and transmission of the same buffer (DR-01)
     - Media access asks for the transmit lock when the match result for the
       slot arrives, which is during the slot before, in the NIT for slot 1,
       during the coldstart CAS for slot 1 of cycle 0, and during the dynamic
       slot before on the same channel.
       It reads the header, length and pending bit only once the lock is
       granted. A transfer that holds the lock then commits in full before
       the frame is built. A transfer issued after the lock is granted waits
       until the frame ends, or until the slot ends if nothing is sent. The
       frame therefore carries exactly what was committed before the lock was
       granted, old or new, never a mix. If the lock is not granted by the
       action point, nothing is sent in the slot and ERROR_FLAGS[6] is set,
       which cannot happen in a legal configuration.
   * - Host transfer and match request
     - While a match request of media access is waiting or being looked up,
       no host transfer is granted a buffer lock. A transfer that holds a lock
       already completes first. The match answer therefore comes within the
       bound of *Stanger-TTCC protocol*, section Media access look-ahead
       latency, and the host transfer waits that long at most.
   * - Transmission of one buffer on both channels
     - Transmit locks only read the buffer, so both channels hold one on the
       same buffer. A host transfer or a commit waits until both have been
       released.
   * - Transmit, host transfer and commit asking for the lock of one buffer
       in the same cycle
     - The transmit lock is granted first, then the host transfer, then the
       commit.
   * - Input and output transfers of different buffers
     - They share one transfer engine. A waiting input transfer and a waiting
       output transfer take turns.
   * - Output transfer and receive commit of the same buffer (DR-02)
     - Whichever takes the lock first completes first. You read either the old
       frame or the new one, whole. If the read came first, the commit sets
       the new-data bit again afterwards.
   * - Input transfer that changes the match fields of a buffer, and a match
       request for a slot the buffer matched before
     - The order is free. The buffer is either left out of that slot or sent
       in it once more, with the new content whole.
   * - Input and output transfers of the same buffer
     - The order is free. The output transfer returns the buffer wholly before
       or wholly after the input transfer. Wait for IRQ_STATUS[6] before the
       output command if you need the new content.
   * - Data write through a disabled buffer whose range covers words of an
       enabled buffer, and a transmission, commit or transfer of that buffer
     - The command answers SLVERR and sets ERROR_FLAGS[10] (`Buffer range`_),
       so the enabled buffer's data change only under its own lock.
   * - Data read through a disabled buffer whose range covers words of an
       enabled buffer, and a commit or transfer of that buffer
     - The output transfer moves no data words (`Reading a buffer`_), so the
       host never reads a mix of two frames.
   * - A second IBF_CMD, or a second OBF_CMD, while the shadow is busy
     - The second command answers SLVERR and sets ERROR_FLAGS[10] or [11].
       Nothing else changes, and the first transfer completes.
   * - Timer register write and a firing of the same timer in one clock
     - A write that takes effect at the edge at which the macrotick starts
       decides the firing from the new value, and a new relative run counts
       that macrotick as its first. A write that takes effect one edge later
       leaves the firing to the old register, which sets its IRQ_STATUS bit.
       The written value stands, enable bit included. A relative timer
       restarts from the written count.
   * - CHAN_ERR_A or CHAN_ERR_B clear and a counted slot end in one clock
     - The counter is cleared first and then counts the slot, so it reads 1.
   * - MTS_CTRL request written in the clock in which that symbol is sent
     - The request bit stays set, and a new symbol is sent in a later symbol
       window.
   * - Cycle end during a read of MEMBERSHIP_LO and MEMBERSHIP_HI, or of
       TIME_LO and TIME_HI
     - The second register returns the copy taken by the read of the first,
       so you read one vector, or one instant, whole when you read the first
       register first.
   * - POC command and configuration write
     - The port takes one write at a time, so they never meet in one cycle. A
       command is taken before its B response, so a configuration write
       issued after that response sees the new state.
   * - Configuration write outside CONFIG
     - SLVERR, and the register keeps its value. The configuration check of a
       READY command thus always reads settled values.
   * - FIFO pop and commit into the FIFO
     - A commit counts in FIFO_STATUS[7:0] only when it ends, so a pop issued
       while the only frame is still being committed finds the FIFO empty. A
       commit tests whether the next FIFO buffer is free only after it holds
       that buffer's lock, so a pop of that buffer in progress finishes first
       and makes room.
   * - Configuration write that changes the FIFO members and a commit into
       the FIFO
     - A commit that took the lock of its FIFO buffer before the write ended,
       and ends after it, is emptied with the FIFO. Its words are written, but
       its new-data bit stays clear and neither IRQ_STATUS[3] nor
       FIFO_STATUS[8] is set. A commit that ends no later than the write is a
       stored frame that the write empties, and one that takes its lock after
       the write goes into the new ring.
   * - Message RAM port, several requests in one cycle
     - Fixed priority, word by word: encoder fetch, transmit header read,
       write-back, host transfer, receive commit, scrub. Within one level,
       channel A goes before channel B. A host transfer waits for fetches,
       header reads and write-backs, under 1 us in all when no word needs
       correcting, and for the initialization after a reset. A commit of 64
       words takes 80 clk_i cycles when nothing else uses the RAM, and longer
       behind host transfers. It has 9 us before the next frame on its
       channel needs the transient buffer.
   * - Write-back of a corrected word and a write of the same address
     - A write granted after the read that found the error wins and the
       write-back is dropped, so a transfer or commit that rewrites a word
       under its lock is never undone. A write granted before that read was
       already seen by it.
   * - ECC_INJECT write in the clock in which the armed injection is applied
     - The applied injection flips its write. The written injection replaces
       it and stays armed, and the next write granted to its address takes
       it, also when it names the same address as the applied one.
   * - ECC_INJECT armed for an address with a write-back pending there
     - The write-back is a write, so when it is granted first it takes the
       injection and stores the flipped word. The write that follows then
       stores a clean word.
   * - Scrub and a transmission, commit or transfer holding a buffer's lock
     - The scrub takes no lock and reads between their accesses. Its
       write-back stores the word it read, corrected, and is dropped when the
       lock holder wrote that word after the scrub read, so the lock holder
       reads and writes the same data as without the scrub.
   * - Host transfer and the initialization after a reset
     - The command is accepted or refused as usual. The transfer's message
       RAM accesses wait until the initialization has ended, then the
       transfer completes with IRQ_STATUS[6] or [7] as usual.
   * - READY command and the initialization after a reset
     - The configuration check refuses READY, sets ERROR_FLAGS[1] and the
       POC stays in CONFIG. Repeat the command after ECC_STATUS[0] has
       fallen.
   * - ECC_INJECT armed during the initialization after a reset
     - The initialization writes take no injection. armed stays 1 and the
       injection applies to the first write granted to that address after
       ECC_STATUS[0] has fallen, such as the IBF_CMD transfer that waited
       for the initialization.
   * - FIFO commit that skips a buffer and a FIFO pop
     - A pop returns the oldest stored frame and passes over every skipped
       buffer, so the host never reads a skipped buffer as a frame.
   * - Message RAM read that finds an error and the W1C clear of its
       IRQ_STATUS bit in one clock
     - The bit is set again and the record takes the new read, because it
       is the first since the clear.
