Jelgava-MMS interface specification
===================================

Jelgava-MMS is the frame-preemption engine of one 25GbE bridge port. Eight
per-class egress streams enter from the bridge's shared buffer, a time-aware
gate selects one express and one preemptable frame at a time, and the transmit
MAC merge interleaves them on a 64-bit XGMII as defined by IEEE 802.3,
Clause 99. The receive MAC merge splits the XGMII receive direction into an
express and a preemptable stream and checks the reassembly. A PTP time counter
timestamps express frames at the octet of their start frame delimiter, and an
APB4 slave holds the configuration, the counters and the gate control list.

This note specifies what is seen at the ports and registers, fully enough
that a transaction-level model of both merge directions and a link-partner
model can be built from it alone.

Everything runs on one clock, ``clk``, at 390.625 MHz (2.56 ns per cycle,
eight octets per cycle, 0.32 ns per octet), with one asynchronous active-low
reset ``rst_n``. "Cycle c" below means the clock period that ends with the
c-th rising edge, and "a value in cycle c" is the value a register holds
during that period.

Conventions used throughout:

* XGMII lane 0 is ``d[7:0]`` with control bit ``c[0]`` and is first on the
  wire. AXI4-Stream lane k is ``tdata[8k+7:8k]`` and is octet k of the beat
  in wire order.
* Every CRC value is given in the order of zlib's ``crc32``: the k-th
  transmitted octet of a CRC field is ``value[8k+7:8k]``.
* "Frame data" is the MAC frame from the destination address up to, but not
  including, the FCS. Its length is D octets.
* A "header" is the eight octets from ``/S/`` up to and including the SMD
  (or the SMD-C and the fragment count octet).


Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - parameter
     - default
     - effect
   * - ``HAS_GATE``
     - 1
     - 1 builds the gate list RAM, the gate, hold and fit check and their
       registers. With 0 the class gates are always open, hold stays
       low, no frame is refused by the fit check, and the gate registers
       (``0x150``, ``0x200`` to ``0x240``, ``0x800`` to ``0xFFC``) read zero.
   * - ``HAS_TSU``
     - 1
     - 1 builds the timestamp paths and the transmit timestamp FIFO. With 0
       no timestamp is taken, receive ``tuser[1]`` is 0 and the ``TXTS_*``
       registers read zero. The time counter and its registers (``0x300`` to
       ``0x330``) are built whenever ``HAS_GATE`` or ``HAS_TSU`` is 1.

Only the values 0 and 1 are supported. Registers of a unit that is not built
read zero, ignore writes and do not raise ``PSLVERR``.


Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - function
   * - ``clk``
     - in
     - 1
     - clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously to ``clk``
   * - ``eg_tdata``
     - in
     - 512
     - egress data, class k on ``[64k+63:64k]``
   * - ``eg_tkeep``
     - in
     - 64
     - egress octet enables, class k on ``[8k+7:8k]``
   * - ``eg_tvalid``
     - in
     - 8
     - egress valid, bit k for class k
   * - ``eg_tready``
     - out
     - 8
     - egress ready, bit k for class k
   * - ``eg_tlast``
     - in
     - 8
     - last beat of a frame
   * - ``eg_tuser``
     - in
     - 256
     - class k on ``[32k+31:32k]``, first beat only (see below)
   * - ``rxe_tdata``, ``rxe_tkeep``
     - out
     - 64, 8
     - express receive data and octet enables
   * - ``rxe_tvalid``, ``rxe_tlast``
     - out
     - 1, 1
     - express receive valid and last, no ``tready``
   * - ``rxe_tuser``
     - out
     - 96
     - status and receive timestamp, ``tlast`` beat only
   * - ``rxp_tdata``, ``rxp_tkeep``
     - out
     - 64, 8
     - preemptable receive data and octet enables
   * - ``rxp_tvalid``, ``rxp_tlast``
     - out
     - 1, 1
     - preemptable receive valid and last, no ``tready``
   * - ``rxp_tuser``
     - out
     - 96
     - status, ``tlast`` beat only (timestamp fields always zero)
   * - ``xgmii_txd``, ``xgmii_txc``
     - out
     - 64, 8
     - XGMII transmit data and control, registered
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - 64, 8
     - XGMII receive data and control, registered inside
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - write strobes, honored (see `APB rules`_)
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready, wait states allowed
   * - ``pslverr``
     - out
     - 1
     - APB error, see `APB rules`_
   * - ``irq``
     - out
     - 1
     - ``|(IRQ_STATUS & IRQ_ENABLE)``, registered (one cycle after a change
       of either register)


Egress streams
--------------

Each class port is an AXI4-Stream with the usual rules: ``tvalid`` stays high
and the beat stays stable until it is accepted. The bridge is store and
forward. It presents the first beat of a frame only when the whole frame is
stored, and from then on it keeps ``tvalid`` high until the ``tlast`` beat is
accepted.

.. list-table:: Egress ``tuser`` of class k, first beat only
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - ``[13:0]``
     - L, frame data length in octets without FCS, 1 to 16383
   * - ``[14]``
     - timestamp request, honored for express frames only
   * - ``[15]``
     - reserved, must be 0, ignored
   * - ``[31:16]``
     - tag, returned with the transmit timestamp

``tuser`` is ignored after the first beat. A frame of L octets has
``ceil(L/8)`` beats. Every beat but the last has ``tkeep`` = ``0xFF``, and the
last beat has the ``L - 8*(ceil(L/8)-1)`` low bits of ``tkeep`` set. The block
does not need ``tlast`` ahead of time, because it counts the length down.

``eg_tready[k]`` is asserted only for a class that one of the two MAC clients
has selected, so at most two bits of ``eg_tready`` are high in any cycle. The
block accepts the beats of a selected frame at up to one per cycle.

Frames shorter than 60 octets are padded with zero octets to 60 octets of
frame data on the wire, and the FCS covers the padding.

Errors on egress
~~~~~~~~~~~~~~~~

Three faults end a frame early on the wire. Such a frame ends with one ``/E/``
octet directly after the last data octet that was sent, followed at once by
``/T/`` and idles (see `Transmit framing`_). No FCS, mCRC or padding is sent,
and the gap rule applies from the ``/T/`` as after any frame. The remaining
beats of the frame, up to and including its ``tlast`` beat, are then accepted
at line rate and discarded ("drained"), and the class keeps its client until
the ``tlast`` beat is accepted.

.. list-table::
   :header-rows: 1
   :widths: 16 34 30 20

   * - fault
     - detected when
     - data octets on the wire before ``/E/``
     - counter
   * - underrun
     - in a cycle after the first beat and before the ``tlast`` beat was
       accepted, ``eg_tready[k]`` = 1 and ``eg_tvalid[k]`` = 0 (the first such
       cycle is the gap cycle)
     - all octets of the beats accepted before the gap cycle
     - ``TX_*_UNDERRUNS``
   * - length mismatch
     - the offending beat is the first beat that disagrees with L: a ``tlast``
       beat before beat ``ceil(L/8)``, beat ``ceil(L/8)`` without ``tlast``,
       or a beat whose ``tkeep`` differs from the mask given above. With
       L = 0 the first beat is offending.
     - all octets of the beats before the offending beat, none of the
       offending beat
     - ``TX_*_ERRORS``
   * - over-length
     - L + 4 > ``MAX_FRAME_LEN``, with the register value in the cycle in
       which the first beat is accepted. The fault concerns beat N + 1, the first beat past the
       limit, where N = ``floor((MAX_FRAME_LEN-4)/8)``.
     - the first 8N octets (1512 for 1518)
     - ``TX_*_ERRORS``

Only the first fault of a frame counts, and it counts once. Faults are
ordered by the beat they concern, a gap standing in place of the beat it
delays, and the first one decides what the wire shows and which counter
increments. An over-length frame is known at its first beat, but its fault
concerns beat N + 1. An underrun gap or a length mismatch before that beat
therefore wins, and the frame ends as that fault prescribes. A gap in place
of beat N + 1, or a mismatch of that beat, loses to the over-length fault.
Gaps while a frame is being drained are not faults. An underrun whose
gap falls while a preemptable frame is paused shows when the frame resumes:
the continuation header is followed by any accepted beats not yet sent and
then by ``/E/`` and ``/T/``. The cut rule counts the remainder from L, except
for an over-length frame, whose remainder is counted from the 8N octets it
will send. A frame ended with ``/E/`` still
used its frame count (``SMD-S(n)``) if it was sent as an mPacket.
``MAX_FRAME_LEN`` below 64 is outside this specification.

``TX_*`` stands for ``TX_EXP`` or ``TX_PRE`` by the client the class is
mapped to. The error counter increments when the ``/E/`` is placed on the
wire, and the underrun counter likewise.


Receive streams
---------------

The two receive streams have no ``tready``. Express frames (all frames that
arrive with SMD-E, including a partner's preemptable frames sent while its
preemption is inactive) leave on ``rxe_*``. Reassembled preemptable frames
leave on ``rxp_*`` in the order their first mPackets arrived. FCS and mCRC
octets are removed. Every beat but the ``tlast`` beat has ``tkeep`` =
``0xFF``, and the ``tlast`` beat has 1 to 8 contiguous octets from lane 0.
``tvalid`` can be low between beats of one frame, and the two streams can
carry beats in the same cycle. Octets outside ``tkeep`` are undefined, and
``tdata``, ``tkeep``, ``tlast`` and ``tuser`` are undefined while ``tvalid``
is 0 (outside reset, see `Reset`_). Padding is not removed.

.. list-table:: Receive ``tuser``, ``tlast`` beat only, zero on other beats
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - ``[0]``
     - bad: the frame is damaged and must be discarded
   * - ``[1]``
     - timestamp valid. 1 on each ``rxe`` ``tlast`` beat when ``HAS_TSU`` is
       1, otherwise 0. Always 0 on ``rxp``.
   * - ``[17:2]``
     - timestamp fraction, units of 2^-16 ns
   * - ``[47:18]``
     - timestamp nanoseconds, 0 to 999 999 999
   * - ``[95:48]``
     - timestamp seconds

A frame that starts on a stream always ends on it with a ``tlast`` beat.
Each mPacket of a frame (an express frame is one mPacket) contributes the
octets between its header and its end without the last four, which are its
CRC field. An mPacket with four octets or fewer after its header contributes
none and takes nothing from an earlier mPacket. Good frames are delivered
with bad = 0 and are bit-identical to the frame data sent. A damaged frame is
delivered with the octets its mPackets contributed and ``tuser[0]`` = 1 on its
``tlast`` beat. When they are none (for example ``/S/``, preamble, SMD and then
``/T/``, or a first mPacket with three octets after its header), its
``tlast`` beat carries one octet of value ``0x00`` with ``tkeep`` = ``0x01``
and bad = 1.

The ``tlast`` beat of a frame appears at most 16 cycles after the word that
ends the frame on ``xgmii_rxd``. For a preemptable frame closed by a later
event (a new SMD-S, an SMD-C that does not match, a link fault) the 16 cycles
count from that event's word, which for a link fault is the word that
completes the fault condition.


Transmit framing
----------------

Frame layout
~~~~~~~~~~~~

A frame or mPacket begins with an eight-octet header and ends with four
CRC octets, then ``/T/``.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - kind
     - header octets 0 to 7
     - last four octets
   * - express frame, or preemptable frame while preemption is inactive
     - ``/S/``, six ``0x55``, SMD-E
     - FCS
   * - first mPacket of a preemptable frame
     - ``/S/``, six ``0x55``, SMD-S(n)
     - FCS if it is the only one, else mCRC
   * - continuation mPacket
     - ``/S/``, five ``0x55``, SMD-C(n), fragment count
     - FCS if final, else mCRC
   * - verify or respond mPacket
     - ``/S/``, six ``0x55``, SMD-V or SMD-R
     - the constant mCRC ``08 89 ED FB``

``/S/`` is ``0xFB`` with control, ``/T/`` is ``0xFD``, ``/E/`` is ``0xFE`` and
idle is ``0x07``, each with its control bit set. Data octets have the control
bit clear. ``/S/`` is placed only in lane 0 or lane 4. With ``/S/`` in lane 0
the SMD is in lane 7 of the same word. With ``/S/`` in lane 4 the SMD is in
lane 3 of the next word and lanes 0 to 3 of the ``/S/`` word are idle.

``/T/`` directly follows the last CRC octet (in lane 0 of the next word when
that octet is in lane 7), and the lanes after ``/T/`` in its word are idle.
Between frames all octets are idle.

Inter-packet gap and start lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gap of a frame is the number of octet positions from its ``/T/``
(inclusive) to the next ``/S/`` (exclusive). The average is 12, the minimum 9
and the largest forced gap 15. The transmitter keeps a deficit idle count DIC
(0 to 3, 0 after reset), as the 10GBASE-R reconciliation sublayer does
(IEEE 802.3, 46.3.1.4). The same rule applies after an mCRC, after verify and
respond mPackets and after ``/E/``. A frame ended with ``/E/`` is followed
directly by its ``/T/``, and that ``/T/`` is counted as any other. Let P be
the absolute octet position of a ``/T/`` (lane l of the word in cycle c has
position ``8c+l``). At each ``/T/``:

.. code-block:: text

   r = (P + 12) mod 4
   if r == 0:              earliest = P + 12
   elif DIC + r <= 3:      earliest = P + 12 - r;       DIC = DIC + r
   else:                   earliest = P + 12 + (4 - r); DIC = DIC - (4 - r)

``earliest`` always falls in lane 0 or lane 4. The next ``/S/`` is placed in
one of two ways:

* When frames follow each other, that is when the transmitter can start the
  next frame or mPacket at ``earliest``, the ``/S/`` is at ``earliest``, in
  lane 0 or lane 4.
* Otherwise the transmitter was idle at ``earliest``, and the ``/S/`` is in
  lane 0 of a later word.

An ``/S/`` in lane 4 is therefore always at ``earliest``. DIC changes only at a
``/T/``, so an idle period leaves it unchanged. Back-to-back frames leave
exactly the gap given by this rule, with no extra idle. The first ``/S/``
after reset is in lane 0.

For example a 64-octet frame (60 data octets and FCS) started in lane 0 of
word 0 occupies positions 0 to 71, so its ``/T/`` is at P = 72 (lane 0 of
word 9), r = 0 and earliest = 84. A frame that follows at once starts at
position 84, in lane 4 of word 10. A frame that is not ready by then starts
in lane 0 of word 11 (position 88) or of a later word, never in lane 4 of a
later word, and DIC stays as the ``/T/`` left it. A frame of 64 data octets
ends with ``/T/`` at 76, and a frame that follows at once is again in lane 0,
88 positions after the first.

Link fault ordered sets
~~~~~~~~~~~~~~~~~~~~~~~

A fault ordered set occupies one four-lane half of a word: sequence
``0x9C`` (control) in lane 0 or 4, then data octets ``0x00``, ``0x00`` and
``0x01`` (local fault) or ``0x02`` (remote fault) in the next three lanes.
The transmitter follows the local and remote fault levels of `Receive link
fault detection`_. A remote fault word carries the remote fault ordered set
in both halves (``xgmii_txd`` = ``0x0200009C_0200009C``, ``xgmii_txc`` =
``0x11``), and an idle word has ``0x07`` in all lanes with ``xgmii_txc`` =
``0xFF``. With c_l the first cycle in which a level has its new value:

* When local fault rises, every word from cycle c_l + 4 on that holds no
  octet of a frame or mPacket (header, data, CRC, ``/E/`` or ``/T/``) is a
  remote fault word, until local fault falls. When it falls, no remote fault
  word is sent from cycle c_l + 4 on.
* While only remote fault is set, the words between frames are idle words.
* When the link goes down (either level rises), no ``/S/`` word is on
  ``xgmii_txd`` after cycle c_l + 6 until the link is up again. A frame or
  mPacket whose ``/S/`` word is on the wire by then is sent in full, so
  remote fault words can come directly before it.
* DIC keeps its value across a fault, and the first ``/S/`` after it follows
  the start-lane rule above.

Counted from the word on ``xgmii_rxd`` that changes the fault state, the
fault words on ``xgmii_txd`` therefore change within 8 cycles, and while the
link stays down no ``/S/`` word comes later than 10 cycles after that word.

Receive decoding
~~~~~~~~~~~~~~~~

The receive side looks for ``/S/`` in lane 0 or lane 4. A frame consists of
the data octets from ``/S/`` to the first control octet after it. Positions
are counted with ``/S/`` at 0. Preamble octets 1 to 5 are not checked.
Position 6 selects the header form:

* octet 6 = ``0x55``: octet 7 is the SMD, one of SMD-E, SMD-S0 to SMD-S3,
  SMD-V and SMD-R, and the mPacket data begin at position 8;
* octet 6 is SMD-C0 to SMD-C3: octet 7 is the fragment count, and the data
  begin at position 8;
* anything else: SMD error.

A frame that ends before position 8 is dropped with an SMD error. A frame
ends normally with ``/T/``. Any other control octet ends it
abnormally (``/E/``, idle, a sequence, or an ``/S/`` in lane 0 or 4, which
then starts a new frame). The last four data octets before the end are the
CRC field. A control octet other than ``/S/`` in lane 0 or 4 between frames is
ignored.

The receive side accepts frames at full line rate with gaps down to 5 octets
(a ``/T/`` and at least four idles before the next ``/S/``), the least gap a
receiving reconciliation sublayer can see after idle deletion in the PCS.
Shorter gaps are outside this specification, except that an ``/S/`` in lane 0
or 4 that ends a frame is handled as stated above.

Receive link fault detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive side follows the link fault signalling of IEEE 802.3, 46.3.4. It
examines each four-lane column in wire order (lanes 0 to 3 of a word, then
lanes 4 to 7). A column is a fault ordered set of type local or remote when it
matches the layout above. The detector keeps the fault state (none, local or
remote), the type it is counting, a sequence count n and a column count.

* Every fault ordered set clears the column count.
* A fault ordered set of the type being counted increments n (up to 4). When
  n reaches 4, the fault state becomes that type.
* A fault ordered set of another type, or the first one while nothing is
  being counted, starts counting that type with n = 1. The fault state keeps
  its value meanwhile.
* Any other column increments the column count. When it reaches 128, n is
  cleared, counting stops and the fault state becomes none.

So a fault is recognized after four ordered sets of one type, each fewer than
128 columns after the previous one, and it clears after 128 columns without
one. A steady stream of fault ordered sets in both halves of each word raises
the fault state in the second word.

The local fault and remote fault levels follow the fault state. A level
changes in a cycle after the one in which the word that completes the
condition is on ``xgmii_rxd``, and at most 4 cycles after it.
``MM_STATUS[4]`` and ``MM_STATUS[5]`` show the two levels. After reset the
fault state is none, so the link is up until faults are received. For the
merge and for verify, the link is up when neither level is set.


Clause 99 encodings
-------------------

The values below are those of IEEE 802.3, Clause 99 (Table 99-1 for the SMD,
Table 99-2 for the fragment count), held in one include file.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - symbol
     - value
     - use
   * - SMD-E
     - ``0xD5``
     - express frame (the ordinary SFD)
   * - SMD-V
     - ``0x07``
     - verify mPacket
   * - SMD-R
     - ``0x19``
     - respond mPacket
   * - SMD-S0, S1, S2, S3
     - ``0xE6``, ``0x4C``, ``0x7F``, ``0xB3``
     - first mPacket, frame count 0 to 3
   * - SMD-C0, C1, C2, C3
     - ``0x61``, ``0x52``, ``0x9E``, ``0x2A``
     - continuation mPacket, frame count 0 to 3
   * - fragment count 0, 1, 2, 3
     - ``0xE6``, ``0x4C``, ``0x7F``, ``0xB3``
     - octet after SMD-C

mCRC
~~~~

The preemptable CRC runs over frame data only, from the first data octet of
the frame across all fragments, and is not restarted between fragments. A
non-final mPacket ends with the mCRC, which is the FCS of the frame data sent
so far with the last two CRC octets inverted:

.. code-block:: text

   FCS(data) = zlib.crc32(data)
   mCRC      = FCS ^ 0xFFFF0000      # octets 2 and 3 of the field inverted

IEEE 802.3 Clause 99 forms the mCRC from the CRC of 3.2.9 by an exclusive-or
with 0000FFFF. Subclause 3.2.9 writes the CRC from the x^31 term to the x^0
term and sends its bits in that order, with x^31 in the first bit of the
first octet of the field. We read the constant in that order, so it inverts
x^15 to x^0, which are the third and fourth octets sent. In zlib's value
octet k is ``value[8k+7:8k]`` and carries x^(31-8k) in its lowest bit, so
the same inversion is the exclusive-or with 0xFFFF0000.

For the 60 zero octets of a verify or respond mPacket, ``zlib.crc32`` gives
``0x04128908``, so the mCRC is ``0xFBED8908``. On the wire:

.. code-block:: text

   word 0    FB 55 55 55 55 55 55 07   txc 0x01   (SMD-R: last octet 19)
   word 1-7  00 x 8 each               txc 0x00
   word 8    00 00 00 00 08 89 ED FB   txc 0x00
   word 9    FD 07 07 07 07 07 07 07   txc 0xFF

This reading has not been checked against the wording of Clause 99 itself,
which was not at hand. (Subclause 99.4.7.3, which an earlier issue of this
note gave for the constant, holds the variables of the state diagrams,
addFragSize and hold among them.) The Wireshark dissector of the Frame
Preemption Protocol inverts the first two octets instead: it byte-swaps the
CRC into a number whose most significant octet is the first one sent and
applies 0xFFFF0000 to that, which is zlib's value XOR 0x0000FFFF. For the
verify mPacket it expects ``F7 76 12 04``. A partner built on that reading
would find every mCRC of this block bad and would never complete
verification. The choice is one constant in the Clause 99 include file.


Transmit merge
--------------

Class selection
~~~~~~~~~~~~~~~

``CLASS_EXPRESS`` bit k maps class k to the express client (1) or the
preemptable client (0). Each client takes the highest-numbered eligible class
mapped to it (class 7 is highest). A class is eligible when its gate is open,
its first beat is valid and the frame passes the fit check (see `Gate`_). For
a first beat accepted in cycle X, a client selects from the heads, gates and
fit check of cycle X - 2, with the ``CLASS_EXPRESS`` value in force in cycle
X - 1, and it keeps no earlier choice while it waits for start permission. The class is latched at selection together with its client and kept until the
frame's ``tlast`` beat is accepted. A change of ``CLASS_EXPRESS`` therefore
applies to the next frame selected from that class. The preemptable client
keeps its class across a preemption, so a paused frame always resumes before
any other preemptable frame starts, whatever its gate does meanwhile.

Start order
~~~~~~~~~~~

Whenever the wire is free to take a new ``/S/`` (the gap rule is met), the
merge starts the first of these that is allowed:

#. an express frame;
#. the continuation of the paused preemptable frame, if no express frame is
   waiting and hold is not asserted;
#. a respond mPacket, then a verify mPacket, if no express frame is waiting,
   hold is not asserted and no preemptable frame is open (started and not
   finished);
#. a new preemptable frame, if no express frame is waiting and hold is not
   asserted.

An express frame is waiting in cycle c when in cycle c - 1 its first beat
was valid, its gate open and the frame fit, the preemptable client had not
selected its class, and the ``CLASS_EXPRESS`` value in force in cycle c maps
its class to the express client. It also waits from the cycle in which the
express client accepts its first beat until its header is placed. No mPacket
other than express starts while an express frame is waiting or hold is
asserted. Hold also keeps a preemptable frame from starting when preemption
is inactive.

A client accepts the first beat of a frame at its class port only while the
merge gives that client start permission, that is when the frame's header
can be placed two cycles later. Start permission is planned from the length
of the frame or mPacket on the wire, so it is normally given ahead of its
end. The header of an express frame is placed two cycles after its first
beat is accepted. A preemptable frame's header is placed two cycles after
its first beat unless an express frame, hold, or a respond or verify request
arrives meanwhile, in which case it waits for them. The ``/S/`` is then on
``xgmii_txd`` 7 cycles after the cycle in which the first beat was accepted
for a start in lane 0, and 6 cycles after it for a start in lane 4 or an
express start on an idle link. An express start is on an idle link when the
gap of `Inter-packet gap and start lane`_ after the frame or mPacket before
it already allows an ``/S/`` in lane 0 of the cycle 6 cycles after the first
beat was accepted; its ``/S/`` is then there. An express frame's ``/S/`` is
therefore at the earliest position that the gap allows, but not before that
lane 0, apart from the ``/E/`` cases below. No frame is taken from its class
port earlier than this, so an express frame always starts within the
pipeline allowance of the `Fit check`_. A preemptable frame held back by
express frames, hold, or respond or verify requests that arrive after its
first beat was accepted can start later than that allowance.

As a result a class port that streams frames back to back shows idle cycles
between them. For example, with frames of 60 data octets the next first beat
is accepted 2 or 3 cycles after the previous ``tlast`` beat. The wire shows
only the gap of `Inter-packet gap and start lane`_, for frames of one class
and for an express and a preemptable class presented at once, so the goodput
of `Goodput`_ is reached.

An ``/E/`` ending changes these figures in two cases:

* An abort ahead of the planned end is not foreseen, so start permission
  comes only in the cycle after the one in which the abort is decided, and
  a frame already waiting can start later than the earliest position of
  `Inter-packet gap and start lane`_.
* A frame or mPacket can end with ``/E/`` in place of its last word by
  length while its ``tlast`` beat comes one beat later. That beat is drained
  after the ``/E/``. A first beat of the same client accepted 5 cycles
  before the ``/E/`` is on ``xgmii_txd`` (4 cycles when that frame started in
  lane 4 or was an express frame started on an idle link) then has its header
  placed one cycle later. Its ``/S/`` is then in lane 0, 8 cycles after the
  first beat for a preemptable frame and 7 for an express frame, which
  starts as on an idle link.

An SMD-V is recognized up to 8 cycles after its ``/T/`` word and the verify
timer expires within 4 cycles of its nominal time, so the order of a respond
or verify mPacket and a preemptable frame whose first beat is accepted within
that window is free.

Mode latch and preemption
~~~~~~~~~~~~~~~~~~~~~~~~~

The transmit mode of a preemptable frame is latched when its first header is
chosen. If preemption is active (see `Verify`_) at that moment, the frame is
sent as one or more mPackets. Otherwise it is sent as one frame with SMD-E
and is not cut. addFragSize (``MM_CTRL[3:2]``, written afs below) is latched
at the same moment. A paused frame always resumes as a continuation until its
FCS, even if preemption has become inactive or afs has changed.

The decision runs once per eight-octet word of frame data. After data word w
of an mPacket-mode frame, the current mPacket is ended with the mCRC when all
of these hold in the decision cycle of that word:

* an express frame is waiting, or hold is asserted;
* the data octets sent in this mPacket, including word w, are at least
  ``64*(1+afs)``, that is 64, 128, 192 or 256 for afs 0 to 3
  (the minimum fragment ``64*(1+afs) - 4`` octets rounded up to a word);
* at least 60 octets of frame data remain after word w.

Because all headers are eight octets, the data of each mPacket except the
last is a whole number of words. A frame of up to ``64*(1+afs) + 59`` data
octets is never cut. The decision cycle of word w is K_cut = 5 cycles
before the cycle in which the last octet of word w is on ``xgmii_txd``. The
value is the same for every word, start lane and afs value, and every cut
must agree with it. Seen at the ports, an express frame is waiting in the
decision cycle of word w when its instant (a) is at least K_cut + 1 = 6
cycles before the cycle in which the last octet of word w is on
``xgmii_txd``.

For example, with afs = 0 and an express frame waiting throughout, a frame of
200 data octets is sent as a first mPacket of 64 data octets and the mCRC
(76 octets with the header), then the express frame, then a continuation with
SMD-C(n), fragment count ``0xE6``, the remaining 136 octets and the FCS. A
frame of 123 data octets is not cut, and one of 124 octets can be cut once,
after 64 octets.

Frame and fragment counts
~~~~~~~~~~~~~~~~~~~~~~~~~

The first mPacket of the k-th mPacket-mode frame since reset or since the
link last came up carries ``SMD-S(k mod 4)``. Frames sent with SMD-E and
dropped frames do not advance k. The j-th continuation of a frame (j from 0)
carries ``SMD-C(n)`` with the frame's n and fragment count ``j mod 4``. A
non-final mPacket ends with the mCRC, the final one with the FCS of all the
frame's data.

Verify and respond on transmit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verify and respond mPackets are sent by the start order above. They are
not cut and do not cause a cut. An mPacket counts as sent in the cycle in
which its ``/T/`` word is on ``xgmii_txd``.

Link down on transmit
~~~~~~~~~~~~~~~~~~~~~

While the link is down for the merge, nothing new starts on the wire, with
the latency given in `Link fault ordered sets`_. A frame or mPacket already
on the wire is finished normally. The clients keep selecting frames as usual,
and each selected frame is drained at line rate and counted once in
``TX_*_DROPS`` when its ``tlast`` beat is accepted. While the link is down
every client has start permission, so frames are taken at line rate. The
link state in the cycle in which a frame's header would be placed decides
its fate. A frame whose header would be placed while the link is down is
drained, also when its first beat was accepted before the link went down,
and any other frame is sent. A frame taken while the link was down whose
header is placed after the link is up is sent, and its ``/S/`` can come up to
3 cycles later than `Start order`_ gives. A paused preemptable frame
that would resume while the link is down is dropped at that point, its
remaining beats are drained, and it counts in ``TX_PRE_DROPS``. The partner
closes it bad at its own link fault or at the next SMD-S it receives, and it
stays open there until then. When the link comes up, the frame count k
restarts at 0 and verification restarts (see `Verify`_). This holds for
every rise of our own fault levels, also one the partner never saw, such as a
local fault that ends while an mPacket is on the wire.

Transmit timestamps
~~~~~~~~~~~~~~~~~~~

A timestamp is taken for each express-client frame whose first beat had
``tuser[14]`` set, including one later ended with ``/E/``. The request bit of
a preemptable-client frame is ignored. The timestamp and the frame's tag are
pushed into the transmit timestamp FIFO (see `Time`_).

Transmit events
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - counter
     - increments once when
   * - ``TX_EXP_FRAMES``
     - an express-client frame's ``/T/`` after its FCS is on the wire
   * - ``TX_PRE_FRAMES``
     - a preemptable-client frame's ``/T/`` after its FCS is on the wire
       (SMD-E or final mPacket)
   * - ``TX_*_ERRORS``, ``TX_*_UNDERRUNS``
     - see `Errors on egress`_
   * - ``TX_*_DROPS``
     - see `Link down on transmit`_
   * - ``CNT_FRAG_TX`` (aMACMergeFragCountTx)
     - a non-final mPacket's ``/T/`` after its mCRC is on the wire. This
       equals the number of continuations sent, except for a paused frame
       dropped at link down.
   * - ``CNT_HOLD`` (aMACMergeHoldCount)
     - the hold request rises from 0 to 1


Receive merge
-------------

Classification
~~~~~~~~~~~~~~

At most one preemptable frame is open at a time. Its state is its frame
count n, the expected fragment count and the running CRC of its data.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - header
     - action
   * - SMD-E
     - express frame, delivered on ``rxe``. The open preemptable frame is not
       disturbed.
   * - SMD-S(n)
     - if a frame is open it is closed bad first (assembly error). The
       mPacket opens a new frame with count n and expected fragment count 0.
   * - SMD-C(n) with a valid fragment count octet and a frame open
     - accepted when n equals the open frame's count and the fragment count
       octet equals the expected count. The expected count then advances by
       one modulo 4. Otherwise the open frame is closed bad (assembly error)
       and the mPacket is dropped.
   * - SMD-C(n) with a valid fragment count octet and no frame open
     - SMD error, mPacket dropped
   * - SMD-V, SMD-R
     - valid only when exactly 60 zero data octets are followed by the mCRC
       ``08 89 ED FB`` and ``/T/``. A valid one is passed to verify. An
       invalid one is dropped and counted nowhere. The open preemptable frame
       is not disturbed.
   * - SMD-C(n) with a fragment count octet not in Table 99-2
     - SMD error, mPacket dropped, open frame not disturbed
   * - any other octet 7 after ``0x55`` (SMD-C0 to SMD-C3 included), or an
       octet 6 that is neither ``0x55`` nor an SMD-C
     - SMD error, mPacket dropped, open frame not disturbed

End of an mPacket
~~~~~~~~~~~~~~~~~

At the end of an SMD-S or accepted SMD-C mPacket, its last four octets are
compared with the running CRC of the frame's data so far (all data octets
of the frame's mPackets, excluding their CRC fields):

* equal to the FCS: the frame closes good, unless a rule below makes it bad;
* equal to the mCRC: the frame stays open and waits for a continuation;
* neither: the frame closes bad.

The frame closes bad instead when:

* the mPacket ends abnormally (``/E/`` inside, or a control octet other than
  ``/T/`` ends it);
* its first mPacket is shorter than 64 octets of data and CRC (a runt),
  whatever its CRC;
* its data so far plus 4 exceeds ``MAX_FRAME_LEN`` at the end of any of its
  mPackets;
* the link goes down for the merge while it is open (closed in the cycle in
  which a fault level rises).

There is no reassembly timeout, as in Clause 99. A frame that waits for a
continuation stays open while express frames and verify and respond
mPackets pass, until a continuation ends it, an SMD-S or an SMD-C that does
not match arrives, a fault level rises, or reset clears it without a
``tlast`` beat. A frame whose tail was lost on the wire therefore shows no
``tlast`` beat until one of these happens.

The fault levels act on the receive side only through the close at their
rise. Frames and mPackets that arrive while a level is set, for example in
the 128 clean columns before the fault state clears, are received, checked
and delivered normally, and a frame opened then stays open when the level
falls.

The frame and fragment counts do not catch every splice of two frames. After
lost mPackets and a restart of the partner's frame count, the continuation
of a later frame can match the counts of the frame that is open. The CRC
running over all of a frame's mPackets is then the only protection, and
such a splice is delivered good only if that CRC collides.

A continuation may end in any lane, because the partner may cut at any octet
at or above its minimum fragment. The receive side packs each continuation
directly behind the previous octet of the frame. An express frame between
two fragments does not disturb the open frame.

Express frames are checked the same way without the mCRC branch: FCS match,
``/T/`` end, at least 64 octets of data and FCS, and data plus 4 at most
``MAX_FRAME_LEN``. A failing express frame is delivered bad.

Receive events
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - counter
     - increments once when
   * - ``CNT_ASM_ERROR`` (aMACMergeFrameAssErrorCount)
     - an open frame is closed bad by an SMD-S, or by an SMD-C whose frame
       count or fragment count does not match
   * - ``CNT_SMD_ERROR`` (aMACMergeFrameSmdErrorCount)
     - an mPacket is dropped with SMD error (an octet 6 or SMD not allowed,
       an invalid fragment count octet, an SMD-C with no frame open, or an
       end before position 8)
   * - ``CNT_ASM_OK`` (aMACMergeFrameAssOkCount)
     - a frame of two or more mPackets closes good
   * - ``CNT_FRAG_RX`` (aMACMergeFragCountRx)
     - an accepted SMD-C mPacket ends, whatever its CRC
   * - ``RX_EXP_FRAMES``, ``RX_EXP_ERRORS``
     - an ``rxe`` ``tlast`` beat is delivered with bad 0, bad 1
   * - ``RX_PRE_FRAMES``, ``RX_PRE_ERRORS``
     - an ``rxp`` ``tlast`` beat is delivered with bad 0, bad 1

A frame closed bad by a CRC mismatch, an abnormal end, a runt, an
over-length or a link fault counts only in ``RX_PRE_ERRORS``. An open frame
closed bad by an assembly error counts in both ``CNT_ASM_ERROR`` and
``RX_PRE_ERRORS``.


Verify
------

The verify exchange follows IEEE 802.3, 99.4.7, evaluated on levels in each
cycle. ``EN`` is ``MM_CTRL[0]``, ``VDIS`` is ``MM_CTRL[1]`` and "link up"
means neither local fault nor received remote fault.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - status
     - condition and behavior
   * - INITIAL (0)
     - whenever the link is down or ``EN`` = 0. The attempt count is cleared
       and no verify is pending.
   * - DISABLED (4)
     - whenever the link is up, ``EN`` = 1 and ``VDIS`` = 1.
   * - VERIFYING (1)
     - entered when the link is up, ``EN`` = 1 and ``VDIS`` = 0 while in
       INITIAL or DISABLED. Sends SMD-V and waits for SMD-R.
   * - SUCCEEDED (2)
     - a valid SMD-R arrived while VERIFYING. Kept until a condition above
       returns the status to INITIAL or DISABLED.
   * - FAILED (3)
     - the attempts ran out. Kept like SUCCEEDED.

In VERIFYING, an attempt queues one SMD-V for the start order of
`Start order`_. The request is withdrawn when the status leaves VERIFYING,
and an SMD-V that has not started by then is not sent. One already on the
wire is finished. The attempt's timer starts in the cycle in which an
SMD-V's ``/T/`` word is on ``xgmii_txd`` while the attempt waits for its
SMD-V, even if that SMD-V started before the status last entered VERIFYING.
An SMD-V ``/T/`` in a cycle in which no attempt waits for one has no effect.
The timer expires ``VERIFY_TIME * MS_PRESCALE`` cycles later, give or take 4
cycles (``VERIFY_TIME`` 0 acts as 1). A valid SMD-R moves the status to
SUCCEEDED when it is recognized in VERIFYING, at the latest in the expiry
cycle, also before this attempt's SMD-V has been sent. An SMD-R is
recognized at most 8 cycles after its ``/T/`` word is on ``xgmii_rxd``. A
valid SMD-R recognized in INITIAL, DISABLED, SUCCEEDED or FAILED changes
nothing. It occurs in normal operation when ``EN`` is toggled while an SMD-R
is in flight. When the timer expires, a new attempt starts if fewer than
``VERIFY_LIMIT`` SMD-Vs have been sent in this verification, else the status
becomes FAILED. ``VERIFY_LIMIT`` SMD-Vs are sent at most (0 acts as 1).
Changes of ``VERIFY_TIME``, ``VERIFY_LIMIT`` or ``MS_PRESCALE`` apply at the
next timer start. Because the diagram runs on levels, enabling preemption after link up
starts verification, and toggling ``EN`` or ``VDIS``, or a link down and up,
restarts it from the first attempt.

Each valid SMD-V received while the link is up sets a pending respond,
which queues one SMD-R for the start order. The pending respond is cleared
in the cycle in which its SMD-R counts as sent (its ``/T/`` word is on
``xgmii_txd``), not when the SMD-R starts, and it is cleared when the link
goes down. An SMD-V counts as received when it is recognized, at most 8
cycles after its ``/T/`` word is on ``xgmii_rxd``. A second SMD-V recognized
before the SMD-R has been sent, including one recognized while the SMD-R is
on the wire, does not add a second one. An SMD-V whose ``/T/`` word is on
``xgmii_rxd`` 8 cycles or less before the SMD-R's ``/T/`` word is on
``xgmii_txd`` may be recognized before that cycle, or in it or later, so it is
answered by no further SMD-R or by one, and the testbench must accept either.
An SMD-V received while the link is down is not answered. Responding does
not depend on ``EN``, ``VDIS`` or the status, because receive reassembly is
always supported.

We assume that ``VERIFY_TIME`` is longer than the round trip plus the
longest time the partner may hold its SMD-R (a frame in progress and its hold
windows). A shorter setting can end in FAILED with nothing lost.

When the partner's receiver comes up later than ours, its remote fault keeps
the status in INITIAL, and verification starts only once both faults have
cleared. The transmit frame count restarts at the same moment.

Preemption is active when ``EN`` = 1, the link is up and either ``VDIS`` = 1
or the status is SUCCEEDED. A change of the active flag applies only to
preemptable frames whose first header is chosen after it.


Time
----

Counter
~~~~~~~

The time is ``{sec[47:0], ns[29:0], frac[31:0]}``, with frac in units of
2^-32 ns. The increment is ``INC = TIME_INCR_NS * 2^32 + TIME_INCR_FRAC`` in
the same units, 2.56 ns at reset (``TIME_INCR_NS`` = 2,
``TIME_INCR_FRAC`` = ``0x8F5C28F6``, 0.56 ns rounded to the nearest unit).
In each cycle without an adjustment, ``T(c+1) = T(c) + INC``, where a
nanosecond value reaching 10^9 is reduced by 10^9 with a carry into the
seconds. Seconds wrap modulo 2^48. The time is 0 after reset.

Software adjustments, with w the cycle in which the APB write completes:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - action
     - effect
   * - write ``TIME_CTRL[0]`` = 1 (set)
     - ``T(w+2)`` = ``{TIME_SET_SH:TIME_SET_SL, TIME_SET_NS, TIME_SET_FRAC}``
   * - write ``TIME_CTRL[1]`` = 1 (snapshot)
     - ``TIME_SNAP_*`` = ``T(w+1)``, all four words from one cycle
   * - write ``TIME_OFFSET`` = s (signed ns)
     - ``T(w+5) = T(w+4) + INC + s * 2^32``, exact, with borrow or carry
       through the seconds, for any 32-bit two's complement s
   * - write ``TIME_INCR_NS`` or ``TIME_INCR_FRAC``
     - the new INC is used from cycle w+2. The two words apply separately.

A set and a snapshot in one write capture the time before the set. An offset
and a set that would apply in the same cycle leave the set value, and the
offset is discarded. A set or an offset is a time step for the gate (see
`Time steps`_). An increment write is not.

Timestamps
~~~~~~~~~~

The timestamp of a frame is taken at its SMD-E octet. With L the lane of
that octet (7 for ``/S/`` in lane 0, 3 for ``/S/`` in lane 4) and c the cycle
in which the word holding it is on ``xgmii_txd`` (transmit) or on
``xgmii_rxd`` (receive):

.. code-block:: text

   TS = T(c) + floor(L * INC(c) / 8)        # 2^-32 ns, ns wrap into seconds
   reported = {sec[47:0], ns[29:0], frac[31:16]}

The report truncates the fraction to 16 bits. Receive timestamps are taken
for all SMD-E frames, good or bad, and put on its ``rxe`` ``tlast`` beat.

Transmit timestamp FIFO
~~~~~~~~~~~~~~~~~~~~~~~

Transmit timestamps go into a 16-entry FIFO of ``{tag, sec, ns, frac16}``.
``TXTS_STATUS[4:0]`` gives the number of entries, and ``TXTS_TAG``,
``TXTS_FRAC``, ``TXTS_NS``, ``TXTS_SL`` and ``TXTS_SH`` show the oldest entry
(zero when empty). The oldest entry stays unchanged until it is removed, so
its words can be read in any order. Writing 1 to ``TXTS_POP[0]`` removes it.
An entry is in the FIFO at most 8 cycles after the word holding the frame's
SMD-E octet is on ``xgmii_txd``. A pop of an empty
FIFO is ignored. A timestamp that finds the FIFO full is dropped and sets
``IRQ_STATUS[5]``. A push and a pop in the same cycle both take effect, so a
push into a full FIFO in the cycle of a pop is kept.


Gate
----

List and entries
~~~~~~~~~~~~~~~~

The gate control list follows IEEE 802.1Q, 8.6.8.4 and 8.6.9 (gate
operations in Table 8-7). An entry is ``{interval[31:0] ns, op[1:0],
gates[7:0]}``, where bit k of gates opens class k. Entry i is held at
``GCL_BASE + 8*i`` in two words.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - address
     - bits
     - field
   * - ``0x800 + 8*i``
     - ``[7:0]``
     - gate states
   * - ``0x800 + 8*i``
     - ``[9:8]``
     - op: 0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC,
       3 treated as SetGateStates
   * - ``0x800 + 8*i + 4``
     - ``[31:0]``
     - interval in ns

A list has 1 to 256 entries and a cycle time C of 1 to 10^9 ns. Within a
cycle, entry i starts at the cycle start plus the sum of the intervals
before it. When C elapses, the list restarts at entry 0 and the running
entry is truncated. When the entries end before C, the last entry stays in
force until the cycle ends. The minimum interval is 32 ns (12.5 cycles),
which covers one RAM read per entry for each of the three walkers, including
a walker read delayed by one cycle for the APB (see `Requests that meet`_).
A shorter entry is still entered, but the state changes that follow can lag.
After a run of short entries the lag is at most the sum of (32 ns minus the
interval) over the run, and every later entry longer than 32 ns takes back its
excess, so entries after the lag is recovered keep their exact times. A list
whose cycle time is at least its length times 32 ns therefore never lags by
more than 8192 ns. A list with a shorter cycle time can fall further behind
in every cycle, and is restarted as described in `Walker lag`_, so every
list that the registers accept runs with a bounded lag and never holds up a
change. The APB wait-state limit holds for every list, short entries
included.

Walkers and gate states
~~~~~~~~~~~~~~~~~~~~~~~

Three walkers run the operational list. Each keeps its next event time as
``{sec, ns}`` and advances it by one add and one conditional subtract of
10^9.

* The gate walker runs at the current time T and drives the gate states. For
  an entry starting at time t, let c_e be the first cycle with ``T(c_e) >= t``.
  Its gate states are in force from cycle c_e + 1.
* The hold walker runs the same list at T + ``HOLD_ADVANCE``.
* The lookahead walker runs the same list at T + M, with M = 5300 ns, and
  feeds the fit check.

.. list-table:: Gate states and hold outside a running list
   :header-rows: 1
   :widths: 40 30 30

   * - condition
     - gates
     - hold
   * - ``HAS_GATE`` = 0, or ``GATE_CTRL[0]`` = 0
     - all open
     - 0
   * - enabled, no list has started yet
     - ``GATE_ADMIN_STATES``
     - 0 until ``HOLD_ADVANCE`` before the list's start, then as `Hold`_
       gives for the entries the hold walker has entered
   * - enabled, waiting for the restart after a time step
     - ``GATE_ADMIN_STATES``
     - 0 until ``HOLD_ADVANCE`` before the list's start, then as `Hold`_
       gives for the entries the hold walker has entered

Hold
~~~~

The gate walker keeps a hold bit as IEEE 802.1Q defines it: Set-And-Hold-MAC
sets it, Set-And-Release-MAC clears it, and SetGateStates keeps it. The hold
request to the merge is

.. code-block:: text

   hold(c) = gate_hold_bit(c) OR (pending_holds(c) != 0)

where ``pending_holds`` is the number of Set-And-Hold-MAC entries that the
hold walker has entered and whose start time the gate walker has not yet
reached. Hold therefore rises ``HOLD_ADVANCE`` before a Set-And-Hold-MAC
entry and falls at the next Set-And-Release-MAC entry itself, unless another
Set-And-Hold-MAC entry starts within ``HOLD_ADVANCE`` of that moment. A hold
window shorter than the advance is still held from its advance point through
its release. Hold is evaluated with the same one-cycle convention as the
gate states.

While hold is asserted the current mPacket-mode frame is cut at its next
allowed word, and no mPacket other than express starts. Express frames are
the only traffic that starts during hold.

Fit check
~~~~~~~~~

A frame of L data octets at the head of class k is eligible in cycle c only
when it fits before the class's next gate close:

.. code-block:: text

   W(L) = ceil((max(L, 60) + 24) * 41 / 128)   # ns, 0.3203 ns per octet
   E    = T_ns(c) + 31 + W(L)                  # 31 ns = 12 cycles of pipeline
   fits when E <= next_close(k)

T_ns is the time in whole ns (fraction ignored), and the 24 octets are the
header, the FCS and the average gap. For a frame already waiting when its
gate opens, c is the cycle c_e + 1 in which the open state is in force. The same check applies to preemptable
frames with their unpreempted wire time.

A close of class k is an entry start at which bit k goes from 1 to 0. This
includes the wrap from the last entry to entry 0 and the step from the old
list to the new list's entry 0 at a change, and the step from
``GATE_ADMIN_STATES`` to entry 0 at the first list's start and at a restart
after a time step. The lookahead walker reaches each
close at time t when T = t - M and offers it to class k's two-entry queue. If
the queue is full, the close is not queued and the class's blind time B_k is
set to t. A close leaves the queue when T reaches it. Then:

* while ``T < B_k``, while the lookahead walker is catching up (below), or
  while it is behind, ``next_close(k)`` is the end of the gate walker's
  current entry, or the pending change time if that is earlier, which is not
  later than the true next close;
* otherwise, with the queue not empty, ``next_close(k)`` is its oldest close;
* otherwise no close lies within M, and the frame fits.

While the change time or a restart time is being computed, ``next_close(k)``
is in addition at most ``T_req + G`` (``T_new + G`` after a time step, ``T_lag + G`` for a lag
restart), whatever the state of the lookahead walker.

M covers the longest frame (16383 octets plus 24 octets and the pipeline
latency), so a class whose gate never closes is never blocked. For example,
with eight 200 ns entries that all open the class, a 1500-octet frame fits in
every cycle. Closes beyond the first two in M can only make the check refuse
a frame that would fit, never accept one that does not.

The lookahead walker enters a new or restarted list in the same way at a
change, at a restart after a time step and at a restart for lag. With t the
list's start time (t_ch or the restart time), the walker is given ``t - M``
when t has been computed, and it enters entry 0 in the first cycle whose time
is at or after ``t - M``. Until then it stays in the old list. Before the
first list and while a list waits for its restart after a time step, the gate
states of ``GATE_ADMIN_STATES`` play the part of the old list. A change that
waits for a restart (see `Time steps`_) is given to the walker once it has
entered the restarted list.

When ``t - M`` has passed by the time the walker is given it, or passes before
the walker has read entry 0 from the list RAM, the walker enters entry 0 as
soon as it has read it. It then walks the list at least twice as fast as real
time for entries of the minimum interval until it is M ahead of T again. This
is "catching up", and it takes at most 2M (10.6 us). A start that is still
ahead is entered on time with no catching up, after a time step as at a
change. Queued closes at or after the new list's start are discarded when the
walker enters it.

The lookahead walker is behind when, in its own shifted time, an entry start
it has not entered lies one cycle or more before T. It then offers the closes
of the entries it has not entered late, after their time ``t - M``, so the
first bullet above applies from the second cycle after the walker falls behind
until it is ahead of T again. Under runs of entries shorter than the minimum
interval the check therefore refuses frames rather than pass one that overruns
a close.

Configuration change
~~~~~~~~~~~~~~~~~~~~

The list is double-buffered in two RAM banks, one operational and one
administrative. Software writes the administrative bank (through
``GCL_BASE``), ``GATE_ADMIN_STATES``, ``GATE_ADMIN_LEN``,
``GATE_ADMIN_CYCLE`` and ``GATE_ADMIN_BASE_*``, then writes 1 to
``GATE_CTRL[1]`` with the gate enabled. From that write until the change takes
effect the change is pending, ``GATE_STATUS[0]`` = 1, and writes to the
administrative bank and the ``GATE_ADMIN_*`` registers are refused with
``PSLVERR``. A request while a change is pending, or with the gate disabled,
is ignored. A single write of ``0x3`` to ``GATE_CTRL`` enables the gate and
requests a change.

With G = 1024 ns, T_req the time in whole ns in the cycle after the request
write, base the administrative base time and C the administrative cycle time,
the change time is

.. code-block:: text

   if base >= T_req + G:   t_ch = base
   else:                   r    = (T_req + G - base) mod C
                           t_ch = T_req + G + ((C - r) mod C)

One configuration change error (``CNT_GATE_CHANGE_ERRORS`` and
``IRQ_STATUS[3]``) is counted for a base nearer than G (``T_req <= base <
T_req + G``), and, as in IEEE 802.1Q, for a base in the past (``base <
T_req``) while a list is running. A past base for the first list is not an
error.
G covers the computation of t_ch (at most 188 cycles, below), the largest
hold advance (255 ns) and the prefetch, with margin.

One bit-serial unit computes the change time and the restart times of
`Time steps`_ and `Walker lag`_, one at a time and in 92 cycles each, and a
pending change is computed before a restart. With w the cycle in which the
request write completes, ``GATE_CHANGE_*`` returns t_ch to every read whose
access phase starts in cycle w + 96 or later, with these exceptions:

* A request that finds a restart time being computed waits for it. After a
  time step of a running list this is the case for a request whose write
  completes in one of the cycles e to e + 91, and t_ch is returned from the
  later of w + 96 and e + 188. A request that meets the computation of a lag
  restart gets t_ch from w + 188 at the latest.
* A time step while the change is pending recomputes t_ch, which is returned
  from cycle e + 96. Until then a read can return the time computed before
  the step.

Here e is the first cycle with the time after the step, two cycles after the
write of a set completes and five after that of an offset (see `Time`_). In
every case a read that starts 188 cycles or more after the later of w and e
returns t_ch.

The hold walker switches to the new list at ``t_ch - HOLD_ADVANCE``, the
gate walker at t_ch, and the lookahead walker at ``t_ch - M`` or late as
given in `Fit check`_. Each switch happens in the first cycle whose shifted
time is greater than or equal to the switch time, so a late switch still
happens. A walker that lags the old list and has not reached its switch time
there by then drops the old entries it has not entered and switches all the
same, at most 2 cycles later. At its switch the gate walker loads its hold
bit from the new list's entry 0 (1 for Set-And-Hold-MAC, else 0), and
``pending_holds`` is set to the number of Set-And-Hold-MAC entries of the
new list that the hold walker has entered and the gate walker has not, so it
counts only entries of the new list from then on. The same applies when a
lagging list is restarted (see `Walker lag`_). While the walkers keep up with the old list, a Set-And-Hold-MAC
entry of the old list that starts before t_ch still gets its advance,
because the hold walker reaches it before its own switch.

At the gate walker's switch the banks swap roles, ``GATE_OPER_*`` take the
administrative values, the pending bit clears, ``IRQ_STATUS[2]`` is set and
the old operational bank opens for writes. With c_e the first cycle whose
time is at or after t_ch, this happens in one of the cycles c_e + 1 to
c_e + 4 for any old list, so an administrative write completing in c_e or earlier is refused,
one completing after c_e + 4 is accepted, and one in between may be either.
The new administrative bank holds the old list. Writing 0 to ``GATE_CTRL[0]`` stops the walkers, cancels a
pending change and unlocks the administrative bank. After the gate is enabled
again, a change request is needed to start a list.

Time steps
~~~~~~~~~~

A time set or an offset step, with T_new the first time after the step:

* the running list is restarted at its next cycle start at or after
  ``T_new + G``, found by the same remainder formula with the operational
  base and cycle time (gates and hold as in the table above);
* a pending change has both bank switches disarmed, its change time
  recomputed by the formula above with T_req = T_new, and the switches
  re-armed. No configuration change error is counted for the recomputation.

``pending_holds`` is cleared at every time step, also while a change is
pending.

The hold walker restarts ``HOLD_ADVANCE`` before the gate walker and the
lookahead walker M before it, as at a change. If the recomputed change time
comes first, the new list starts there and the old one is not restarted. For
a running list, ``GATE_STATUS[2]`` reads 1 from cycle e + 1 (e as in
`Configuration change`_) and 0 again from cycle c_e + 2, with c_e the first
cycle whose time is at or after the start of the restarted list or of a new
list, whichever comes first.

``GATE_STATUS[1]`` is set in the cycle in which the first list takes effect,
the cycle in which ``GATE_STATUS[0]`` clears, and stays set until the gate is
disabled. It therefore reads 1 while a running list waits for its restart
after a time step (``GATE_STATUS[2]`` = 1) and through a lag restart. A time
step before the first list has taken effect sets neither bit 1 nor bit 2.
After a write of 0 to ``GATE_CTRL[0]``, bits 0 to 2 read 0 from the second
cycle after the write completes.

Walker lag
~~~~~~~~~~

The lag of a walker is the time T less the time of the next entry start it
has to enter, both in its own shifted time. While no change is pending, a
walker (gate, hold or lookahead) whose lag passes 8192 ns has the running list
restarted:

* the restart time is the list's next cycle start at or after T_lag + G,
  with T_lag the time at which the lag was found, computed as for a time
  step;
* until then the walkers go on through the list, and ``GATE_STATUS[2]``
  stays 0;
* at its restart time (less ``HOLD_ADVANCE`` for the hold walker and less M
  for the lookahead walker) each walker enters entry 0, dropping the entries
  of the old cycle it has not entered, in the same way as at a change.

No configuration change error is counted. A change requested before the
restart time replaces the restart in every walker that has not yet entered
it. Only a list whose cycle
time is below its length times 32 ns can lag by 8192 ns, and its cycle time is
then below 8192 ns, so with no change pending the lag of each of the three
walkers stays below 20 us (8192 ns, then at most G, one cycle time and the
restart computation). A change requested while a walker lags is taken at its
change time as given in `Configuration change`_.

Minimum hold advance
~~~~~~~~~~~~~~~~~~~~

Once hold is requested, the longest stretch that can still occupy the wire is
an uncuttable mPacket that started just before: header, ``F + 59`` data
octets with F = ``64*(1+afs)``, CRC and the largest gap, F + 86 octets, plus
3 cycles from the hold walker's event to the merge. The hold target holds
when ``HOLD_ADVANCE`` is at least:

.. list-table::
   :header-rows: 1

   * - afs
     - F + 86 octets
     - wire time (ns)
     - minimum hold advance (ns)
   * - 0
     - 150
     - 48.00
     - 56
   * - 1
     - 214
     - 68.48
     - 77
   * - 2
     - 278
     - 88.96
     - 97
   * - 3
     - 342
     - 109.44
     - 118

With such an advance, the first express frame to start after a gate opens at
time t (its class's frame waiting at the head and fitting) has its ``/S/`` on
``xgmii_txd`` no later than cycle c_e + 12, with c_e the first cycle with
``T(c_e) >= t``, under any preemptable load.


Registers
---------

All registers are 32 bits at 12-bit byte addresses. Unlisted bits read 0
and ignore writes. Access codes: RW read and write, RO read only, W1C write
1 to clear, W1S write 1 to set, WO write only (reads 0).

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 7 14 47

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x4A4D0100``
     - block identifier and version
   * - 0x004
     - ``CAPS``
     - RO
     - ``0x00000007``
     - [0] ``HAS_GATE``, [1] ``HAS_TSU``, [2] MAC merge supported (1).
       The minimal build reads ``0x00000004``.
   * - 0x010
     - ``MM_CTRL``
     - RW
     - 0
     - [0] ``EN`` preemption enable, [1] ``VDIS`` verify disable,
       [3:2] addFragSize
   * - 0x014
     - ``MM_VERIFY_TIME``
     - RW
     - 10
     - [7:0] verify time in ms, 1 to 128 in IEEE 802.3 (0 acts as 1,
       and values above 128 are used as written)
   * - 0x018
     - ``MM_VERIFY_LIMIT``
     - RW
     - 3
     - [3:0] SMD-V attempts (0 acts as 1)
   * - 0x01C
     - ``MM_MS_PRESCALE``
     - RW
     - 390625
     - [19:0] clock cycles per ms (0 acts as 1)
   * - 0x020
     - ``MM_STATUS``
     - RO
     - 0
     - [2:0] verify status, [3] preemption active, [4] local fault,
       [5] remote fault received, [6] hold request
   * - 0x024
     - ``MAX_FRAME_LEN``
     - RW
     - 1518
     - [13:0] largest frame with FCS, 64 to 16383
   * - 0x028
     - ``CLASS_EXPRESS``
     - RW
     - ``0xFF``
     - [7:0] bit k = 1 maps class k to the express client
   * - 0x02C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] verify status changed, [1] link fault state changed, [2] list
       change took effect, [3] configuration change error, [4] transmit
       timestamp FIFO not empty (level, not cleared by writes), [5] transmit
       timestamp lost
   * - 0x030
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [5:0] enables for the bits of ``IRQ_STATUS``

Counters
~~~~~~~~

Each counter is 32 bits, RO, 0 after reset, and wraps from ``0xFFFFFFFF``
to 0. Reads have no side effect. The events are defined in `Transmit events`_
and `Receive events`_.

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - offset
     - name
     - counts
   * - 0x100
     - ``CNT_ASM_ERROR``
     - aMACMergeFrameAssErrorCount
   * - 0x104
     - ``CNT_SMD_ERROR``
     - aMACMergeFrameSmdErrorCount
   * - 0x108
     - ``CNT_ASM_OK``
     - aMACMergeFrameAssOkCount
   * - 0x10C
     - ``CNT_FRAG_RX``
     - aMACMergeFragCountRx
   * - 0x110
     - ``CNT_FRAG_TX``
     - aMACMergeFragCountTx
   * - 0x114
     - ``CNT_HOLD``
     - aMACMergeHoldCount
   * - 0x120 to 0x12C
     - ``CNT_TX_EXP_FRAMES``, ``_ERRORS``, ``_UNDERRUNS``, ``_DROPS``
     - express client, transmit
   * - 0x130 to 0x13C
     - ``CNT_TX_PRE_FRAMES``, ``_ERRORS``, ``_UNDERRUNS``, ``_DROPS``
     - preemptable client, transmit
   * - 0x140, 0x144
     - ``CNT_RX_EXP_FRAMES``, ``CNT_RX_EXP_ERRORS``
     - express receive stream
   * - 0x148, 0x14C
     - ``CNT_RX_PRE_FRAMES``, ``CNT_RX_PRE_ERRORS``
     - preemptable receive stream
   * - 0x150
     - ``CNT_GATE_CHANGE_ERRORS``
     - change requests with a base nearer than G, or in the past while a
       list runs (gate build)

The MAC merge counters are those of IEEE 802.3, 30.14.1.

Gate registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 26 7 12 47

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x200
     - ``GATE_CTRL``
     - RW, W1S
     - 0
     - [0] gate enable (RW), [1] change request (W1S, reads 1 while
       pending)
   * - 0x204
     - ``GATE_STATUS``
     - RO
     - ``0x0000FF00``
     - [0] change pending, [1] a list has started since the gate was
       enabled (see `Time steps`_), [2] restart after a time
       step pending, [3] hold request, [15:8] gate states in force,
       [23:16] gate walker's entry index
   * - 0x208
     - ``GATE_ADMIN_STATES``
     - RW
     - ``0xFF``
     - [7:0] gate states before the first list and during a restart
   * - 0x20C
     - ``GATE_ADMIN_LEN``
     - RW
     - 1
     - [8:0] list length, 1 to 256
   * - 0x210
     - ``GATE_ADMIN_CYCLE``
     - RW
     - 1000000
     - [29:0] cycle time in ns, 1 to 10^9
   * - 0x214
     - ``GATE_ADMIN_BASE_NS``
     - RW
     - 0
     - [29:0] base time ns, below 10^9
   * - 0x218
     - ``GATE_ADMIN_BASE_SL``
     - RW
     - 0
     - [31:0] base time seconds, low word
   * - 0x21C
     - ``GATE_ADMIN_BASE_SH``
     - RW
     - 0
     - [15:0] base time seconds, high word
   * - 0x220
     - ``GATE_HOLD_ADVANCE``
     - RW
     - 128
     - [7:0] hold advance in ns, written only while the gate is disabled
   * - 0x224 to 0x234
     - ``GATE_OPER_LEN``, ``_CYCLE``, ``_BASE_NS``, ``_BASE_SL``,
       ``_BASE_SH``
     - RO
     - 0
     - operational copies, same fields as the administrative registers
   * - 0x238 to 0x240
     - ``GATE_CHANGE_NS``, ``_SL``, ``_SH``
     - RO
     - 0
     - last computed change time
   * - 0x800 to 0xFFC
     - list entries
     - RW
     - undefined
     - administrative bank, see `List and entries`_

Time registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 7 14 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x300
     - ``TIME_CTRL``
     - WO
     - 0
     - [0] set, [1] snapshot
   * - 0x304
     - ``TIME_INCR_NS``
     - RW
     - 2
     - [7:0] increment, whole ns
   * - 0x308
     - ``TIME_INCR_FRAC``
     - RW
     - ``0x8F5C28F6``
     - [31:0] increment fraction, 2^-32 ns
   * - 0x310
     - ``TIME_SET_FRAC``
     - RW
     - 0
     - [31:0] value loaded by set
   * - 0x314
     - ``TIME_SET_NS``
     - RW
     - 0
     - [29:0], below 10^9
   * - 0x318, 0x31C
     - ``TIME_SET_SL``, ``TIME_SET_SH``
     - RW
     - 0
     - seconds [31:0] and [47:32] (in [15:0])
   * - 0x320 to 0x32C
     - ``TIME_SNAP_FRAC``, ``_NS``, ``_SL``, ``_SH``
     - RO
     - 0
     - snapshot, same layout as ``TIME_SET_*``
   * - 0x330
     - ``TIME_OFFSET``
     - WO
     - 0
     - [31:0] signed one-shot offset in ns
   * - 0x340
     - ``TXTS_STATUS``
     - RO
     - 0
     - [4:0] entries in the FIFO, 0 to 16
   * - 0x344
     - ``TXTS_TAG``
     - RO
     - 0
     - [15:0] tag of the oldest entry
   * - 0x348
     - ``TXTS_FRAC``
     - RO
     - 0
     - [15:0] fraction, 2^-16 ns
   * - 0x34C
     - ``TXTS_NS``
     - RO
     - 0
     - [29:0] ns
   * - 0x350, 0x354
     - ``TXTS_SL``, ``TXTS_SH``
     - RO
     - 0
     - seconds [31:0] and [47:32] (in [15:0])
   * - 0x358
     - ``TXTS_POP``
     - WO
     - 0
     - [0] write 1 to remove the oldest entry


APB rules
---------

The slave follows AMBA APB4. An access may take wait states (``pready`` =
0), at most 8. ``prdata`` and ``pslverr`` are meaningful only in the cycle
that completes an access. ``pprot`` is ignored. ``pstrb`` is honored: a
write changes only the bytes whose strobe is set, and a W1C, W1S or WO bit in
a byte without strobe is not acted on. Range checks apply to the value the
register would hold after the write, and they judge only the bits of the
field (for example ``GATE_ADMIN_CYCLE[29:0]``). Bits outside the field are
ignored on the write and read as 0, as in every register. An address with
``paddr[1:0]`` not 0 is not in the register map.

An access completes with ``pslverr`` = 1, and a refused write changes
nothing, when:

* the address is not in the register map (reads and writes);
* a write goes to an RO register;
* a write goes to a locked location: the administrative list, or a
  ``GATE_ADMIN_*`` register, while a change is pending (including the cycle
  in which the pending bit clears), or ``GATE_HOLD_ADVANCE`` while the gate
  is enabled;
* a write is out of range: ``GATE_ADMIN_LEN`` outside 1 to 256,
  ``GATE_ADMIN_CYCLE`` outside 1 to 10^9, ``GATE_ADMIN_BASE_NS`` or
  ``TIME_SET_NS`` at or above 10^9.

Writes to WO and W1C registers and reads of WO registers (which return 0)
complete without error. A write changes its register at the end of the cycle
in which it completes, so its value is in force from the next cycle, except
where `Time`_ gives a later cycle. A read
returns the value of the register in the
first cycle of its access phase, before any hardware update in that cycle.


Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests in one cycle
     - outcome
   * - W1C of an ``IRQ_STATUS`` bit and a new event for it
     - the event wins and the bit stays set
   * - counter read and increment
     - the read returns the value before the increment
   * - two events of one counter
     - every counter except ``CNT_SMD_ERROR`` has one source that gives at
       most one event per cycle. ``CNT_SMD_ERROR`` can meet several in one
       cycle (up to three mPackets ending inside their headers in one word,
       an SMD not allowed and an SMD-C with no frame open) and adds them all
       at once, so no event is lost however long the run. Taking the XGMII word
       that ends an mPacket, or completes its header, as cycle 0, a read
       whose access phase starts in cycle 4 or later sees its SMD error, or
       in cycle 9 or later for an SMD-C with no frame open. A read 9 cycles
       after the last word of a run therefore returns the final count.
   * - transmit timestamp push and pop
     - both take effect, also when the FIFO is full
   * - APB list write and bank swap
     - a write that completes while the change is still pending, including
       the swap cycle, is refused. The first write accepted into the new
       administrative bank completes in the cycle after the swap.
   * - APB list read or write and walker reads of the same bank
     - the walker read issued in that cycle goes first. No walker read is
       issued in the cycle after one in which an APB list read or write is
       turned away, so the APB has the bank two cycles after the refusal at
       the latest, and the walker read it displaces is taken one cycle
       later. A list read completes with at most 5 wait states and a list
       write with at most 4, for any list.
   * - change request and completion of the previous change
     - the request is ignored if the pending bit is still set in its
       completing cycle
   * - change request and time step
     - the change time is computed from the time after the step
   * - time set and offset
     - the set wins, the offset is discarded
   * - set and snapshot in one write
     - the snapshot holds the time before the set
   * - ``CLASS_EXPRESS``, addFragSize or ``MAX_FRAME_LEN`` written during a
       frame
     - ``CLASS_EXPRESS`` applies to frames selected after the write (see
       `Class selection`_), and addFragSize to frames whose first header is
       chosen after it (see `Mode latch and preemption`_). The transmit
       over-length check takes ``MAX_FRAME_LEN`` in the cycle in which the
       frame's first beat is accepted. The receive over-length check of an
       mPacket uses the value in the third cycle after the one in which its
       ``/T/`` word is on ``xgmii_rxd``, so a write that completes up to 2
       cycles after that word applies to it.
   * - preemption active changes during a frame
     - applies to frames whose first header is chosen later
   * - SMD-V received while a respond is pending
     - one respond only
   * - SMD-V recognized in the cycle in which the pending SMD-R counts as
       sent
     - setting the pending respond wins over clearing it, and a new SMD-R
       is scheduled
   * - link down, ``EN`` = 0 or ``VDIS`` = 1, in the cycle of a verify timer
       expiry or of a recognized SMD-R
     - the levels win. The status goes to INITIAL or DISABLED as the levels
       give and never shows FAILED or SUCCEEDED for that cycle, so no verify
       status change is signalled for it.


Reset
-----

The block has one clock domain and one reset. Asserting ``rst_n`` returns the
registers to their reset values and the counters to 0, and clears the
timestamp FIFO, the time and increment, the verify state (INITIAL), the link
fault state (none), the open receive frame, the transmit frame count, DIC and
the pipelines. The gate list RAM contents are not cleared. While ``rst_n`` is low:

.. list-table::
   :header-rows: 1

   * - port
     - value
   * - ``eg_tready``
     - 0
   * - ``rxe_tvalid``, ``rxp_tvalid``, ``rx*_tlast``, ``rx*_tuser``
     - 0
   * - ``xgmii_txd``, ``xgmii_txc``
     - ``0x0707070707070707``, ``0xFF``
   * - ``pready``, ``prdata``, ``pslverr``
     - 0
   * - ``irq``
     - 0

No port accepts a transfer during reset. A reset in mid-traffic cuts the
frame on ``xgmii_txd`` without ``/T/`` (the partner sees it end abnormally)
and stops a receive frame without a ``tlast`` beat, so the bridge must drop a
partial received frame when it sees reset. The bridge also must not present
the remaining beats of an egress frame of which beats were accepted before
the reset. The block would take them as a new frame whose length is the
``tuser`` of its first beat.

The first cycle after reset is the one that ends with the first rising edge
of ``clk`` at which ``rst_n`` is high. It is usable with one exception. An APB
setup phase may start in it, and a frame whose ``/S/`` is on ``xgmii_rxd`` in
it is received. ``eg_tready`` is still 0 in it, and the egress ports accept
beats from the second cycle on. A frame presented on an egress port in the
first cycle is selected as usual, and its first beat is accepted in the
second cycle at the earliest.


Latency and throughput
----------------------

The formal proofs of the fragment rules and of the receive order use a
reduced maximum frame length of 256 octets, and those of the wait bound
``64*(1+afs) + 64`` octets, which still holds the longest frame that cannot be
cut. Their depths and what they leave unproved are given in the Formal proofs
note.

Express wait
~~~~~~~~~~~~

The wait of an express frame is measured to the cycle in which its ``/S/``
word is on ``xgmii_txd``, from the later of:

(a) the first cycle of the last unbroken run of cycles, before its first
    beat is accepted, in which its first beat is valid at its class port,
    its gate is open, the frame fits and the ``CLASS_EXPRESS`` value in force
    in the next cycle maps its class to the express client;
(b) the cycle after the one in which the previous express frame's ``/T/``
    word was on ``xgmii_txd`` or, when that frame ended with ``/E/`` or was
    dropped at link down, the cycle after its ``tlast`` beat was accepted.

Express-on-express queueing is thus not counted against the bound. The
express client keeps a frame ended with ``/E/`` until its ``tlast`` beat and
drains the rest at the bridge's pace, so the next express frame waits for that
drain. An express frame that fits when it arrives can stop fitting while an
mPacket that cannot be cut is still on the wire. It then waits for its next
window, and its wait starts again when it becomes eligible there. The
bound applies while the link is up. The wire
part of the bound is the longest preemptable stretch that cannot be cut: a
header, ``F + 59`` data octets, four CRC octets and a gap of at most 15,
F + 86 octets with F = ``64*(1+afs)``. The block may add at most 12 cycles of
pipeline to it (the target). The bound holds for preemptable frames sent while
preemption is active. A frame sent with SMD-E while preemption is inactive
cannot be cut, and the bound does not apply to an express frame queued behind
it.

The worst case is a preemptable mPacket that cannot be cut and whose start
is decided in the cycle of instant (a). The express frame is seen as waiting
by the merge decision one cycle after instant (a), too late to stop that
start. The parts of the wait are then:

* from instant (a), which is also the cycle of the preemptable start
  decision, to the preemptable ``/S/`` on ``xgmii_txd``: 5 cycles for a
  start in lane 0, 4 for a start in lane 4 (the same pipeline as K_cut);
* from that ``/S/`` to the express ``/S/``: at most F + 86 octets of wire,
  that is ``floor((F + 86)/8)`` cycles from lane 0, one more from lane 4.

Both start lanes give at most the wire bound in cycles plus 4, which is the
pipeline figure of the design. Behind an mPacket aborted ahead of its
planned end (see `Start order`_) the express frame can start one cycle above
the worst case of the design, still within the target. The express frame
itself is selected and placed behind the stretch without adding cycles,
because its start
permission is given ahead of the end of the preemptable mPacket.

.. list-table::
   :header-rows: 1

   * - afs
     - F (octets)
     - wire bound (octets)
     - wire bound (cycles)
     - worst case of the design (cycles)
     - target (cycles)
   * - 0
     - 64
     - 150
     - 19
     - 23
     - 31
   * - 1
     - 128
     - 214
     - 27
     - 31
     - 39
   * - 2
     - 192
     - 278
     - 35
     - 39
     - 47
   * - 3
     - 256
     - 342
     - 43
     - 47
     - 55

A measured wait above the worst case of the design is a fault even when it
meets the target.

Idle-link latency
~~~~~~~~~~~~~~~~~

On an idle link (no frame on the wire and the gap long past), the ``/S/`` of
an express frame is in lane 0, L_idle = 8 cycles after instant (a). The first
beat is accepted at the class port 2 cycles after instant (a), one cycle to
register the class head and one to select the class, and the ``/S/`` follows
6 cycles later (see `Start order`_). A preemptable frame on an idle link
starts in lane 0, 9 cycles after its instant (a), one cycle later than an
express frame because only express frames bypass the lane alignment stage.
Both are within the 12-cycle allowance. Frames of one client
presented back to back leave only the gap of
`Inter-packet gap and start lane`_.

Goodput
~~~~~~~

Each frame or fragment costs 8 header octets, 4 CRC octets and 12 octets of
average gap, 24 octets in all. An unfragmented stream of frames with D data
octets has goodput ``D / (D + 24)`` for D at least 60, and ``D / 84`` for
shorter frames, which are padded to 60. With preemption, if express traffic
takes a share x of the wire time (its own overhead included) and a
preemptable frame is sent in f fragments on average, the preemptable goodput
is ``(1 - x) * D / (D + 24*f)``, with f counted on the wire. For example
D = 1500 and x = 0.3 give ``0.7 * 1500 / (1500 + 24*f)``.

Queueing check
~~~~~~~~~~~~~~

Four express classes each receive a frame of 64 data octets with
probability p/4 at each slot boundary, with gates open and p = 0.5. A frame
occupies one slot of 88 octets (8 header, 64 data, 4 FCS, 12 gap, start
always in lane 0), that is 11 cycles. The system is the discrete-time
Geom(N)/D/1 queue with N = 4, whose mean wait is

.. code-block:: text

   E[W] = (N - 1) * p / (2 * N * (1 - p)) slots = 0.375 slots = 4.125 cycles

(Pattavina, Switching Theory, appendix on synchronous queues, with Little's
formula, and Burton's thesis, Chapter 6, on the result of Kruskal, Snir and
Weiss). The measured wait of a frame is the cycle of its ``/S/`` minus its
instant (a), minus L_idle, so it includes the wait behind other express
frames. The check runs over about 10^5 frames, reports the batch-means error
and must agree with E[W] within 3%.
