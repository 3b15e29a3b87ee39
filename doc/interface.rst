Fireweed-DDG interface
======================

Fireweed-DDG is a data-driven respiratory gating block for PET list-mode. It
passes a stream of 64-bit list-mode words from an AXI4-Stream input to an
AXI4-Stream output in the same order and writes an amplitude gate into the gate
field of every well-formed event word. Beside the stream, a frame path measures
the center of distribution of each zone over a frame of time tags,
conditions it into a respiratory signal, and gates it. After every frame the
block inserts one gate marker word into the output stream, and from that marker
on the events carry the gate that the marker announces. Registers sit on
AXI4-Lite. An AXI4 write master writes one motion trace record per frame to a
ring buffer in host memory.

The block runs on one clock (``i_clk``, 450 MHz) with one synchronous active-low
reset (``i_rst_n``). There is no other clock domain.

This document specifies what is seen at the ports and registers.

Variants
--------

One source builds two variants, selected by the top-level parameter
``VARIANT`` of ``fw_ddg``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Clinical (``VARIANT`` = 0)
     - Total-body (``VARIANT`` = 1)
   * - LANES (words per beat)
     - 1
     - 2
   * - Stream data width
     - 64
     - 128
   * - ZONES (zones and model contexts)
     - 4
     - 16
   * - RINGS (ring coordinate table entries)
     - 256
     - 1024
   * - Transaxial coordinate table
     - none
     - 1024 crystals
   * - Automatic polarity
     - none
     - per zone

Availability
------------

The block contains all of its units: the stream path and tagger, the
registers, the frame path from geometry through conditioning (with automatic
polarity in the total-body variant), the QR-RLS
breathing model, prediction and the rate estimate to the gate with fixed and
histogram thresholds, and the motion trace writer.

Ports
-----

Every port is sampled or driven on the rising edge of ``i_clk``. In the tables
LANES is 1 or 2 as set by the variant.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 450 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, registered. Asserted one cycle after
       ``IRQ_STATUS & IRQ_ENABLE`` becomes nonzero.

.. list-table:: List-mode input (AXI4-Stream slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_s_axis_tdata``
     - in
     - 64 x LANES
     - Lane i in bits [64i+63:64i].
   * - ``i_s_axis_tkeep``
     - in
     - 8 x LANES
     - Lane i in bits [8i+7:8i].
   * - ``i_s_axis_tlast``
     - in
     - 1
     - Passed to the output beat that carries the same words.
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - Beat valid.
   * - ``o_s_axis_tready``
     - out
     - 1
     - Beat accepted when ``tvalid`` and ``tready`` are both high.

.. list-table:: List-mode output (AXI4-Stream master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_m_axis_tdata``
     - out
     - 64 x LANES
     - Same lane layout as the input. An empty lane carries 0.
   * - ``o_m_axis_tkeep``
     - out
     - 8 x LANES
     - ``8'hFF`` for a lane with a word, ``8'h00`` for an empty lane.
   * - ``o_m_axis_tlast``
     - out
     - 1
     - Set on the beat that carries the input beat's ``tlast``.
   * - ``o_m_axis_tvalid``
     - out
     - 1
     - Beat valid. Held with its data until accepted.
   * - ``i_m_axis_tready``
     - in
     - 1
     - Downstream ready.

.. list-table:: Registers (AXI4-Lite slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_s_axil_awaddr``
     - in
     - 16
     - Write byte address.
   * - ``i_s_axil_awprot``
     - in
     - 3
     - Ignored.
   * - ``i_s_axil_awvalid``, ``o_s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake.
   * - ``i_s_axil_wdata``
     - in
     - 32
     - Write data.
   * - ``i_s_axil_wstrb``
     - in
     - 4
     - Must be ``4'b1111``. Any other value gives SLVERR.
   * - ``i_s_axil_wvalid``, ``o_s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake.
   * - ``o_s_axil_bresp``
     - out
     - 2
     - ``2'b00`` OKAY or ``2'b10`` SLVERR.
   * - ``o_s_axil_bvalid``, ``i_s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake.
   * - ``i_s_axil_araddr``
     - in
     - 16
     - Read byte address.
   * - ``i_s_axil_arprot``
     - in
     - 3
     - Ignored.
   * - ``i_s_axil_arvalid``, ``o_s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake.
   * - ``o_s_axil_rdata``
     - out
     - 32
     - Read data. 0 with SLVERR.
   * - ``o_s_axil_rresp``
     - out
     - 2
     - ``2'b00`` OKAY or ``2'b10`` SLVERR.
   * - ``o_s_axil_rvalid``, ``i_s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake.

.. list-table:: Trace write master (AXI4, write channels only)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_m_axi_awaddr``
     - out
     - 64
     - Byte address of a record slot (`Motion trace`_).
   * - ``o_m_axi_awlen``
     - out
     - 8
     - Record length in beats minus 1, 15 or 99.
   * - ``o_m_axi_awsize``
     - out
     - 3
     - 3 (8 bytes).
   * - ``o_m_axi_awburst``
     - out
     - 2
     - 1 (INCR).
   * - ``o_m_axi_awcache``
     - out
     - 4
     - 0.
   * - ``o_m_axi_awprot``
     - out
     - 3
     - 0.
   * - ``o_m_axi_awvalid``, ``i_m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake.
   * - ``o_m_axi_wdata``
     - out
     - 64
     - Record word.
   * - ``o_m_axi_wstrb``
     - out
     - 8
     - ``8'hFF``.
   * - ``o_m_axi_wlast``
     - out
     - 1
     - Set on the last beat of a record.
   * - ``o_m_axi_wvalid``, ``i_m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake.
   * - ``i_m_axi_bresp``
     - in
     - 2
     - Write response. Any value other than ``2'b00`` (OKAY) is an error.
   * - ``i_m_axi_bvalid``, ``o_m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake. ``o_m_axi_bready`` is high outside reset.

Reset
-----

While ``i_rst_n`` is low, and in the cycle that ends with the first clock edge
at which it is sampled high, the block accepts no transfer and starts none. In
those cycles the following outputs are low: ``o_s_axis_tready``,
``o_s_axil_awready``, ``o_s_axil_wready``, ``o_s_axil_arready``,
``o_m_axis_tvalid``, ``o_m_axi_awvalid``, ``o_m_axi_wvalid`` and ``o_irq``. A
transfer presented in the next cycle is accepted normally.

Reset returns every register to its reset value, clears every counter, sets the
inline gate to 0, closes any scan, forgets the previous time tag, and leaves the
block disabled. Words held inside the block when reset is asserted are
discarded, and a register access in progress is abandoned without a response.
The interconnect and memory behind ``m_axi`` must be reset with the block,
because reset abandons bursts in mid-transfer.
The contents of the ring coordinate table and the coefficient table are not
reset and must be loaded by the host before use.

Stream framing
--------------

A lane carries a word when its eight ``tkeep`` bits are all set and no word when
they are all clear. A lane with any other ``tkeep`` value is malformed. Words
are ordered lane 0 before lane 1 within a beat, and beat by beat.

Output beats mirror input beats. A forwarded beat keeps each word in the lane
it arrived in. A lane whose word is dropped, or that carried no word, leaves
with ``tkeep`` 0 and ``tdata`` 0. A beat left with no word is forwarded, as an
empty beat, only if its ``tlast`` is set. Otherwise it is removed from the
stream.

A gate marker inserted by the block is a beat of its own. It carries the marker
word in lane 0, an empty lane 1 in the total-body variant, and ``tlast`` 0.

List-mode word
--------------

Bits [63:62] give the word type.

.. list-table::
   :header-rows: 1

   * - Type
     - Word
   * - ``2'b00``
     - Event
   * - ``2'b01``
     - Time tag
   * - ``2'b10``
     - Marker
   * - ``2'b11``
     - Reserved (malformed)

.. list-table:: Event word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [63:62]
     - type
     - ``2'b00``
   * - [61:52]
     - ring_a
     - Ring index of crystal A, unsigned.
   * - [51:42]
     - xtal_a
     - Transaxial index of crystal A, unsigned.
   * - [41:32]
     - ring_b
     - Ring index of crystal B, unsigned.
   * - [31:22]
     - xtal_b
     - Transaxial index of crystal B, unsigned.
   * - [21:14]
     - tof
     - TOF bin, signed 8-bit.
   * - [13]
     - delayed
     - 1 for a delayed coincidence, 0 for a prompt.
   * - [12:9]
     - gate
     - Written by the block in well-formed events while enabled.
   * - [8:0]
     - reserved
     - Passed unchanged.

.. list-table:: Time-tag word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [63:62]
     - type
     - ``2'b01``
   * - [61:32]
     - reserved
     - Passed unchanged, not checked.
   * - [31:0]
     - tag
     - Time-tag count, unsigned.

.. list-table:: Marker word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [63:62]
     - type
     - ``2'b10``
   * - [61:58]
     - subtype
     - 0 is the gate marker. Other values are not written by the block.
   * - [57:0]
     - payload
     - Defined per subtype.

.. list-table:: Gate marker payload (subtype 0)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [57:42]
     - frame
     - Frame number stamp, 16-bit.
   * - [41:38]
     - retro_gate
     - Retrospective gate of the frame.
   * - [37:34]
     - inline_gate
     - Inline gate carried by every event after this marker.
   * - [33:30]
     - reject
     - Reject flags. Bit 0 low count, bit 1 irregular, bit 2 amplitude out
       of range, bit 3 learning.
   * - [29:14]
     - amplitude
     - Combined amplitude A of the frame, signed 16-bit.
   * - [13:0]
     - reserved
     - Always 0.

Markers that arrive on the input pass through unchanged whatever their subtype.
They do not change the inline gate.

Word classes
------------

Every lane that carries a word, or that has partial ``tkeep``, is classified at
the input. The range check uses the ``RING_COUNT`` and ``XTAL_COUNT``
registers. Classification, malformed counting and time tracking run whether or
not the block is enabled.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Action
   * - Well-formed event
     - Type 00, ring_a and ring_b below ``RING_COUNT``, xtal_a and xtal_b
       below ``XTAL_COUNT``.
     - Gate field written while enabled. Accumulated while scanning.
   * - Range-malformed event
     - Type 00 with any index out of range.
     - Forwarded unchanged, not accumulated. ``CNT_RANGE`` counts one per word.
   * - Time tag
     - Type 01.
     - Forwarded unchanged. Always well-formed.
   * - Marker
     - Type 10.
     - Forwarded unchanged.
   * - Reserved
     - Type 11.
     - Forwarded unchanged. ``CNT_TYPE`` counts one per word.
   * - Partial ``tkeep``
     - Some but not all of the lane's ``tkeep`` bits set.
     - Dropped, never output. ``CNT_KEEP`` counts one per lane.

Time tags
---------

The block extends each 32-bit tag into a 48-bit time {hi[15:0], tag[31:0]}. The
high part increments when a tag is smaller (unsigned) than the previous
accepted tag. After reset the previous tag is unknown, so the first tag sets the
time with hi = 0. ``TIME_LO`` and ``TIME_HI`` read the extended time of the
last accepted tag. The two halves are read separately and are not captured
together.

A tag that is not equal to the previous tag plus 1 (mod 2^32) increments
``CNT_GAP`` and sets ``IRQ_STATUS.TAG_GAP``. The first tag after reset is never
a gap. Frames are counted on received tags whether or not there are gaps.

Scans and frames
----------------

``CTRL.ENABLE`` switches the block on. While it is clear, every word passes
through unchanged (except that partial lanes are dropped) and nothing is
accumulated. While it is set, the gate field of every well-formed event is
overwritten with the current inline gate. The enable that applies to a beat is
the value in effect in the cycle in which the beat is accepted on ``s_axis``.

The first time tag accepted while enabled starts a scan and opens frame 0.
Events before it in word order are tagged but not accumulated. ``STATUS.SCANNING``
reads 1 from that tag until the block is disabled. A frame is ``FRAME_LEN`` time
tags long (1 to 65,535). Counting from the tag that opened the frame, the
``FRAME_LEN``-th following tag closes it and opens the next frame at the same
time. Frame numbers count from 0 at the scan start and wrap modulo 2^16. The
``FRAME`` register reads the number of the open frame, and it keeps its value
when the scan ends (0 after reset). The frame length of a frame is the value
active at that frame's start.

An event belongs to the frame that is open when it is reached in word order.
Events before the closing tag, including lane 0 of the closing tag's beat,
belong to the closing frame. Events after it, including lane 1 after a closing
tag in lane 0, belong to the next frame. With ``FRAME_LEN`` = 1 in the
total-body variant, one beat can carry two closing tags. The frame between them
holds no event. It is processed as a frame with zero sums, so every zone is
below threshold, and it gets a marker like any other frame.

Every closed frame yields exactly one gate marker, and markers leave in frame
order. ``CNT_FRAMES`` counts closed frames, including frames with no event.

Clearing ``CTRL.ENABLE`` ends the scan. The open frame is abandoned. Its sums
are discarded and it gets no marker. ``CNT_ABORT`` increments if a frame was
open. Frames already closed finish, and their markers still leave after the
disable. Setting ``CTRL.ENABLE`` again starts a new scan at the next time tag,
with frame numbers from 0. The inline gate is cleared at the first beat of the
new scan, as described under Tagger. A write of ``CTRL.ENABLE``
with its current value changes nothing.

Input hold
~~~~~~~~~~

A beat that contains a closing tag is accepted like any other beat, and the
frames that it closes are in process from the cycle of its acceptance. A frame
is in process from the cycle in which its closing tag is accepted on ``s_axis``
up to and including the cycle after the one in which its gate marker is
accepted on ``m_axis``. Both frames of a beat with two closing tags count from
that cycle.

``o_s_axis_tready`` depends on the state of the block and on
``i_m_axis_tready`` only, never on the beat presented, so any wait falls on the
beats behind a closing beat. They wait, with ``o_s_axis_tready`` low, while any
of these holds:

* More than one frame is in process (the frame limit F = 1).
* The last accepted beat that closed a frame closed two, and a frame is still
  in process (the drain rule). Only the total-body variant can close two frames
  in one beat, so the clinical variant never drains.
* A closing beat already accepted waits for a free frame bank. Frame sums are
  kept in two banks, and a bank is free again once the frame that used it has
  been drained.

The beat behind is accepted in the first cycle in which none of them holds and
the tagger can take it. A beat is therefore accepted only in a cycle in which
at most one frame is in process, not counting the frames that the beat itself
closes, and in which no frame is in process when the last closing beat before
it closed two frames. At most 1 + LANES frames are in process at any time (two
in the clinical variant, three in the total-body variant). Three are reached
only when a beat that closes two frames is accepted while the frame of an
earlier beat that closed one is in process. The frames of an accepted beat go
on into the frame path at once and wait only for a bank, never for the
count.

The drain rule is kept by a flag that is set by the acceptance of a beat that
closes two frames and cleared in the first cycle in which no frame is in
process. Reset clears the flag with the count, so the first beat after reset
is accepted as described under `Reset`_. A disable leaves the flag as it is.
The frames already closed still finish and their markers still leave, so the
flag clears once the last of them has left, and the beats behind are accepted
from that cycle on (while disabled they pass through and close nothing). The
drain after a disable therefore ends like any other drain, once
``i_m_axis_tready`` has let the markers of the frames in process leave.

The holds bound the frames ahead of a marker. A frame has at most one frame
ahead of it from an earlier beat, and in the total-body variant one more that
its own beat closes. The frame ahead from an earlier beat is never the second
frame of a beat that closed two, because the drain rule accepts no beat behind
such a beat before both its markers have left. The block ends of the frames in
process run side by side in the model. A context that takes its samples from
the frame path takes at most one sample per frame, and with a block length of
at least 4 the three frames end the blocks of different frame-path contexts, so
together they carry at most one block end of each frame-path context, however
the block ends fall among them.

A host-sample context ends a block every ``BLOCK_LEN`` host samples, whatever
the frames. A frame waits only for the host samples that count for it (see
`Prediction`_), and these were all taken before its last zone sample reached
the model (see `Samples`_). Because a context takes one host sample at a time,
each frame waits for at most one block end of each host-sample context, begun
before that point. The work of later host samples, their block ends included,
only shares the model with the frames in process. The model gives every context
at most one job in each round, so a host-sample context that ends its blocks at
the host's pace slows the block ends of a frame no more than when every context
ends a block at once.

The worst case is a beat that closes two frames behind a frame whose block ends
are still in process. The second frame's marker then leaves after the block
ends of all three frames, the operand fetch of the second frame once the first
has been predicted, and the three predictions, which stays within the marker
latency of `Tagger`_ at order 8 with 16 zones and H = 8, also while the host
keeps host-sample contexts in block ends. The derivation and the measured
figures are given in the Fireweed-DDG architecture, Frame limit.

When every frame is at least 4,096 cycles long and ``i_m_axis_tready`` is high,
the marker of a frame has left before the next frame closes, so only the marker
insertion itself holds the input (`Tagger`_). A beat that closes two frames
makes a frame with no duration (the frame between its two tags), so a scan
whose frames are all at least 4,096 cycles long never reaches the drain rule,
and the input ready requirement of `Tagger`_ is not changed by it. Shorter
frames, and markers held back by ``i_m_axis_tready``, hold the input behind
their closing beats. Nothing is lost. ``CNT_STALL`` counts every cycle in which
``i_s_axis_tvalid`` is high and a beat waits for any of the three reasons, and
``IRQ_STATUS.STALL`` is set when it increments. A disable during a wait for a
bank ends the scan at once, and that wait then lasts one cycle longer.

Geometry and accumulation
-------------------------

Every well-formed event accepted while scanning is placed by its two crystals A
(ring_a, xtal_a) and B (ring_b, xtal_b). The ring coordinate table holds one
16-bit unsigned axial coordinate z per ring. In the total-body variant the
transaxial coordinate table holds one signed 16-bit pair (x, y) per transaxial
index, the same for every ring. All positions are kept at twice the coordinate,
so the midpoint of the line of response (LOR) is exact.

Clinical positions
~~~~~~~~~~~~~~~~~~

::

   pos_z = z[ring_a] + z[ring_b]        17-bit unsigned

The TOF field is not used in the clinical variant.

Total-body positions
~~~~~~~~~~~~~~~~~~~~

The total-body variant shifts the LOR midpoint m along the LOR by the TOF
offset d of the event, p = m + (d / L)(B - A), where L = \|B - A\|. A positive
TOF bin moves the position towards crystal B. The offset is the TOF bin times
``TOF_CTRL.BIN_WIDTH``, a bin width in coordinate units with 4 fraction bits,
and 1/L comes from a reciprocal square root with a fixed integer rule. Every
quantity below is an integer. ``>>`` on a non-negative value and ``>>>`` on a
signed value are floor divisions by a power of two, ``clamp(v, lo, hi)``
limits v to [lo, hi], and isqrt(n) is the largest integer whose square is at
most n.

::

   zA, zB = z[ring_a], z[ring_b]                unsigned 16-bit
   xA, yA = x[xtal_a], y[xtal_a]                signed 16-bit
   xB, yB = x[xtal_b], y[xtal_b]

   dx = xB - xA,  dy = yB - yA,  dz = zB - zA   signed 17-bit
   s  = dx*dx + dy*dy + dz*dz                   unsigned, below 2^34

When s = 0 (A and B at the same position, L = 0) the direction is taken as
zero, cx = cy = cz = 0. Otherwise the reciprocal square root is formed as
follows.

::

   e  = floor(log2(s) / 2)                       0 to 16, 4^e <= s < 4^(e+1)
   m  = (s << (32 - 2e)) >> 10                   2^22 <= m < 2^24
   i  = (m >> 18) - 16                           0 to 47
   y0 = SEED[i] = isqrt(floor(2^45 / (2i + 33)))

   repeat twice (y1 from y0, then y2 from y1):
     t1 = (y * y) >> 20
     t2 = (t1 * m) >> 22
     t3 = 3 * 2^20 - t2
     y  = (y * t3) >> 21

   cx = clamp((dx * y2) >>> e, -2^20, 2^20)     direction cosines, 20 fraction bits
   cy = clamp((dy * y2) >>> e, -2^20, 2^20)
   cz = clamp((dz * y2) >>> e, -2^20, 2^20)

y2 is 2^20 / sqrt(m / 2^22) to within 3 parts in 10^6 and never exceeds 2^20.
t3 is always positive. The shift and the positions follow.

::

   D  = tof * BIN_WIDTH                          signed, tof signed 8-bit
   shift_k = (D * ck + 2^22) >>> 23              k = x, y, z, twice the offset

   pos_x = clamp(xA + xB + shift_x, -2^17, 2^17 - 1)     signed 18-bit
   pos_y = clamp(yA + yB + shift_y, -2^17, 2^17 - 1)     signed 18-bit
   pos_z = clamp(zA + zB + shift_z, 0, 2^17 - 1)         unsigned 17-bit

With a TOF bin of 0, a bin width of 0 or L = 0 the shift is 0 and the
positions are the plain sums. A shift that carries a position past the end of
its range is clamped, and the event is then placed and accumulated at the
clamped value.

Window, zone and sums
~~~~~~~~~~~~~~~~~~~~~

The event is accumulated only if ``AXIAL_LO`` <= pos_z <= ``AXIAL_HI`` and it
falls in a zone. Its zone is the lowest-numbered zone i < ZONES with
``ZONE_ENABLE[i]`` set and ``ZONE_LO[i]`` <= pos_z <= ``ZONE_HI[i]``. In the
total-body variant these compares use the TOF-shifted pos_z. The weight w is
+1 for a prompt and -1 for a delayed event. For each frame and zone the block
keeps these sums, 48-bit two's complement, wrapping modulo 2^48.

::

   sum_w = sum of w                  net count
   sum_z = sum of w * pos_z
   sum_x = sum of w * pos_x          total-body only, 0 in the clinical variant
   sum_y = sum of w * pos_y          total-body only, 0 in the clinical variant

Center of distribution
----------------------

For every zone 0 to ZONES-1 of every closed frame, enabled or not, the zone is
below threshold when sum_w (signed 48-bit) is less than max(``MIN_COUNT``, 1)
(``MIN_COUNT`` unsigned 32-bit). A zero or negative net count is therefore
always below threshold. ``CNT_LOW_ZONE`` counts each enabled zone below
threshold. Disabled zones are not counted.

A zone that is not below threshold has centers of distribution in position
units (twice the coordinate) with 8 fraction bits. The quotient is truncated
toward zero and saturated to signed 32-bit.

::

   cod   = sat32( trunc(sum_z * 2^8 / sum_w) )
   cod_x = sat32( trunc(sum_x * 2^8 / sum_w) )       total-body only
   cod_y = sat32( trunc(sum_y * 2^8 / sum_w) )       total-body only

A below-threshold zone has cod, cod_x and cod_y of 0, and in the clinical
variant cod_x and cod_y are always 0. The axial cod feeds conditioning. The
sums, cod_x and cod_y go to the motion trace, and cod_y also serves as the
zone's transaxial signal.

Conditioning
------------

Each closed frame is conditioned per enabled zone, in the order below. All
shifts written ``>>>`` are arithmetic (floor), and every intermediate is exact
unless a saturation is shown. ``satN`` clamps to the signed N-bit range.

Hold
~~~~

The input x of a zone is its cod when the zone is not below threshold, and its
last valid cod otherwise. A zone that has had no valid cod since the scan start,
or since it was last enabled, gives y = 0 and its state does not change until
its first valid cod.

Baseline removal
~~~~~~~~~~~~~~~~

Each zone keeps a baseline B (signed 48-bit) and k = ``BASELINE`` (0 to 15).

::

   first valid cod:   B = x << 16;  d = 0
   every later frame: d = x - (B >>> 16)               33-bit signed
                      B = B + ((d << 16) >>> k)        fits in 48 bits
   filter input:      d24 = sat24(d)

The baseline update uses the unsaturated d.

Biquad cascade
~~~~~~~~~~~~~~

S = ``SECTIONS`` (0 to 4) direct form I sections run in series. Section values
are signed 32-bit with 8 guard bits below the cod LSB. Coefficients b0, b1, b2,
a1 and a2 are signed 18-bit with 16 fraction bits. Each section keeps its own
state u1, u2 (past inputs) and v1, v2 (past outputs).

::

   u = d24 << 8                                   input of section 0
   for each section s < S:
       acc = b0*u + b1*u1 + b2*u2 - a1*v1 - a2*v2      exact
       v   = sat32( (acc + 2^15) >>> 16 )              round half up
       u2 = u1;  u1 = u;  v2 = v1;  v1 = v
       u = v                                           input of next section
   y = sat24( (u + 2^7) >>> 8 )

With S = 0 the output y equals d24. The state of every section is 0 at the scan
start and is set to 0 again when the zone's first valid cod arrives. Sections at
or above S are not run and keep their state. A change of coefficients or of S
does not clear any state.

The coefficients come from the active bank of the coefficient table, section
s, words 5s to 5s+4 of the rate bin that `Breathing rate`_ selects for the
frame. The biquad output w_z (the value y above) is then delayed as described
under `Padding delay`_, which gives the zone signal y_z.

Transaxial signal
~~~~~~~~~~~~~~~~~

Every zone also forms a transaxial signal v_z from its transaxial center cod_y
(`Center of distribution`_). It uses the hold and baseline rules above with
cod_y in place of cod, its own baseline and the same shift k, and no biquads
and no padding delay:

::

   first valid cod:   By = xy << 16;  dy = 0
   every later frame: dy = xy - (By >>> 16)
                      By = By + ((dy << 16) >>> k)
   v_z = sat24(dy)

The value xy is cod_y when the zone is not below threshold and the last valid
cod_y otherwise. The first valid cod, the no-valid-cod state and the scan start
are those of the axial signal of the same zone, so v_z is 0 whenever y_z is
held at 0. In the clinical variant cod_y is 0 and so is v_z. In the
total-body variant the model uses v_z as its external input u where
``EXT_SOURCE`` selects it (see `Samples`_).

Polarity and combination
~~~~~~~~~~~~~~~~~~~~~~~~

::

   s_z = P[z] ? sat24(-y_z) : y_z
   C   = sat24( (sum over enabled zones of WEIGHT[z] * s_z) >>> 14 )
   A   = sat16( C >>> 4 )

P is the polarity vector of the frame. It equals ``POLARITY`` except where
`Automatic polarity`_ sets it otherwise. ``WEIGHT[z]`` is signed 16-bit with 14
fraction bits. The sum is exact. A frame is low-count when every enabled zone
is below threshold, which includes a frame with no zone enabled.

A frame commit affects zone z (see `Changes that invalidate learned state`_)
when it changes the zone's own entry of ``POLARITY``, ``POL_CTRL.AUTO``,
``WEIGHT``, ``ZONE_ENABLE``, ``ZONE_LO`` or ``ZONE_HI``, for z below ZONES.
The learning window is cleared at the stamped frame when any zone is affected.

Automatic polarity
~~~~~~~~~~~~~~~~~~

The axial center of a zone can move either way on inspiration, depending on
where its activity lies against the diaphragm, while the anterior-posterior
motion has the same sign everywhere. In the total-body variant a zone can
therefore set its own polarity from the correlation of its axial signal with
its transaxial signal. The clinical variant has no transaxial signal and no
automatic polarity. Its polarity vector is the active ``POLARITY`` in every
frame, and the registers and record bits of this section are 0 there.

Every closed frame k has a polarity vector P(k) with one bit per zone, which
the combination of frame k and its prediction use (`Prediction`_). A zone
takes part when its bit of ``POL_CTRL.AUTO`` is set. A zone that does not take
part has P(k)[z] = ``POLARITY[z]`` in every frame. Registers named in this
section are those active for frame k.

Each zone keeps five leaky averages, a warm-up count and a count of wrong
frames:

.. list-table::
   :header-rows: 1

   * - State
     - Format
     - Meaning
   * - Ma, Mv
     - signed 32-bit, 8 fraction bits
     - means of a and v
   * - Saa, Svv
     - signed 48-bit
     - mean squares of the deviations of a and v from their means
   * - Sav
     - signed 48-bit
     - mean product of the two deviations
   * - n
     - unsigned 16-bit
     - frames averaged since the last clear, at most 2^K
   * - w
     - unsigned 8-bit
     - consecutive wrong frames

The signals are a = d24 of the zone (`Baseline removal`_) and v = v_z
(`Transaxial signal`_), both signed 24-bit, and K = ``POL_CTRL.K`` (0 to 15).
A clear sets the five averages, n and w to 0.

The zone is updated in a frame in which it is enabled, takes part and is not
below threshold. In the frame of its first valid cod (`Hold`_) it is cleared
and does nothing else. In every later frame in which it is updated, with the
means from before the frame:

::

   ma  = Ma >>> 8;  mv = Mv >>> 8                  signed 24-bit
   ea  = sat24(a - ma);  ev = sat24(v - mv)
   Saa = Saa + ((ea * ea - Saa) >>> K)
   Svv = Svv + ((ev * ev - Svv) >>> K)
   Sav = Sav + ((ea * ev - Sav) >>> K)
   Ma  = Ma + (((a << 8) - Ma) >>> K)
   Mv  = Mv + (((v << 8) - Mv) >>> K)
   n   = min(n + 1, 2^K)

The products are exact (47-bit signed), and the shift rounds every step of an
average towards minus infinity. A frame in which the zone is not updated
changes none of its state, w included.

The test compares the three second moments after one right shift s common to
all of them, which brings each within signed 24 bits:

::

   s  = smallest s >= 0 with Sav >>> s, Saa >>> s and Svv >>> s
        all in [-2^23, 2^23 - 1]
   c  = Sav >>> s;  pa = Saa >>> s;  pv = Svv >>> s

After its update, a zone with n = 2^K makes the test when all of the following
hold, with ``POL_FLOOR`` unsigned 32-bit, RHO2 = ``POL_LOCK.RHO2`` unsigned
8-bit and every product exact:

::

   Saa >= POL_FLOOR  and  Svv >= POL_FLOOR
   Sav != 0
   s = 0  or  (pa >= 2^12  and  pv >= 2^12)
   (c * c) << 8  >=  RHO2 * (pa * pv)

The third line keeps at least 12 significant bits in each shifted variance
when s > 0. With s = 0 the terms are exact and the line always holds. The last
line compares the squared correlation coefficient with rho^2 = RHO2 / 256.
With R = ``POL_CTRL.REF_SIGN``, the frame is wrong when

::

   wrong = (Sav < 0) xor P(k)[z] xor R

R = 0 asks for a polarized axial signal that rises with v, and R = 1 for one
that falls with v. A wrong frame increments w and a right frame sets it to 0.
A frame in which no test is made leaves w as it is.

When, after a wrong frame, w is at or above H = max(``POL_LOCK.HOLD``, 1), w
is set to 0 and the zone either flips or raises a disagreement. A count left at
or above a lowered HOLD therefore decides at the next wrong frame, and a right
frame or a frame without a test never decides:

- In a frame of the lock phase it flips, P(k+1)[z] = not P(k)[z], and
  ``CNT_POL_FLIP`` increments.
- In any other frame it keeps its polarity. ``POL_DISAGREE[z]`` and
  ``IRQ_STATUS.POLARITY`` are set, ``CNT_POL_DISAGREE`` increments, and the
  trace record of frame k carries the disagreement (`Record layout`_).

P(k+1) is P(k) with the flips of frame k, unless a frame commit stamped on frame
k+1 sets a bit (see below). A flip therefore applies from frame k+1, and frame
k is combined and predicted with P(k).

The lock phase is counted by a frame count L, which is 0 in the first frame of
a scan and in the stamped frame of a re-arm, and increments by one in every
later closed frame, saturating at 65,535. A lock-done flag D records that the
lock phase has ended. D is cleared at the start of the first frame of a scan
and at the start of the stamped frame of a re-arm. It is set at the end of
every frame in which ``POL_CTRL.AUTO`` is not 0 and L >= ``POL_LOCK.LEN``, and
applies from the next frame. Frame k is in the lock phase when AUTO is not 0
(whatever ``ZONE_ENABLE`` holds), D is clear and L < LEN.

With LEN = 0 there is no lock phase, and the first frame with AUTO not 0 sets
D. Once D is set, a commit that raises LEN above L opens no second lock phase
before a re-arm or the next scan. A frame with AUTO = 0 is never in the lock
phase and leaves D as it is, so automatic polarity enabled later in a scan
still locks while L < LEN. The learning window takes no frame in the lock phase
(`Learning window`_). Zones flip only in the lock phase, so after it only a
frame commit changes the polarity vector. The tests go on, and a zone that
would flip raises a disagreement instead.

Clears and the polarity set by a commit take place at the start of their
frame, so the update of that frame is the first one after the clear.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Effect at frame k
   * - Scan start (frame 0)
     - P(0) = ``POLARITY``. Every zone is cleared, L = 0 and D is cleared.
   * - Frame commit with ``POL_CTRL.REARM`` set
     - Every zone that takes part is cleared, L = 0, D is cleared and the
       learning window is emptied. REARM is not a pulse. It stays as written,
       and every frame commit with it set re-arms.
   * - Frame commit that changes ``POLARITY[z]`` or ``POL_CTRL.AUTO[z]``
     - P(k)[z] = ``POLARITY[z]``, which overrides a flip of zone z decided in
       frame k-1. Zone z is cleared and counts as affected (`Changes that
       invalidate learned state`_).
   * - Frame commit that enables zone z
     - The zone waits for its first valid cod (`Hold`_), which clears it.
       P(k)[z] is kept.
   * - Frame commit of any other change
     - The new values apply from frame k and clear no polarity state. A new
       LEN is compared with L as it stands, and opens no lock phase while D
       is set.
   * - Reset
     - The state of every zone, P, L, D and ``POL_DISAGREE`` are 0.

After frame k has been conditioned, ``POL_EFFECTIVE`` reads P(k) with the
flips of frame k. It keeps its value between scans.

Gating
------

Each closed frame gets a retrospective gate from its amplitude A and an inline
gate for the events that follow its marker. G = ``GATE_CTRL.COUNT`` (2 to 16)
gates are numbered 0 to G-1, except in the quiescent mode, where G = 2. The gate
of a signed value a is the number of the first G-1 thresholds that do not
exceed it.

::

   gate(a) = count of i < G-1 with THRESHOLD[i] <= a

In mode 0 (``GATE_CTRL.MODE``) the thresholds are the ``THRESHOLD`` registers,
signed 16-bit. In modes 1 and 2 every frame gets its own thresholds from the
histogram of recent amplitudes (see `Histogram gating`_). Thresholds are meant
to be ascending, but the rule holds whatever their order. Gate code 15 is the
reject gate.

.. list-table:: Reject flags of a frame
   :header-rows: 1

   * - Bit
     - Flag
     - Condition
   * - 0
     - low count
     - The frame is low-count.
   * - 1
     - irregular
     - The frame is irregular (see `Prediction`_).
   * - 2
     - out of range
     - A < ``AMP_MIN`` or A > ``AMP_MAX`` (signed). In modes 1 and 2 also
       bin(A) > 255.
   * - 3
     - learning
     - Modes 1 and 2 only. The learning window, after the frame's admission,
       holds fewer than W frames.

A frame is rejected when ``GATE_CTRL.REJECT_EN`` is set and any flag is set.
The flags appear in the marker whether or not rejection is enabled.
``CNT_REJECT`` counts every frame with any flag set. Rejection cannot be enabled
with G = 16, because there is no free code for the reject gate.

The retrospective gate of the frame is r = 15 when the frame is rejected and
r = gate(A) otherwise.

Inline gate
~~~~~~~~~~~

The inline gate is the gate written into events. It follows the inline
amplitude a with hysteresis h = ``HYSTERESIS`` (unsigned 16-bit), where a is
the predicted amplitude Ahat (see `Prediction`_) when ``GATE_CTRL.PRED_EN`` is
set and A otherwise. Let g_old be the inline gate announced by the previous
marker of the scan. A frame is rejected when ``REJECT_EN`` is set and any reject
flag is set, so with 16 gates no frame is rejected and gate 15 is an ordinary
gate.

::

   if frame rejected:                                   new = 15
   elif first frame of the scan or previous one rejected: new = gate(a)
   else:
       g_up = gate(a - h);  g_dn = gate(a + h)       exact, no wrap
       if g_up > g_old:   new = g_up
       elif g_dn < g_old: new = g_dn
       else:              new = g_old

The thresholds are those of the same frame. The retrospective gate, the reject
flags and the marker's amplitude field always use A.

Marker contents
~~~~~~~~~~~~~~~

The marker for closed frame k carries the fields below. D = ``GATE_CTRL.DELAY``
(0 to 7) stamps the marker with the frame whose breathing state the filtered
signal describes.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - frame
     - (k - D) mod 2^16
   * - retro_gate
     - r
   * - inline_gate
     - new inline gate
   * - reject
     - reject flags
   * - amplitude
     - A

Every value of frame k (geometry, thresholds, conditioning, gating and D) is
taken from the configuration active for frame k.

Tagger
------

The inline gate is 0 after reset. An enable clears it again at a fixed place in
the stream, the first beat accepted on ``s_axis`` in or after the cycle in which
the enable takes effect and forwarded to ``m_axis``, even when the block has
been disabled again before that beat arrives. That beat and the events after it
carry 0 until the next marker. The block inserts each marker between two
input beats as a beat of its own and switches the inline gate at that beat.
Every well-formed event accepted while enabled carries the inline_gate of the
last gate marker before it in the output stream, or 0 if the first beat of the
scan comes later than that marker or no marker has left since reset.

Where a marker lands in the stream depends on timing. It always follows the
beat of its closing tag, also when ``i_m_axis_tready`` has held that beat inside
the block until after the marker is ready. Every event of the closing beat, in
either lane, therefore carries the gate of the marker before that beat. Markers
are also inserted while the block is disabled when their frames closed before
the disable.

.. list-table:: Stream timing
   :header-rows: 1

   * - Quantity
     - Requirement
   * - Marker latency
     - The marker beat is presented on ``m_axis`` within 4,096 cycles of the
       cycle in which its closing tag was accepted on ``s_axis``, while
       ``i_m_axis_tready`` is high.
   * - Input ready
     - While ``i_m_axis_tready`` is high and every frame is at least 4,096
       cycles long, ``o_s_axis_tready`` is low for at most one cycle per
       inserted marker.

Breathing model
---------------

Each zone z has a model context z (4 in the clinical variant, 16 in the
total-body variant). A context fits the sample sequence y(t) of its zone with
y(t) = phi(t)^T theta by block recursive least squares. The data matrix of the
current block is kept in triangular form [R | b] and is updated by Givens
rotations computed with CORDIC, following the reference thesis on systolic
QR-RLS identification with CORDIC (Chapter III, Sections B and C). At the end
of a block a second triangular pass gives theta, and the context is reset for
the next block with the new theta, as in Chapter II, Section E (Block
Processing and Covariance Resetting).

Samples
~~~~~~~

A context takes one sample per closed frame of the scan from the conditioning
step when its zone is enabled and has had a valid cod since the scan start or
since it was enabled (see `Hold`_). The sample y is the zone's filtered and
delayed signal before polarity and weight (``y_z`` below), and u is the
external input of the context. In the clinical variant u is the value of
``HOST_U``. In the total-body variant u is the zone's transaxial signal when
``EXT_SOURCE[z]`` is set and the value of ``HOST_U`` otherwise. ``HOST_U`` is
read when the frame's sample reaches the model, so a host that feeds u through
``HOST_U`` during a scan must hold it stable.

A zone item that marks the zone's learned state as invalidated (see `Changes
that invalidate learned state`_) gives a context that takes its samples from
the frame path a full reset first, and the
sample of the same frame, if there is one, is then the first sample after that
reset.

A context whose ``HOST_SAMPLE`` bit is set takes its samples only from the host
sample port and ignores the frame path. A write to ``HOST_PUSH`` with bit 31
set hands the pair (``HOST_Y``, ``HOST_U``) to the context named in bits
[3:0]. ``HOST_PUSH`` bit 31 reads 1 until the context has taken the sample, and
a push written while it reads 1 is refused with SLVERR. A context takes a host
sample only after it has finished with its previous sample, including the solve
and block reset when that sample ended a block. A push to a context
without its ``HOST_SAMPLE`` bit, or to a context at or above ZONES, is accepted
and discarded. Host samples are taken whether or not the block is enabled.

A host-sample context takes its samples at the host's pace, not once per
frame. Its samples of a frame are the host samples taken after the marker of
the previous closed frame has left the block and before the closing tag of the
frame enters it. The previous closed frame can belong to an earlier scan,
because a disable discards no host sample. The first frame of a scan therefore
also counts the host samples taken in the frame that the disable abandoned and
while the block was disabled, and the first frame after reset counts every
host sample since reset. A host sample taken while a frame is in process (see
`Input hold`_) can count for that frame or for a later one. It counts for the
oldest closed frame whose last zone sample has not yet reached the model, or
for the next frame to close when there is none.

Regressor
~~~~~~~~~

The model order n = ``ORDER`` (1 to 8) is the number of regressor taps in use.
Tap i < n takes its source (y, or u when ``TAP[i].SRC_U`` is set), its lag L_i
= ``TAP[i].LAG`` (1 to 32 samples) and its sign (negated when
``TAP[i].NEGATE`` is set).

::

   phi_i(t) = (NEGATE_i ? -1 : +1) * src_i(t - L_i)        25-bit signed

Each context keeps the last 32 samples of y and of u before the sample being
taken, so a lag of 32 reaches the oldest of them. A sample older than the
context's last full reset reads as 0. A tap whose lag is 0 (the reset value of
``TAP[i]``) gives phi_i = 0.

Number formats
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - y, u, phi_i
     - signed integer, sample LSB (y and u 24-bit)
   * - [R | b] elements
     - signed 40-bit, 8 fraction bits in sample LSB
   * - theta, ``THETA0``
     - signed 32-bit, 24 fraction bits
   * - sigma0 (``SIGMA0``)
     - unsigned 24-bit, 8 fraction bits in sample LSB
   * - forgetting scale f (``FORGET.VALUE``)
     - unsigned 16-bit, 16 fraction bits
   * - pivot floor (``PIVOT_FLOOR``)
     - unsigned 32-bit, same LSB as [R | b]

The element row of sample t is x = [phi_1 .. phi_n | y] << 8, in [R | b] units.

With 8 fraction bits in [R | b], a parameter that the samples of a block do
not excite (for example a tap whose lag reaches past every sample since a full
reset) is fixed only by the prior row sigma0 theta_i, and so only to about one
LSB of [R | b] divided by sigma0. Agreement with a floating-point least-squares
solution of the same block system is therefore expected only for parameters
that the block excites.

CORDIC
~~~~~~

Every rotation uses one CORDIC of N = 24 iterations on W = 48-bit signed
values with G = 6 guard bits. All shifts are arithmetic. A vectoring takes the
pair (a, x), where a is the boundary element of the level and x is the row
element in the same column. It returns the rotated a and a direction record
(p, d_0 .. d_23). A rotation takes a pair (r, v) and a direction record and
returns the rotated r and v.

::

   vectoring (a, x):                       rotation (r, v) with (p, d):
     a0 = a << G;  x0 = x << G               r0 = r << G;  v0 = v << G
     p  = (a0 < 0)                           if p: r0 = -r0;  v0 = -v0
     if p: a0 = -a0;  x0 = -x0
     for k = 0 .. 23:                        for k = 0 .. 23:
       d_k = (x_k >= 0)                        if d_k: r' = r + (v >>> k);  v' = v - (r >>> k)
       if d_k: a' = a + (x >>> k);  x' = x - (a >>> k)
       else:   a' = a - (x >>> k);  x' = x + (a >>> k)
                                               else:   r' = r - (v >>> k);  v' = v + (r >>> k)
     out(a) = comp(a_24)                     out(r) = comp(r_24);  out(v) = comp(v_24)

   comp(w) = sat40( (w * 10188014 + 2^29) >>> 30 )

10188014 is round(2^24 / K) with K = prod over k < 24 of sqrt(1 + 2^-2k), and
the shift of 30 removes the 24 fraction bits of the constant and the 6 guard
bits. The vectoring's x output is not used. Every intermediate fits in 48 bits
for inputs of 40 bits.

Update
~~~~~~

A sample rotates its row x = [x_1 .. x_n | x_b] into [R | b] level by level.
With forgetting enabled (``FORGET.ENABLE``) every stored element e that the
update reads is first scaled, ``e' = (e * f + 2^15) >>> 16``, and the scaled
value is the one rotated.

::

   for level l = 1 .. n:
       (R_ll, dir) = vectoring(R_ll, x_l)
       for j = l+1 .. n:   (R_lj, x_j) = rotation(R_lj, x_j, dir)
       (b_l, x_b)  = rotation(b_l, x_b, dir)

Each level reads the row elements that the previous level wrote. The update of
one sample changes no element twice.

Every rotation preserves the squared norm of its pair, so in exact arithmetic
a sample moves the squared norm of the row into [R | b]. The part that stays in
the row is its residual r, the value of x_b after level n, which is not stored.

::

   |[R | b]'|^2 + r^2 = f^2 |[R | b]|^2 + |x|^2        (f = 1 without forgetting)

With the CORDIC above, each element carries an error of at most 2^-22 of the
norm of its pair plus 1 LSB from the rounding of comp. For a sample of order n
the two sides differ by at most 2^-20 of the right-hand side plus 2(n+1)(n+2)
times the norm in LSB, which is the bound the norm invariant is checked
against. With forgetting, ``f^2 |[R | b]|^2`` is taken as the squared norm of the
stored elements after their scaling, as rounded.

Block end and reset
~~~~~~~~~~~~~~~~~~~

The block length N = ``BLOCK_LEN`` (4 to 1,024) counts the samples of a
context since its last reset. After the N-th sample's update the context
solves for theta and resets.

A reset loads [R | b] = [sigma0 I | sigma0 theta] with

::

   R_ii = sigma0                               (24-bit value, 8 fraction bits)
   R_ij = 0                                    (i < j)
   b_i  = (sigma0 * theta_i + 2^23) >>> 24

where theta is the context's current theta (a block reset) or ``THETA0`` (a
full reset). A full reset also sets the context's theta to ``THETA0`` and
clears its sample history. The initial data matrix is therefore sigma0 I, and
the implied covariance is sigma0^-2 I. A full reset happens at reset, at a
model commit that changes the order, the taps, ``HOST_SAMPLE`` or
``EXT_SOURCE`` of the context, at a model commit taken by an idle context
(see `Model group`_), and, for a context that takes its samples from the
frame path, at the frame that changes the learned state of its zone (see
`Changes that invalidate learned state`_).

Solve
~~~~~

The solve passes the rows of [R | b] through a second triangle S (n rows,
columns 1..n and b), which starts at zero. Row k of R enters with its columns
reversed, so its element in column j sits at position n + 1 - j, and its
right-hand value is b_k.

::

   for k = n .. 1:
       m = n + 1 - k                           (row k ends at level m)
       x = reversed row k;  x_b = b_k
       for level l = 1 .. m-1:
           (S_ll, dir) = vectoring(S_ll, x_l)
           for j = l+1 .. m:   (S_lj, x_j) = rotation(S_lj, x_j, dir)
           (S_lb, x_b) = rotation(S_lb, x_b, dir)
       pivot_k = x_m;  rhs_k = x_b
       S_mm = x_m;  S_mb = x_b;  S_mj = 0 for j > m

When row k reaches level m every other element of the row is zero, so
theta_k = rhs_k / pivot_k. The quotient is formed by the divider:

::

   theta_k = sat32( trunc( (rhs_k << 24) / pivot_k ) )

A pivot is below the floor when abs(pivot_k) < max(``PIVOT_FLOOR``, 1). If any
pivot of a solve is below the floor, the context keeps its previous theta,
``CNT_PIVOT`` increments by one, ``PIVOT_FLAGS[z]`` and ``IRQ_STATUS.PIVOT``
are set. Otherwise the n new values replace theta_1 .. theta_n. Parameters at
or above n keep their values. The block reset that follows uses the theta that
was kept or replaced.

Model group
~~~~~~~~~~~

A context is idle when it is not in host-sample mode and its zone is disabled
or no scan is running, or when it is in host-sample mode and has taken no
sample since its last reset. A model commit is taken by every idle context
without waiting for a block end, with a full reset (an idle host-sample context
at once, an idle frame-path context between the open frame and the next, as
given below), and by every running context at its next block end, after its
solve. A running context whose order, taps, ``HOST_SAMPLE`` or ``EXT_SOURCE``
bit changed takes a full reset there, and any other running context a block
reset with the new sigma0, block length, forgetting and pivot floor.
``COMMIT.MODEL`` reads 1 until every context has taken the group.

The next block end of a running context is counted in frames, not in the time
at which the sample reaches the model. A frame-path context takes the group at
the first block end whose last sample belongs to a frame that was open when the
commit took effect, or to a later frame. A block that ends with a sample of an
earlier frame, which can still be on its way through the frame path, ends with
the old group. A host-sample context takes the group at the first block end
whose last sample was taken after the commit took effect.

Idleness is judged with the zone enables of the frame that is open when the
commit takes effect. A frame-path context that is idle then takes the group
after its samples of every earlier frame and before any sample of a later
frame, so its reset falls between the same two frames as the commit. Frames
closed before the commit also keep the old ``HOST_SAMPLE`` bit, so a context
that leaves host-sample mode takes frame-path samples only from the open frame
on.

A frame-path context that is running when the commit takes effect and turns
idle before its block end takes the group there, with a full reset after its
samples of the earlier frames. It turns idle at the first frame, from the open
one on, in which its zone is disabled, or at the end of the scan.

Scheduling bound
~~~~~~~~~~~~~~~~

The array works on a context in jobs: one per update level, one per row load,
solve level and place of a solve, and one per reset row (see Jobs in the
architecture description). The bound below holds with model window reads and
model commits arriving at any cycle. Its parameters are the number of contexts
C, the largest order in use n_max, the issue-to-retire latency of a job L (32
cycles) and the time T_take within which ``fw_pred`` takes the solve pair at
the head of the pair FIFO (40 cycles). ``fw_pred`` holds one divider request
at a time and takes the next pair when that request goes to the divider. The
request waits for a solve credit, which comes back 39 cycles after the divider
took the request that held it, and for at most one more cycle while a center
of distribution request goes first. The pair at the head is therefore taken
within T_take cycles of reaching it, however the divider is loaded.

Every job retires within J cycles of becoming ready. A place job, which sends a
solve pair to ``fw_pred``, needs one of the four pair slots and can in
addition wait up to W cycles for it.

::

   J = (C + 2) (ceil(n_max / 2) + 2) + L + 2
   W = C (J + T_take)

At most C + 1 jobs of other contexts issue before a job. Each holds the issue
for at most ceil(n_max / 2) + 1 cycles, and one more when a model window read
stops new jobs until the running one has issued its last operation, so reads
account for C + 2 cycles of J.

A place takes a free slot in the cycle it becomes ready. When no slot is free
it joins a queue of waiting places, and every slot that frees goes to the place
at the head of that queue, so a later place never takes a slot ahead of a
waiting one. At most C - 1 places wait ahead of a place. While a place waits
every slot is held, and one of them frees within J + T_take cycles. A held
slot is either a pair in the FIFO, whose head is taken within T_take cycles, or
a place that already has its slot and issues within its job bound.

A context of order n runs K(n) = n + n(n + 1)/2 + 2n jobs for a sample that ends
its block, n of them places, and n jobs for any other sample. The next job of a
context becomes ready in the cycle after the previous one retires. The
update, solve and reset of a sample therefore finish within

::

   B(n, C) = K(n) (J + 1) + n W + T_theta
   T_theta = 200 + (C - 1) T_hold
   T_hold  = n_max (C + 2) (ceil(n_max / 2) + 2) + 5

cycles of the sample reaching the array. T_theta is the wait for theta after
the last place: theta comes back from ``fw_pred`` within 200 cycles, and its
take can wait for the block reset of each other context ahead of it, which
holds the theta register for at most T_hold cycles. A model commit taken at the
block end can give the reset a new order, and n is then the larger of the order
before and after the commit. A full reset that a model commit starts in an idle
context is n reset row jobs and takes at most n (J + 1) cycles.

.. list-table::
   :header-rows: 1

   * - Sizes
     - C
     - n_max
     - L
     - J
     - W
     - T_theta
     - B(n_max, C)
   * - proof, two contexts
     - 2
     - 2
     - 2
     - 16
     - 112
     - 229
     - 606
   * - proof, three contexts
     - 3
     - 3
     - 2
     - 24
     - 192
     - 330
     - 1,281
   * - clinical
     - 4
     - 8
     - 32
     - 70
     - 440
     - 1,079
     - 8,859
   * - total-body
     - 16
     - 8
     - 32
     - 142
     - 2,912
     - 13,235
     - 45,111

The proof sizes are those of ``make formal``, where the pipelines are a 2-cycle
delay and T_take is 40 cycles as in the unit.

At 16 contexts J and W are below the marker latency of `Tagger`_, but T_theta
and B are not. Both are worst cases for any traffic,
host-sample contexts that keep the array busy included. T_theta charges each
reset row of the 15 contexts ahead in the theta queue with a full round of the
longest jobs of the others, because ``fw_qrarr`` holds the theta of one block
reset at a time. B charges each of the 60 jobs of a block end with such a round
and each of its 8 places with the longest slot wait, although all contexts
share the same rounds when they end their blocks together. A tighter T_theta
needs the theta of every context to be held at once, or the reset rows of the
holder to go ahead of other jobs, which lengthens J for every job. The marker
latency at 16 zones is therefore checked by measurement (``test_latency_order8``
of the top-level gating tests, and the host load tests for host-sample contexts
kept in block ends) and does not follow from B.

Model read-back
~~~~~~~~~~~~~~~

The window at 0x4000 to 0x5FFF reads the state of context c at
0x4000 + 0x200 c. In the clinical variant contexts 4 to 15 read undefined data
with OKAY. Writes to the window give SLVERR. A read returns its data within 64
cycles of its address handshake, and it sees each element either before or
after any single update of that element.

.. list-table::
   :header-rows: 1

   * - Offset
     - Data
   * - 0x000 + 8e
     - Element e of [R | b], bits [31:0].
   * - 0x004 + 8e
     - Element e of [R | b], bits [39:32] sign-extended to 32 bits.
   * - 0x180 + 4i
     - theta_i, i = 0 to 7 (``THETA0`` layout).
   * - 0x1A0
     - [10:0] samples taken in the current block (``BLOCK_LEN`` during the
       solve), [16] idle as defined under `Model group`_.

Element e numbers [R | b] row by row for the largest order 8 with zero-based
indices. Row i (0 to 7) starts at e = 9i - i(i-1)/2 and holds R_ii to R_i7
followed by b_i. Elements of rows or columns at or above the order are not
defined. Offsets 0x160 to 0x17F and above 0x1A0 read 0.

Prediction
----------

After the samples of frame k have been taken, and after the solve and reset of
any context whose block ended with frame k, every enabled zone's context
predicts H = 1 + D samples ahead, with D = ``GATE_CTRL.DELAY`` of frame k. The
prediction uses the context's theta at that point, which is the new theta when
a solve replaced it. Step h (1 to H) forms

::

   yhat(k+h) = sat24( (sum over i < n of theta_i * phi_i(k+h) + 2^23) >>> 24 )

The sum of the n products (signed 32-bit times signed 25-bit) is exact. The
regressor phi_i(k+h) follows the tap rule of `Regressor`_ for the sample index
t = k + h - L_i, with these exceptions for samples that do not exist yet:

.. list-table::
   :header-rows: 1

   * - Tap source
     - t <= k
     - t > k
   * - y
     - y(t) from the context's history
     - yhat(t), the result of step t - k of this prediction
   * - u
     - u(t) from the context's history
     - u(k), the newest u, held

The tap's sign applies in every case, so a negated y tap past the newest
sample uses -yhat(t) (25-bit, no saturation). A tap whose lag is 0 (the reset
value of ``TAP[i]``, outside the range of `Regressor`_) contributes 0 to every
step. The history holds the samples that the context has taken, so a sample
older than the context's last full reset reads as 0, as in `Regressor`_. The
zone prediction is yhat_z = yhat(k+H). A zone whose context has taken no sample
since its last full reset, or has taken no sample of frame k, predicts yhat_z =
0 at every step. The second case arises in a new scan before the zone's first
valid cod (see `Samples`_), when the newest sample in the history belongs to an
earlier scan. It also arises for a host-sample context in every frame of
which it has taken no host sample (see `Samples`_). Note that a host that
pushes more slowly than the frames close therefore gets yhat_z = 0 in the
frames between its samples.

A host-sample context predicts frame k with its latest host sample that counts
for frame k as sample k, and with the theta that it has when frame k is handed
to the prediction. Whether it has taken a sample since its last full reset is
judged at the same point. When its latest host sample of frame k is older than
its last full reset, every sample of the prediction reads as 0, so yhat_z = 0
even if a host sample of a later frame has been taken since. The hand-over waits for the solve of every block that
ends with a host sample of frame k. Host samples of later frames go on being
taken and are not waited for, and the theta includes the solve of a block that
one of them ended if that solve has finished by the hand-over.

The predicted combined signal and amplitude follow `Polarity and combination`_
with yhat_z in place of y_z and the polarity vector P(k), weights and zone
enables of frame k:

::

   Chat = sat24( (sum over enabled zones of WEIGHT[z] * s(yhat_z)) >>> 14 )
   Ahat = sat16( Chat >>> 4 )
   s(y) = P(k)[z] ? sat24(-y) : y

A frame with no zone enabled has Chat = Ahat = 0. The prediction of frame k is
formed for every closed frame, low-count or not, and whether or not
``GATE_CTRL.PRED_EN`` is set. It goes into the trace record of frame k and,
with ``PRED_EN``, into the inline gate (see `Inline gate`_).

Residual
~~~~~~~~

After frame k-1 the block also forms the one-step combined prediction Chat1,
exactly like Chat but with yhat(k) of step 1 in place of yhat_z, and with the
configuration and polarity vector of frame k-1. The residual of frame k compares the measured
combined signal with it:

::

   resid(k) = C(k) - Chat1                        25-bit signed, exact

The residual is 0 for the first closed frame of a scan (see `Scans and
frames`_), which has no Chat1. The frame is irregular when
``GATE_CTRL.PRED_EN`` is set, ``RESID_LIMIT`` is not 0 and abs(resid(k)) >
``RESID_LIMIT`` (unsigned 32-bit compare). The irregular flag is reject flag 1
of the frame.

Breathing rate
--------------

The rate estimate follows upward crossings of the combined signal C of each
closed frame with the hysteresis h = ``RATE_CTRL.HYST`` (unsigned 16-bit) and
the smoothing shift m = ``RATE_CTRL.SMOOTH`` of that frame. The detector keeps
an armed bit, a frame count I (unsigned, saturating at 4,095) and the smoothed
period P (unsigned 16-bit, 4 fraction bits, in frames). Every closed frame k
runs the steps below in order, with C as signed 24-bit and h as a non-negative
value:

::

   I = min(I + 1, 4095)
   if armed and C >= h:                             a firing
       if no firing yet in this scan:   (no period)
       elif exactly one firing yet:     P = I << 4
       else:                            P = P + ( ((I << 4) - P) >>> m )
       I = 0;  armed = 0
   elif C <= -h:
       armed = 1

A low-count frame runs the first step only, so it counts in the interval but
never arms, fires or disarms. The difference in the smoothing step is
signed 17-bit and the shift is arithmetic, so P stays between its old value
and I << 4. At every scan start the detector is disarmed, I is 0, there is no
period and the rate bin is 0.

The rate bin is the number of edges i < 15 with ``RATE_EDGE[i]`` != 0 and P >=
``RATE_EDGE[i]`` (unsigned 16-bit compare), and 0 while there is no period. The
bin found after frame k, with the edges of frame k, selects the coefficient set
that conditions frame k+1, and holds for every later frame until it changes.
Frame 0 of a scan uses bin 0. The trace record of frame k carries P (0 while
there is no period) and the bin found after frame k.

Padding delay
~~~~~~~~~~~~~

Coefficient word 20 of rate bin r holds the padding delay P_r in bits [2:0] (0
to 7 frames). The other bits of the word are ignored. Each enabled zone keeps
its last seven biquad outputs, and its signal is the output of P_r frames
earlier, where r is the bin that conditions frame k:

::

   y_z(k) = w_z(k - P_r)        w_z: biquad output, before polarity

A zone's delay line is cleared at its first valid cod (see `Hold`_), so every
w_z from before the zone's first valid cod of the scan, or before it was last
enabled, reads as 0. The line moves once per closed frame in which the zone is
enabled, whatever the rate bin. The host programs each set so that its filter
delay plus P_r equals ``GATE_CTRL.DELAY``, so the marker stamp and the
prediction horizon stay correct across a change of rate bin.

Histogram gating
----------------

``GATE_CTRL.MODE`` 1 (equal count) and 2 (quiescent) derive the thresholds of
every frame from a count-weighted histogram of the amplitudes of recent frames.
Everything after the thresholds (the gate rule, hysteresis, rejection and the
marker) is as in mode 0. The histogram has 256 bins of 2^S amplitude units
from ``AMP_MIN``, with S = ``HIST_SHIFT``:

::

   bin(A) = (A - AMP_MIN) >> S        for A >= AMP_MIN, exact

Learning window
~~~~~~~~~~~~~~~

The learning window holds the last W admitted frames, each with its bin and
its weight, where

::

   W = min(max(WINDOW_LEN, 1), 1024)

The weight of a frame is its net count over the enabled zones, clamped to
0 .. 2^48 - 1. In modes 1 and 2 a frame is admitted when none of the
low-count, irregular and out-of-range flags is set and the frame is not in the
lock phase of `Automatic polarity`_. Admitting a frame to a
window that holds W frames removes the oldest entry. The window total T is the
sum of the weights in the window. The histogram sums and T are 58 bits wide,
so they never wrap.

Frames of mode 0 leave the window as it is, so a return to mode 1 or 2
continues with what was learned before. The window is emptied in the cases
below, in every mode. Emptying happens before the frame's admission, so that
frame can be the first entry of the new window.

- at reset and at every scan start
- at the frame that changes the learned state (see `Changes that invalidate
  learned state`_)
- at the stamped frame of a frame commit with ``POL_CTRL.REARM`` set
- at the first frame of a frame group in which ``WINDOW_LEN``, ``AMP_MIN`` or
  ``HIST_SHIFT`` differs from the previous group

The learning flag of a frame in modes 1 and 2 is set when the window, after
the frame's admission, holds fewer than W frames.

Thresholds
~~~~~~~~~~

Thresholds are found after the frame's admission. With c(p) the total weight
of bins 0 to p-1 (c(0) = 0), the cut of a target t is the largest p <= 255
with c(p) <= t. The threshold of a cut p is AMP_MIN + (p << S), computed
exactly (it fits in 24 bits signed). An empty window, or one whose weights are
all 0, gives the cut 255 for every target.

.. list-table::
   :header-rows: 1

   * - Mode
     - Thresholds
   * - 1, equal count
     - For i = 1 to G-1, the threshold of the cut of (T * Q[G][i]) >> 16
       takes the place of ``THRESHOLD[i-1]``, with
       Q[G][i] = floor(i * 2^16 / G). The product is exact.
   * - 2, quiescent
     - G = 2 whatever ``GATE_CTRL.COUNT`` holds. The threshold of the cut of
       (T * ``QUIESCENT``) >> 16 takes the place of ``THRESHOLD[0]``, so gate
       0 lies below it and gate 1 at or above it. ``QUIESCENT`` is unsigned
       16-bit.

``THRESHOLD`` registers are not used in modes 1 and 2. A frame whose flags
are set still gets thresholds and a retrospective gate, which its marker
carries when rejection is disabled.

Motion trace
------------

While ``CTRL.TRACE_ENABLE`` is set, every closed frame whose marker is
produced yields one record. A record is written to a ring buffer in host memory
as one AXI4 INCR burst of 64-bit beats, and its layout is given below.

.. list-table:: Trace bursts
   :header-rows: 1

   * - Quantity
     - Clinical
     - Total-body
   * - Record length
     - 16 words (``AWLEN`` 15)
     - 100 words (``AWLEN`` 99)
   * - Slot size RS
     - 128 bytes
     - 1,024 bytes
   * - Burst attributes
     - ``AWSIZE`` 3, ``AWBURST`` INCR, ``AWCACHE`` 0, ``AWPROT`` 0, ``WSTRB``
       all ones
     - same

The ring holds ``TRACE_SLOTS`` slots. Slot s starts at byte address
{``TRACE_BASE``\ [63:12], 12'b0} + s RS, so bits [11:0] of the base are
ignored, and no burst crosses a 4 KB boundary. The write master has no ID
signals, so responses return in issue order.

Ring pointers
~~~~~~~~~~~~~

The host owns ``TRACE_TAIL``, the slot it will read next, and the block owns
``TRACE_HEAD``, the slot after the last record published. The ring is empty
when head equals tail and holds at most ``TRACE_SLOTS`` - 1 records, so a ring
of fewer than 2 slots takes no record. The host must keep ``TRACE_TAIL`` below
``TRACE_SLOTS`` and may only advance it towards the head. A write of
``TRACE_SLOTS`` sets the head and the issue pointer to 0. ``TRACE_BASE_LO``,
``TRACE_BASE_HI`` and ``TRACE_SLOTS`` are refused with SLVERR while
``CTRL.TRACE_ENABLE`` is set.

Besides the head, the block keeps an issue pointer, the slot of its next burst.
It runs ahead of the head by the records whose bursts have been issued and not
yet published. Slot arithmetic wraps at ``TRACE_SLOTS``:
next(s) = 0 when s + 1 = ``TRACE_SLOTS``, and s + 1 otherwise.

Issue
~~~~~

Records are issued in frame order. In every cycle the record next in line is
handled by the first rule that applies:

#. While ``CTRL.TRACE_ENABLE`` is clear it is discarded. It is not counted.
#. While an error is being drained it waits.
#. When ``TRACE_SLOTS`` < 2 or next(issue) = ``TRACE_TAIL``, the ring is full.
   The record is dropped whole and counted in ``CNT_TRACE_OVF``.
#. When fewer than four bursts are outstanding, it is issued into the slot of
   the issue pointer, which moves to next(issue). Otherwise it waits.

A burst is outstanding from the cycle in which its address is first presented
until its write response is taken, so at most four addresses have been
presented without a response. ``BREADY`` is high outside reset. Data beats of a burst follow its
address in the order of the addresses, and may be presented before the address
is accepted.

Records are formed before they are issued. The block holds at most 8 records
that have been formed and whose last data beat has not yet left its buffer. A
record formed while 8 are held is dropped whole and counted in
``CNT_TRACE_OVF``. The frame limit of `Input hold`_ leaves room to stage the
zone results of every frame in process, so no other record is dropped for want
of buffer space. Every record that is dropped for a full ring or a full buffer
also sets ``IRQ_STATUS.TRACE_OVERFLOW``. No record is ever
written in part, and the frame path never waits for the write master.

Write responses
~~~~~~~~~~~~~~~

Responses are taken in issue order. An OKAY response publishes its record, and
``TRACE_HEAD`` moves to the next slot in the cycle after the response
handshake, provided no error is being drained.

Any other response (SLVERR, DECERR or EXOKAY) starts an error drain:

#. ``IRQ_STATUS.TRACE_ERROR`` is set. It is set again by every later response
   that is not OKAY.
#. No new burst is issued. An address already presented stays valid until it
   is accepted, and its burst completes. The drain starts in the cycle of the
   error response handshake, so a record next in line in that cycle waits and
   no address is first presented after it until the drain ends. An address
   first presented in the cycle of the handshake was issued before the drain,
   and its record is dropped with the rest.
#. Every response up to the last outstanding one is taken. The failed record
   and every record issued after it are counted in ``CNT_TRACE_DROP``, one per
   response, whatever their responses are, and the head does not move.
#. When no burst is outstanding, the issue pointer returns to the head, which
   is the failed slot. Issue resumes with the next record in line, which is
   written into the failed slot. Dropped records are not written again.

The head therefore advances only over a contiguous run of records with OKAY
responses, and a slot that the host has not released is never written.

Enable, slots write and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Whether a frame yields a record depends on ``CTRL.TRACE_ENABLE`` when the frame
path hands its marker to the tagger. A frame whose marker beat is first
presented on ``m_axis`` before a change of the enable takes effect follows the
old value. A frame whose marker beat is first presented more than 16 cycles
after the change, with ``i_m_axis_tready`` high during those cycles, follows
the new value. Other frames may follow either. Clearing the enable discards the
records that have not been issued. Bursts already issued complete, and their
responses publish or drop records as described above.

Responses to bursts that were outstanding at a write of ``TRACE_SLOTS`` are
taken and ignored. They neither move the head nor count, and each counts
towards the four outstanding bursts until it arrives.

Reset abandons every burst in progress, including its remaining data beats, and
discards every record held. ``AWVALID``, ``WVALID`` and ``BREADY`` are low while
``i_rst_n`` is low and in the cycle that ends with the first clock edge at which
it is sampled high. After reset no burst is outstanding, and a response that
arrives while none is outstanding is taken and ignored.

Accounting
~~~~~~~~~~

Every frame that yields a record is, exactly once, published, counted in
``CNT_TRACE_OVF``, counted in ``CNT_TRACE_DROP``, discarded by a clear of
``CTRL.TRACE_ENABLE``, or lost to a reset. Which records overflow or are discarded depends on
timing, but the published records always appear in frame order.

Record layout
~~~~~~~~~~~~~

The record is the header followed by the zone words of zones 0 to ZONES-1.
Word w of a record is written at byte offset 8w of its slot. Signed fields are
written in two's complement within their bits, and unused bits are 0.

.. list-table:: Trace record header
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0], [31:16], [35:32], [39:36], [43:40], [47:44], [63:48]
     - frame number k, marker stamp, retro_gate, inline_gate, reject flags,
       rate bin, period P
   * - 1
     - [47:0], [63:48]
     - extended time of the closing tag, amplitude A
   * - 2
     - [23:0], [47:24], [63:48]
     - combined signal C, predicted combined signal Chat, predicted amplitude
       Ahat
   * - 3
     - [24:0], [32+ZONES-1:32], [63:48]
     - residual, below-threshold flag of zone z in bit 32 + z, ``ZONE_ENABLE``
       of the frame

The fields of word 0 to 3 are those of the frame's marker (`Marker contents`_),
its prediction (`Prediction`_), its rate estimate (`Breathing rate`_) and the
configuration active for frame k. Zone z occupies words 4 + 3z to 6 + 3z
(clinical) or 4 + 6z to 9 + 6z (total-body).

.. list-table:: Trace record zone words
   :header-rows: 1

   * - Word
     - Clinical
     - Total-body
   * - 0
     - [47:0] sum_w
     - [47:0] sum_w
   * - 1
     - [47:0] sum_z
     - [47:0] sum_z
   * - 2
     - [31:0] cod, [32] polarity, [33] disagreement
     - [47:0] sum_x
   * - 3
     -
     - [47:0] sum_y
   * - 4
     -
     - [31:0] cod, [63:32] cod_x
   * - 5
     -
     - [31:0] cod_y, [32] polarity, [33] disagreement

The sums are the frame's 48-bit zone sums (`Geometry and accumulation`_) and
the centers are those of `Center of distribution`_. Every zone is written,
enabled or not. A below-threshold zone carries its sums and centers of 0.

The polarity bit of zone z is P(k)[z], the bit of the polarity vector with
which frame k was combined, and the disagreement bit is set when the zone
raised a disagreement in frame k (`Automatic polarity`_). Both are 0 in the
clinical variant. ``CONFIG.REC_VERSION`` gives the layout, 1 for records that
carry the two bits and 0 for records in which they are always 0.

Registers
---------

Registers are 32 bits wide at 16-bit byte addresses. Bits outside the listed
fields read as 0 and ignore writes. Signed fields are read back as written,
without sign extension.

Access
~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Behaviour
   * - RO
     - Read only. A write gives SLVERR.
   * - RW
     - Read and write.
   * - W1C
     - A 1 clears the bit, a 0 leaves it.
   * - W1S
     - A 1 requests an action. A read returns the pending state.
   * - CNT
     - 32-bit counter that wraps. Any write clears it, whatever the data.
   * - SH
     - Shadow of a configuration group. A read returns the shadow. The logic
       uses the active copy, loaded by a commit.
   * - WO
     - Table window. A read gives SLVERR.

One write and one read can be in progress at the same time. Each channel handles
one transaction at a time. A write needs its address and data handshakes, in
either order or in the same cycle.

A write takes effect in the cycle in which its ``BVALID`` is first asserted,
which is three cycles after the later of its two handshakes. A beat accepted on
``s_axis`` in that cycle or later sees the new value. A read returns the value
that the register holds two cycles after its address handshake, and ``RVALID``
rises in the cycle after that. A read accepted in the same cycle as a write to
the same register therefore returns the old value, and a read accepted one cycle
or more after the write returns the new value. These rules hold for every
register, including commits, counter clears and W1C writes.

Counter increments and interrupt status bits reach the register as the table
under `Ordering and concurrency`_ gives, counted from the cycle in which the
beat that causes them is accepted on ``s_axis`` (for the per-gate counters,
``CNT_MARKERS`` and ``FRAME_DONE``, on ``m_axis``). A counter clear or W1C write
removes every occurrence caused by a beat accepted more than four cycles before
its ``BVALID`` cycle and keeps every occurrence caused by a beat accepted in or
after that cycle. Occurrences from beats in between can fall on either side.
``CNT_ABORT`` counts within four cycles of the ``BVALID`` cycle of the disable.
The frame-path counters ``CNT_LOW_ZONE``, ``CNT_REJECT``, ``CNT_POL_FLIP`` and
``CNT_POL_DISAGREE`` count while the frame is processed, no later than 4,096
cycles after its closing tag is accepted, counting, as for the marker latency,
only cycles in which ``i_m_axis_tready`` is high. ``POL_EFFECTIVE``,
``POL_DISAGREE`` and ``IRQ_STATUS.POLARITY`` change within the same time.

``TIME_LO``, ``TIME_HI``, ``FRAME`` and ``STATUS.SCANNING`` reflect an accepted
beat within three cycles, and ``INLINE_GATE`` reflects a marker or the first beat
of a scan within one cycle of the tagger taking it, which is up to two output
beats before it is accepted on ``m_axis``.

Address bits [1:0] are ignored, so every access addresses a whole 32-bit
register. An address outside the map below is unmapped.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 16 42

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x46574447
     - Block identifier.
   * - 0x004
     - ``CONFIG``
     - RO
     - see fields
     - Variant sizes.
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Enable.
   * - 0x00C
     - ``COMMIT``
     - W1S
     - 0
     - Commit request and pending bits.
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - Block status.
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt status.
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable, bits as ``IRQ_STATUS``.
   * - 0x01C
     - ``TIME_LO``
     - RO
     - 0
     - Extended time of the last tag, bits [31:0].
   * - 0x020
     - ``TIME_HI``
     - RO
     - 0
     - [15:0] extended time bits [47:32].
   * - 0x024
     - ``FRAME``
     - RO
     - 0
     - [15:0] number of the open frame.
   * - 0x028
     - ``RING_COUNT``
     - RW
     - RINGS
     - [10:0] rings in range, at most RINGS.
   * - 0x02C
     - ``XTAL_COUNT``
     - RW
     - 1024
     - [10:0] transaxial indices in range, at most 1024.
   * - 0x030
     - ``INLINE_GATE``
     - RO
     - 0
     - [3:0] inline gate held by the tagger, as set by the last marker or
       first beat of a scan that it has taken.
   * - 0x034
     - ``POL_EFFECTIVE``
     - RO
     - 0
     - [15:0] polarity vector after the last conditioned frame. Total-body
       only.
   * - 0x038
     - ``POL_DISAGREE``
     - W1C
     - 0
     - [15:0] one bit per zone, a disagreement of automatic polarity.
       Total-body only.
   * - 0x040
     - ``CNT_KEEP``
     - CNT
     - 0
     - Lanes with partial ``tkeep``.
   * - 0x044
     - ``CNT_TYPE``
     - CNT
     - 0
     - Reserved-type words.
   * - 0x048
     - ``CNT_RANGE``
     - CNT
     - 0
     - Range-malformed events.
   * - 0x04C
     - ``CNT_GAP``
     - CNT
     - 0
     - Time-tag gaps.
   * - 0x050
     - ``CNT_STALL``
     - CNT
     - 0
     - Cycles with ``i_s_axis_tvalid`` high in which a beat waits behind a
       closing beat for a bank, for the frame limit or for the drain rule
       (`Input hold`_).
   * - 0x054
     - ``CNT_FRAMES``
     - CNT
     - 0
     - Closed frames.
   * - 0x058
     - ``CNT_MARKERS``
     - CNT
     - 0
     - Inserted markers.
   * - 0x05C
     - ``CNT_LOW_ZONE``
     - CNT
     - 0
     - Enabled zones below threshold.
   * - 0x060
     - ``CNT_REJECT``
     - CNT
     - 0
     - Frames with any reject flag.
   * - 0x064
     - ``CNT_PIVOT``
     - CNT
     - 0
     - Solve pivots below the floor.
   * - 0x068
     - ``CNT_TRACE_OVF``
     - CNT
     - 0
     - Trace records lost to overflow.
   * - 0x06C
     - ``CNT_TRACE_DROP``
     - CNT
     - 0
     - Trace records dropped after a write error.
   * - 0x070
     - ``CNT_ABORT``
     - CNT
     - 0
     - Frames abandoned by a disable.
   * - 0x074
     - ``CNT_POL_FLIP``
     - CNT
     - 0
     - Flips of automatic polarity. Total-body only.
   * - 0x078
     - ``CNT_POL_DISAGREE``
     - CNT
     - 0
     - Disagreements of automatic polarity. Total-body only.
   * - 0x080 + 4g
     - ``GATE_EVENTS[g]``
     - CNT
     - 0
     - g = 0 to 15. Events tagged with gate g.
   * - 0x0C0 + 4g
     - ``GATE_DWELL[g]``
     - CNT
     - 0
     - g = 0 to 15. Time tags passed with inline gate g.
   * - 0x100
     - ``FRAME_LEN``
     - SH frame
     - 1
     - [15:0] frame length in time tags. 0 is refused.
   * - 0x104
     - ``AXIAL_LO``
     - SH frame
     - 0
     - [16:0] lower edge of the axial window.
   * - 0x108
     - ``AXIAL_HI``
     - SH frame
     - 0
     - [16:0] upper edge of the axial window.
   * - 0x10C
     - ``ZONE_ENABLE``
     - SH frame
     - 0
     - [ZONES-1:0] one bit per zone.
   * - 0x110
     - ``MIN_COUNT``
     - SH frame
     - 0
     - [31:0] minimum net count per zone, unsigned.
   * - 0x114
     - ``BASELINE``
     - SH frame
     - 0
     - [3:0] baseline shift k.
   * - 0x118
     - ``SECTIONS``
     - SH frame
     - 0
     - [2:0] biquad sections, 0 to 4. Larger values are refused.
   * - 0x11C
     - ``POLARITY``
     - SH frame
     - 0
     - [ZONES-1:0] 1 inverts the zone signal.
   * - 0x120
     - ``GATE_CTRL``
     - SH frame
     - 0x00000002
     - Gate count, reject, mode and delay. See fields.
   * - 0x124
     - ``HYSTERESIS``
     - SH frame
     - 0
     - [15:0] inline gate hysteresis, unsigned.
   * - 0x128
     - ``AMP_MIN``
     - SH frame
     - 0x8000
     - [15:0] lowest accepted amplitude, signed.
   * - 0x12C
     - ``AMP_MAX``
     - SH frame
     - 0x7FFF
     - [15:0] highest accepted amplitude, signed.
   * - 0x130
     - ``WINDOW_LEN``
     - SH frame
     - 0
     - [10:0] learning window in frames.
   * - 0x134
     - ``QUIESCENT``
     - SH frame
     - 0
     - [15:0] quiescent gate count fraction, unsigned.
   * - 0x138
     - ``RESID_LIMIT``
     - SH frame
     - 0
     - [31:0] residual limit, unsigned.
   * - 0x13C
     - ``RATE_CTRL``
     - SH frame
     - 0
     - [15:0] HYST rate hysteresis, unsigned. [19:16] SMOOTH period smoothing shift.
   * - 0x140 + 4i
     - ``THRESHOLD[i]``
     - SH frame
     - 0
     - i = 0 to 14. [15:0] gate threshold, signed.
   * - 0x180 + 4z
     - ``WEIGHT[z]``
     - SH frame
     - 0
     - z = 0 to 15. [15:0] zone weight, signed, 14 fraction bits.
   * - 0x1C0
     - ``HIST_SHIFT``
     - SH frame
     - 0
     - [3:0] amplitude bin shift of histogram gating.
   * - 0x1C4
     - ``TOF_CTRL``
     - SH frame
     - 0
     - [15:0] BIN_WIDTH, TOF bin width in coordinate units, unsigned, 4
       fraction bits. [31:16] are stored and have no effect. In the
       clinical variant the register is stored and read back as written and
       has no effect.
   * - 0x1C8
     - ``POL_CTRL``
     - SH frame
     - 0
     - Automatic polarity zones, re-arm, reference sign and K. See fields.
       Total-body only.
   * - 0x1CC
     - ``POL_LOCK``
     - SH frame
     - 0
     - Lock length, HOLD and RHO2. See fields. Total-body only.
   * - 0x1D0
     - ``POL_FLOOR``
     - SH frame
     - 0
     - [31:0] variance floor of automatic polarity, unsigned. Total-body
       only.
   * - 0x200 + 8z
     - ``ZONE_LO[z]``
     - SH frame
     - 0
     - z = 0 to 15. [16:0] lower edge of zone z.
   * - 0x204 + 8z
     - ``ZONE_HI[z]``
     - SH frame
     - 0
     - z = 0 to 15. [16:0] upper edge of zone z.
   * - 0x280 + 4i
     - ``RATE_EDGE[i]``
     - SH frame
     - 0
     - i = 0 to 14. [15:0] rate bin edge, see `Breathing rate`_.
   * - 0x300
     - ``ORDER``
     - SH model
     - 4
     - [3:0] model order, 1 to 8.
   * - 0x304
     - ``BLOCK_LEN``
     - SH model
     - 16
     - [10:0] samples per block, 4 to 1024.
   * - 0x308
     - ``FORGET``
     - SH model
     - 0
     - [15:0] forgetting factor, [16] forgetting enable.
   * - 0x30C
     - ``SIGMA0``
     - SH model
     - 0x0100
     - [23:0] sigma0, unsigned with 8 fraction bits.
   * - 0x310
     - ``PIVOT_FLOOR``
     - SH model
     - 0
     - [31:0] smallest accepted solve pivot.
   * - 0x314
     - ``HOST_SAMPLE``
     - SH model
     - 0
     - [15:0] one bit per context. 1 takes y and u from the host sample port.
   * - 0x318
     - ``EXT_SOURCE``
     - SH model
     - 0
     - [15:0] one bit per context. Selects the external input u.
   * - 0x320 + 4i
     - ``TAP[i]``
     - SH model
     - 0
     - i = 0 to 7. Regressor tap. See fields.
   * - 0x340 + 4i
     - ``THETA0[i]``
     - SH model
     - 0
     - i = 0 to 7. [31:0] initial parameter i.
   * - 0x380
     - ``HOST_Y``
     - RW
     - 0
     - [23:0] host sample y, signed.
   * - 0x384
     - ``HOST_U``
     - RW
     - 0
     - [23:0] host sample u and external input u, signed.
   * - 0x388
     - ``HOST_PUSH``
     - RW
     - 0
     - [3:0] context. [31] PUSH, reads 1 while a push is pending.
   * - 0x38C
     - ``PIVOT_FLAGS``
     - W1C
     - 0
     - [15:0] one bit per context, a solve pivot below the floor.
   * - 0x500
     - ``TRACE_BASE_LO``
     - RW
     - 0
     - [31:0] ring buffer base address, low half.
   * - 0x504
     - ``TRACE_BASE_HI``
     - RW
     - 0
     - [31:0] ring buffer base address, high half.
   * - 0x508
     - ``TRACE_SLOTS``
     - RW
     - 0
     - [15:0] ring buffer size in records.
   * - 0x50C
     - ``TRACE_HEAD``
     - RO
     - 0
     - [15:0] head pointer, written by the block.
   * - 0x510
     - ``TRACE_TAIL``
     - RW
     - 0
     - [15:0] tail pointer, written by the host.
   * - 0x1000
     - coefficient window
     - WO
     - undefined
     - 0x1000 to 0x17FF. Coefficient table shadow bank.
   * - 0x2000
     - ring window
     - WO
     - undefined
     - 0x2000 to 0x2FFF. Ring coordinate table.
   * - 0x3000
     - transaxial window
     - WO
     - undefined
     - 0x3000 to 0x3FFF. Transaxial coordinate table, total-body only.
   * - 0x4000
     - ``model window``
     - RO
     - undefined
     - 0x4000 to 0x5FFF. Model read-back, see `Model read-back`_.

Registers marked total-body only keep their address and access type in the
clinical variant, where their fields read as 0 and writes change nothing. The
same holds for bit 8 of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

Zone-indexed registers (``WEIGHT``, ``ZONE_LO``, ``ZONE_HI``) exist for 16
zones in both variants. Entries at or above ZONES read back what was written and
have no effect. The model group registers are used as described under
`Breathing model`_, which also gives the formats of ``FORGET``,
``PIVOT_FLOOR`` and ``THETA0`` (see `Number formats`_).

Register fields
~~~~~~~~~~~~~~~

.. list-table:: ``CONFIG``
   :header-rows: 1

   * - Bits
     - Field
     - Clinical
     - Total-body
   * - [3:0]
     - variant
     - 0
     - 1
   * - [7:4]
     - LANES
     - 1
     - 2
   * - [15:8]
     - ZONES
     - 4
     - 16
   * - [27:16]
     - RINGS
     - 256
     - 1024
   * - [31:28]
     - REC_VERSION, trace record layout (`Record layout`_)
     - 0
     - 1
   * - 
     - whole register
     - 0x01000410
     - 0x14001021

.. list-table:: ``CTRL``
   :header-rows: 1

   * - Bit
     - Field
     - Description
   * - 0
     - ENABLE
     - 1 enables gating and starts a scan at the next time tag.
   * - 1
     - TRACE_ENABLE
     - Trace writer enable, see `Motion trace`_.

.. list-table:: ``COMMIT``
   :header-rows: 1

   * - Bit
     - Field
     - Description
   * - 0
     - FRAME
     - Write 1 to commit the frame group. Reads 1 while pending.
   * - 1
     - MODEL
     - Write 1 to commit the model group. Reads 1 while pending.

A write of 1 to a bit that is already pending gives SLVERR and changes nothing,
including the other bit. A write of 0 to both bits has no effect and gives
OKAY.

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bit
     - Field
     - Description
   * - 0
     - ENABLED
     - ``CTRL.ENABLE`` in effect.
   * - 1
     - SCANNING
     - A scan is running.
   * - 2
     - FRAME_PENDING
     - Same as ``COMMIT.FRAME``.
   * - 3
     - MODEL_PENDING
     - Same as ``COMMIT.MODEL``.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1

   * - Bit
     - Field
     - Set when
   * - 0
     - FRAME_DONE
     - A gate marker beat is accepted on ``m_axis``.
   * - 1
     - MALFORMED
     - ``CNT_KEEP``, ``CNT_TYPE`` or ``CNT_RANGE`` increments.
   * - 2
     - TAG_GAP
     - ``CNT_GAP`` increments.
   * - 3
     - STALL
     - ``CNT_STALL`` increments.
   * - 4
     - COMMIT_DONE
     - A pending bit of ``COMMIT`` clears.
   * - 5
     - PIVOT
     - A solve pivot is below the floor, see `Solve`_.
   * - 6
     - TRACE_ERROR
     - A trace write response is not OKAY, see `Write responses`_.
   * - 7
     - TRACE_OVERFLOW
     - A trace record is dropped for a full ring or buffer, see `Issue`_.
   * - 8
     - POLARITY
     - A zone raises a disagreement of automatic polarity, see `Automatic
       polarity`_. Total-body only.

``o_irq`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``. A status bit is
set by its event whether or not it is enabled.

.. list-table:: ``GATE_CTRL``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [4:0]
     - COUNT
     - Gate count G, 2 to 16. Other values are refused.
   * - [8]
     - REJECT_EN
     - Enables the reject gate. Refused together with COUNT = 16.
   * - [9]
     - PRED_EN
     - Prediction enable. The inline gate follows Ahat and the irregular
       flag is formed (see `Inline gate`_ and `Residual`_).
   * - [13:12]
     - MODE
     - 0 fixed thresholds, 1 equal count, 2 quiescent (see `Histogram
       gating`_). 3 is refused.
   * - [18:16]
     - DELAY
     - Filter delay compensation D in frames, 0 to 7.

.. list-table:: ``POL_CTRL``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [15:0]
     - AUTO
     - One bit per zone, 1 lets the zone set its polarity.
   * - [16]
     - REARM
     - 1 re-arms at every frame commit (`Automatic polarity`_).
   * - [17]
     - REF_SIGN
     - 0 when the polarized axial signal rises with v_z, 1 when it falls.
   * - [23:20]
     - K
     - Averaging shift, 0 to 15. The averages span about 2^K frames.

.. list-table:: ``POL_LOCK``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [15:0]
     - LEN
     - Lock phase in frames, 0 for none.
   * - [23:16]
     - HOLD
     - Consecutive wrong frames for a flip, 1 to 255. 0 acts as 1.
   * - [31:24]
     - RHO2
     - Least squared correlation coefficient, unsigned, 8 fraction bits.

.. list-table:: ``TAP[i]``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [5:0]
     - LAG
     - Lag in frames, 1 to 32. Other values are refused.
   * - [8]
     - SRC_U
     - 1 takes the external input u, 0 the context's own signal y.
   * - [9]
     - NEGATE
     - 1 negates the tap.

Counters
~~~~~~~~

``GATE_EVENTS[g]`` counts well-formed events accepted while enabled that leave
tagged with gate g. ``GATE_DWELL[g]`` counts time tags accepted while enabled
that leave while the inline gate is g. Both count at the output, when the beat is
accepted on ``m_axis``. ``CNT_MARKERS`` counts gate marker beats accepted on
``m_axis``. The other counters are described with the function that increments
them.

Table windows
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Window
     - Address
     - Data
     - Writes accepted
   * - Coefficient
     - 0x1000 + 4 * (bin * 32 + word), bin 0 to 15, word 0 to 31
     - Word 5s + c (s 0 to 3, c 0 to 4 for b0, b1, b2, a1, a2): [17:0]
       signed coefficient with 16 fraction bits. Word 20: [2:0] padding delay
       in frames (see `Padding delay`_). Words 21 to 31: reserved.
     - Unless the frame group commit is pending. Words 21 to 31 are accepted
       and have no effect.
   * - Ring coordinate
     - 0x2000 + 4 * ring, ring < RINGS
     - [15:0] axial coordinate z, unsigned.
     - Only while disabled. Rings at or above RINGS are refused.
   * - Transaxial coordinate
     - 0x3000 + 4 * crystal, crystal 0 to 1023
     - [15:0] x, [31:16] y, both signed.
     - Total-body only, and only while disabled. Always refused in the
       clinical variant.

The unused upper bits of a table write are ignored. A ring or transaxial table
write takes effect like any register write. The coefficient window writes the shadow bank,
which the next frame commit makes active (see `Configuration groups`_).

SLVERR
~~~~~~

A refused access changes no state and returns SLVERR. Read data with SLVERR is 0.

.. list-table::
   :header-rows: 1

   * - Case
     - Access
   * - Unmapped address
     - read or write
   * - Register of type RO
     - write
   * - Table window (WO)
     - read
   * - ``WSTRB`` other than ``4'b1111``
     - write
   * - Shadow register of a group whose commit is pending
     - write
   * - Coefficient window while the frame group commit is pending
     - write
   * - Ring or transaxial window, ``RING_COUNT`` or ``XTAL_COUNT`` while
       ``CTRL.ENABLE`` is set
     - write
   * - Ring window entry at or above RINGS
     - write
   * - Transaxial window in the clinical variant
     - write
   * - ``FRAME_LEN`` = 0, ``SECTIONS`` > 4, ``GATE_CTRL.COUNT`` outside 2 to
       16, ``GATE_CTRL.MODE`` = 3, ``GATE_CTRL.REJECT_EN`` with COUNT = 16
     - write
   * - ``ORDER`` outside 1 to 8, ``BLOCK_LEN`` outside 4 to 1024, ``TAP[i]``
       lag outside 1 to 32
     - write
   * - ``RING_COUNT`` above RINGS, ``XTAL_COUNT`` above 1024
     - write
   * - 1 written to a ``COMMIT`` bit that is already pending
     - write

Configuration groups
--------------------

Registers that shape processing belong to one of two groups, each with a shadow
copy that the host writes and an active copy that the logic uses. The frame
group contains every register marked "SH frame" and the coefficient table. The
model group contains every register marked "SH model". ``CTRL``,
``IRQ_ENABLE``, ``RING_COUNT``, ``XTAL_COUNT``, the trace registers and the
ring and transaxial tables belong to no group and take effect when written.

Frame group
~~~~~~~~~~~

The host writes the shadow registers and then writes 1 to ``COMMIT.FRAME``.
While a scan is running, the commit is captured by the next frame start, which is
the next closing tag accepted in or after the cycle in which the commit takes
effect. The frame opened by that tag, and every later frame, uses the new values
in every step, from the frame length and the windows to the marker. The frame
before it uses the old values throughout, including its marker.

A commit that takes effect while no scan is running (disabled, or enabled with
no time tag yet) is applied at once. Every frame of the next scan uses the new
values. A commit that is pending when a disable takes effect completes after the
disable without waiting for a frame. In both cases ``COMMIT.FRAME`` clears within
4,096 cycles of the commit or of the disable taking effect.

When ``CTRL.ENABLE`` is cleared after a commit has been captured, the abandoned
frame still carries the new group to every step, so the commit completes and
the next scan uses the new values everywhere.

``COMMIT.FRAME`` reads 1 from the cycle in which the commit takes effect until
every step has taken the group and the coefficient copy below is done. It then
clears and ``IRQ_STATUS.COMMIT_DONE`` is set. During a scan the later steps take
the group when the first frame that uses it has closed and reaches them, so the
commit can stay pending for up to two frame lengths plus 4,096 cycles of
processing. Like the marker latency, the 4,096 cycles count only cycles in
which ``i_m_axis_tready`` is high. While it reads 1, shadow and
coefficient writes are refused, so the shadow cannot change while it is loaded.

Coefficient table
~~~~~~~~~~~~~~~~~

The coefficient table has two banks. The host writes the shadow bank. A frame
commit swaps the banks only if the table was written since the last commit, and
the newly active bank is then copied into the other bank before the commit
completes. The shadow bank therefore always holds the active contents, and an
entry that was not rewritten keeps its value across any number of commits.
Before its first write after reset an entry is undefined.

Model group commit
~~~~~~~~~~~~~~~~~~

The host writes the model group and then writes 1 to ``COMMIT.MODEL``. Idle
contexts take the group without waiting for a block end and running contexts
at their next block end,
as specified under `Model group`_ of the breathing model. ``COMMIT.MODEL``
reads 1 until every context has taken the group. It then clears and
``IRQ_STATUS.COMMIT_DONE`` is set. The initial data matrix of a reset context
is [R | b] = [sigma0 I | sigma0 theta0], which follows the convention of the
reference thesis on systolic QR-RLS identification with CORDIC, Chapter II,
Section E (Block Processing and Covariance Resetting). The implied covariance
is sigma0^-2 I.

Changes that invalidate learned state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame commit that changes ``POLARITY``, ``POL_CTRL.AUTO``, ``WEIGHT``,
``ZONE_ENABLE``, ``ZONE_LO`` or ``ZONE_HI`` changes the meaning of past
samples. At the stamped frame the histogram learning window is cleared, and the
model contexts of the affected zones are reset with their regressor history,
even in the middle of a block. Conditioning state is not cleared, except that a
zone that becomes enabled starts from the no-valid-cod state of `Hold`_ and
that automatic polarity clears its own state as given under `Automatic
polarity`_. A flip of automatic polarity and a re-arm reset no model context,
because the model fits the zone signal before polarity.

A host-sample context ignores the frame path, and a change of its zone's
learned state leaves its [R | b], theta and history as they are. It takes a
full reset only at reset and through the model group (see `Block end and
reset`_).

A commit applied outside a scan, or carried by an abandoned frame, takes effect
on learned state at the first closed frame after it. A zone is affected when its
entry differs from the group that was active before the commit, so two commits
outside a scan that restore the old values still reset it.

Ordering and concurrency
------------------------

The table gives the outcome wherever two requests meet on one register, table or
stream resource. Where the order is free, it says so.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - AXI4-Lite read and write of one register accepted in the same cycle
     - The read returns the value before the write.
   * - AXI4-Lite read and write of different registers
     - Order free. The two channels are independent.
   * - Read of a counter or ``IRQ_STATUS`` while beats that increment or set
       it are in flight
     - The read reflects every beat accepted more than four cycles before the
       cycle in which it samples the register, and none accepted after that
       cycle. Beats in between can fall on either side.
   * - Counter cleared in the cycle it increments
     - The increment is kept, so the counter reads the increment after the
       clear. No occurrence is lost. Seen from the ports, beats within four
       cycles before the clear's ``BVALID`` cycle can fall on either side.
   * - W1C write of an ``IRQ_STATUS`` or ``POL_DISAGREE`` bit in the cycle
       hardware sets it
     - The bit stays set. Seen from the ports, beats within four cycles before
       the W1C's ``BVALID`` cycle can fall on either side.
   * - Shadow register write while its group's commit is pending
     - SLVERR, no change. Shadows of the other group are accepted.
   * - Coefficient window write while the frame commit is pending
     - SLVERR, no change.
   * - Coefficient window write while enabled, frame commit not pending
     - Accepted. It reaches the logic only through the next frame commit.
   * - Ring or transaxial table write, ``RING_COUNT`` or ``XTAL_COUNT`` write
       while enabled
     - SLVERR, no change.
   * - ``COMMIT`` write of 1 to a bit that is pending
     - SLVERR, no change.
   * - Frame commit and frame close
     - A closing tag accepted in or after the ``BVALID`` cycle of the commit
       captures it. A closing tag accepted earlier does not, and the commit waits
       for the next close.
   * - Model commit and frame close in the same cycle
     - A frame whose closing tag is accepted in the ``BVALID`` cycle of the
       commit counts as open when the commit took effect.
   * - Disable and frame close in the same cycle
     - The disable wins. The closing tag is treated as arriving after the
       disable, and the open frame is abandoned without a marker.
   * - Disable after a captured commit
     - The abandoned frame carries the group, and the commit completes.
   * - Flip of zone z decided in frame k-1 and a frame commit stamped on
       frame k that changes ``POLARITY[z]`` or ``POL_CTRL.AUTO[z]``
     - The commit wins, and P(k)[z] = ``POLARITY[z]``. The flip stays counted
       in ``CNT_POL_FLIP``.
   * - Enable and time tag in the same cycle
     - A tag accepted in the ``BVALID`` cycle of the enable starts the scan.
   * - Register write and stream beat
     - A beat accepted in or after the ``BVALID`` cycle of the write sees the
       new value.
   * - Event and time tag in the same beat
     - Lane order decides. The word in lane 0 comes first.
   * - Two closing tags in the same beat
     - Two frames close. The inner frame holds no event and gets its own
       marker.
   * - Closing beat with no free bank, at the frame limit, or closing two
       frames
     - The closing beat is accepted and the beats behind it wait
       (`Input hold`_). ``CNT_STALL`` counts the cycles.
   * - Marker and input beat ready at the tagger in the same cycle
     - The marker goes first once the beat of its closing tag has been
       forwarded. Until then the input beats go first, up to and including
       that beat.
   * - Marker of a frame closed before a disable
     - Still inserted after the disable, in frame order.
   * - Enable and markers of the previous scan
     - The inline gate is cleared at the first beat of the new scan. Markers
       that leave before that beat do not affect the new scan, and every
       marker after it switches the inline gate, whichever scan it belongs to.
   * - Any transfer during reset or in the first cycle after it
     - Not accepted.
