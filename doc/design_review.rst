=============
Design review
=============

The plan of Stanger-TTCC was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported each fault with its failing case. Rows DR-01 to DR-10 come from the
review of the whole plan, rows SR-1 to SR-5 from a second review of the parts
not built yet, and rows TR-1 to TR-5 from a review of the guardian, membership,
dynamic segment and shadow takeover rules before they were built, and rows
SE-1 to SE-5 from a review of the message RAM protection before it was
built. Every fix is
in the plan and in *Stanger-TTCC protocol* or *Stanger-TTCC interface*.

The later rows are faults of the built design and its testbench. Rows MA-1 and
MA-2 were found in the media access by reading its code, row MA-3 in the
encoder and media access by reading their code, rows BG-1 to BG-4 in
the guardian, rows BG-5 to BG-10 in the guardian's checked starts by runs,
by reading and by a review of their rule, rows BG-11 to BG-14 by that review
in rules that are not yet changed, row MH-1 in the message handler's FIFO
commit, rows CR-1 to CR-6 in the configuration check and the POC, rows
MF-1 to MF-8 in the membership and startup rules, by the model check and by
reasoning, and rows HT-1 to HT-7 in the host model and the testbenches.
Where a row says so, its test failed before the fix.

The last column names the unit and top-level tests that exist, as their test
lists name them, and says planned where none exists yet. *Stanger-TTCC
verification* describes each test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-01
     - The host writes a transmit buffer between the match look-ahead and the
       slot start, and the frame goes out with the old header and length over
       new or half-new data.
     - High
     - The transmit lock is requested at match time, and the header and length
       are read only once it is granted. Every transaction holds its buffer's
       lock. A late lock sends nothing and sets a flag.
     - Top-level test host_rewrite, which issues the rewrite at offsets from
       3 us before the lock to the frame end, and checks that the receiver
       gets the old or the new content whole. Unit testbench msg_handler, test
       sweep. Proof msg_handoff (``make formal``), bounded at 32 clocks.
   * - DR-02
     - An output transfer of a receive buffer is in flight when the slot-end
       commit into it starts at higher priority, and the host reads the old
       header and words with new words mixed in.
     - High
     - Output transfers hold the buffer lock and the commit waits. The commit
       has the lowest RAM priority, which its margin allows.
     - Unit testbench msg_handler, tests sweep, hot_a, hot_b and hot_c.
       Top-level test host_read. Proof msg_handoff (``make formal``),
       bounded at 32 clocks.
   * - DR-03
     - With the wrong sign a node ahead by 10 microticks moves a further 10
       ahead every cycle, and the rate loop diverges the same way. An expected
       time without the leading 1 of the byte start biases every reading by 8
       microticks against the own reading of 0.
     - High
     - A positive deviation means the local clock is ahead. The offset
       correction is the midpoint added to the NIT, and the rate correction
       grows by the rate midpoint. The expected time includes TSS plus 3 bits
       and the delay compensation.
     - Unit testbench clock_sync, tests directed, pure_offset, pure_drift_fast
       and pure_drift_slow. Top-level tests drift and wrap, which compare each
       node's corrections with the deviations measured on the wire.
   * - DR-04
     - The offset correction in the even cycle's NIT hides the drift from the
       odd-minus-even pair, so the rate loop learns nothing, or a false rate
       from a pure offset, and precision misses 1 us.
     - High
     - Each rate reading adds back the node's own even-cycle offset
       correction.
     - Unit testbench clock_sync, tests pure_offset (no rate learned) and
       pure_drift_fast and pure_drift_slow (drift learned within 3 double
       cycles). Top-level test drift. Cluster test precision (the 8-node
       precision target).
   * - DR-05
     - A guardian counting a fixed 80 ticks per macrotick and realigned only
       at cycle start is 2 to 48 us off late in a cycle at 1,500 ppm, and cuts
       correct frames or opens into the next node's slot.
     - High
     - The guardian measures each accepted cycle in its own ticks and drives
       its macrotick from a DDA. A candidate carried before the rate is known
       is stepped again at the learned rate. The configuration rules of the
       guardian size the margin and tolerance from the CDC latency, the
       offset limit, the oscillator spread, the precision and the line delay.
     - Unit testbench guardian, tests drift_fast_1ms, drift_slow_1ms,
       drift_fast_16ms, drift_slow_16ms, drift_engine_1ms, drift_engine_16ms,
       drift_fast_16ms_int2 and drift_slow_16ms_int2, with the guardian at
       +-1,500 ppm against the cluster.
       Cluster tests guardian_stuck, guardian_babble and guardian_reset_bg with
       every guardian armed. Cluster tests precision_armed and
       restart_before_cas_armed to restart_cycle2_armed, the targets with
       every guardian armed.
   * - DR-06
     - An unsynchronized guardian grants a CAS-long window every cycle, so a
       faulty engine pulses into another node's frame or fakes a CAS that
       aborts every coldstart. A wakeup symbol is cut after 30 bits.
     - High
     - The startup window opens only after the guardian's own monitor has
       seen both channels idle for its listen timeout, once per idle period,
       and is sized for the CAS or the whole wakeup pattern.
     - Unit testbench guardian, tests dr06_startup_window,
       dr06_startup_window_2m5 and dr06_stuck_b_startup. Cluster test
       guardian_babble, an engine enable held low behind a synchronized
       guardian in normal traffic. Planned: a babbling engine behind an
       unsynchronized guardian in a cluster, and a whole wakeup pattern passing
       an armed guardian in a cluster.
   * - DR-07
     - Membership from counted vectors with a varying denominator lets a node
       back from reset adopt its own view, and a faulty sender seen by half the
       good nodes splits the membership and sends half of them passive.
     - High
     - M(c) comes from the vectors of cycle c only, without self-votes and
       with ties left out and at least two yes votes. Vectors are sent from
       the second full normal cycle. Clique avoidance counts reception from
       the members of M(c - 1) and from the nodes that voted in cycle c - 1.
     - ``make model``, scenarios 0 to 2, four nodes with one faulty sender
       received by any subset of the others, and a node reset and restarted.
       Unit testbench membership, tests random_a to random_c, integrate,
       reset, crash3, split4, deaf5, lone5 and join5. Cluster tests
       membership_agree, membership_each_cycle (M of every node against the
       wire and the model in every cycle), membership_crash (a node rejoining
       after a reset), membership_passive (a node cut off from the others
       goes passive alone), three_node_crash, forged_startup, lone_plain and
       finding6_phase to finding8_passive, in which the testbench's faulty
       node reaches chosen good nodes only. A partition by a star fault:
       planned.
   * - DR-08
     - A corrupt second frame in a static slot overwrites the transient buffer
       after a valid first frame, and the first frame's header is committed
       over the second frame's bytes.
     - High
     - Only the first frame with a good header in a slot reaches the transient
       buffer. Later frames are only reported.
     - Unit testbench frame_proc, test dr08, with a valid frame followed by a
       corrupt one in the same slot and the reverse. Top-level test
       cut_frame, with a valid frame followed by a second frame that has a
       bad CRC, a bad header or no error.
   * - DR-09
     - Host buffer halves of 64 words cannot hold a 254-byte payload and the
       header words, and a host transfer at the lowest RAM priority can take
       longer than the look-ahead.
     - Medium
     - The header words of each half are registers and the 64 data words are
       in RAM. The RAM priority is encoder fetch, header read, host transfer,
       receive commit.
     - Unit testbench msg_handler, test max_payload. Top-level test
       two_nodes_static, with payloads up to 254 bytes both ways. Top-level
       test lookahead, with D of 1 MT, the shortest NIT and back-to-back host
       transfers on the buffer of slot 1, checks its frame in cycle 0 and
       every later cycle and no transmit-lock-late flag. An assertion that no
       transmit lock is late: planned.
   * - DR-10
     - With 4 coldstart nodes as the only sync nodes and one crashed, 3
       readings remain. Counting that as a failed correction drives the whole
       cluster passive and then to halt.
     - Medium
     - Fewer than 4 readings raises a flag only, with k = 0. Only no reading
       or a clamp fails a correction.
     - Unit testbench clock_sync, test directed, in which 3 readings raise
       the flag and no failure. Cluster tests restart_before_cas (the restart
       target with exactly 3 live sync nodes, continued for 20 cycles in
       normal operation) and three_sync (three live sync nodes in a
       six-sync-node configuration for 20 cycles: every correction flagged
       with 3 readings, ERROR_FLAGS few_readings set, correction_failed and
       ERROR_COUNT clear, every node NORMAL_ACTIVE, and over 17 cycles every
       offset correction within the three readings and no clamp).
       restart_before_cas_armed repeats the restart case with every guardian
       armed.
   * - SR-1
     - A faulty engine withholds its cycle start until the guardian drops to
       unsynchronized, then sends one shifted by a few slots, which the
       guardian accepts unchecked and so opens its windows over other nodes'
       slots.
     - High
     - The guardian accepts a cycle start only when it agrees with the frames
       it decodes itself, and an unchecked one only after its own idle listen
       timeout.
     - Unit testbench guardian, tests sr1_withhold, sr1_early and sr1_random.
       sr1_walk_no_sync is a known failure: with no sync frame in a cycle, a
       start just inside the tolerance is accepted every cycle. This is kept
       as a limit of the specification, because a correct lone sync node
       changes its cycle length through rate damping as well. Tests
       no_sync_correct and no_sync_correct_5m check that a correct engine
       stays synchronized without sync frames. Cluster test guardian_sr1,
       in which a node's clk_i is held for 250 MT in traffic, so that its
       engine withholds a cycle start and then runs 250 MT late onto
       another node's slot, with every guardian armed.
   * - SR-2
     - One disturbed cycle sends every node passive. Passive nodes send
       nothing, so no node receives a frame again and the cluster stays
       silent until the halt limit.
     - High
     - A passive node that has received no valid frame for a configured number
       of cycles returns to the start of startup, before the halt limit.
     - Cluster tests membership_recovery (both channels held low) and
       recovery_noise (one cycle of noise on both channels, every node back
       in NORMAL_ACTIVE within 10 ms of the burst), with the recovery field
       and its configuration rule checked by the top-level test
       cfg_recovery.
   * - SR-3
     - Rounding the midpoints down biases every node the same way, so the
       common rate correction walks to the rate limit while precision still
       looks good.
     - High
     - Both midpoints round toward zero, and the rate correction is moved
       toward zero by a configured damping step every double cycle.
     - Unit testbench clock_sync, test symmetric_rounding, in which two nodes
       read x and -x and their common rate stays 0 over 150 double cycles,
       while a floor-rounding control pair drifts. Test random_wide checks the
       damping (SYNC_CFG) against the model. The 8-node precision target test,
       checking the rate correction over the whole run: planned.
   * - SR-4
     - A dynamic frame that ends near a minislot boundary is seen in one
       minislot by some nodes and in the next by others, so they disagree on
       the dynamic slot number and two nodes send in one dynamic slot.
     - High
     - The encoder stretches the closing 0 of a dynamic frame to the next
       minislot action point, which rule 9 of the configuration check keeps
       D from both minislot ends. Every node ends the dynamic slot at the end
       of the minislot after the one in which it saw that rising edge.
     - Top-level test dyn_sr4, with senders at +1,500 and -1,500 ppm and
       frames whose unstretched end falls on a minislot boundary, on a
       minislot action point and just after one. Top-level tests
       dyn_random_10m, dyn_random_5m and dyn_random_2m5 check every dynamic
       frame's minislot and stretched end. Top-level test dyn_cfg_check for
       rules 9 and 10. Unit testbench media_access, tests dyn_quiet,
       dyn_other, dyn_noise and dyn_5m, and unit testbench frame_proc, test
       dynamic.
   * - SR-5
     - A shadow that takes over after its delay ends its frame inside the
       next slot's window, because the slot was sized only for 2D plus the
       frame.
     - Medium
     - When shadow takeover is enabled (MA_CFG shadow_delay not 0), rule 11
       of the configuration check requires (static_slot_len - 2D) x
       ut_per_mt >= 8 x (F + shadow_delay) for every static slot.
     - Top-level test shadow_takeover, in which the master is silent by a
       disabled buffer and by a crash, and the shadow's full-length frame in
       the shortest slot that rule 11 allows reaches every node. Top-level
       test dyn_cfg_check with the slot at the rule 11 limit and one
       macrotick short. Unit testbench media_access, test shadow.
   * - TR-1
     - The guardian's first cycle after an unchecked start runs at the nominal
       rate. With 16 ms cycles, the guardian at -1,500 ppm and the engine at
       +1,500 ppm, the window of key slot 20 at 2,853 us opens 8.6 us late and
       cuts the startup frame's TSS and header, and the next cycle start is
       48 us off its prediction. The leader never completes startup, and with
       1 ms cycles neither does one with a key slot after about 0.8 ms.
     - High
     - The engine side sends a rate mark every 1,024 nominal macroticks in
       every state. The guardian times the marks in its own ticks, accepts the
       rate only within the ppm bound, and runs its first cycle at that rate.
       Without a learned rate it opens nothing and accepts no cycle start.
     - Unit testbench guardian, tests tr1_coldstart_1ms, tr1_coldstart_1ms_rev,
       tr1_coldstart_16ms, tr1_coldstart_16ms_rev and
       tr1_coldstart_slow_config, with guardian and engine at opposite ppm
       extremes. Cluster tests restart_before_cas_armed to
       restart_cycle2_armed, with every guardian armed.
   * - TR-2
     - A faulty engine whose guardian reaches its listen timeout first gets an
       unchecked cycle start, then sends non-startup frames in its key slot
       every 1 ms cycle. They restart every good node's 1.1 ms listen timer, and
       no cluster ever forms.
     - High
     - An unchecked start is provisional. Only the key slot opens, and the
       guardian stays synchronized past cycle 3 only if it decoded a startup
       frame from another node in cycles 2 and 3. Otherwise it blocks, and
       grants no startup window or unchecked start until the channels have
       been idle for twice the listen timeout.
     - Unit testbench guardian, tests tr2_self_start, and
       tr2_startup_cycle2_only and tr2_startup_cycle3_only, in which another
       node's startup frame comes in only one of the two check cycles and the
       guardian blocks. Cluster test
       guardian_tr2, in which a node planned as a plain node runs its engine
       as a coldstart node with a short listen timeout, alone before the
       others, and forges frames in its spare slot: its guardian blocks after
       the provisional run, and the good nodes reach normal operation.
   * - TR-3
     - The guardian's bus estimate trusts the last decoded frame. A shadow
       frame 4 us late puts every guardian's estimate 4 us off, every engine
       start is refused and the cluster stops. A faulty engine can also forge
       a frame that its own guardian then follows, and a two-faced sync node
       can do the same to good guardians.
     - High
     - Only sync frames from other nodes give deviations against the
       guardian's own schedule, kept for the cycle, at most 15. A frame sent
       while the node's own txen_n_o and bgen_n_o are both low is its own. A
       synchronized guardian accepts a start within its tolerance and
       consistent with more than half of the deviations, or with the
       prediction alone when it has none. A frame whose slot ID differs from
       the guardian's slot count is a violation.
     - Unit testbench guardian, tests tr3_forged, tr3_evidence and
       tr3_two_faced_follow. Cluster test precision_armed, with its two-faced
       sync node and every guardian armed. Planned: a shadow takeover test
       with every guardian armed.
   * - TR-4
     - A 1 us noise burst on one node's receiver in an empty minislot makes
       it count a frame and end the dynamic slot a minislot late, so it sends
       its slot 10 frame where the others count slot 11 and collides with that
       slot's owner. A burst on a real frame shifts the count the other way.
     - High
     - Activity on a channel in a dynamic slot that does not end as a frame
       with a correct header CRC, no coding or length error and the slot ID
       of the node's own count mutes that channel for the rest of the dynamic
       segment. DYN_STATUS records it.
     - Top-level test dyn_noise, with 1 us bursts on one receiver in empty
       minislots and on other nodes' frames, checking that no two nodes drive
       a channel at once, the muted flags and every delivery. Top-level test
       dyn_cut. Unit testbench media_access, test dyn_noise.
   * - TR-5
     - The guardian opens a shadow's window at D minus the margin like an
       owner's, so a faulty shadow engine destroys the healthy master's frame
       every cycle. With a 10-bit takeover delay and a master lagging by
       0.9 us plus 0.5 us line delay, two correct nodes collide.
     - High
     - Rule 12 of the configuration check requires 8 x shadow_delay >= D x
       ut_per_mt + 2 x bg_margin, so a master lagging by the precision is
       heard before the shadow decides. The guardian opens a shadow window
       only at the takeover delay less the margin, after an idle channel since
       the slot start.
     - Top-level test shadow_lag, with the master 0.9 us late behind a
       0.5 us line and the shortest takeover delay that rule 12 allows: the
       master keeps the slot and no two nodes drive at once. Top-level test
       dyn_cfg_check with the delay at the rule 12 limit and one bit short.
       Unit testbench guardian, tests tr5_shadow_faulty and tr5_shadow_healthy.
   * - SE-1
     - A double error in the length and pointer word of buffer 5. Every
       transmit header read finds it uncorrectable and sends nothing, and
       every host rewrite reads that pointer first, finds it uncorrectable
       and writes nothing, so the buffer stays dead until a reset. In the
       FIFO a commit that drops the frame never moves past that buffer, so
       every later FIFO frame is lost.
     - High
     - An input transfer that writes the configuration writes words 0 and
       1 from the command without reading them. A FIFO commit that meets an
       uncorrectable word 1 skips that buffer, and a pop never returns it.
     - Top-level tests ecc_tx_header (the slot goes silent, a rewrite
       repairs it and the next frame arrives whole) and ecc_fifo. Message
       handler tests ecc_config, ecc_header, ecc_fifo and ecc_fifo_double
       (two adjacent bad buffers, and later frames go on past them).
   * - SE-2
     - An uncorrectable payload word aborts the frame mid-way in the
       dynamic segment. The activity does not end as a frame, so every node
       mutes that channel for the rest of the segment and later owners lose
       their slots. The abort also raised the underrun flag and assertion
       and a transmit conflict.
     - High
     - The frame is sent at full length and timing with its frame CRC
       inverted. Only the uncorrectable flag is set, and the read-back of
       such a frame sets no tx_conflict.
     - Top-level test ecc_tx_double (static and dynamic slot, later dynamic
       slots delivered on both channels, no underrun or conflict). Message
       handler test ecc_fetch. Encoder unit tests uncorrectable_10m,
       uncorrectable_2m5 and uncorrectable_loopback.
   * - SE-3
     - A single record of the last error is overwritten by a corrected
       error a few microseconds after an uncorrectable one, so the host
       looks at the wrong address.
     - Medium
     - Separate records for corrected and uncorrectable errors
       (ECC_CORR_REC, ECC_UNCORR_REC), each holding the first error since
       the host cleared its IRQ_STATUS bit.
     - Top-level test ecc_records. Host interface unit test ecc.
   * - SE-4
     - An output transfer reads two words with single errors on
       consecutive grants. One write-back is lost because only one can wait
       for a free RAM cycle, and a later flip makes that word
       uncorrectable.
     - Medium
     - A write-back queue of 3 entries, deeper than the 2 reads in flight,
       granted ahead of host transfers, commits and the scrub, with reads
       held while it could not take their words. A write-back is dropped
       when a write to its address was granted after the read.
     - Message handler tests ecc_writeback, ecc_drop and ecc_wb_full.
   * - SE-5
     - A plain 12-bit scrub interval of 4,095 clocks sweeps 2,048 words in
       104.9 ms, past the 100 ms stated.
     - Low
     - The interval is counted from request to request, and a value above
       3,900 clocks answers SLVERR.
     - Top-level test ecc_cfg and host interface unit test ecc (3,901
       refused, 3,900 taken). Message handler test ecc_scrub (a planted
       error found within one sweep at 3,900).
   * - MA-1
     - A shadow's takeover delay ends on the clock of its slot end, or the
       schedule stops on that microtick. The takeover fires on its delay
       count alone, starts a frame whose slot is over, and the next slot's
       prepared frame overwrites the staged one.
     - High
     - The takeover also needs the schedule running, its slot not ended and
       no stop in that clock. An assertion checks that a takeover starts
       inside its slot. At the top level the POC drops transmit permission
       in the clock in which a command stops the schedule, one clock before
       the time base stops, and rule 11 of the configuration check ends the
       takeover a frame and D before the slot end. A FREEZE aimed at the
       takeover microtick still let the frame start, because the host
       registers held the POC_CMD strobe for one more clock than any other
       write. The strobe now reaches the POC in the clock after the last
       handshake.
     - Unit testbench media_access, tests shadow_end and shadow_stops, which
       fail before the fix, and shadow_halts. Unit testbench host_if, test
       command_edge, and cluster test media_shadow_stop, which fail before
       the fix of the strobe.
   * - MA-2
     - An encoder underrun ends a frame while the slow fetch that caused it
       is still in flight. The media access releases the buffer's lock one
       clock after the encoder reports done, and the host can take the lock
       and rewrite the buffer under that fetch.
     - High
     - A sent frame whose encoder still has a fetch pending withdraws its
       request and is released in the clock after the fetch is answered. An
       assertion checks that no sent release is made with a fetch pending.
     - Unit testbench media_access, test underrun_fetch, which fails before
       the fix.
   * - MA-3
     - FREEZE takes effect while the node's own dynamic frame is on the line.
       The closing 0 of a dynamic frame waits for a minislot action point,
       which the stopped schedule never raises, so txen_n_o stays low, the
       channel is held low for the whole cluster, the encoder stays busy and
       the buffer's transmit lock stays held.
     - High
     - The closing 0 ends at the next minislot action point or, once the
       minislot grid is off, at the next microtick, so the frame ends no
       later than with the schedule running. *Stanger-TTCC interface*,
       POC_CMD, says that a frame, CAS or MTS that has started runs to its
       end and releases its lock.
     - Media access unit tests freeze_start, freeze_middle, freeze_closing
       and freeze_last_bit at 10, 5 and 2.5 Mbit/s, and top-level tests
       freeze_dyn_10m, freeze_dyn_5m, freeze_dyn_2m5 and freeze_dyn_both,
       all of which failed before the fix.
   * - BG-1
     - A bg_clk_i reset is followed by the table clear of 128 bg_clk_i
       cycles, in which a guardian register access waits inside the
       guardian. A clk_i reset asserted then resets the register bridge but
       not the waiting request, which the guardian answers once the clear
       ends. That answer reaches the next access, or the next request
       overwrites the waiting one.
     - High
     - The request held by the guardian registers is reset with the bridge,
       which either domain's reset resets. Each side of the bridge asserts
       its reset on its own clock edge, so no configuration register is
       half written, and the handshake data keep no reset, so a response
       already taken stays whole.
     - Unit testbench guardian, tests reset_sweep and reset_sweep_ppm, with
       24 rounds that release clk_i at points from 225 ns before to 63 ns
       after the end of the clear and access in the first cycle after each
       release. Cluster test guardian_reset_bg, which holds an access through
       the clear of one node and resets its clk_i.
   * - BG-2
     - The guardian's listen timeout equals the engine's, and its idle timer
       starts 11 bits after a frame end on the guardian's oscillator. With
       the guardian 1,500 ppm slow and the engine 1,500 ppm fast, a listen
       timeout of 1,100 MT opens the startup window about 3.3 us after the
       engine's CAS has started, and the CAS is cut.
     - High
     - The guardian opens the window after the listen timeout less its drift
       at the rate bound, rounded up, and 4, 5 or 7 MT of idle detection.
       Arming refuses a configuration in which that idle time is shorter than
       the cycle.
     - Unit testbench guardian, tests listen_link_10m and listen_link_2m5,
       with the CAS at the engine's earliest point after a frame end. Cluster
       tests guardian_listen_bound, at the shortest listen timeout that
       arming accepts, where the leader's guardian enables it from 3.2 us
       before its CAS, and guardian_listen_past, one macrotick shorter.
   * - BG-3
     - A faulty engine whose guardian is synchronized to the running cluster
       sends startup frames in its own key slot, on time, with another cycle
       count. The guardian checks only the slot ID and lets them pass, and
       each one drops the frame that an aborted leader keeps for its pair,
       so the leader cannot integrate for as long as they go on.
     - High
     - The guardian counts cycles as the cluster does and checks the cycle
       count as well as the slot ID of every frame in the static segment. It
       blocks the channel after the header of an own frame that fails either
       check, until the next slot start, so the frame is never good.
     - Unit testbench guardian, tests own_cycle and own_cycle_5m (failed
       before the fix, nothing was cut) and tr3_forged, whose forged slot IDs
       are now cut. Cluster tests forged_startup_armed, and guardian_own_cut,
       in which a plain node's engine sends its key slot frames of two cycles
       with a wrong cycle count and a foreign slot ID behind its synchronized
       guardian.
   * - BG-4
     - With static slots of 8 guardian ticks, a cycle start accepted after
       its deviation scan restarts slot 1 so late that slot 1 ends before the
       slot table read of slot 2 has completed, and slot 2 opens with the
       code of slot 1 (found by a proof on 8-tick slots, removed from make formal
       once arming refused such slots).
     - Low
     - Arming refuses a static slot of fewer than 24 ticks
       (static_slot_len x ticks_per_mt): 20 ticks of start decision, 2 of
       table read and 2 microticks for a fast rate.
     - Unit testbench guardian, test arm_slot (23 ticks refused, 24 armed),
       which failed before the fix.
   * - BG-5
     - A faulty sync node whose slot is the last sync slot before the cycle
       start sends its sync frame 150 to 216 ticks late, with the cluster's
       count or the next one, whole or cut after its header. Its frame was
       always the latest candidate, so a joining node's guardian refused
       every engine start and blocked all of the node's frames.
     - High
     - Every candidate enters one of two candidate sets, and a start in
       UNSYNC or BLOCKED is checked against both, with the engine's count
       (*Stanger-TTCC protocol*, Bus guardian, Cycle start check).
     - Guardian unit tests late_candidate_10m and its variants,
       late_candidate_5m and late_candidate_ahead_5m, and cluster tests
       guardian_late_candidate, guardian_late_candidate_216,
       guardian_late_candidate_ahead and guardian_late_candidate_cut, which
       failed before the fix.
   * - BG-6
     - A faulty node sends, in each of its four static slots, a frame with
       the sync flag and the next cycle count. The count vote of a
       synchronized guardian counted slots, so the faulty count won and the
       guardian cut the node's own frames after their header.
     - High
     - The vote is removed. In SYNC and PROVISIONAL a frame with another
       slot ID or count is a violation and used for nothing else, and the
       count comes from the engine's checked start.
     - Guardian unit tests count_flood_5m, count_flood_10m, count_vote_10m
       and count_vote_5m, and cluster test guardian_count_vote, which failed
       before the fix.
   * - BG-7
     - A first version of the checked start accepted a start inside the
       span of confirmed candidates whatever count the engine gave with it,
       so a faulty engine could enter SYNC with a count of its choice.
     - High
     - The engine's count must be one that the candidates of the set name.
     - Guardian unit tests late_candidate_skip_10m (failed before the fix)
       and engine_first_count_10m.
   * - BG-8
     - A coldstart node joins, and the latest sync frame before its first
       cycle start is a faulty node's, late or with another count. The
       first start was checked against that frame alone and refused, so the
       node's first frames were blocked, and the faulty node could stop
       every startup attempt in this way.
     - High
     - The candidate sets of BG-5 hold every candidate, so the first start
       is accepted through a correct one.
     - Guardian unit tests first_start_10m, first_start_ahead_10m and
       first_start_5m, which failed before the fix.
   * - BG-9
     - A faulty node heard first in a cycle sends headers whose predictions
       send every correct candidate to the next set and keep the current set
       alive past the start, with a wrong count, so that a check of the
       current set alone refuses every start.
     - High
     - A start is checked against both sets.
     - Guardian unit test anchor_candidate_5m, which failed with the current
       set alone.
   * - BG-10
     - The assertion that the crossed cycle count is stable while its strobe
       passes the synchronizer fired within 30 ns in every run with a
       running bg_clk_i, because the count register has no reset and starts
       random.
     - Low
     - The assertion starts once bg_rst_n_i has been low. The design is
       unchanged.
     - Every armed cluster test and the top-level test of make gls, which
       stopped on it before.
   * - BG-11
     - A frame counts as the node's own only if txen_n_o is low when the
       guardian decodes its header. A faulty engine that releases txen_n_o a
       few bits before the header ends, with a header CRC that ends in 1s,
       makes its own frame look like another node's: a candidate in UNSYNC
       that its next start agrees with, or in PROVISIONAL a startup frame of
       another node.
     - High
     - None yet. The rule that decides whether a frame is the node's own is
       not changed. Listed in the README's known issues.
     - Planned.
   * - BG-12
     - The configuration rules bound tol from below and by C - N x S, but
       not against the window offset. In the example of *Stanger-TTCC
       protocol*, Bus guardian, Configuration, a faulty engine can start
       420 ticks early in SYNC and still agree with every deviation, and its
       owner window then opens while the previous slot's owner may still
       send.
     - High
     - None yet. Listed in the README's known issues.
     - Planned.
   * - BG-13
     - The cycle length measured between two frames of one kept candidate is
       accepted within B_c. A faulty sync node that is the kept candidate and
       sends its next frame late inside its window moves the rate at which
       every prediction is counted, so a joining node's guardian refuses
       every correct start and blocks all of the node's frames (10 Mbit/s,
       cycle of 2,000 MT, tolerance 619 ticks, the frame 951 ticks late in
       odd cycles).
     - High
     - No frame sets the rate. Outside a run of SYNC and PROVISIONAL, and in
       a run until it accepts a cycle length, the time base counts at the
       learned rate of the node's own oscillator, and a run that ends drops
       its length (*Stanger-TTCC protocol*, Bus guardian, Time base).
     - Guardian unit tests rate_late_kept_10m, rate_late_kept_2600_10m,
       rate_late_kept_2950_10m, length_drop_late_10m and
       length_drop_early_10m, and cluster test guardian_rate_late, which
       failed before the fix. Cluster tests guardian_rate_late_2950 and
       guardian_rate_late_2600 (``make test-extra``), run after the fix only.
   * - BG-14
     - While a start is overdue (C < p <= C + tol) in SYNC or PROVISIONAL, a
       frame is neither checked nor a candidate. After a CAS collision the
       guardian of the node that aborts drops such a frame of the winner as
       it enters BLOCKED and then refuses its own first start.
     - Medium
     - None yet. Listed in the README's known issues.
     - Planned.
   * - CR-1
     - An offset limit of 520 uT with a rate limit of 6,000 uT and a 15 MT NIT
       in a 250 MT cycle at 10 Mbit/s passes rule 3, which takes the NIT at its
       nominal length. A rate correction of -6,000 uT shortens the NIT to about
       840 uT, less than twice the offset, and the offset correction does not
       fit.
     - Medium
     - Rule 3 takes the last nit_len - 2 macroticks of a cycle shortened by
       the rate limit: 2 x offset_limit x cycle_len <= (nit_len - 2) x
       (cycle_len x ut_per_mt - rate_limit).
     - Unit testbench time_base, tests big_negative_offset_10m and
       offset_bound_rate_10m. Unit testbench poc, test cfg_check. Top-level
       test cfg_rules.
   * - CR-2
     - The timed candidate drop tolerates half a static slot, but no rule
       keeps the precision, the offset correction limit and the drift over the
       static segment below it, so a legal configuration can drop the frames
       of a good leader.
     - Medium
     - Rule 14 of the configuration check, with D standing for the precision
       and 3,000 ppm of the static segment for the drift.
     - Unit testbench poc, test cfg_check. Top-level test cfg_rules.
   * - CR-3
     - A 16 ms cycle with static slots of 78 MT at 10 Mbit/s: the drift
       allowance of the next cycle is 5,000 uT against a half slot of
       3,120 uT, so an odd startup frame one slot early or late completes the
       pair.
     - Medium
     - The allowance stops one microtick short of half a slot. Rule 16 keeps
       D, the offset limit and 3,000 ppm of a whole cycle below the window of
       the next cycle, so a good pair still fits in such long cycles.
     - Unit testbench poc, tests pair_timing (16 ms pair one slot early and
       late) and cfg_check. Top-level test cfg_rules.
   * - CR-4
     - At 2.5 Mbit/s with D of 1 MT and a static slot of 2D plus the frame,
       two frames of adjacent slots are about 5 bits apart at a receiver, less
       than the 11 bits of channel idle.
     - Medium
     - Rule 15 of the configuration check: the frame and 11 idle bits must fit
       between the action point and the slot end, at every rate.
     - Unit testbench poc, test cfg_check. Top-level test cfg_rules.
   * - CR-5
     - A plain node becomes active while the coldstart nodes crash, before it
       has received any vector, so M stays empty and the clique test never
       sends it passive. With passive and halt limits of 0 it sends for good,
       and its frames restart the listen timeout of the returning coldstart
       nodes, so the cluster never forms again.
     - High
     - An active node that hears no other node for recovery cycle ends
       returns to startup, as a passive node does.
     - Unit testbench poc, test active_recovery. Cluster test
       lone_active_entry. In lone_active the plain node has received both
       vectors, so the clique test sends it passive and passive recovery
       restarts it.
   * - CR-6
     - With a recovery of 0, the active recovery of CR-5 never acts, so a
       plain node with passive and halt limits of 0, or a sync node that is
       not a coldstart node (its own reading keeps its corrections good),
       again keeps the coldstart nodes listening for as long as it sends.
       Every cluster test runs with a recovery of 0, so refusing it in the
       configuration check was not chosen.
     - High
     - With a recovery of 0 active recovery acts at the second silent cycle
       end in a node that sends no startup frames. A node with another member
       in M(c - 1) or W(c - 1) that hears nobody goes passive at the first, so
       only a node active alone reaches the second. A node that sends startup
       frames keeps its schedule, on which the others integrate. Passive
       recovery stays off. A first form that also restarted coldstart nodes
       stopped the surviving node of the two-node test reset_clk while its
       partner was reset. A second form tested the coldstart bit, which
       spared a coldstart node that integrated before ALLOW_COLDSTART and
       sends no startup frames.
     - Unit testbench poc, test active_recovery with recoveries of 0, 1 and
       3 (the case of 0 failed before the fix) and recovery_coldstart
       (its two cases without startup frames failed with the second form),
       top-level test reset_clk.
   * - MF-1
     - The reception set is keyed on the sender node ID in the header, which
       nothing checks against the slot. A faulty node in slot 1 that sends
       under the ID of node 1 (slot 2) with a vector that leaves out node 2
       casts node 1's vote and takes node 2 out of M, and one that sends under
       an absent ID puts that ID into M.
     - High
     - A configured table (MEMBER_SLOT) gives the membership slot of every
       node ID. A frame with a checked ID counts for R, the votes and the
       clique test only in that slot, and a checked ID with slot 0 never
       counts.
     - Cluster test member_foreign_id. Unit testbench membership, tests
       random_a to random_c with the table checked or unchecked, stray frames
       under member IDs and the A and B frames of one sender on adjacent
       clocks.
   * - MF-2
     - After the crash of one node of three, the survivors keep an empty M,
       and with V(c - 1) on the accepted side only they never find a
       rejection, so two survivors that lose each other both stay active.
     - High
     - A single other voter of c - 1 that is not heard in cycle c is
       rejected when it has been in M at a cycle end since the schedule
       started (the set E of *Stanger-TTCC protocol*, section Clique
       avoidance). Both survivors were in M before the crash, while a faulty
       node enters M only on the yes votes of two other nodes. Rejecting
       every single other voter lets one faulty vector send a lone leader
       passive (MF-6, MF-7), so the first fix kept this case as a stated
       limit.
     - Cluster test member_three_lost. Unit testbench membership, test
       crash3lost and the random tests (both failed before the fix).
       ``make model`` with ESTABLISHED_REJECTED in every run.
   * - MF-3
     - M(c - 1) holds one node while three others voted (after a cycle in
       which three nodes missed one another in a ring and one in which nobody
       heard the fourth). A split of the four nodes two against two leaves
       both halves active.
     - High
     - The clique test accepts the heard nodes of M(c - 1) and V(c - 1), and
       rejects the unheard ones of M(c - 1) and, when V(c - 1) holds at least
       two other nodes, of V(c - 1). Every node then accepts 2 and rejects 2
       and goes passive.
     - Cluster test member_split_single. Unit testbench membership, test
       split4single. ``make model`` with VOTERS_REJECTED.
   * - MF-4
     - While exactly two correct nodes vote (a third has just joined), one
       vector of the faulty node that only one of them receives gives the two
       different M (model finding 11).
     - Medium
     - None by a rule of resolution, which cannot exist for two correct
       voters (*Stanger-TTCC protocol*, section Fault hypothesis). The
       invariant is specified for cycles with at least three correct voters.
     - ``make model``, scenarios 0 and 1 with any vector of the faulty node
       and GOOD_VOTERS = 3 (scenario 0 not completed within its time limit).
       Cluster test finding11_two_voters.
   * - MF-5
     - With cycle_len of 128 static slots or more the drift allowance of the
       next cycle reaches half a slot, so the window of the pair is two slots
       wide and a pair shifted by one slot integrates a node one slot off.
     - Medium
     - The allowance is capped one microtick below half a slot.
     - Assertion AllowanceBelowHalfSlot in every run that uses the candidate.
       A POC unit case of the one-slot shift at 130 slots: planned.
   * - MF-6
     - With every voter of c - 1 counted as rejected, a node in its first
       full normal cycle, which does not vote yet, receives one vector of the
       faulty node alone, so V(c - 1) holds only the faulty node. The faulty
       node's silence in cycle c sends it passive, and the good nodes then
       follow one another into passive and back to startup (model finding
       12).
     - High
     - A V(c - 1) that holds a single other node adds no rejection.
     - ``make model``, scenario 1 with faulty node 0. Cluster test
       finding12_lone_voter.
   * - MF-7
     - With the rule of MF-6, a leader votes alone in cycle c - 1 together
       with a vector of the faulty node that only it receives, while a joiner
       starts voting in cycle c. The faulty node's silence is one rejection
       against the leader's own acceptance, the leader goes passive, the
       joiner follows, and the faulty node's CAS reaches the leader when it
       returns to NORMAL_ACTIVE alone (model finding 13).
     - High
     - A node heard in cycle c whose vector votes in cycle c is accepted too,
       and the rule of MF-6. Earlier forms of MF-6 (rejection only at a node
       whose own vector voted, or also when no other node is heard) left a
       leader that votes alone before its joiners open to the same case
       (model findings 14 and 15).
     - ``make model``, scenario 0 with faulty node 0. Unit testbench
       membership, random tests (new voters accepted, lone voter kept).
       Cluster tests finding13_new_voter, finding14_joining and
       finding15_lone_cycle, one replay of each finding.
   * - MF-8
     - Without a bound on the faulty node's transmissions, a faulty plain
       node whose guardian runs its key slot one slot ahead of the leader
       gives one coldstart node a pair of startup frames two cycle counts
       ahead and jams the leader's frame at that node alone. The node passes
       JOIN on one fitting slot against one misfit slot, and the cluster
       enters NORMAL_ACTIVE on two cycle counts (model finding 16, eight
       transmissions).
     - High
     - None in the startup rules. The case needs two windows of the faulty
       node in one cycle and frames with a cycle count other than its
       guardian's, which the guardian rules exclude, so startup relies on
       the guardian here. The model's guardian checks neither, and the
       model keeps the bound of five transmissions.
     - ``make model`` with five transmissions passes, a copy without the
       bound fails. Cluster tests finding16_split (the split without a
       guardian) and finding16_armed (no split behind the armed guardian).
   * - HT-1
     - The host model's write and read tasks read ready, valid and the
       response just after the rising edge, where the value seen depends on
       whether the subordinate's flops have updated yet. A reset test once hung
       on this pattern.
     - Medium
     - The host model samples the subordinate's outputs through a clocking
       block, as they stood at the edge, and drives its requests after it.
     - Every top-level and cluster test uses the host model. selftest,
       reset_regs, host_read, host_rewrite, timer_abs, timer_rel, cut_frame
       and reset_clk were run on the change first.
   * - HT-2
     - Shadow takeover and the media test symbol ran at the top level only
       with the guardians unarmed, so the shadow window of TR-5 and the symbol
       window permission were shown in the guardian unit testbench alone.
     - Medium
     - The takeover and the symbol run with every guardian armed, with D and
       the takeover delay widened until they hold the guardian margin.
     - Cluster tests shadow_takeover_armed and mts_armed.
   * - HT-3
     - The match look-ahead bound (match_latency_bound) had never been seen
       firing at the top level, and no top-level test ran the dynamic
       look-ahead near its bound.
     - Medium
     - The deliberate test bug P01 lengthens every host transfer and fires the
       assertion in the static look-ahead test. A dynamic test runs
       minislots of 2 MT with mostly empty slots, dense noise bursts that
       part the two channels' slot counts, and host transfers on every node.
     - Top-level test lookahead with ``make planted FAULT=P01``. Cluster test
       dyn_lookahead.
   * - HT-4
     - The guardian unit testbench drove both channels' transmit enable and
       data from one vector, written bit by bit by the two channels' sender
       processes. In Verilator one process's write dropped the other's, so
       an own frame sent on both channels at once reached only channel B,
       and no guardian test saw an own frame on A in such slots.
     - Medium
     - Each channel is driven from its own variable.
     - Unit testbench guardian, test own_cycle, which expects a cut frame on
       both channels.
   * - HT-5
     - The cluster test guardian_reset_pair stops the node services before it
       resets both domains of a node, so the reference model never learns
       that the node left normal operation. It then expects the membership
       flag in the node's first frames after it rejoins, although a node
       sends the flag only from its second full cycle in normal operation
       (*Stanger-TTCC protocol*, Sending the vector).
     - Low
     - The test ends the node's live interval in the model at the reset.
     - Cluster test guardian_reset_pair: not run on the change.
   * - HT-6
     - The replays of the model findings compared the positions of the good
       nodes once per cycle. A node that runs a second schedule for less than
       a cycle, sends one frame there and then fails its startup check (the
       end of findings 1, 6 and 10) can fall between two samples, so the
       replay passes although a frame of a good node reached an active node
       outside its schedule.
     - Medium
     - Every frame of a good node on channel A is placed in the schedule of
       every other good node in NORMAL_ACTIVE, taken from that node's own
       last frame, and must start within 3 MT of its slot.
     - Cluster tests forged_startup, forged_startup_armed and the finding
       replays from finding6_phase to finding15_lone_cycle.
   * - HT-7
     - guardian_listen_bound expected the leader's CAS to reach the star
       output 30 bits long. The star model swallows the first bit of every
       transmission after idle, as activity detection does, and the leader's
       clock is 1,500 ppm fast, so a whole CAS measures 29 bits there. The
       test failed although the leader's guardian had enabled the channel
       3.2 us before the CAS started, which was taken for a missing term of
       the listen rule.
     - Low
     - The test checks at the leader's pins that bgen_n_o is low over the
       whole CAS, and at the star output that the low phase is 30 bits of
       the leader's clock less the swallowed bit, plus the transmitter's edge
       asymmetry, within 1 ns. The guardian and the listen rule are
       unchanged.
     - Cluster test guardian_listen_bound.
   * - MH-1
     - With the FIFO full, the host pops the oldest member so that the pop
       ends just after the slot end of a frame bound for the FIFO. The commit
       tested whether the next FIFO buffer was free before it held that
       buffer's lock, so it dropped the frame with the overflow flag while
       the pop was making room.
     - Medium
     - The commit tests the buffer in its first clock under the lock, as
       *Stanger-TTCC interface*, Requests that meet, already specified.
     - Message handler unit tests fifo_pop_room, fifo_pop_late, ecc_pop and
       ecc_pop_later, and top-level tests fifo_pop_commit_far and
       fifo_pop_commit_near, which failed before the fix.
