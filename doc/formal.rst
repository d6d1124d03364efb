Formal proofs
=============

The proofs run in SymbiYosys, with Yosys reading the RTL through its
read_slang front end. Each proof has a small harness under ``dv/formal/``
that instantiates one unit, drives its inputs with legal stimulus and states
every property as an immediate assertion of one expression, over state kept
in the harness (counters, shadow registers and a reference of the protocol).
The same properties are written as concurrent assertions in the unit's bound
checker, so the simulator and Verilator check them in every test.

``make formal`` runs every job of ``dv/formal/`` in parallel and passes only
when every job ends in a pass. A failed or undecided proof, a time-out, a
missing tool or engine and a status that cannot be read each fail the target.
The per-job results are written to ``build/formal/summary.txt``.

We state the proofs at a reduced maximum frame length of 256 octets (frame
data and FCS): ``MAX_FRAME_LEN`` is held at a value from 64 to 256, and every
frame offered to the block has L + 4 of at most 256 octets. Frames longer
than ``MAX_FRAME_LEN`` are still offered, so the over-length path is in the
proofs. With this length a preemptable frame can be cut for addFragSize 0, 1
and 2, and never for addFragSize 3, whose smallest cuttable frame has 316
data octets. The express wait jobs use a reduced length of their own, given
with them.

Each harness was seen to fail on a planted fault in a copy of the RTL: a
FIFO or selector queue that reads the wrong entry fails ``p_order``, a cut
counter started four words short fails ``p_frag_minimum`` at cycle 15, a
continuation match that ignores the fragment count fails ``p_order_good`` at
cycle 7, and the M16 miter applied to mutant M15, which the tests kill,
fails at cycle 8.

Jobs
----

.. list-table::
   :header-rows: 1
   :widths: 16 30 14 20 20

   * - job
     - properties
     - engine
     - kind
     - result
   * - ``tsu_fifo``
     - transmit timestamp FIFO: order, nothing lost or duplicated
     - smtbmc, yices
     - unbounded, k-induction, k = 3
     - pass, 2 s
   * - ``tas_queue``
     - class selector queue: order, nothing lost or duplicated
     - smtbmc, yices
     - unbounded, k-induction, k = 4
     - pass, 6 s
   * - ``txm:afs0``
     - fragment rules (afs 0)
     - abc bmc3
     - bounded, 34 cycles
     - pass, 124 s
   * - ``txm:afs1``
     - fragment rules (afs 1)
     - abc bmc3
     - bounded, 36 cycles
     - pass, 83 s
   * - ``txm:afs2``
     - fragment rules (afs 2)
     - abc bmc3
     - bounded, 40 cycles
     - pass, 149 s
   * - ``txm:afs3``
     - no cut, no stray express start (afs 3)
     - abc bmc3
     - bounded, 34 cycles
     - pass, 74 s
   * - ``txm:wait0``
     - express wait bound and design worst case (afs 0)
     - abc bmc3
     - bounded, 34 cycles
     - pass, 17 s
   * - ``txm:wait1``
     - as ``wait0`` (afs 1)
     - abc bmc3
     - bounded, 42 cycles
     - pass, 30 s
   * - ``txm:wait2``
     - as ``wait0`` (afs 2)
     - abc bmc3
     - bounded, 50 cycles
     - pass, 54 s
   * - ``txm:wait3``
     - as ``wait0`` (afs 3)
     - abc bmc3
     - bounded, 58 cycles
     - pass, 72 s
   * - ``txm:worst0`` to ``txm:worst3``
     - a wait of exactly the design's worst case is reachable (afs 0 to 3)
     - smtbmc, yices
     - cover, 34, 42, 50 and 58 cycles
     - pass, 27, 36, 53 and 68 s
   * - ``txm:cover``
     - an express start after a wait, a cut, a resume and a wait of 23
       cycles are reachable
     - smtbmc, yices
     - cover, 30 cycles
     - pass, 23 s
   * - ``rxm_order:order``
     - receive order of preemptable frames
     - smtbmc, bitwuzla
     - bounded, 22 cycles
     - pass, 198 s
   * - ``rxm_order:cover``
     - a good frame, a good fragmented frame and a fragment count wrap are
       reachable
     - smtbmc, bitwuzla
     - cover, 22 cycles
     - pass, 2 s
   * - ``rxm_m16``
     - mutant M16 against the receive merge at its ports
     - abc bmc3
     - bounded, 14 cycles
     - pass, 35 s

The results and times are those of one ``make formal`` run with 8 jobs on
the shared 8-core build machine, 3 minutes 18 seconds in all, while other
work kept the load average between 9 and 12. A time-out of 400 seconds per
job keeps the target within about 8 minutes, and a job that reaches it fails
the target. An earlier run at a load average of 14 to 16, with the ``afs0``
job at 40 cycles, reached that time-out, so that depth is in
``formal-deep``.

``make formal-deep`` runs the jobs that do not fit that time, with a
time-out of 50 minutes per job. It is not part of CI. Its results come from
runs on the same machine at a load average of 9 to 17, each job run once:

.. list-table::
   :header-rows: 1
   :widths: 16 30 14 20 20

   * - job
     - properties
     - engine
     - kind
     - result
   * - ``txm_deep:afs0``
     - as ``txm:afs0``, and the express wait bound (afs 0)
     - abc bmc3
     - bounded, 40 cycles
     - pass, 254 s
   * - ``txm_deep:wait1``
     - express wait bound and design worst case, express frames announced
       in any cycle (afs 1)
     - abc bmc3
     - bounded, 48 cycles
     - pass, 540 s
   * - ``txm_deep:wait2``
     - as ``txm_deep:wait1`` (afs 2)
     - abc bmc3
     - bounded, 56 cycles
     - pass, 996 s
   * - ``txm_deep:wait3``
     - as ``txm_deep:wait1`` (afs 3)
     - abc bmc3
     - bounded, 64 cycles
     - pass, 2199 s

Timestamp FIFO
--------------

The harness drives ``jmm_tsu_fifo`` with free push, pop and entry values. It
keeps a reference level and follows one accepted entry, chosen freely, with
the number of entries ahead of it. The properties are:

* the level equals the reference level, and a push is added or dropped
  exactly as the reference says (a push into a full FIFO in the cycle of a
  pop is kept);
* the head is zero while the FIFO is empty;
* the followed entry reaches the head with its data when the entries ahead
  of it have left.

Because any entry can be the followed one, no entry is lost, duplicated,
changed or reordered. Helper assertions bound the reference level and tie
the pointers and the stored entry to the reference, so that induction
closes. They read the FIFO's pointers and entries and are the only
white-box terms of the proof.

Assumptions: reset in the first cycle only. The entry width is the full 110
bits.

Class selector queue
--------------------

The harness drives one ``jmm_tas_client`` with free eligibility, class
streams, start permission and client ready. Every beat taken at a class
port (``tvalid`` and the selector's ``tready``) must leave on the client
stream once and in order, with its data, keep, last and user fields. The
method is the FIFO's: a reference count of beats held and one followed beat.
The properties also state that beats are taken from at most one class in a
cycle, that the queue never holds more than its four beats and that the
client ``tvalid`` is high exactly while a beat is held. A gap at a class port
(ready without a valid beat inside a frame) must mark the next beat taken from
that class, and no other beat. This is proved only while every first beat
that the selector may take is valid, which the bridge's rules give. Helper
assertions on the queue pointers and valid bits close the induction.

Assumptions: reset in the first cycle only. The class streams are free in
every cycle, which covers every AXI4-Stream behavior at the class ports.

Transmit merge
--------------

The harness drives ``jmm_txm`` at its client ports, with a fragment job and
a wait job per addFragSize.
The class selector is modelled at those ports as the specification and the
selector behave: an express frame is announced on ``tas_exp_pending`` one
cycle after its instant (a) as the interface specification defines it
(section Express wait), and its first beat is offered in the cycle after the first
cycle in which both the selector has judged the frame eligible and the merge
gives start permission. ``tas_exp_pending`` stays high from the announcement
until the merge takes that first beat, so it is high in the cycle in which
the selector takes the beat at its class port, as the interface
specification requires (section Start order). A preemptable first beat may
be offered in any cycle after one with start permission. The monitor reads
only ``xgmii_txd``, ``xgmii_txc`` and the transmit events.

Properties:

* ``p_wait_bound``: an express frame has its ``/S/`` word on the wire at most
  ``(64*(1+afs) + 86)/8`` cycles, rounded up, plus 12 after the later of its
  instant (a) and the cycle after the previous express ``/T/``, that is 31,
  39, 47 and 55 cycles for afs 0 to 3. After an express frame that ended
  with ``/E/`` the wait counts from instant (a), because in this harness the
  previous frame's tlast beat is always taken before the next instant (a);
* ``p_wait_worst`` (wait jobs only): the same wait is at most the worst case
  of the design, 8 cycles less than the bound (23, 31, 39 and 47 cycles). The
  specification counts a longer wait as a fault even where it meets the
  bound;
* ``p_express_owed``: an SMD-E ``/S/`` appears only for an express frame
  that waits, and never while the previous one is on the wire;
* ``p_frag_minimum``: a non-final mPacket (``/T/`` with the fragment event)
  is an SMD-S or SMD-C mPacket ended by its CRC with at least
  ``64*(1+afs)`` data octets;
* ``p_frag_rest``: a final continuation ended by its CRC has at least 60 data
  octets, so no cut leaves fewer than 60 octets;
* ``p_cont_paused`` and ``p_start_not_paused``: a continuation follows only a
  cut, and no new frame starts while one is paused.

Assumptions:

* reset in the first cycle only;
* addFragSize constant, ``MAX_FRAME_LEN`` held from 64 to a reduced maximum
  frame length (256 octets, or the length of the wait job below), every
  length in ``tuser`` from 1 to that maximum less 4;
* preemption active and the link up throughout (the bound of the
  specification holds only then);
* ``tkeep`` and ``tlast`` follow the length in ``tuser``, a beat once
  offered stays until it is taken, and beats after the first may come with
  gaps, so underruns are included;
* hold and the verify and respond requests are free in every cycle.

Abstractions:

* frame data octets are zero at the client ports, and the framer's data
  stage (``data_s3``) and stored CRC values are free in every cycle. The
  data and the CRC values reach no control decision of the merge, so this
  cuts them out of the proof without hiding a control path. It leaves
  unproved that the right data and CRC octets reach the wire, which the
  scoreboard checks in every test;
* the CRC engines' done flags are free, for the same reason;
* the class selector is the model above, not ``jmm_tas``. Its queue order is
  proved on its own, but its selection latency is taken from the
  specification and not proved. A selector path that offers a first beat
  earlier than the model, or that lowers ``tas_exp_pending`` while the
  model holds it, would not be covered. The selector's checker asserts in
  simulation that ``tas_exp_pending`` is high in every cycle in which an
  express first beat is taken or waits in the selector's queue.

The proof is bounded. Each job runs the bounded model check to the depth in
the table below, counted in cycles from reset, and shows only that no
violation occurs within that many cycles. A wait begins in the first cycle
it counts, and it can pass a bound of N cycles only N cycles later. The
fragment jobs (``afs0`` to ``afs3``) judge the fragment rules for every cut
and continuation that falls within the depth. The fragment jobs also carry
the wait properties but do not run deep enough to reach a wait beyond the
bound. The ``afs0`` job keeps the client streams free of gaps, and its
deeper run to 40 cycles, which judges every wait that begins by cycle 8
against the bound, is in the ``formal-deep`` target.

Express wait jobs
-----------------

The wait is judged in its own job per addFragSize (``wait0`` to ``wait3``),
on the same harness with the fragment rules removed, so that the check
reaches the whole wait in the time of the target. Each job differs from the
fragment jobs in three assumptions:

* the client streams have no gaps, as in the ``afs0`` job. An underrun ends
  the preemptable mPacket early with ``/E/``, which shortens the stretch in
  front of the express frame, but this is not proved;
* no express frame is announced after cycle 8. Every wait of a frame
  announced by then that does not queue behind another express frame begins
  by cycle 10;
* the reduced maximum frame length is F + 64 octets with F = ``64*(1+afs)``
  (128, 192, 256 and 320 octets for afs 0 to 3).

The worst case of the specification is a preemptable mPacket that cannot be
cut, with F + 59 data octets, whose start is decided in the cycle of instant
(a). A frame of F + 59 data octets and FCS fits the reduced length, and so
does the shortest frame that can be cut (F + 60 data octets). The
specification cuts a longer frame after the same F octets, so it gives no
longer stretch, but the wait jobs do not offer one. The worst-case cover
jobs (``worst0`` to ``worst3``) run on the same assumptions and reach a wait
of exactly the design's worst case for every addFragSize, which shows that
the reduced length and the arrival limit keep it. At addFragSize 3 this
needs a reduced length above 256 octets.

The depth of each wait job is the design's worst case plus 11. Every wait
that begins by cycle 10 is judged in full against ``p_wait_worst``, and so
against the bound, which is 8 cycles longer. This includes every wait that
begins by cycle 8, the coverage of the deep ``afs0`` job.

The ``formal-deep`` target runs the wait jobs for afs 1 to 3 without the
arrival limit, at the same reduced lengths, so express frames may be
announced in any cycle and queue behind each other, to the bound plus 9
cycles. This judges every wait that begins by cycle 8 against the bound and
every wait that begins by cycle 16 against the design's worst case. These
jobs take too long for CI and are run apart (see Jobs).

All wait jobs use abc bmc3, the fastest engine on this harness. At a load
average of 15 to 33, on the afs 1 job without the arrival limit at 48
cycles, bmc3 reached 45 cycles in 226 seconds, smtbmc with yices 36 cycles
in 214 seconds and smtbmc with bitwuzla 35 cycles in 117 seconds. That job
took 279 seconds in all. The arrival limit and the shorter depth it allows
bring it under a minute.

Unbounded wait proof
--------------------

An unbounded proof of the wait bound was tried at addFragSize 0 on the
smallest variant of the harness (the ``wait0`` job without the arrival
limit: no gaps, reduced length 128 octets, fragment rules removed). It was
not obtained:

* property-directed reachability (abc pdr) with ``p_wait_bound`` and
  ``p_express_owed`` was stopped undecided after 43 minutes, and with
  ``p_wait_bound`` alone after 25 minutes;
* k-induction (smtbmc, yices) with k = 36, without helper invariants, fails
  its induction step within a minute. The base case passes. The step starts
  from a state in which the monitor counts a waiting express frame that
  neither the selector model nor the merge holds, so the preemptable stream
  runs on and the count grows past the bound. Such a path exists for any
  k, so no depth closes the induction without helpers.

Induction needs helper invariants that tie the monitor's waiting count and
wait counter to the express frame's place in the merge (selector model,
client pending flag, decision, framer stages and the word on the wire) and
to the work left in front of it (the open mPacket's remaining fragment words
and length, the remainder flag and the gap count). These were not written.

Receive reassembly
------------------

The harness drives the back half of ``jmm_rxm``, the reassembly stage
(``jmm_rxm_out``) and the packer (``jmm_rxm_pack``) that drives the ``rxp``
stream, with free words at the strip stage's interface. Each mPacket arrives
there as one or more words with the route of its header (express,
preemptable, continuation, frame count, fragment count, verify), and its last
word carries the CRC field, the length and the abort flag. A reference in
the harness applies the specification's classification table at the last
word of each preemptable mPacket. It lists each frame when its SMD-S mPacket
ends and marks it good only while every mPacket of it matched (SMD-C(n) of
the open frame's n, fragment counts 0, 1, 2, 3, 0 ... in sequence), was not
aborted, passed the runt and length rules and the last one ended with the
FCS. Properties:

* ``p_listed``: every ``rxp`` ``tlast`` beat belongs to a listed frame, so a
  continuation without an open start is never delivered;
* ``p_order_good``: an ``rxp`` frame delivered with bad = 0 is the oldest
  listed frame and the reference marks it good and closed;
* ``p_list_room``: at most 8 frames are listed and not yet delivered;
* ``p_open_tail``: the open frame is always the newest listed one.

A cover task shows that a good frame is delivered, that a fragmented frame
closes good and that the fragment count wraps, so the properties are not
met vacuously.

Assumptions: reset in the first cycle only, ``MAX_FRAME_LEN`` held from 64 to
256, no mPacket longer than 256 octets after its header, at most one route
per header as the classifier gives, and no link fault.

Abstractions:

* the CRC engines are replaced by a model whose result is ready in every
  cycle and always equals one held value K (the FCS) and K with its last two
  octets inverted (the mCRC), so the harness knows which CRC field matches.
  This leaves unproved that the engines compute the CRC of the right octets
  across fragments;
* the decoder, the SMD classifier and the strip stage are not in the proof.
  The words at the strip interface are free, also in combinations the strip
  stage never produces (a length that does not match the number of words),
  so the proof covers more than the unit can present. It leaves unproved
  that the front half classifies headers and cuts mPackets as the
  specification says.

The port-level checker in simulation (``jmm_rxm_order_chk``) judges the same
rule on ``xgmii_rxd`` and ``rxp`` for the whole unit, with a CRC it computes
from the received octets, so the parts left out of the proof are judged in
every test.

The proof is bounded at the depth in the table below.

Mutant M16
----------

Mutant M16 sets the reset value of ``flush_q`` in the receive decoder to 1.
The job stages a copy of the receive merge with the mutant applied and every
module renamed, and checks the original against the copy with all outputs
compared (data, keep, last and user of a stream only while its valid is
high). Both copies get the same inputs and are reset for the first two
cycles, and the reset may be asserted again in any later cycle.

After reset the mutant's decoder sends one empty last word into the strip
stage in the second cycle, with a count and abort flag taken from registers
without reset. At that time the SMD classifier still holds its reset value
(no express, preemptable or verify route), because a header on the XGMII in
the first cycle after reset reaches the classifier two cycles later. The
strip stage emits the word once with all route flags zero. The reassembly
stage, the CRC feed and the output stage act only on words with a route
flag, so the word changes no port. It does load registers without reset
(the strip stage's end length, end FCS and held data, and the output
stage's zero flag), and each of these is written again by the first word of
the next frame before it is read. We therefore find no port sequence that
tells the mutant from the design.

The bounded check confirms this for every input sequence of the depth in the
table below, which is longer than the path of the extra word through the
pipeline. An unbounded proof was not obtained: the property-directed
reachability engine did not finish within 15 minutes, because it has to
relate every register of the two copies.

Bounded depths
--------------

A bounded job checks every input sequence of the stated number of cycles
from reset. In the transmit harness the first preemptable ``/S/`` can be on
the wire in cycle 8. The first cut of that frame can end in cycle
11 + 8*(1+afs) and its continuation start two cycles later (cycles 19 and
21 for afs 0, 27 and 29 for afs 1, 35 and 37 for afs 2, as cover runs
show).

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - job
     - depth (cycles)
     - what the depth covers
   * - ``txm:afs0``
     - 34
     - Client streams without gaps. The first cut (cycle 19), its
       continuation (cycle 21) and a final continuation that ends by cycle
       33 (about 80 data octets) are within the depth.
   * - ``txm_deep:afs0``
     - 40
     - As ``txm:afs0``, and every wait that begins by cycle 8 is judged in
       full against its bound of 31, which includes an express frame that
       arrives just after the first preemptable frame (up to 252 octets, cut
       or not) was started.
   * - ``txm:afs1``
     - 36
     - Fragment rules for the first cut of a frame and the start of its
       continuation. A final continuation of at least 60 octets after that
       cut ends beyond the depth. No wait can pass its bound of 39 within the
       depth. The wait bound is judged in ``txm:wait1``.
   * - ``txm:afs2``
     - 40
     - As for afs 1, with the first cut after 192 octets. The wait bound is
       judged in ``txm:wait2``.
   * - ``txm:afs3``
     - 34
     - No frame can be cut at the reduced maximum length. The job shows
       that no cut, continuation or stray SMD-E start occurs. The wait bound
       is judged in ``txm:wait3``, at a longer reduced length.
   * - ``txm:wait0`` to ``txm:wait3``
     - 34, 42, 50, 58
     - Client streams without gaps, express frames announced by cycle 8.
       Every wait that begins by cycle 10 is judged in full against the
       design's worst case (23, 31, 39 and 47 cycles) and so against the
       bound. The worst case itself is reached (``txm:worst0`` to
       ``txm:worst3``, the wait of 23 to 47 cycles that begins in cycle 6).
   * - ``txm_deep:wait1`` to ``txm_deep:wait3``
     - 48, 56, 64
     - Client streams without gaps, express frames announced in any cycle.
       Every wait that begins by cycle 8 is judged in full against the bound
       (39, 47 and 55 cycles), and every wait that begins by cycle 16
       against the design's worst case.
   * - ``rxm_order:order``
     - 22
     - An mPacket can be a single strip word and a frame is delivered about
       five cycles after its last word, so sequences of up to about 17
       mPackets are judged, among them frames of six fragments, whose
       fragment count wraps, and fragments of several frames with express
       and verify mPackets between them (the cover task reaches both).
   * - ``rxm_m16``
     - 14
     - The extra word of the mutant passes the reassembly stage by cycle 7 after
       reset, so its whole path through the pipeline is compared, with any
       input and any later reset.

What is not proved
------------------

* The express wait bound beyond the bounded depths, and with gaps in the
  client streams. Simulation measures the wait in every test and the merge
  checker judges it in every test.
* The wait bound at addFragSize 1 to 3 for preemptable frames longer than
  F + 63 octets with FCS (the reduced length of each wait job). Their first
  cut is decided by the same remainder flag, but that is not proved for
  longer remainders. At addFragSize 0 the ``afs0`` job offers frames up to
  256 octets.
* The fragment rules for the final continuation at addFragSize 1 and 2, and
  all rules beyond the bounded depths.
* The receive order through the decoder, the SMD classifier and the strip
  stage, and with real CRC values. The simulation checker judges both.
* M16 beyond the bounded depth. The reasoning above covers the rest.
* Link faults on either side. The transmit harness holds the link up and
  the receive harness sends no fault ordered set.
