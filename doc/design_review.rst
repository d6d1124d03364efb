Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below came
with a concrete failing case, and the plan was changed before the RTL was
written. A second review of the changed plan worked five more cases through
it (SR-1 to SR-5). A review of the merged RTL and testbench found seven more
(CR-1 to CR-7). The tests written for them and for the test plan found two
more design faults (CR-8, CR-9), and a third was found by reasoning on the
fix of CR-9 (CR-10). A review of the released block found five more points
(CR-11 to CR-15), which needed specification and testbench changes and no RTL
change. The sentences changed with the later egress and fit check mends were
reviewed again (SC-1 to SC-17, at the end).

The test column names the test that each fix needs. The last column lists
only tests that are in the suite now and exercise the case, with the part
they exercise where it is not the whole case. It is empty where no such test
exists yet. A test marked "known issue" runs and is listed as failing in the
test list.

.. list-table::
   :header-rows: 1
   :widths: 6 26 8 30 15 15

   * - id
     - failing case
     - severity
     - fix
     - test
     - covered by
   * - DR-1
     - The merge could only prove the 60-octet remainder from a lookahead
       buffer that never fills for a frame started on an idle link. Such a
       frame is never cut, and an express frame waits about 193 cycles
       against 31 (addFragSize 0).
     - high
     - The frame length travels in ``tuser`` on the first beat and a
       down-counter gives the remainder. A frame is selected only when the
       merge can start it within a fixed latency. A ``tlast`` that disagrees
       with the length ends the frame with ``/E/``.
     - ``tx_length_error`` (early and late ``tlast``), ``express_wait``
     - ``tx_length_error``, ``express_wait`` (frames started on an idle link and under full load), transmit unit ``length``
   * - DR-2
     - Hold ended the current fragment, but a continuation, a new
       preemptable frame or an SMD-R could still start before gate open and
       delay the express frame by 19 to 43 cycles (about 10 for an SMD-R).
     - high
     - No mPacket other than express starts while hold is asserted or an
       express frame waits. The specification derives the minimum hold
       advance per addFragSize (56, 77, 97, 118 ns).
     - ``hold_target``
     - ``hold_target`` (11 cycles for every addFragSize at the minimum advance), transmit unit ``hold_cut``
   * - DR-3
     - No length-aware gate check. A 1514-octet express frame starting
       100 ns before its window ends runs about 400 ns into the next
       window.
     - high
     - A frame is eligible only when its wire time and the pipeline latency
       end before its class's next gate close.
     - ``gate_fit``
     - ``gate_fit``
   * - DR-4
     - Verification started only on a link-up edge, so enabling preemption
       after link up never verified and preemption never became active.
     - medium
     - The verify state diagram runs on levels and leaves INITIAL whenever
       the link is up, preemption is enabled and verify is enabled.
     - ``verify_levels``
     - ``verify_levels``, ``verify_levels_rx``, ``verify_basic``
   * - DR-5
     - A partner may cut a fragment at any octet, for example after 61 data
       octets, ending in lane 4. The receiver emitted a partial mid-frame
       beat or misplaced the following octets, and still marked the frame
       good.
     - high
     - The receiver keeps a byte offset per open frame and packs each
       continuation behind the held partial word. The CRC runs on
       wire-aligned data with an end lane per mPacket.
     - ``rx_any_lane_cut``
     - ``rx_reassembly``, receive unit ``reasm_lanes`` and ``reasm_random``
   * - DR-6
     - A live preemption-active flag let a frame started with SMD-E be cut
       when verification succeeded mid-frame, so the partner saw an express
       frame ending in an mCRC and lost the frame. The reverse change resumed
       a paused frame as SMD-E.
     - high
     - Transmit mode and addFragSize are latched per frame at its first
       header, and a paused frame always resumes as a continuation.
     - ``mode_latch``
     - ``mode_latch``, transmit unit ``mode_latch``
   * - DR-7
     - Hold was set by one walker and cleared by the other. With a release
       window shorter than the hold advance the clear came after the next
       set, and hold was off at every express window.
     - high
     - Each walker keeps its own hold bit as IEEE 802.1Q defines it, loaded
       at its own bank switch, and hold combines them (refined by SR-3).
     - ``hold_short_release``
     - ``hold_short_release``
   * - DR-8
     - A change time could lie 1 ns after the request while its computation
       takes about 80 cycles, so the change time and the hold switch were
       already past. An equality compare never switched and left the bank
       locked.
     - high
     - The change time is the first base plus whole cycle times at or after
       the request plus a guard G (fixed at 1024 ns). Only the remainder is
       computed, by shifts and adds. A base nearer than G is treated as past
       and counted. Walkers switch on greater-or-equal.
     - ``gate_change_past_base``
     - ``gate_change_past_base``
   * - DR-9
     - A time step left the walkers' event times stale. A step back of 1 s
       froze the gates for 1 s, and a step forward replayed every entry back
       to back, faster than the RAM port allows.
     - high
     - A time set or offset step restarts the walkers at the next cycle
       start at or after the new time plus G, with defined gate states and
       hold until then.
     - ``time_step``
     - ``time_step``
   * - DR-10
     - The wait was measured only with no other express frame queued, so the
       random-traffic invariant either failed falsely or was never checked.
       The queueing wait included the fixed latency of about 8 cycles
       against a mean of about 4.
     - medium
     - The bound starts at the later of reaching the head of an open class
       and the end of the previous express frame. The queueing wait
       subtracts the constant idle-link latency and is checked at p = 0.5
       over about 10^5 frames with its batch-means error.
     - ``express_wait``, ``queueing_check``
     - ``express_wait`` (bound checked on every random run), ``queueing_check``
   * - SR-1
     - The two-entry fit check blocked a class whose gate never closes: a
       1500-octet frame with eight 200 ns entries that all open the class
       never fitted.
     - high
     - A lookahead walker runs one maximum-frame time ahead and queues each
       class's closes. A frame fits when it ends before the next close, and
       always when no close lies within the window.
     - ``gate_fit_open_class``
     - ``gate_fit_open_class``
   * - SR-2
     - With a base more than G in the future, the remainder formula works on
       a negative difference and gives a change time one or more cycle times
       before the base.
     - medium
     - When the base is at or after the request plus G, the change time is
       the base itself. Only earlier bases use the remainder formula.
     - ``gate_change_future_base``
     - ``gate_change_future_base``
   * - SR-3
     - With a hold window shorter than the advance, the OR of the two
       walkers' hold bits dropped between the hold walker's release and the
       gate walker's hold, before the express window opened.
     - high
     - Hold is the gate walker's hold bit OR a nonzero count of
       Set-And-Hold-MAC entries that the hold walker has entered and the gate
       walker has not yet reached.
     - ``hold_short_window``
     - ``hold_short_window``
   * - SR-4
     - The partner's receiver came up later than ours. Verification ran
       while the partner could not receive, used up its attempts and stayed
       FAILED after the partner came up, and the frame count was not
       restarted.
     - medium
     - Received remote fault counts as link down for verification and the
       merge state. Verification and the counts restart when both faults
       have cleared.
     - ``verify_late_partner``
     - ``verify_late_partner``
   * - SR-5
     - A time step forward past a pending change time made both walkers
       switch at once, off the new list's cycle phase. A step back delayed
       the change by the size of the step.
     - high
     - On any time set or offset step both bank switches are disarmed, the
       change time is recomputed from its base and the new time plus G, and
       the switches are re-armed.
     - ``time_step_pending_change``
     - ``time_step_pending_change``
   * - CR-1
     - The limit of 8 APB wait states rested on how the walkers spaced their
       reads of the operational bank, because a walker read won every
       collision. Entries shorter than 32 ns can still be entered, so the
       limit did not follow from the arbitration. At the ports the case did
       not show: the worst access waited 3 cycles before the fix.
     - medium
     - An APB list access that is turned away claims the port for the next
       cycle, and the walker read it displaces is taken one cycle later. A
       list read completes within 5 wait states and a write within 4, for
       any list. An assertion checks 8 on every access of every test.
     - ``gate_apb_short_entries``
     - ``gate_apb_short_entries``, ``gate_apb_collisions``, and the wait-state
       assertions in every test
   * - CR-2
     - K_cut was a constant that the tests learned from the first cuts, so an
       integrator could not check the cut timing, and the express-wait bound
       had no stated pipeline part.
     - medium
     - K_cut = 5 is stated, an express frame counts as waiting from the cycle
       after its instant (a), and the worst case is derived as the wire
       bound plus 4 cycles (23, 31, 39, 47 for addFragSize 0 to 3). The
       reference model judges every data word against this rule.
     - ``express_wait``
     - ``express_wait``, ``preempt_last_octet``, and the cut check of the
       scoreboard in every top-level test
   * - CR-3
     - ``goodput_preempt`` took its expected figure from the number of
       mPackets that the design produced, so a design that cut more often
       than needed lowered its own target and still passed.
     - medium
     - The number of fragments comes from the reference model's cut plan for
       the same express arrivals. The design's mPacket count must equal the
       plan's, and the target stays at 0.5% of the specification's formula.
     - ``goodput_preempt``
     - ``goodput_preempt``
   * - CR-4
     - Back-to-back frames of one class left idle cycles on the client stream
       inside the block, and the selector's path for the next frame of the
       same class in the cycle after ``tlast`` was never reached.
     - low
     - The unreachable path is removed. The specification states the timing
       from an accepted first beat to ``/S/`` and the idle-link latencies, and
       the wire shows only the gap between back-to-back frames.
     - ``back_to_back_class``
     - ``back_to_back_class``, ``goodput_unfragmented``, ``idle_latency``
   * - CR-5
     - Mutants M16 and M30 survived every test and were waived without a
       proof or a port-level reason.
     - low
     - M30 has the test that its waiver asked for (gate toggled, then time
       steps under a running list), which it survives. It is killed by a
       list of 1 ns entries: its lag restart is the one place where the
       deferred-change flag is read without a time step before it. M16 is
       shown equal at the receive ports by a miter bounded at 14 cycles
       after any reset, and stays waived with that reason.
     - ``gate_toggle_time_step``, ``make formal`` (M16 miter)
     - ``gate_apb_short_entries`` (kills M30), ``make formal``
   * - CR-6
     - Protocol-model cases PM-4 (SMD-V received while our SMD-R is on the
       wire) and PM-7 (link fault in the cycle of the last verify expiry or
       of a recognized SMD-R) had no test, and PM-2, PM-8 and PM-10 were
       only partly tested.
     - medium
     - Every case and counterexample of the models is a top-level test. The
       PM-4 boundary in the specification reads "8 cycles or less".
     - ``pm4_respond_on_wire``, ``pm7_levels_win``
     - ``pm4_respond_on_wire``, ``pm7_levels_win``, ``pm2_verify_held``,
       ``pm8_splice_after_fault``, ``pm10_open_frame_waits``
   * - CR-7
     - The mCRC octet order rested on a miscited subclause, and the testbench
       checked mCRCs with the design's own constant.
     - high
     - The specification derives the inverted octets from the CRC bit order
       of IEEE 802.3 Clause 3.2.9 (the last two transmitted octets) and names
       the other reading found in public analyzer code. The testbench
       computes every mCRC with zlib through DPI-C on both sides of the link.
     - ``smoke``, ``verify_levels``
     - ``smoke``, ``verify_basic``, ``verify_levels``, every preemption test
   * - CR-8
     - A run of four-octet mPackets, each ended by the next ``/S/``, gives
       two SMD errors a word. ``CNT_SMD_ERROR`` lost counts once a 16-deep
       event queue filled (32 counted for 33, 528 for 1024).
     - medium
     - The queue is removed. The counter adds the whole count of each cycle,
       and an assertion checks that no event is dropped.
     - ``cover_smd_burst_long``
     - ``cover_smd_burst``, ``cover_smd_burst_long``, receive unit ``smd``
   * - CR-9
     - Under a list whose entries are all shorter than about 6 cycles the
       walkers fell further behind every cycle, so a configuration change
       stayed pending for ever and the pending hold count overflowed.
     - high
     - A walker still in the old list takes its armed switch at its time. A
       gate or hold walker more than 8192 ns behind has its list restarted at
       its next cycle start. The hold count is recounted at a change or a
       restart.
     - ``gate_short_entries_change``, ``gate_short_entries_hold``
     - ``gate_short_entries_change``, ``gate_short_entries_hold``
   * - CR-10
     - Under runs of short entries the lookahead walker could lag without
       bound and offer closes late, so the fit check could pass a frame that
       overruns a close.
     - high
     - The lookahead walker is restarted at the same lag bound as the gate
       and hold walkers, and while it is behind the fit check takes the
       conservative close. Assertions bound its lag and check the late
       close.
     - ``gate_apb_short_entries``
     - ``gate_apb_short_entries`` (the late-close part),
       ``gate_lookahead_lag`` (the lookahead walker's own restart)
   * - CR-11
     - The specification gave no time by which ``GATE_CHANGE_*`` shows a new
       change time. A request right after a time step showed it 188 cycles
       after the request write, against 96 without a step, because the
       change waits for the restart time being computed.
     - low
     - The specification states the bounds: w + 96, the later of w + 96 and
       e + 188 for a request in the 92 cycles after a time step of a running
       list, w + 188 behind a lag restart, and e + 96 for a step while the
       change is pending.
     - ``gate_change_shown``
     - ``gate_change_shown`` (every bound read exactly at its cycle),
       ``gate_lookahead_lag`` (the lag restart case)
   * - CR-12
     - ``GATE_STATUS[1]`` read 1 during the restart wait after a time step,
       which the specification left open.
     - low
     - The bit is defined as set from the first list's start, in the cycle in
       which the pending bit clears, until the gate is disabled, so it reads
       1 through a restart wait. A step before the first list sets neither
       bit 1 nor bit 2.
     - ``gate_restart_running``
     - ``gate_restart_running``
   * - CR-13
     - No test made only the lookahead walker lag, so its own lag restart
       was never run. Entries just under 32 ns make no walker lag. With
       uniform entries down to 16 ns the gate and hold walkers keep up and a
       lookahead walker that is behind stays below the restart bound, and at
       15 ns the gate walker lags too.
     - medium
     - A change known less than M ahead starts the lookahead walker about
       4.7 us behind, and a run of 254 entries of 1 ns then puts every walker
       3.7 us further behind. Only the lookahead walker passes 8192 ns, while
       the gate and hold walkers stay within the specification's allowance
       for short entries and keep exact times after it.
     - ``gate_lookahead_lag``
     - ``gate_lookahead_lag``
   * - CR-14
     - The rule that the verify time must exceed the round trip had no test.
     - low
     - A partner that answers after one, two or more verify times, with
       limits of 2 and 3. The status, the number of SMD-V and the late SMD-R
       after FAILED are judged from the partner's own SMD-V times, and
       preemptable frames after FAILED must go out whole with SMD-E.
     - ``verify_time_short``
     - ``verify_time_short``
   * - CR-15
     - Directed stimulus and expected values in the testbench, the unit
       testbenches, the bound checkers and the formal harnesses took the SMD,
       fragment count, XGMII codes and the mCRC constant from the design's
       Clause 99 include file, so a wrong value there would be checked
       against itself.
     - medium
     - Every such use takes the testbench's own constants, typed in from
       IEEE 802.3 Tables 99-1 and 99-2, Clause 46 and the mCRC rule of
       Clause 99. Only the RTL reads the include file.
     - every top-level, unit and formal job
     - ``make test``, ``make formal``


Replication and elimination block
---------------------------------

The plan of jmm_frer was reviewed before any design work by reviewers who had
no part in it and were given only the requirements and the plan (FR-1 to
FR-7). While the specification was written, the plan was changed in nine
places: no header word in the receive buffers, recovery in the order of the
last beats, a frame limit in the transmit FIFOs, the decision queue limit,
the FILL rule of lost frames, versions copied into the record, ticks in idle
slots, the software slot and the host transmit drops. A second review, given
the requirements, the plan and the specification, worked cases through those
changes (FR-8 to FR-17). Every fix below is in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 26 8 30 15 15

   * - id
     - failing case
     - severity
     - fix
     - test
     - covered by
   * - FR-1
     - Buffers of 128-bit words with writes and reads on alternate cycles.
       65-octet frames at line rate need 6 write slots in 11.1 cycles against
       5.56, so the writer loses beats, and 8-beat frames read out with two
       idle cycles between them.
     - high
     - Receive buffers and transmit FIFOs have 256-bit words (one 256 x 256
       macro each), so each side has twice its bandwidth.
     - ``rx_every_length``, ``rx_every_length_no_gap``,
       ``htx_every_length_plain``
     - ``rx_every_length``, ``rx_every_length_no_gap`` (33 octets and longer without gaps), ``htx_every_length_plain``, ``htx_every_length_tagged``
   * - FR-2
     - Reset while a MAC is in mid-frame: the port parses payload as addresses
       and R-TAG and commits a frame that was never sent, or TakeAny takes a
       random sequence number.
     - high
     - After reset and its sweep each receive port discards beats through the
       first ``tlast`` and counts one resynchronisation drop. The first frame
       on an idle line is lost the same way.
     - ``reset_resync``
     - ``reset_resync``, ``reset_mid_traffic``
   * - FR-3
     - A 1,998-octet host frame of a generating stream is tagged to 2,004
       octets and sent, and every receiver of this kind drops it.
     - high
     - One maximum length including the R-TAG. A host frame that would exceed
       it after tagging is dropped and counted, and the generator does not
       advance.
     - ``htx_max_length``
     - ``htx_max_length``
   * - FR-4
     - An entry is recommitted from stream X to stream Y while a frame of X is
       buffered. Its operation runs on Y's record, TakeAny takes X's number,
       and Y's frames are rogue.
     - high
     - A 2-bit version per entry, returned by the lookup and kept in the
       record. A frame whose version differs from the record's is stale.
     - ``sid_commit_mid_frame``, ``rcv_stale_commit``
     - ``sid_commit_mid_frame``, ``rcv_stale_commit``, recovery unit ``stale``
   * - FR-5
     - Forwarding of state fields only: a configuration write and a frame of
       the same stream in consecutive slots judge the frame with the old
       history length and overwrite the new configuration. A and B copies in
       one cycle lose a count.
     - high
     - The whole record word and both counter words are forwarded. Software
       operations and ticks are operations like frames.
     - ``rcv_config_next_slot``, ``rcv_same_cycle``, recovery unit tests
     - ``rcv_config_next_slot``, ``rcv_same_cycle``, ``frer_fwd_same_stream_both_ports``, ``frer_fwd_config_then_frame``, recovery unit ``cfg_next_slot``, ``clear_next_slot``, ``same_cycle``
   * - FR-6
     - Individual recovery with a 10 ms reset time: a path repeating one
       frame times its function out, and TakeAny passes the repeat every
       10 ms.
     - high
     - An individual function reloads RemainingTicks on discards as well as
       passes.
     - ``rcv_individual_repeat``
     - ``rcv_individual_repeat``, recovery unit ``individual_repeat``
   * - FR-7
     - Distinct line-rate traffic on both ports passes twice what host receive
       carries, so "no frame dropped" fails within about 3 us.
     - high
     - The target covers member streams whose total rate is one port's line
       rate. Oversubscription drops whole frames at the ports, each counted.
     - ``rcv_line_rate``, ``rcv_line_rate_lengths``,
       ``rcv_oversubscribed``, ``rx_oversubscribed``
     - ``rcv_line_rate``, ``rcv_line_rate_lengths``, ``rcv_oversubscribed``, ``rx_oversubscribed``
   * - FR-8
     - Individual recovery on, HL 4: a burst of lost frames makes every later
       frame rogue, and every rogue discard reloaded the stream's timer, so
       the stream never reset and passed nothing for a whole sequence cycle.
     - high
     - With individual recovery, only a duplicate (DISCARDED) reloads the
       stream function's timer. Rogue and tagless discards never do.
     - ``rcv_rogue_timeout``
     - ``rcv_rogue_timeout``, recovery unit ``rogue_timeout``
   * - FR-9
     - A 14- or 15-octet frame was to be identified "from its first 16
       octets", which it never has, so recovery waited for a descriptor that
       never came and hung. Its VID and the host R-TAG place were undefined.
     - high
     - A frame shorter than 16 octets is identified at its last beat and is
       never VLAN tagged, so host transmit inserts at octet 12.
     - ``rx_short_frames``, ``htx_short_frames``
     - ``rx_short_frames``, ``htx_short_frames``
   * - FR-10
     - With the host stalled the decision queue fills, frame operations wait
       and ticks take the idle slots, so a tick overtakes a frame committed
       long before the millisecond, or ticks wait past their bound.
     - medium
     - Each receive buffer holds at most 126 frames, so both together never
       exceed the decision queue and operations never wait on the host.
     - ``rcv_tick_host_stall``
     - ``rcv_tick_host_stall``, ``frer_dec_fifo_host_stall``, ``rx_frame_cap``
   * - FR-11
     - 14-octet frames at line rate on both ports and back-to-back indirect
       reads need more than one operation every two cycles, so ticks never
       run and frames overflow with the host ready.
     - medium
     - At most one software operation every 16 issue slots, and a tick that
       has waited 14 slots goes ahead of frames. The APB bound is 40 wait
       states (8 for accesses 32 cycles apart).
     - ``rcv_poll_line_rate``
     - ``rcv_poll_line_rate``, ``frer_apb_wait_under_traffic``, recovery unit ``sw_line_rate``, ``tick_line_rate``
   * - FR-12
     - The stale rule said a frame identified before a commit is stale, but
       the version compare passes it when no configuration write followed.
       Four commits during one frame bring a 2-bit version back.
     - medium
     - The rule is stated as the compare the design makes, and software must
       commit an entry fewer than four times within a frame's wait (about
       400 cycles). Not fixed in hardware.
     - ``rcv_stale_commit``
     - ``rcv_stale_commit`` (the rule; four commits within one frame's wait are not tested)
   * - FR-13
     - Gapless 16-octet frames on both ports and host transmit ask for 1.5
       lookups a cycle, so port lookups fall behind and need keys that no
       unit keeps.
     - medium
     - The receive ports are granted ahead of the host, round-robin between
       them, so a port waits at most one cycle. Host transmit keeps its rate
       only while the ports carry no more than line rate.
     - ``rx_every_length_no_gap``
     - ``rx_every_length_no_gap``, ``rx_short_back_to_back``, ``htx_receive_load`` (known issue)
   * - FR-14
     - Host transmit latency: the lookup, the realigner, the first word's
       write and its read give 9 to 14 cycles against 8.
     - medium
     - The first word is passed to the port through a bypass while the port
       FIFO is empty.
     - ``latency_idle``
     - ``latency_idle`` (8 cycles)
   * - FR-15
     - Discards between two passed frames each take one cycle of host
       receive, so three discards leave two idle cycles against the promised
       one.
     - low
     - The rule allows one idle cycle plus one for each discarded frame
       between two passed frames.
     - ``hrx_back_to_back``
     - ``hrx_back_to_back``, ``rcv_line_rate_lengths``
   * - FR-16
     - Host transmit counters and GEN_RESET were ordered by an outcome
       "decided before the last beat", which a 2-beat frame cannot meet.
     - low
     - The clause is removed, and GEN_RESET is ordered against frames by a
       16-cycle window after the 16th octet.
     - ``htx_gen_reset``
     - ``htx_gen_reset``, ``htx_gen_reset_window``
   * - FR-17
     - An 18-octet frame with an R-TAG on a stripping stream was delivered as
       12 octets, under the minimum length.
     - low
     - Only frames of at least 20 octets are stripped.
     - ``rcv_strip_short``
     - ``rcv_strip_short``, recovery unit ``strip_length``


Review of the specification changes
-----------------------------------

The specifications were changed after the egress, class selection and fit
check mends, and the changed sentences were reviewed by a reviewer who had
no part in them and was given the requirements and the two specifications.
The reviewer worked cases through the new sentences and found the points
below (SC-1 to SC-17). Every fix is in the specification. The test written
for SC-2 also found a design fault, a change time computed in fewer cycles
than the specification gives, after which the bound was dropped too early.

.. list-table::
   :header-rows: 1
   :widths: 6 26 8 30 15 15

   * - id
     - failing case
     - severity
     - fix
     - test
     - covered by
   * - SC-1
     - addFragSize 3, an express frame of 100 octets that fits by 71 ns when
       it arrives, and an uncuttable mPacket whose start is decided in the
       same cycle. The express frame's first beat can be taken only about 40
       cycles later, when it no longer fits, so it waits for its class's next
       window, a whole list cycle.
     - high
     - No change to the design. The gate must never let a frame run past its
       close, and the merge cannot take the express frame before the mPacket
       ends. The specification states that such a frame waits for its next
       window and that its wait starts again there, and the known issues list
       the case.
     - ``express_wait_fit_lost``
     - ``express_wait_fit_lost``
   * - SC-2
     - The bound ``T_req + G`` during a change computation sat inside the
       first fit-check bullet, so a class whose old list never closes took a
       3000-octet frame that ran past the new list's close at t_ch. The step
       from ``GATE_ADMIN_STATES`` to entry 0 at a restart was not a close,
       and a lag restart had no bound.
     - high
     - The bound is a rule of its own that holds whatever the lookahead
       walker's state, with ``T_lag + G`` for a lag restart. The step from
       ``GATE_ADMIN_STATES`` to entry 0 at the first list and at a restart is
       a close. The change unit runs every computation for its full 92
       cycles, and the bound holds until the gate walker has the start.
     - ``gate_fit_step_compute``, ``gate_fit_restart_close``
     - ``gate_fit_step_compute`` (the bound after a request and after a
       step), ``gate_fit_restart_close`` (the close at a restart after a
       backward step); a lag restart's bound is not tested
   * - SC-3
     - With instant (a) taken from the last run before the first beat, an
       express frame eligible for one cycle gave two readings of whether it
       was waiting, and so of whether a preemptable header could be placed.
     - medium
     - An express frame is waiting in every cycle that follows a cycle in
       which it is eligible for the express client.
     - ``express_wait_fit_lost``
     - ``express_wait_fit_lost`` (eligibility lost and regained)
   * - SC-4
     - A class mapped to express by a ``CLASS_EXPRESS`` write after its frame
       had waited 900 cycles on the busy preemptable client showed a wait of
       910 cycles against a target of 31.
     - medium
     - Instant (a) counts only cycles in which the class is mapped to the
       express client.
     - ``class_express_switch``
     - ``class_express_switch``
   * - SC-5
     - The cycle of the ``CLASS_EXPRESS`` and ``MAX_FRAME_LEN`` values that
       judge a frame was not given, so a write next to a first beat had two
       outcomes.
     - medium
     - For a first beat accepted in cycle X the client is chosen from the
       heads, gates and fit check of X - 2 with the ``CLASS_EXPRESS`` value in
       force in X - 1. ``MAX_FRAME_LEN`` is the value in force in X.
     - ``class_express_switch``, ``max_frame_len_first_beat``
     - ``class_express_switch``, ``max_frame_len_first_beat``
   * - SC-6
     - The table of requests that meet applied addFragSize to frames
       selected after a write, against the mode latch at the first header.
     - medium
     - The row refers to the mode latch for addFragSize.
     - ``mode_latch``
     - ``mode_latch``
   * - SC-7
     - The receive over-length row gave both the frame's start and the
       third cycle after its ``/T/`` word as the instant of the value.
     - medium
     - Only the third cycle after the ``/T/`` word remains.
     - ``rx_max_frame_len_write``
     - ``rx_max_frame_len_write``
   * - SC-8
     - A frame accepted before a link down and held by hold until after the
       link came up was both drained and sent by the two new sentences.
     - medium
     - The link state in the cycle in which the header would be placed
       decides, and start permission while the link is down is defined.
     - ``link_fault``
     - ``link_fault`` (drains at link down; the header cycle is not swept)
   * - SC-9
     - A respond request and a preemptable first beat within the SMD-V's
       recognition window had no stated order.
     - medium
     - The order within that window is free.
     - ``respond_order_window``
     - ``respond_order_window`` (first beats 3 cycles before to 7 after the
       SMD-V's ``/T/`` word)
   * - SC-10
     - The one cycle added to a start after ``/E/`` read as added after any
       idle time, against the idle-link latency.
     - medium
     - Start permission is planned from the length on the wire. After an
       abort ahead of that plan it comes in the cycle after the abort is
       decided, so only a frame already waiting can start later than the
       earliest position. When the ``/E/`` replaces the last word by length
       and the ``tlast`` beat comes one beat later, a first beat of the same
       client accepted 5 cycles before the ``/E/`` (4 when that frame started
       in lane 4 or as an express frame on an idle link) has its ``/S/`` 8
       cycles later for a
       preemptable frame and 7 for an express frame, in lane 0.
     - ``start_after_error``
     - ``start_after_error`` checks the figures of every start it makes, but
       none of its frames has the late ``tlast`` beat that gives 8 and 7.
   * - SC-11
     - An express frame behind an uncuttable mPacket ended with ``/E/`` could
       wait 24 cycles at addFragSize 0, one above the worst case of the
       design.
     - medium
     - The specification allows one cycle above the worst case of the design
       in that case, still within the target.
     - ``express_wait_after_abort``
     - ``express_wait_after_abort``
   * - SC-12
     - Hold before a list's start named only a Set-And-Hold-MAC entry 0, while
       the hold formula also raises hold for a later entry within the
       advance.
     - medium
     - Hold follows the hold formula from ``HOLD_ADVANCE`` before the start.
     - ``hold_before_first_list``
     - ``hold_before_first_list``, ``gate_fit_early_list``
   * - SC-13
     - A time step while the first list was pending and its hold had risen
       left ``pending_holds`` set, which would hold preemptable traffic until
       the recomputed change time.
     - medium
     - ``pending_holds`` is cleared at every time step.
     - ``step_clears_pending_hold``
     - ``step_clears_pending_hold``
   * - SC-14
     - The new rule that a write is in force from the next cycle disagreed
       with increment writes, which apply from w + 2.
     - medium
     - The rule names the time registers as the exception.
     - ``time_incr_write_cycle``
     - ``time_incr_write_cycle``
   * - SC-15
     - The first and last cycle in which ``GATE_STATUS[2]`` reads 1 after a
       time step were not given.
     - low
     - From e + 1 to the cycle after the gate walker enters the restarted or
       new list.
     - ``gate_status_step_cycles``
     - ``gate_status_step_cycles``
   * - SC-16
     - The front buffer sentence of the replication block said the host is
       held only when the buffer is full, against zero completion and R-TAG
       insertion, which also hold it.
     - medium
     - ``htx_tready`` is low while the buffer is full, besides the cycles of
       zero completion and insertion.
     - ``htx_length_mismatch``
     - ``htx_every_length_tagged``, ``htx_length_mismatch``
   * - SC-17
     - A host frame shorter than 16 octets has no 16th octet, so its
       identification bound at a ``SID_COMMIT`` was not given.
     - low
     - The bound runs from the 16th octet accepted or completed, or the last
       beat of a shorter frame.
     - none written
     -
