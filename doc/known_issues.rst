Known issues
============

This list holds every test that fails, every target that is missed, and every
check that is skipped or only partly done, one line each with its reason.
Tests listed here run in CI and are reported as known issues, which do not
fail the run. The figures come from the make target named with them.

Failing tests and missed targets
--------------------------------

No test fails and no target of the requirements is missed in the last run
of ``make lint elab test coverage formal mutants``.

Proofs and sign-off
-------------------

* The express-wait bound is proved only to bounded depths (``make formal``,
  formal proofs note). For each addFragSize every wait that begins by cycle
  10 after reset is judged against the design's worst case and the target,
  with express frames announced by cycle 8, client streams without gaps and
  a reduced maximum frame length of F + 64 octets. ``make formal-deep``,
  outside CI, judges every wait that begins by cycle 8 with express frames
  announced in any cycle (depths 40, 48, 56 and 64 cycles, the last taking
  37 minutes). Waits behind longer frames at addFragSize 1 to 3 and waits
  with gaps in the client streams are covered by simulation only.
* An unbounded proof of the wait bound was not obtained. abc pdr was still
  undecided after 43 minutes, and k-induction needs helper invariants that
  tie the harness's wait counter to the merge's state, which are not written.
* The receive order is proved to 22 cycles for the reassembly stage and the
  packer only, with a constant CRC model and no link faults. The decoder, the
  SMD classifier, the strip stage and the CRC engines are checked in
  simulation only. The merge proofs leave out link faults, and the class
  selector's latency is taken from the specification, not proved.
* The fragment rules are proved to depths of 34, 36, 40 and 34 cycles for
  addFragSize 0 to 3. At addFragSize 1 and 2 the final continuation of a
  frame lies beyond the depth.

* Mutant M16 (reset value of the receive decoder's flush flag) survives every
  test and is waived. The miter of ``make formal`` shows equal receive ports
  for 14 cycles after any reset, and the reason it cannot be seen later is
  argued in the formal proofs note, but no unbounded proof exists.
* Layout (``make pnr``) is done unit by unit, not for the whole block. The
  ports between units are timed against budgets taken from the timing of the
  full-size netlist before layout, and each unit's port clock takes the
  unit's own clock tree latency. A setup check at the fast corner and a hold
  check at the slow corner see the other corner's latency at the outputs,
  which is optimistic by 36 ps to 116 ps. The budgets must be regenerated
  with ``make budgets`` after an RTL change; nothing flags them as stale.
* The receive CRC instance is not laid out on its own. It is the same module
  with the same parameters as the transmit instance, which is laid out. Each
  jmm_crc port budget is the tighter of the two instances', and the jmm_txm
  and jmm_rxm ports that face either instance are budgeted against the same
  figures, so the one layout meets the ports of both. The receive instance's
  own netlist in the full-size synthesis is not the one laid out.
* The gate-level run (``make gls``) takes one test, ``preempt_verify_timestamp``,
  on one seed. The bound checkers refer to RTL internals and are left out of
  it.
* The class queue proof (``make formal``, ``tas_queue``) checks the underrun
  mark that a port gap puts on the next beat only while every first beat
  that the selector may take is valid, which the bridge's rules give. The
  transmit client keeps its own gap detection beside that mark. At the top
  level it should never fire on its own, which is argued, not proved.
* Of the RTL's line and branch points (``make coverage``), a few are not hit
  and none is excluded: an accepted gate-list write that meets a walker read
  of the administrative bank, a walker re-armed while its first read is in
  flight, and three arms of the fit check's order of a queued close against
  a new list's start (a start or a close two seconds or more from the time,
  and a close in another second than the start). The first two are probably
  unreachable, which is not proved. The third needs a change or restart less
  than M ahead whose start lies in another second than a queued close, which
  no test sets up.

Weaknesses
----------

* An express frame that fits when it arrives behind an mPacket that cannot
  be cut can stop fitting before the merge may take it, because its wait
  (up to the worst case of Express wait) is longer than the 12 cycles of
  pipeline that the fit check allows. It then waits for its class's next
  window, which can be a whole list cycle, and the specification starts its
  wait again there, so the express-wait target does not count it. A frame
  arriving with a fit margin below the worst case of Express wait at its
  addFragSize (23 to 47 cycles) is exposed (``express_wait_fit_lost``).
* The fit check refuses some frames that fit, never the reverse. Where the
  lookahead walker does not hold the gates in force until a new or restarted
  list's start (a change less than M ahead, and every restart after a time
  step with no change pending), the start is
  queued as a close for every class that entry 0 closes, also one already
  closed before it, which can fill the two-entry queue and set the blind
  time. A class that administrative writes open and close again before a
  restart is still given a close at the restart. The bound of a change or
  restart computation is kept for 5 cycles after the gate walker is armed,
  and the close queues are used only 4 cycles after the lookahead walker is
  ahead again. Each of these can refuse a fitting frame for a few cycles.
* While ``CLASS_EXPRESS`` changes, a class that the other client has just
  reserved can be held back from a client for one cycle.
* No checker holds every express frame to the ``/S/`` position of Start
  order (the later of the earliest position that the gap allows and lane 0
  six cycles after the first beat). ``express_taken_at_fit_end`` checks it
  for its own frames and ``start_after_error`` accepts 6 or 7 cycles. A
  probe outside the suite found the rule met by all 22,535 express frames of
  its sweep (after express, preemptable, cut, continuation, verify and
  respond mPackets, every end lane, addFragSize 0 only).
* No test produces the extra cycle of a start after an ``/E/`` that replaces
  the last word by length (Start order). Probes outside the suite measured
  8 and 7 cycles from first beat to ``/S/`` and never more.
* Probes saw first beats accepted in the first two cycles after the link
  comes up with their ``/S/`` 9 cycles (preemptable) and 8 cycles (express)
  later, behind a frame still on the wire. The link-down permission is still
  in force in those cycles. Start order and Link down on transmit do not
  state this, and no test checks it.
* A top-level test prints its pass line from its own checks, also when a
  bound checker's assertion has fired. Such a run still fails, because the
  simulator then exits with an error.
* The bound checker of the express wait sees the merge, not the class ports.
  After a frame that ended with ``/E/`` or was dropped, it takes instant (b)
  at the cycle in which the merge takes the tlast beat, one or more cycles
  after the port accepted it, and overlapping express frames share one run
  of waiting for instant (a). The testbench's own wait measurement works at
  the ports and follows the specification exactly.
* ``link_fault_short`` passes at the CI seed and fails at some others, for
  two causes outside the checkers (the command lines of ``make test-top`` and
  ``make test-verilator`` at seeds 1 to 40). At seed 12, and at seeds 21 and
  40 in Verilator, the scoreboard expects a preemptable frame on the wire
  that the block drops. The scoreboard lets a frame go either way only when
  its first beat was taken within 40 cycles of a link change, but a
  preemptable frame whose header waits behind express frames until the link
  is down is dropped however early its first beat was taken. At seeds 18,
  35 and 36 of the simulator, an express frame whose first beat is taken 4
  or 5 cycles after the word that raises the fault state, in the cycle of
  the ``/S/`` of a short express frame ahead of it, is drained with one
  cycle without ``tready`` 6 cycles after its first beat. Its ``tlast`` beat
  is then one cycle later than the line rate that the specification gives
  for a drained frame. Whether the block or the specification changes has
  not been decided.
* An underrun gap while a preemptable frame is paused is not tested, because
  the scoreboard does not model it. The scoreboard judges an express frame as
  waiting by the class map in force when it is presented, not by the rule of
  Start order, so its start-order and cut checks fail around a
  ``CLASS_EXPRESS`` write next to a waiting frame. The random part of
  ``class_express_switch`` turns those checks off around map changes.
* Probes that cut a preemptable frame for an express frame and then ended it
  with ``/E/`` made the scoreboard report errors. Where the port showed a gap
  the ``/E/`` was right and the scoreboard's expectation is wrong. The cases
  with a length disagreement were not analysed, and the suite's tests pass,
  so they do not reach these cases on seed 1.
* The scoreboard accepts a respond mPacket and a new preemptable frame in
  either order in every case. The order outside the window that the
  specification leaves free is checked only in ``respond_order_window``, and
  first beats 8 and 9 cycles after the SMD-V's ``/T/`` word are never reached
  there, because no first beat is taken while the respond waits.

* The mCRC inverts the last two transmitted octets of the FCS. This follows
  the CRC bit order of IEEE 802.3, Clause 3.2.9, read together with the
  constant of Clause 99. The wording of Clause 99 itself was not at hand.
  The Wireshark dissector of the Frame Preemption Protocol inverts the first
  two octets instead (verify mCRC ``F7 76 12 04`` against our
  ``08 89 ED FB``), and a partner built that way would never complete
  verification with this block. Interoperation with such a partner has not
  been checked.
* A preemptable frame whose first beat was accepted just before an express
  frame or hold arrived waits behind them. Traces of ``express_wait`` showed
  such a frame starting up to 43 cycles after its first beat, beyond the
  fixed latency that the fit check allows, so under hold it could start after
  its own gate has closed. No test checks the gate for this case.
* The protocol models leave out timer values, the octet-level cut rule,
  lanes, runts and maximum length, and more than four disturbances (see the
  protocol model notes). Every case and counterexample they found has a
  top-level test.
* The lookahead walker's own lag restart is reached in ``gate_lookahead_lag``
  only through its start lag after a change known less than M ahead, added
  to the lag of a run of 1 ns entries. Its lag peaks about 200 ns above
  8192 ns there, so faster walkers would leave no restart to see, and the
  test would then fail rather than pass. While the gate and hold walkers keep
  up, the restart changes neither gates nor hold, and the test sees it only
  as a change request that waits for its computation.
* Under a list whose entries are all about 16 ns, probes showed the
  lookahead walker staying 2 to 4.4 us behind the time for as long as they
  ran, below the restart bound, while the gate and hold walkers kept up. By
  the rule for a lookahead walker that is behind, the fit check then refuses
  every frame, also of a class whose gate never closes. This follows from the
  specification, which allows it for entries below the minimum interval, and
  was not observed in a test.
* The fit check keeps each queued close with the two low bits of its seconds
  and takes a close that the lookahead walker offers two seconds or more late
  as passed. Such a close needs a list that the walker cannot keep up with and
  a change pending for that long. If a time step comes in the one cycle in
  which such a close is a class's next close and the walker has just caught
  up, the fit check of the next cycle takes a distance of 0 for the class,
  where release 1.0 compared the close's whole time with the stepped time.
  This can only refuse a frame. No test makes the walker lag that far.
* Probes that ran the gate with the time increment far above its nominal
  2.56 ns (up to 255 ns a cycle) broke the checkers' walker lag bounds, the
  hold count bound and the order in which the walkers switch, in release 1.0
  and in the reworked gate alike. The minimum interval of the specification is
  derived at the nominal increment, and no test runs the gate at another.
* When a change waits for the restart after a time step and its change time
  lies just after the restart, the bank swap can come later than the window of
  Configuration change. Each walker holds one armed list start, so the gate
  walker is armed with the change only as it enters the restarted list, and
  then fetches the new list's entry 0. In ``cover_gate_restarts`` ten swaps
  came in cycle c_e + 5, 8 cycles after the gate walker was armed with the
  change. In a probe outside the suite (the restart after a +3851 ns step,
  ``GATE_HOLD_ADVANCE`` 0, 150 and 255) the last refused administrative
  write, which marks the swap, came in c_e + 12 for a change time 1 ns after
  the restart, c_e + 10 for 5 to 7 ns and c_e + 5 for 18 to 20 ns, and in the
  window from 21 ns on. Gates and registers were right throughout. No test
  in the suite sets this up. The hold walker's switch can be
  late in the same way when its own restart comes just before it, which was
  not measured. The bound checker holds such a swap to 16 cycles after the
  arm, and every other swap to the window. Whether the block or the
  specification changes has not been decided. With ``HOLD_ADVANCE`` of 0 to
  2 ns both walkers are armed in the same cycle and the gate walker's read of
  entry 0 goes first, so in a probe with the change time up to 26 ns after the
  restart the hold walker switched one cycle after the gate walker, which the
  checker reports as a switch out of order. The hold count allows for this
  and hold followed the Hold rule of the specification in that probe.
* The same path may let the fit check accept a frame that overruns a close.
  This was found by reading the RTL and has not been run. With a change
  pending at a time step and its change time less than M after the restart,
  the gate walker's next event is the end of the restarted entry 0 for about
  3 cycles after it enters the restart, until it is armed with the change,
  and no computation bound applies in those cycles. If the lookahead walker
  is catching up or behind then, the fit check takes that event as the next
  close, which can be later than a close at the change time.
  ``cover_gate_restarts`` passes through that window twice with the
  lookahead walker ahead, which uses the close queue and is safe. No test
  sets up the combination.
* A hold walker that lags the old list past its own switch drops the old
  entries it has not entered. If the gate walker, lagging less, then enters a
  dropped Set-And-Hold-MAC entry before its own switch, the hold count is
  lower by one for each such entry than the Hold rule defines until the gate
  walker switches, at most ``HOLD_ADVANCE`` and 2 cycles later. Only entries shorter than the minimum
  interval can make a walker lag. This was found by reasoning and no test or
  probe sets it up.
* The gate compares times as plain numbers and does not handle the wrap of
  the seconds from 2^48 - 1 to 0, which comes only after a time set near it.
  In the list cycle that spans the wrap, release 1.0 enters the entries after
  the wrap at once, before their time. The walkers now read the ends of
  entries and cycles around their next event, so their gate states in that
  cycle can also differ from those of release 1.0. A probe that ran both side
  by side showed this, and no test sets the time near the wrap.


Replication and elimination block
---------------------------------

The figures below come from ``make test-frer`` (part of ``make test``) on
seed 1, in the simulator and in Verilator, and from ``make mutants``.

Failing tests and missed targets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``htx_receive_load``: while both receive ports carry line rate with 18- to
  24-octet frames, host transmit of 14- to 400-octet frames stalls 62 cycles
  more than the one cycle per tagged frame that the specification allows, in
  13,591 cycles. Host lookups wait behind the port lookups. The same host
  frames without receive traffic stay within the allowance.

Mutants
~~~~~~~

* The 30 rows M31 to M60 were drawn across the block's units. The rows of
  the stream table, the registers, the receive buffers, recovery and host
  receive run in CI: 12 killed and M59 waived, because its wider slice is cut
  to the 6-bit register and so is equivalent. The 17 rows of host transmit
  do not run in CI yet: 13 are killed by their tests, M50 is equivalent in
  the same way as M59, and M40 (realigner ready with either port), M45
  (reset value of the frame drop flag) and M58 (lookup allowance with either
  condition) survive every test tried. M45 is probably equivalent, because
  the flag is loaded at every frame's first beat before it is used, which is
  not proved. The equivalence arguments for M50 and M59 were made by reading
  the code, not by eqy or mcy.

Not done
~~~~~~~~

* Line and branch coverage, cover points, formal proofs, synthesis, layout,
  equivalence and the gate-level run of the block have not been done. Its
  lint, elaboration check and tests run in CI. The unit synthesis runs that
  the designers made to check their stages are not recorded figures.
* The frame version has two bits. A frame that waits across four commits of
  its entry is judged as current (specification, Frame operation, rule 2).
  No hardware check stops software from doing that.
* A tick goes ahead of every frame whose descriptor is not yet ready, so the
  rule that frames ending more than 16 cycles before a millisecond are
  operated before its ticks depends on identification. Probes measured 4
  cycles from last beat to descriptor at line rate, 16 in
  ``rx_every_length_no_gap`` and 18 with short frames without gaps, which
  the specification covers with a bound of 32 cycles there.
* The recovery unit's testbench and its model were written by the unit's
  designers, so they share that reading of the specification. The block's
  top-level model was written from the specification by others.
* The protocol model of the recovery pipeline leaves out latent error
  detection, tagless frames, versions, strip, field selects, the software
  spacing, reset and more than three events (protocol model notes). It was
  written while the RTL was written, not before it.
* The testbench's model counts the three words a buffer reads ahead of a
  stalled host in the order host receive takes them, across both buffers,
  where the Receive buffers text can also be read per buffer. The design
  agrees with the reading taken. The limit of 8 frames that wait to give
  their words back is tested only with the host stalled, in
  ``rx_discard_wait``.
* Only seed 1 of the block's tests runs in CI. Other seeds were run by hand
  on some tests while they were written.
