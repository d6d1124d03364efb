jmm_frer interface specification
================================

jmm_frer is a frame replication and elimination unit for one pair of
redundant network ports, A and B, and one host side toward the bridge, as
defined by IEEE 802.1CB. Frames that the host sends on a generating stream
get a sequence number in an R-TAG and are copied to both ports. Frames that
arrive on A and B pass the sequence recovery function, so one copy of each
sequence number reaches the host, and duplicate, rogue and stale frames are
discarded and counted. The block is usable without the MMS and shares only
its generic RAM wrapper and register conventions with it.

This note specifies what is seen at the ports and registers, fully enough
that a transaction-level model of the block can be built from it alone.

Everything runs on one clock, ``clk``, at 390.625 MHz (2.56 ns per cycle, one
64-bit beat a cycle is 25 Gb/s), with one asynchronous active-low reset
``rst_n``. There is no other clock domain. "Cycle c" is the clock period that
ends with the c-th rising edge. A transfer on a stream takes place in a cycle
in which ``tvalid`` (and ``tready``, where the stream has one) is high at the
rising edge.

Conventions used throughout:

* Lane k of a beat is ``tdata[8k+7:8k]`` and is octet k of the beat in wire
  order. ``tkeep`` is contiguous from bit 0 and may be partial only on the
  ``tlast`` beat. Octet i of a frame is lane i mod 8 of beat i / 8.
* Frames carry no FCS on any port. "Length" is the number of octets of a
  frame from the destination address to its last octet before the FCS.
* Multi-octet fields are in network order: octet 12 of a frame is the high
  octet of its EtherType or TPID. A MAC address held in a register as
  ``addr[47:0]`` has its first octet on the wire in ``addr[47:40]``
  (01:23:45:67:89:AB is 0x0123456789AB).
* A frame is VLAN tagged when octets 12 and 13 equal the ``TPID`` register.
  Its VID is then the low 12 bits of octets 14 and 15.


Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously to ``clk``
   * - ``htx_tdata``, ``htx_tkeep``, ``htx_tlast``, ``htx_tvalid``, ``htx_tready``
     - in/out
     - 64, 8
     - host transmit stream, AXI4-Stream
   * - ``htx_tuser``
     - in
     - 13
     - first beat: ``[10:0]`` length, ``[12:11]`` port mask (bit 11 port A,
       bit 12 port B) for a frame that matches no generating stream
   * - ``atx_*``, ``btx_*``
     - out/in
     - 64, 8
     - port A and port B transmit streams, AXI4-Stream with ``tready``
   * - ``atx_tuser``, ``btx_tuser``
     - out
     - 11
     - first beat: length of the frame as sent (R-TAG included)
   * - ``arx_tdata``, ``arx_tkeep``, ``arx_tlast``, ``arx_tvalid``
     - in
     - 64, 8
     - port A receive stream, AXI4-Stream without ``tready``
   * - ``arx_tuser``
     - in
     - 1
     - ``tlast`` beat: the MAC marks the frame bad
   * - ``brx_*``
     - in
     - 
     - port B receive stream, the same as port A
   * - ``hrx_tdata``, ``hrx_tkeep``, ``hrx_tlast``, ``hrx_tvalid``, ``hrx_tready``
     - out/in
     - 64, 8
     - host receive stream, AXI4-Stream
   * - ``hrx_tuser``
     - out
     - 36
     - first beat: see Host receive
   * - ``port_up``
     - in
     - 2
     - link state, bit 0 port A, bit 1 port B
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``, ``prdata``, ``pready``, ``pslverr``
     - 
     - 12, 32
     - APB4 slave, see Registers and APB rules
   * - ``irq``
     - out
     - 1
     - latent error interrupt, level, high while any enabled latent error
       status bit is set

A started host transmit frame has no gaps: once its first beat is accepted,
``htx_tvalid`` stays high until its ``tlast`` beat is accepted. The port
receive streams may have any gap inside or between frames, or none.


Frame formats
-------------

The R-TAG is six octets (IEEE 802.1CB 7.8): the EtherType 0xF1C1, two
reserved octets that are sent as 0 and not checked on receipt, and the 16-bit
sequence number. It follows the source address of an untagged frame (octet
12) or the VLAN tag of a tagged frame (octet 16). A frame carries an R-TAG
when the two octets at that place equal 0xF1C1 and the frame is at least that
place plus six octets long. Its sequence number is in the last two of the six
octets.

One maximum length holds on every port in both directions: 2,000 octets,
R-TAG included. The minimum length is 14 octets.


Stream identification
---------------------

The stream table has 64 entries. The entry index is the stream handle, which
also indexes the sequence generator and the recovery record, so there is no
other map. An entry holds the fields of ``SID_CTRL`` and a 48-bit address
(Registers), and a 2-bit version.

A frame matches an entry when every one of these holds:

* the entry is valid;
* for a host transmit frame the entry's transmit bit is set, for a port
  receive frame its receive bit is set;
* the entry's address equals the frame's destination address (key type 0,
  null stream identification, IEEE 802.1CB 6.4) or its source address (key
  type 1, source MAC and VLAN stream identification, IEEE 802.1CB 6.5);
* the entry is marked untagged and the frame is not VLAN tagged, or the entry
  is not marked untagged, the frame is VLAN tagged and its VID equals the
  entry's VID.

The lowest matching index wins. A frame is identified once, from its first
16 octets when those have arrived, or from all its octets at its last beat
when it is shorter. A frame shorter than 16 octets is never VLAN tagged. A
frame completed with zero octets is identified from its completed octets.
The receive ports are identified ahead of host transmit, round-robin between
them, so a host frame waits for identification while both ports keep the
table busy (Latency and throughput).

Software writes an entry by filling the staging registers and writing the
index to ``SID_COMMIT``. The whole entry changes at once, so an
identification sees the old or the new entry, never a mix. Every commit adds
1 to the entry's version, modulo 4. The version that a frame was identified
with travels with the frame, and recovery uses it to discard stale frames
(Sequence recovery).


Host transmit
-------------

A host frame is identified, then one of the outcomes below applies, in this
order:

#. Length under 14 octets: dropped whole, counted ``HTX_SHORT``.
#. Length over 2,000 octets: dropped whole, counted ``HTX_LONG``.
#. The frame matches a transmit entry and carries no R-TAG at its insertion
   point: it is tagged. If its length plus 6 exceeds 2,000 octets, it is
   dropped whole and counted ``HTX_LONG``, and the generator does not
   advance. If its final mask (below) is empty, it is dropped whole and
   counted ``HTX_NO_PORT``, it is not tagged and the generator does not
   advance. Otherwise it takes the stream's GenSeqNum as its sequence number,
   GenSeqNum then increments modulo 2^16 (IEEE 802.1CB 7.4.1), the six
   R-TAG octets are inserted at octet 12 (untagged) or 16 (VLAN tagged), it
   is counted ``HTX_TAGGED``, and its mask is the entry's transmit mask.
#. The frame matches a transmit entry and already carries an R-TAG at that
   place: it is sent unchanged with the entry's transmit mask, and the
   generator does not advance. A frame is never tagged twice.
#. The frame matches no transmit entry: it is sent unchanged with the mask of
   its ``htx_tuser``.

Ports whose ``port_up`` bit is 0 in the cycle the frame is admitted are then
removed from the mask, and each copy removed counts ``TXA_DOWN`` or
``TXB_DOWN``. A frame whose mask is then empty (or was empty) is dropped
whole and counted ``HTX_NO_PORT``. A frame sent to at least one port counts ``HTX_FRAME`` once.

The ``tuser`` length is the length of the frame. If ``tlast`` comes before
that length is reached, the frame is completed with zero octets up to its
length while ``htx_tready`` is low. If the length is reached before
``tlast``, the beats up to ``tlast`` are accepted and thrown away. In both
cases the frame leaves with exactly its announced length (plus 6 when it is
tagged) and counts ``HTX_LEN_ERR`` once, in addition to its outcome.

Each port has a transmit FIFO of 256 words of 32 octets. A frame of n
octets as sent occupies ceil(n / 32) words, and a FIFO holds at most 32
frames. A frame is admitted only when every FIFO of its final mask has room
for its whole length and a free frame slot, and it reserves that room at
admission, so a copy is never cut short. Before admission a frame passes a
front buffer of 8 beats and 4 frames, so while a port FIFO has no room the
host input takes up to that much of the following frames. ``htx_tready`` is
low while that buffer is full, besides the cycles of zero completion and
R-TAG insertion given here. One slow port therefore
stalls the host only when its FIFO cannot take the next frame. A frame's words and its slot are free again at the latest 4 cycles after its
last beat has left the port. Frames leave each port in admission order,
back to back at one beat a cycle while the port is ready, with the port
``tuser`` on the first beat.

The host input takes one beat a cycle for every length from 14 to 2,000
octets while the ports are ready and the receive ports carry no more than
line rate, except for one cycle per tagged frame in
which ``htx_tready`` is low while the inserted octets are sent, unless the
frame's length modulo 8 is 1 or 2 (the tagged frame then has the same number
of beats).

Software resets a stream's generator to 0 by writing its handle to
``GEN_RESET`` (SequenceGenerationReset). A frame of that stream whose
sequence number was taken before the write keeps it.


Port receive
------------

The receive ports cannot be held off. Every beat is taken, and every frame is
either written into its port's receive buffer and committed, or dropped whole
and counted under exactly one reason, decided at its last beat in this order:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - counter
     - reason
   * - ``RX*_BAD``
     - ``tuser`` is set on the ``tlast`` beat
   * - ``RX*_LONG``
     - longer than 2,000 octets
   * - ``RX*_RUNT``
     - shorter than 14 octets
   * - ``RX*_OVERFLOW``
     - the frame did not fit in the free space of the buffer, or 126 frames
       of this port are already in the buffer (committed and not yet
       skipped, or not yet taken by host receive up to the last beat), or 8 committed frames of this port already wait for their
       recovery operation, or 4 earlier frames of this port still wait for
       identification

Each receive buffer holds 256 words of 32 octets and at most 126 frames. A
frame of n octets occupies ceil(n / 32) words from the time its first beat
arrives until host receive has skipped it or taken its last beat from the
buffer, when its words are freed. Host receive takes the decisions of up to
four passed frames ahead, the one leaving included. A discarded frame is
skipped once every earlier decision is taken, its buffer has read every word
of the earlier passed frames of its port, and fewer than 8 frames of its port
wait to give their words back (a passed frame waits from the cycle in which
its buffer starts to read it). A buffer reads up to three words ahead of a
stalled host. Words are given back in commit order in each buffer, a skipped
frame's once every earlier frame of its port has given its words back, and a
passed frame's once host receive has taken its last beat. While the host
is stalled, host receive holds at most two beats of the frame at its head,
three when it strips the R-TAG, and possibly the first beat of the next
stripped frame, which frees no words. The two buffers together
never hold more frames than the decision queue of host receive has entries,
so a stalled host never holds back a recovery operation. A committed frame counts ``RX*_FRAME``.

Each port parses its frames while they arrive: the VLAN tag, the R-TAG and
its sequence number, and the identification key. Only committed frames reach
recovery, so a damaged frame never changes the recovery state.

After a reset, each port ignores its input until the block is initialised
(Reset), then discards every beat up to and including the first ``tlast`` and
counts that as one ``RX*_RESYNC``. If the line is idle at that moment, the
first frame that arrives afterwards is the one discarded. A port going down
in the middle of a frame ends nothing: the MAC marks the frame bad and it is
dropped.

A port at line rate delivers a frame of n octets in (n + 24) / 8 cycles on
average, the 24 octets being the preamble, the FCS and the minimum
inter-packet gap that the MAC removes. At line rate the buffer takes every
length from 14 to 2,000 octets back to back and drops nothing while host
receive is not stalled and the host takes no more than one port's line rate
(Host receive). Without gaps between frames it takes every length of 33
octets or more. Shorter frames without gaps can outrun identification, which
has one lookup in flight per port, and are then dropped as
``RX*_OVERFLOW``, as they are when four earlier frames of the port still
wait for identification.


Sequence recovery
-----------------

Every committed frame becomes one recovery operation. Frame operations run in
the order of the frames' last beats on the ports, port A first when both last
beats are in the same cycle. Other operations are the millisecond tick of one
stream and the software operations of the indirect port. One operation is
issued every two cycles at most, and each operation sees every change made by
the operations issued before it.

Each stream has a record of configuration and state, and sixteen 32-bit
counters that wrap. At reset every configuration field and counter is 0,
TakeAny of the stream function and of both individual functions is 1, and
every other state field is 0.

Configuration (software words ``CFG0`` to ``CFG2``):

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - word
     - bits
     - field
   * - ``CFG0``
     - 0
     - EN, recovery enabled
   * -
     - 1
     - ALG, 0 vector recovery, 1 match recovery (IEEE 802.1CB 7.4.3.4, 7.4.3.5)
   * -
     - 7:2
     - HL, frerSeqRcvyHistoryLength. Values under 2 act as 2, over 32 as 32
   * -
     - 8
     - TNS, frerSeqRcvyTakeNoSequence
   * -
     - 9
     - IND, frerSeqRcvyIndividualRecovery: one match function per port
       ahead of the stream function
   * -
     - 10
     - LAT, latent error detection (IEEE 802.1CB 7.4.4)
   * -
     - 11
     - STRIP, remove the R-TAG toward the host
   * -
     - 15:12
     - PATHS, frerSeqRcvyLatentErrorPaths
   * -
     - 31:16
     - RESET_MS, frerSeqRcvyResetMSec
   * - ``CFG1``
     - 15:0
     - LIMIT, frerSeqRcvyLatentErrorDifference
   * -
     - 31:16
     - TEST_MS, frerSeqRcvyLatentErrorPeriod
   * - ``CFG2``
     - 15:0
     - LRESET_MS, frerSeqRcvyLatentResetPeriod
   * -
     - 17:16
     - VERSION, written by the block with the entry's current version on every
       write of ``CFG0``, ``CFG1`` or ``CFG2``
   * -
     - 31:18
     - read 0, writes ignored

State (software words ``ST0`` to ``ST6``, read only):

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - word
     - bits
     - field
   * - ``ST0``
     - 15:0
     - RecovSeqNum of the stream function
   * -
     - 16
     - TakeAny of the stream function
   * -
     - 17
     - latent error flag, sticky until the next configuration write
   * -
     - 29:24
     - FILL, history positions that have been inside the window since the
       last reset (0 to HL)
   * - ``ST1``
     - 31:0
     - SequenceHistory, bit d for RecovSeqNum − d
   * - ``ST2``
     - 15:0
     - RemainingTicks of the stream function
   * -
     - 31:16
     - latent difference, signed
   * - ``ST3``
     - 15:0
     - latent test countdown
   * -
     - 31:16
     - latent reset countdown
   * - ``ST4``
     - 15:0, 16
     - port A individual function: RecovSeqNum, TakeAny
   * - ``ST5``
     - 15:0, 31:16
     - RemainingTicks of the port A and port B individual functions
   * - ``ST6``
     - 15:0, 16
     - port B individual function: RecovSeqNum, TakeAny

Counters (software selects 16 + index):

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - index
     - counter
     - IEEE 802.1CB name
   * - 0
     - PASSED
     - frerCpsSeqRcvyPassedPackets
   * - 1
     - DISCARDED
     - frerCpsSeqRcvyDiscardedPackets
   * - 2
     - OUT_OF_ORDER
     - frerCpsSeqRcvyOutOfOrderPackets
   * - 3
     - ROGUE
     - frerCpsSeqRcvyRoguePackets
   * - 4
     - LOST
     - frerCpsSeqRcvyLostPackets
   * - 5
     - TAGLESS
     - frerCpsSeqRcvyTaglessPackets
   * - 6
     - RESETS
     - frerCpsSeqRcvyResets
   * - 7
     - LATENT_RESETS
     - frerCpsSeqRcvyLatentErrorResets
   * - 8 to 11
     - A_PASSED, A_DISCARDED, A_OUT_OF_ORDER, A_RESETS
     - the port A individual function's PassedPackets, DiscardedPackets,
       OutOfOrderPackets and Resets
   * - 12 to 15
     - B_PASSED, B_DISCARDED, B_OUT_OF_ORDER, B_RESETS
     - the same for port B

Frame operation
~~~~~~~~~~~~~~~

A frame carries its port, whether it matched a receive entry and that
entry's handle and version, whether it carries an R-TAG (tagged below), its
sequence number and its length. Every frame operation passes or discards the
frame. The first of these rules that applies decides:

#. No receive entry matched: pass, nothing changes, no strip.
#. The frame's version differs from the record's VERSION: discard as stale,
   counted in ``RX*_STALE``. Nothing else changes. Every frame of an entry
   whose record configuration has not been written since the entry's last
   commit is therefore stale, and so is a frame identified before a commit
   whose operation runs after the configuration write that follows it. The
   version has two bits, so software must commit one entry fewer than four
   times between a frame's identification and its operation (in practice
   within one maximum frame time and the operation backlog, about 400
   cycles); a frame that waits across four commits is judged as current.
#. EN is 0: pass, nothing changes.
#. The frame is tagged and IND is 1: the frame meets its port's individual
   function first, which runs the match algorithm on its own TakeAny,
   RecovSeqNum and RemainingTicks (below, with delta = sequence number −
   RecovSeqNum modulo 2^16):

   * TakeAny 1: pass, RecovSeqNum = sequence number, TakeAny = 0;
   * delta 0: discard, the port's DISCARDED counts;
   * otherwise pass, the port's OUT_OF_ORDER counts if delta is not 1,
     RecovSeqNum = sequence number.

   A pass counts the port's PASSED. Every pass and every discard reloads the
   function's RemainingTicks with RESET_MS, so a path that keeps repeating one
   frame never times its function out. A frame that its individual function
   discards goes no further.
#. The frame is tagged: the stream function decides, with delta = sequence
   number − RecovSeqNum as a signed 16-bit number:

   * TakeAny 1: pass, RecovSeqNum = sequence number, SequenceHistory = 1,
     FILL = 1, TakeAny = 0.
   * Vector, delta ≥ HL or delta ≤ −HL: discard, ROGUE counts.
   * Vector, −HL < delta ≤ 0: if bit −delta of SequenceHistory is 0, it is
     set and the frame passes, OUT_OF_ORDER counts. Otherwise discard,
     DISCARDED counts.
   * Vector, 0 < delta < HL: pass, OUT_OF_ORDER counts if delta is not 1.
     SequenceHistory is shifted left by delta and bit 0 set, keeping only
     bits 0 to HL − 1. Every bit shifted out of that window (positions
     HL − delta to HL − 1 before the shift) that is 0 and lies below FILL
     counts one LOST. Positions at or above FILL have not been inside the
     window since the last reset, so they are not counted. Then
     FILL = min(FILL + delta, HL) and RecovSeqNum = sequence number.
   * Match, delta 0: discard, DISCARDED counts.
   * Match, otherwise: pass, OUT_OF_ORDER counts if delta is not 1,
     RecovSeqNum = sequence number.
#. The frame is not tagged: TAGLESS counts, and the frame passes only when
   TNS is 1. It does not meet the individual functions and changes no
   TakeAny, RecovSeqNum, SequenceHistory or FILL.

Every pass of the stream function (rules 5 and 6) counts PASSED and reloads
RemainingTicks with RESET_MS. When IND is 1, a discard counted in DISCARDED
(a duplicate) also reloads it, and a rogue or tagless discard never does, so
a stream that has fallen out of its window still times out and resets. When LAT is 1, every pass of the stream function adds
PATHS − 1 to the latent difference and every DISCARDED subtracts 1 (rogue and
tagless discards do not count). The difference is a signed 16-bit number that
saturates at −32768 and +32767.

A frame discarded by rules 4, 5 or 6 counts ``RX*_DISCARD`` of its port. The
frame is stripped toward the host when it passes, STRIP is 1, it is tagged
and it is at least 20 octets long, so a stripped frame is never shorter than
14 octets. A frame that passes by rule 1 is never stripped.

Tick operation
~~~~~~~~~~~~~~

A prescaler of 390,625 cycles marks the millisecond, starting when the block
is initialised. At each millisecond one tick operation of every stream is
issued, handle 0 first. A tick takes any issue slot that neither a software
operation nor a frame operation takes, and a frame operation can take a slot
only once the next frame in operation order has been committed and
identified. From 1,024 cycles after its millisecond, the remaining ticks
of that millisecond are issued ahead of frames, but never ahead of a
software operation, so all 64 ticks are issued within 2,000 cycles of the
millisecond under any traffic. A tick of a stream
whose EN is 0 changes nothing. Otherwise:

* Stream function: if RemainingTicks is not 0 it decrements, and when it
  reaches 0 the function resets (SequenceRecoveryReset, IEEE 802.1CB
  7.4.3.3): TakeAny = 1, SequenceHistory = 0, FILL = 0, and RESETS counts.
  RecovSeqNum keeps its value, because no rule reads it while TakeAny is 1
  (the standard's RecovSeqSpace − 1 is not written).
  Lost frames are not counted by a reset. RemainingTicks 0 means the timer
  is stopped, so a reset counts once. RemainingTicks counts ticks, so a
  function with RESET_MS = n resets between n − 1 and n milliseconds after
  its last reload.
* Individual functions, when IND is 1: the same with their own RemainingTicks,
  resetting their own TakeAny and counting their port's RESETS.
* Latent error detection, when LAT is 1: the test countdown, if not 0,
  decrements, and when it reaches 0 the latent error test runs and the
  countdown is reloaded with TEST_MS. The test fails when the magnitude of
  the latent difference exceeds LIMIT. A failed test sets the stream's latent
  error flag and its bit in ``LERR``. Then the reset countdown, if not 0,
  decrements, and when it reaches 0 the difference is cleared, LATENT_RESETS
  counts and the countdown is reloaded with LRESET_MS. A period of 0 keeps its
  countdown stopped. Every write of ``CFG0``, ``CFG1`` or ``CFG2`` loads both
  countdowns from their periods and clears the latent error flag.

Software operation
~~~~~~~~~~~~~~~~~~

Software reaches records and counters through ``IND_HANDLE``,
``IND_SELECT``, ``IND_DATA`` and ``IND_CMD`` (Registers). A software
operation takes the next issue slot, but never within 16 issue slots (32
cycles) of the previous software operation, so frames keep enough slots at
line rate on both ports under back-to-back indirect accesses. Selects 0 to 2 are
``CFG0`` to ``CFG2``, 4 to 10 are ``ST0`` to ``ST6``, 16 to 31 are the
counters 0 to 15. The operations are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - op
     - effect
   * - 0 READ
     - ``IND_DATA`` = the selected word, as left by every earlier operation.
       Other selects read 0.
   * - 1 WRITE
     - the selected ``CFG`` word = ``IND_DATA``, except ``CFG2[17:16]``,
       which takes the entry's current version. Loads the latent countdowns
       and clears the latent error flag. Other selects change nothing. No
       other state changes, so a stream keeps its TakeAny, RecovSeqNum and
       history across a configuration change.
   * - 2 RESET
     - SequenceRecoveryReset of the stream function (RESETS counts) and, when
       IND is 1, of both individual functions (each port's RESETS counts).
       The RemainingTicks of each function reset are 0.
   * - 3 CLEAR
     - the sixteen counters of the stream = 0

A newly configured stream should be written in the order ``CFG1``, ``CFG2``,
``CFG0`` (with EN last) and then reset, because writing ``CFG0`` with EN 1
starts recovery with whatever state the record holds.


Host receive
------------

Every frame operation makes one decision, and host receive takes decisions in
issue order. A discarded frame is freed from its buffer without being read. A
passed frame is read and sent on ``hrx_*`` at one beat a cycle while
``hrx_tready`` is high, with the R-TAG removed when it is stripped. Frames of
one stream therefore leave in the order in which recovery passed them,
whatever port they came from. Octets outside ``hrx_tkeep`` are 0. ``hrx_tuser`` on the first beat of
each frame:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - bits
     - field
   * - 10:0
     - length as delivered (6 less than received when stripped)
   * - 11
     - ingress port, 0 A, 1 B
   * - 17:12
     - stream handle, 0 when bit 18 is 0
   * - 18
     - handle valid: the frame matched a receive entry
   * - 34:19
     - sequence number, 0 when bit 35 is 0
   * - 35
     - sequence number valid: the frame carried an R-TAG when it was received

Passed frames leave back to back while ``hrx_tready`` is high, with at most
one idle cycle between two passed frames plus one cycle for each discarded
frame between them in issue order, provided the second frame's last beat on
its port came at least 64 cycles before the first frame's last beat on host
receive. The one idle cycle is taken before a stripped frame that follows a
frame from the same buffer. Host receive carries one port's line rate. That
is enough whenever the two ports carry the member streams of the same
talkers, because only one copy of each frame passes. When more passes (frames
with no receive entry on both ports, or distinct traffic on both ports), or
when the host stalls, decisions queue (up to 256), the buffers fill, and new
frames are dropped whole at the ports and counted as ``RX*_OVERFLOW``.


Registers
---------

All registers are 32 bits at word addresses of a 12-bit APB byte address.
Bits not listed read 0 and ignore writes. Unmapped addresses read 0 and
ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - offset
     - name
     - access
     - content
   * - 0x000
     - ``ID``
     - RO
     - 0x4A4D4601
   * - 0x004
     - ``STATUS``
     - RO
     - ``[0]`` initialised, ``[2:1]`` ``port_up``
   * - 0x008
     - ``TPID``
     - RW
     - ``[15:0]`` VLAN TPID, reset 0x8100
   * - 0x010
     - ``LERR_LO``
     - RW1C
     - latent error status of streams 0 to 31, bit h for stream h
   * - 0x014
     - ``LERR_HI``
     - RW1C
     - latent error status of streams 32 to 63
   * - 0x018
     - ``LERR_MASK_LO``
     - RW
     - interrupt enable of streams 0 to 31, reset 0
   * - 0x01C
     - ``LERR_MASK_HI``
     - RW
     - interrupt enable of streams 32 to 63, reset 0
   * - 0x040
     - ``SID_ADDR_LO``
     - RW
     - staging, address ``[31:0]``
   * - 0x044
     - ``SID_ADDR_HI``
     - RW
     - staging, ``[15:0]`` address ``[47:32]``
   * - 0x048
     - ``SID_CTRL``
     - RW
     - staging, entry fields (below)
   * - 0x04C
     - ``SID_COMMIT``
     - W, R
     - a write of ``[5:0]`` commits the staging registers to that entry.
       Reads return the last index written
   * - 0x050
     - ``SID_RD_INDEX``
     - RW
     - ``[5:0]`` entry shown by the three read-back registers
   * - 0x054
     - ``SID_RD_ADDR_LO``
     - RO
     - address ``[31:0]`` of that entry
   * - 0x058
     - ``SID_RD_ADDR_HI``
     - RO
     - ``[15:0]`` address ``[47:32]``, ``[17:16]`` version
   * - 0x05C
     - ``SID_RD_CTRL``
     - RO
     - entry fields, as ``SID_CTRL``
   * - 0x060
     - ``GEN_INDEX``
     - RW
     - ``[5:0]`` stream shown by ``GEN_SEQ``
   * - 0x064
     - ``GEN_SEQ``
     - RO
     - ``[15:0]`` GenSeqNum of that stream
   * - 0x068
     - ``GEN_RESET``
     - W
     - a write of ``[5:0]`` resets that stream's GenSeqNum to 0. Reads 0
   * - 0x080
     - ``IND_HANDLE``
     - RW
     - ``[5:0]`` stream of the indirect operation
   * - 0x084
     - ``IND_SELECT``
     - RW
     - ``[4:0]`` word of the indirect operation
   * - 0x088
     - ``IND_DATA``
     - RW
     - data to write, or the word read by the last READ
   * - 0x08C
     - ``IND_CMD``
     - W
     - a write of ``[1:0]`` runs that operation, and the access completes
       when it is done. Reads 0
   * - 0x100 + 4k
     - counter k
     - RO, W clears
     - global counters (below), 32 bits, wrap

``SID_CTRL`` and ``SID_RD_CTRL`` fields: ``[0]`` valid, ``[1]`` transmit,
``[2]`` receive, ``[3]`` key type (0 destination address, 1 source address),
``[4]`` untagged, ``[6:5]`` transmit port mask (bit 5 port A, bit 6 port B),
``[27:16]`` VID.

Global counters (offset 0x100 + 4k):

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - k
     - name
     - counts
   * - 0
     - ``HTX_FRAME``
     - host frames sent to at least one port
   * - 1
     - ``HTX_TAGGED``
     - host frames given an R-TAG
   * - 2
     - ``HTX_LONG``
     - host frames dropped, over the maximum length (before or after tagging)
   * - 3
     - ``HTX_SHORT``
     - host frames dropped, under 14 octets
   * - 4
     - ``HTX_LEN_ERR``
     - host frames whose ``tlast`` disagreed with their ``tuser`` length
   * - 5
     - ``HTX_NO_PORT``
     - host frames dropped with an empty mask
   * - 6, 7
     - ``TXA_DOWN``, ``TXB_DOWN``
     - copies not sent because the port was down
   * - 8, 9
     - ``TXA_FRAME``, ``TXB_FRAME``
     - frames started on the port transmit stream
   * - 10, 18
     - ``RXA_FRAME``, ``RXB_FRAME``
     - frames committed
   * - 11, 19
     - ``RXA_BAD``, ``RXB_BAD``
     - frames dropped, marked bad
   * - 12, 20
     - ``RXA_LONG``, ``RXB_LONG``
     - frames dropped, over the maximum length
   * - 13, 21
     - ``RXA_RUNT``, ``RXB_RUNT``
     - frames dropped, under 14 octets
   * - 14, 22
     - ``RXA_OVERFLOW``, ``RXB_OVERFLOW``
     - frames dropped, no room
   * - 15, 23
     - ``RXA_RESYNC``, ``RXB_RESYNC``
     - resynchronisation drops after reset
   * - 16, 24
     - ``RXA_STALE``, ``RXB_STALE``
     - committed frames discarded as stale
   * - 17, 25
     - ``RXA_DISCARD``, ``RXB_DISCARD``
     - committed frames discarded by recovery for any other reason
   * - 26
     - ``HRX_FRAME``
     - frames delivered on host receive

For each port, ``RX*_FRAME`` = ``RX*_STALE`` + ``RX*_DISCARD`` + the frames
of that port delivered or still queued.


APB rules
---------

Every access completes with no wait state (``pready`` high in its first
access cycle) except a write of ``IND_CMD``, which holds ``pready`` low until
its operation is done. Any access that starts once the block is initialised
takes at most 40 wait states (Reset), and a write of ``IND_CMD`` whose access
starts at least 32 cycles after the previous ``IND_CMD`` access completed
takes at most 8. ``pslverr`` is
always 0. ``pstrb`` and ``pprot`` are ignored and every write writes the whole
register.


Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - a commit to an entry and a frame being identified with it
     - the frame sees the old entry or the new one, never a mix. A frame
       identified with the old entry and operated after the commit is stale
       if its version differs from the record's
   * - frames of one stream on A and B with last beats in the same cycle
     - the port A frame is operated first
   * - a software operation and frames of its stream
     - the software operation is issued at the first issue slot it may take
       after the ``IND_CMD`` access starts, ahead of every frame still waiting
       for its operation. On an idle block, frames whose last beat is more
       than 16 cycles before the access are operated before it and frames whose last
       beat is after the access completes are operated after it. The order of
       other frames relative to it is free
   * - a tick and frames of its stream
     - while the ports carry no more than line rate, frames whose last beat
       is more than 16 cycles before the millisecond are operated before its
       ticks (without gaps between short frames the bound is 32 cycles), frames whose last beat is more than
       2,000 cycles after it are operated after them. The order of other frames
       relative to the tick is free
   * - a counter event and a write that clears the counter
     - the counter reads 1 afterwards
   * - a latent error set and a write of 1 to its ``LERR`` bit
     - the bit stays set
   * - ``GEN_RESET`` and a host frame of that stream
     - a frame whose 16th octet (or last beat, when it is shorter) was
       accepted more than 16 cycles before the write's access phase keeps its
       number, and a frame whose first beat is accepted after the access
       completes takes 0. For other frames the order is free. This holds
       while no frame waits for room in a port FIFO and the receive ports
       leave the table free. A frame that waits for admission takes its number
       when it is admitted
   * - a ``TPID`` write and a frame being parsed
     - the frame is parsed with the old or the new value, and all its fields
       with the same one. A frame whose first beat arrives more than 4
       cycles after the write's access uses the new value, and one whose last
       beat arrived before the access uses the old one
   * - a ``SID_COMMIT`` write and a frame being identified
     - a receive frame whose 16th octet (or last beat, when it is shorter)
       arrives more than 8 cycles after the write's access is identified with
       the new entry, and one whose 16th octet arrived more than 8 cycles
       before the access with the old one. The same bounds hold for a host
       frame while the receive ports leave the table free. A host frame is
       identified 1 to 5 cycles after its 16th octet is accepted or completed
       (its last beat, when it is shorter) then, and
       later while the receive ports use the table. For other frames either
       entry may be used

A frame's handle is fixed when it is identified, and its stream's
configuration when its recovery operation runs.


Reset
-----

Reset clears every register, counter, record, FIFO and buffer, and every
output ``tvalid`` is low while ``rst_n`` is low. After
``rst_n`` rises, the record and counter memories are cleared by a sweep, and
the block is initialised (``STATUS[0]`` = 1) at most 80 cycles later. Until
then ``htx_tready`` is low and the receive ports ignore their input. A write
of ``IND_CMD`` made before ``STATUS[0]`` is 1 holds ``pready`` low until
initialisation has ended and its operation is done, so the bound of 40 wait
states holds for accesses that start once ``STATUS[0]`` is 1. Registers can be read and written from the first
cycle after reset. Each receive port then resynchronises as described in
Port receive, so the first frame after a reset on an idle line is lost.


Latency and throughput
----------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - figure
     - bound
   * - host transmit first beat accepted to port transmit first beat valid,
       idle block, port ready
     - at most 8 cycles
   * - port receive last beat to host receive first beat valid, idle block,
       host ready
     - at most 16 cycles
   * - host transmit
     - one beat a cycle for every length, plus one cycle per tagged frame
       unless its length modulo 8 is 1 or 2, while the receive ports carry no
       more than line rate
   * - port transmit
     - one beat a cycle, frames back to back
   * - port receive
     - every beat taken, every length back to back with no drop while the
       host takes one port's line rate
   * - host receive
     - one beat a cycle, at most one idle cycle between passed frames plus one
       for each discarded frame between them
   * - recovery
     - one operation every two cycles
   * - APB
     - at most 40 wait states, 8 for an ``IND_CMD`` write that starts 32 cycles
       after the previous one completed
