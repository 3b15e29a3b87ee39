Fireweed-DDG architecture
=========================

Fireweed-DDG sits in the list-mode path of the coincidence ASIC. Words enter on
``s_axis`` and leave on ``m_axis`` in the same order, and well-formed event
words leave with their gate field written. Beside this pass-through path, a
frame path turns each frame of time tags into per-zone centers of distribution,
conditions them into a respiratory signal, and decides the gates that the
pass-through path writes. The two paths meet only at the tagger, where the
inline gate and the gate markers enter the stream.

The whole block runs on one clock at 450 MHz (2.22 ns) with one synchronous
active-low reset. Every unit takes ``VARIANT`` or parameters derived from it in
``fw_pkg``, so both variants come from one source. The behaviour at the ports
and registers is given in the interface specification, and this document
describes how the units produce it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Unit
     - Job
     - Rate
   * - ``fw_csr``
     - AXI4-Lite slave, shadow and active configuration, commit and pending,
       table write ports, counters, interrupt
     - one read and one write in flight
   * - ``fw_ingress``
     - lane parse, word classes, time-tag continuity and wrap, frame counting,
       commit capture and epoch, bank credit check, enable and abort
     - LANES words per cycle
   * - ``fw_geom``
     - ring coordinate lookup, axial midpoint, transaxial lookup and TOF
       shift (total-body), axial window, zone select, weight
     - LANES events per cycle, fixed latency
   * - ``fw_codacc``
     - per-zone sums in two frame banks, lane merge, drain to the divider
     - LANES events per cycle
   * - ``fw_div``
     - shared pipelined divider for centers of distribution and solve ratios,
       count threshold
     - one division per cycle
   * - ``fw_cond``
     - hold, baseline, biquad cascade, automatic polarity (total-body),
       polarity, weight, combined signal
     - one biquad section per cycle
   * - ``fw_gate``
     - learning window, Fenwick tree histogram, thresholds, hysteresis,
       reject decision, marker request, frame result
     - one frame at a time, at most about 170 cycles
   * - ``fw_tag``
     - gate field write, marker insertion, output register, gate statistics
     - LANES words per cycle
   * - ``fw_qrarr``
     - folded QR-RLS array, CORDIC pipelines, context RAM, regressor taps,
       solve pass
     - one vectoring and two rotations per cycle
   * - ``fw_pred``
     - solve ratios, theta store and return, multi-step prediction, residual,
       rate estimate
     - four prediction multiply-adds per cycle
   * - ``fw_trace``
     - per-frame records to a host ring buffer over ``m_axi``
     - one record per frame

Common cells sit behind wrappers in ``rtl/common``. ``fw_ram_1r1w`` is a
behavioral model in simulation. When synthesized for ASAP7 it maps an array over
4,096 bits onto tiles of the 128 x 64 register file macro (``fw_ram_1r1w_macro``)
and keeps smaller arrays in flops. The read data holds until the next read,
because the wrapper keeps the last word read behind the macro. With ``HOLD`` = 0
it is valid only in the cycle after the read, there is no hold register, and
simulation gives X in later cycles. ``fw_ram_1rw`` is a single-port wrapper that
no unit of the block instantiates. ``fw_fifo`` is a show-ahead FIFO in flops, and
``fw_reg_slice`` is a full-throughput skid buffer with registered outputs.

``fw_booth_csa`` forms a sum of signed products without a carry-propagate
add. It radix-4 Booth encodes the second operand of each of its ``TERMS``
products, and reduces the Booth rows, one row of negation bits per product and
one constant row in carry-save form to a sum row and a carry row. The constant
row holds ``OFFSET`` and takes off the offsets of the inverted row sign bits.
The cell holds no register, so the stage that instantiates it registers the
two rows and places the one carry-propagate add where its timing allows.

.. list-table:: ``fw_booth_csa`` parameters and ports
   :header-rows: 1
   :widths: 22 78

   * - Name
     - Meaning
   * - ``TERMS``
     - number of products
   * - ``A_W``, ``B_W``
     - widths of the signed operands ``i_a[t]`` and ``i_b[t]``. ``i_b[t]`` is
       Booth encoded into ``B_W`` / 2 rows, rounded up.
   * - ``OUT_W``
     - width of ``o_sum`` and ``o_carry``
   * - ``SUBTRACT``
     - bit t set negates product t
   * - ``OFFSET``
     - constant added to the result
   * - ``o_sum``, ``o_carry``
     - o_sum + o_carry = OFFSET + sum of (-1)^SUBTRACT[t] i_a[t] i_b[t],
       modulo 2^OUT_W

::

                +------------+  beats   +--------+
     s_axis --->| fw_ingress |--------->| fw_tag |---> m_axis
                +------------+          +--------+
                  |  ^ bank credit          ^ marker request
         lanes    v  |                      |
                +---------+   +-----------+   +--------+   +---------+   +---------+
                | fw_geom |-->| fw_codacc |-->| fw_div |-->| fw_cond |-->| fw_gate |
                +---------+   +-----------+   +--------+   +---------+   +---------+
                                                 ^  |          |
                                   solve ratios  |  v          v zone samples
                                              +---------+   +-----------+
                                              | fw_pred |<--| fw_qrarr  |
                                              +---------+-->+-----------+
                                                                theta
     s_axil ---> fw_csr ---> o_irq           fw_trace ---> m_axi

Pass-through path
-----------------

``fw_ingress`` holds each arriving beat in a waiting register, classifies its
lanes, and walks the frame state across them in lane order. Only equality
compares against small constants lie between the lane decode and the frame
state, so ``tready`` stays a few gates deep. The beat is accepted when
``fw_tag`` can take it, no closing item waits for a bank in the ingress output
register (`Bank credits`_) and at most one frame is in process
(`Frame limit`_). The accepted beat goes to ``fw_tag`` with three flags per
lane: ``retag`` for a well-formed event while enabled, ``dwell`` for a time tag
while enabled, and ``close`` for a tag that closes a frame. The enable is
sampled with the beat, so a later change never reaches a beat that was already
accepted.

``fw_tag`` writes the inline gate into every lane flagged ``retag`` and passes
every other lane unchanged. When ``fw_gate`` offers a marker, the tagger sends
the marker as a beat of its own ahead of the waiting input beat and switches the
inline gate in the same cycle. The reset of the inline gate at an enable travels
in band. Ingress flags the first beat it forwards after the enable takes effect,
and the tagger tags that beat from a cleared gate. A marker that already sits in
the output register at the enable therefore keeps its place in the order, and
the stream alone tells which gate every event carries. The output leaves
through a register slice. Because the marker takes one output slot, the input
loses at most one beat per marker. The tagger also reports, per accepted output
beat, the current inline gate with the number of retagged events and dwell tags
it carried, which ``fw_csr`` adds to the per-gate counters.

A marker goes ahead of the input beat only when the closing beat of its frame
has passed the tagger. While ``m_axis`` is stalled, accepted beats wait in the
ingress beat slice and in the tagger's output slice, and the frame path can
offer a marker before its closing beat has reached the tagger. The tagger
counts the ``close`` flags of the beats it has taken less the markers it has
sent (``closes_owed_r``). While the count is zero a waiting marker gets no
slot, and the input beats pass it up to and including the closing beat. The
count never exceeds the frames in process (1 + LANES) and fits in two bits. A
disable abandons only the open frame, which has no closing tag and gets no
marker, and reset clears the count with the slices. The count is a flop, so the
tagger's input ready still depends only on flops and the output ready.

Frame path
----------

Ingress sends the frame path one lane record per word slot, with a kind of
NONE, EVENT, CLOSE or ABORT, the frame number and the configuration epoch.
This interface has no back-pressure, because ``fw_geom`` and ``fw_codacc``
run at the full event rate. The frame close travels in band at the exact lane,
so ``fw_codacc`` switches bank at the right event.

``fw_geom`` places each event in a fixed number of cycles without back-pressure.
In the clinical variant it is a four-stage pipeline: coordinate read, midpoint
sum, window and zone compares, and lowest-zone select. The total-body variant
reads the transaxial table beside the ring table and inserts the TOF shift
between the sum and the compares, for 32 stages in all. The shift squares the
crystal differences, forms the reciprocal length in a 17-stage pipeline (a
seed table followed by two Newton steps, each with three two-stage
multipliers), scales the differences into direction cosines, multiplies them
by the TOF offset and clamps the sums. Every lane has its own shift pipeline.
When the first lane of a newly stamped frame reaches the compares, it is
compared against the shadow values in the same cycle in which the active copy
takes them, so both lanes of a beat that straddles the swap see the right
values. The bin width is needed at the sum stage, 29 cycles ahead of the
compares, so that stage keeps an active copy and epoch of its own and takes the
same shadow value. Only the compare stage reports the group taken, and the
shadow stays stable until then.

Each coordinate table packs its entries into 64-bit words, four ring entries or
two transaxial entries to a word, so that every copy fills the width of the
register-file macro. A read selects the entry from the word in the cycle after
the RAM read. A host write is a read-modify-write through the read port of
copy 0 and reaches all copies one cycle later. A write that follows a write to
the same word in the next cycle takes the merged word from a forwarding
register, because the RAM read does not yet see it. Table writes are accepted
only while the block is disabled, so they never meet an event read.

``fw_codacc`` merges the lanes of one beat that hit the same zone, so every
zone register takes at most one add per cycle. The 48-bit sums are split 24/24
with a registered carry. Each zone sum has one adder, which serves whichever
bank is open. In a closing beat, the lanes before the close go through the
adder into the open bank, and the lanes behind it are loaded into the other
bank. That bank is always empty at a close, because its credit returns only
after it has been cleared. A closed bank is not written again until it is
cleared, so the carry of its last add may still be pending there, and the drain
adds it into the upper half of each sum that it reads. At a close the open bank
passes to the drain side, which sends ZONES requests to ``fw_div`` and clears
the bank on the edge that loads its last zone. A second close in the same beat
queues a zero frame behind the drain without a bank. On an abort the open bank
is cleared and one abort item follows the earlier requests. Back-to-back aborts
fold into one at the tail of the queue, which leaves the same state downstream.

``fw_div`` is one restoring divider with one quotient bit per pipeline stage,
fed round-robin by two requesters: center-of-distribution requests and, later,
solve ratios from ``fw_pred``. In the total-body variant a
center-of-distribution request takes three consecutive slots of its port, for
x, y and z, and the request is accepted on the last one. Its credit is spent on
the first. The x and y quotients wait in two registers for the z quotient, and
the sums travel around the divide stages in an in-order side FIFO as deep as
the result credits, so ``cod_side`` leaves with the result. Sign handling, the threshold compare and an
overflow check that selects saturation sit in stages ahead of the 32 divide
stages. A port without a free result credit steps aside, so a waiting port is
served within two cycles and results leave each port in request order.

``fw_cond`` conditions the zones of a frame one after another and sends one
frame sample to ``fw_gate`` per closed frame and, for the QR array, one zone
sample per zone, which ``fw_qrarr`` takes as described under Breathing model.
``fw_gate`` updates the learning window, finds the frame's thresholds, computes
the amplitude gates, the hysteresis and the reject decision, and sends one
marker request and one frame result per closed frame. Abort items reset the
scan state in ``fw_cond`` and ``fw_gate`` and produce no marker.

Conditioning
~~~~~~~~~~~~

``fw_cond`` takes the center-of-distribution results of a frame from its
result FIFO in zone order, at most one per cycle, and returns a credit to
``fw_div`` for each. A frame starts only after the previous one has left the
filter and the weight stages, so a zone's state is never read before the
previous frame has written it. The per-zone work is done in ``fw_cond_zone``:

1. The zone RAM is read as the result enters. Its row holds the held cod, the
   baseline, the transaxial held value and baseline, and the seven older biquad
   outputs of the padding delay line.
2. The load stage picks the held or new cod and forms its difference from the
   baseline. The step stage forms the next baselines, the transaxial signal and
   the delay line of the frame, writes the row back and picks the delayed
   output for the padding delay of the current rate bin.
3. An entry FIFO feeds ``fw_cond_biquad``, which issues one section per cycle
   into a six-stage loop. A zone re-enters the loop after each section, ahead
   of new zones, and leaves after its last one, so zones leave in order. The
   state of section s of zone z (u1, u2, v1, v2) is row 4z + s of the state RAM,
   read at issue and written back by the last stage.
4. The delayed output and the transaxial signal wait for their zone in an
   in-order side FIFO. The rounded biquad output, or the delayed one when the
   padding delay is not 0, goes to ``fw_cond``, which applies polarity and
   weight and adds the zone into the combined sum.

The output of a zone in frame k is kept in a register of its own until the
step stage of the zone's next frame moves it into the line, so each row is
written once per frame, by one stage. A fill count per zone (0 to 7) counts the
line entries written since the zone's first valid cod or since it was enabled,
and entries beyond it read as 0. The biquad state has a valid bit per zone and
section, and the hold values are used only after the zone's first valid cod.
Reset and abort items clear these bits and counts, so no RAM content is used
before it was written.

The biquad does not form its five products (b0 u, b1 u1, b2 u2, a1 v1 and
a2 v2) one by one. One ``fw_booth_csa`` with five terms takes the 32-bit
operands and the 18-bit coefficients, subtracts the two feedback taps and adds
the rounding half 2^15 as its offset. Its 45 Booth rows, five rows of negation
bits and one constant row are reduced to a sum and a carry row within one
stage. The next stage does the only carry-propagate add, and the one after it
scales back and saturates, so the loop keeps its six stages. The weight
product in ``fw_cond_weight`` is a ``fw_booth_csa`` with one term (24-bit
sample, 16-bit weight, eight Booth rows), and its registered sum and carry
rows are merged with the zone sum by one carry-save level ahead of the add.

``fw_cond`` holds the active zone enables, polarities, weights and zone bounds
to find the zones whose learned state a new frame group changes, and takes
its zone count as the parameter ``ZONES`` (by default the variant's). With 16
zones and 4 sections, the last zone sample of a frame leaves 90 cycles after
the frame's first result when the results arrive back to back, and 91 cycles
after it when they arrive every third cycle, as the total-body divider sends
them (``cond_total_body::test_conditioning_latency``, ``make test``).

Automatic polarity
~~~~~~~~~~~~~~~~~~

Automatic polarity is built only in the total-body variant, under a generate
on ``VARIANT`` in ``fw_cond``. The clinical ``fw_cond`` sends the active
``POLARITY`` as the frame's vector, with the lock flag and the disagreement
bits at 0, so the units downstream are the same in both variants.

Automatic polarity sits in ``fw_cond_polarity``. The state of a zone is held
in five 64-bit rows of one 1R1W register file (5 x ZONES rows, addressed by
row and zone):

.. list-table::
   :header-rows: 1

   * - Row
     - Contents
   * - mean
     - Ma and Mv
   * - aa
     - warm-up count n and Saa
   * - av
     - Sav
   * - vv
     - Svv
   * - wrong
     - wrong count w

The (a, v) pair of every zone that is updated waits in a second register file,
a 128 x 48 macro with one row per zone and a pending bit per zone in flops. A zone is
issued from there, lowest pending zone first, at most once every five cycles.
The five products of a zone share one ``fw_booth_csa`` multiplier, and the
state file gives one read and one write a cycle, so each row is read and
written at its own offset from the issue, modulo five. The mean row is read at
the issue and written three cycles later, the three moment rows are read and
written one after another behind it, and the wrong row is read 16 cycles after
the issue and written back at the decision in the next cycle. A zone is issued once per frame, and
no zone is in flight at a frame start, so the reads of a frame stay behind the
write-backs of the frame before. The vector in use P(k), the next vector, the
lock count L and the lock-done flag D are flops in ``fw_cond_polarity``.

The update and the test run behind the zone sample, in a pipeline of their own
beside the biquad loop. The load and step stages of ``fw_cond_zone`` already
form a (d24) and v_z, and pass them with the zone's enable, threshold and
first-valid-cod flags to that pipeline, so its work overlaps the biquad
sections of the same zone and of the zones behind it. The pipeline forms the
deviations from the old means, the three products of the update, the new
averages, the common shift, the two products of the test and the RHO2
compare, and then updates w. The shift is a leading-bit search over the three
new moments, so every term of the test fits the signed 24-bit operands of the
shared ``fw_booth_csa`` rows. A shift that only brought the largest term
within 24 bits unsigned would leave a top bit that the Booth rows read as a
sign. Zones can enter at one per cycle when results have queued ahead of the
frame, so the rows shared by the update and the test must keep that pace or
hold the zone entry back, and such a hold counts against the added latency.
The frame sample waits for the last zone's test, because it carries the
frame's disagreement bits, and this wait must stay within 20 cycles at 16
zones.

A test that decides a flip writes the next vector, never P(k), so every zone of
frame k is polarized with the same vector. At the start of frame k+1 the next
vector becomes P(k+1), after the group taken with the frame's epoch has set the
zones whose ``POLARITY`` or ``POL_CTRL.AUTO`` bit changed to their
``POLARITY``. The commit therefore overrides a flip of the frame before. The
same comparison of the taken group with the active copy that finds the zones
for the model restart finds these zones. A taken group with ``POL_CTRL.REARM``
set restarts L, sets ``clear_window`` in the frame sample and clears the state
of every zone that takes part. State rows are cleared through a valid bit per
zone, as the biquad state is, so no clear has to write the register file. A
scan start is the first frame after reset or after an abort item, as for the
rest of the scan state in ``fw_cond``.

The vector travels in band with the frame, as the epoch does. The frame
sample carries P(k) as ``polarity``, the lock phase as ``lock`` and the zones
that raised a disagreement as ``disagree``. ``fw_pred`` forms both combined
predictions of frame k, Chat and the one-step prediction for the residual of
frame k+1, with that vector in place of its own copy of ``POLARITY``.
``fw_gate`` admits no frame with ``lock`` set to the learning window and
passes the vector and the disagreement bits to ``fw_trace`` in the frame
result. Flips and disagreements go to ``fw_csr`` one zone per cycle as the
tests end, so the counters take at most one of each per cycle. ``fw_csr``
also keeps the sticky bits and shows the vector after the last conditioned
frame as ``POL_EFFECTIVE``.

Histogram engine
~~~~~~~~~~~~~~~~

``fw_gate_hist`` serves one request per frame or abort, while the frame waits
in the first stage of ``fw_gate``. The learning window is a ring of 1,024
entries (bin, 48-bit weight) in a 1R1W RAM with a write pointer, a count and a
58-bit total. Only entries written since the last emptying are ever read, so
the window RAM needs no clearing. The histogram is a binary indexed (Fenwick)
tree of bins 1 to 256 with 58-bit nodes. Node 256 is the total and lives in a
register, so nodes 1 to 255 sit in a 256 x 58 1R1W RAM. Each node has a valid
bit, and a node whose bit is clear reads as 0, so emptying the window clears
the bits and the total in one cycle.

A request runs these steps in order:

1. The oldest window entry is read when the window is full and the frame is
   admitted.
2. Removal of the oldest entry walks the tree from node bin + 1 upwards, eight
   fixed steps of read, add and write back, one step per cycle. Steps past
   node 255 write nothing.
3. Two idle cycles let the last write settle, then the new entry is written to
   the window and added to the tree by the same walk.
4. In modes 1 and 2, the targets (T * Q) >> 16 are formed one per cycle in
   four stages: the fraction register, four 16 x 16 products of T against the
   fraction, two partial sums and one final add. Q[G][i] is stepped from i to
   i + 1 by adding floor(2^16 / G) and carrying the remainder 2^16 mod G, both
   taken from a constant table of 17 entries, so no wide ROM is built.
5. Each target runs a descent of eight levels, probing node pos + 2^(7-l) and
   moving on when the node is not above the remaining target. The up to 15
   descents are interleaved one per cycle, level by level, so every probe
   reads the RAM once and sees the result of the same descent's previous
   level. A single descent takes two slots per level for the same reason.

Steps 2 and 3 never overlap on the RAM. A request with 15 cuts takes 163
cycles and one in mode 0 at most 24. The cuts are held until the next request.
``fw_gate`` turns them into thresholds (AMP_MIN + (cut << S), 24 bits) when
the frame leaves the first stage and carries them with the frame, so a frame
stalled in the compare stages never sees the thresholds of the next one.

``fw_gate`` compares A, the inline amplitude and the inline amplitude lowered
and raised by the hysteresis against every threshold in one stage, counts the
results in the next, and decides the gates in the last. The frame result is
presented in the cycle the marker request is taken, because the trace writer
always accepts it.

Every item carries its frame number, zone and a last-of-frame flag. Every unit
takes frames in order, and a unit may start frame k+1 while a later unit still
works on frame k.

Bank credits
~~~~~~~~~~~~

Ingress holds one credit after reset, which stands for the bank that is not
open. A beat that contains a closing tag is accepted without looking at the
credit, so ``o_s_axis_tready`` is driven from flops and from
``i_m_axis_tready`` through the register slices only. The geometry item of the
closing beat stays in the ingress output register until a credit is held, and
spends it when it leaves. While it waits, tready is low. ``fw_codacc`` returns
the credit when the drained bank is cleared and its drain, with any zero frame
queued behind it, has been handed to ``fw_div``. Two frames can therefore be
held at once, and a frame shorter than the processing time stalls the input
behind its closing beat. The stall is counted
and nothing is lost.

Frame limit
~~~~~~~~~~~

``fw_ingress`` counts the frames in process. Every close of an accepted beat
adds one in the cycle of acceptance, so a beat with two closing tags adds two.
The marker-sent pulse of ``fw_tag``, which comes in the cycle after the marker
is accepted on ``m_axis``, takes one off in the following cycle. Tready is low
while the count is above ``FRAME_LIMIT`` of ``fw_pkg``, which is 1, and while
the drain flag is set. The flag is set by the acceptance of a beat that closes
two frames and cleared when the next count is zero. Such a beat leaves at least
one frame in process, so the set and the clear never meet. The comparison and
the flag are registered beside the count, so tready still reads only flops and
the output-ready pass-through. A beat is therefore accepted only with at most
one frame in process besides its own, and with none behind a beat that closed
two, and the count never exceeds 1 + LANES (2 in the clinical variant and 3 in
the total-body variant). A clinical beat closes at most one frame, so the
clinical flag is never set.

The close item of an accepted beat is never held for the count. It goes on at
once and waits only for a bank credit. A close item held for the count would
start its processing only after the marker of the frame ahead had left, and
its frame would pay the whole latency of that frame on top of its own. The hold
falls on the beats behind instead, while the frames already closed overlap in
the frame path.

The two rules keep every marker within 4,096 cycles of its closing tag,
whatever the frame length. A frame has at most two frames ahead of it, one from
an earlier beat and, in the total-body variant, the first frame of its own
beat. When a beat is accepted, the frame from an earlier beat is the only one
in process, and with the drain rule it is never the second frame of a beat that
closed two frames. The QR array takes the zone samples of the frames in
process as they arrive and runs their updates and block ends side by side, and
only the operand fetch and the prediction follow frame order (see Frame
slots). With ``BLOCK_LEN`` at least 4 the three frames end the blocks of
disjoint sets of frame-path contexts, so together they carry at most one block
end of each of them, however the block ends fall among them.

A host-sample context ends a block every ``BLOCK_LEN`` host samples, whatever
the frames. The hand-over of a frame waits only for the host samples tagged
with its slot, which were all taken before the last zone item of the frame
reached the array, and a context takes one host sample at a time (see Frame
slots). A frame therefore waits for at most one block end of each host-sample
context, begun before that item. Host samples tagged with later slots, their
block ends included, share the array with the frames in process. The scheduler
picks one job of each ready context in a round, so a host-sample context that
ends its blocks at the host's pace slows the block ends of a frame no more than
when every context ends a block at once, which takes about 1,900 cycles on
rotation pipeline A. The rows and fetches of those host samples share the tap
unit as well. Fetches of the oldest slot go first, but a host row goes ahead of
a parked item, so the rows of a frame can also wait for host rows. In all, the
second frame of a beat waits for the block ends of the three frames, each with
at most one block end of every host-sample context, for its own operand fetch,
which starts once the first frame in process has been predicted and has freed
its bank half, and for three predictions.

The steps below were measured with ``make test`` in the total-body variant at
order 8 with 16 zones, H = 8, eight taps with lags up to 32 and
``m_axis.tready`` high, by ``test_ready_rule_order8`` (frames alone) and
``test_two_closes_after_block_end`` (a beat behind).

.. list-table:: Marker times in the total-body variant
   :header-rows: 1

   * - Frame
     - Cycles from its closing tag to its marker
   * - Nothing ahead
     - 931
   * - Nothing ahead, block end of every context, nothing behind
     - 2,715
   * - Nothing ahead, block end of every context, a beat behind it
     - 2,914
   * - First frame of a beat accepted right behind that block end
     - 3,182
   * - Second frame of that beat
     - 3,708

A block end of every context adds about 1,780 cycles to a frame alone, and
about 2,000 when the frames of the beat behind it share the array with it. The
frames of that beat add about 270 and 530 cycles, their fetches and
predictions. Moving block ends from the frame ahead into the frames of the beat
leaves the total block-end work the same and lets it start earlier, so the
worst case found with frame-path contexts alone is the one in the table, 388
cycles within the limit. The stimulus of DR-27 (twelve rounds of a one-tag beat
and a two-tag beat, each behind ten beats of random events, every zone with
``MIN_COUNT`` 1, blocks of 4, taps at lags 1 to 32 with some from u and some
negated) gave at most 3,429 cycles. The same stimulus gave 1,976 cycles with
blocks of 1,024, and 2,819 cycles with every zone hit in every frame, so that
every context ends its blocks in the same frame. These three runs were made
with a directed top-level test that is not part of the testbench. The clinical
variant has one close per beat and 4 contexts, and its two frames in
consecutive beats right behind a block end leave at most 2,034 cycles after
their closing tags (``make test``). ``test_drain_after_block_end`` and
``test_drain_staggered_block_ends`` of ``make test`` measure at most 3,069 and
2,645 cycles in the total-body variant.

The host load is measured by ``dv/top/test_host_load.py`` and
``dv/top/test_host_ready.py`` (the ``host_load`` suites of ``make test``) at
order 8 with blocks of 4 and H = 8. Zones 0 and 1 take their samples from the
frame path, and the host pushes the remaining contexts, all of them host-sample
contexts, back to back in turn, with one or four pushes to each context (a
refused push counting as one) or with one or four samples taken by each. Behind
100 one-tag frames the markers leave at most 2,208 cycles after their closing
tags with four pushes per context, 2,207 with one push, 2,362 with one sample
and 2,197 with four samples in the total-body variant, and at most 2,248 cycles
in the clinical variant, where two contexts take host samples. With one or four
pushes per context and 15 frames of 4,300 beats, ``o_s_axis_tready`` is low
for 13 cycles while 15 markers are inserted, at most one cycle per marker, with
``s_axis`` valid and ``m_axis`` ready, and the markers leave at most 2,155
cycles (total-body) and 1,886 cycles (clinical) after their closing tags.

Without the drain rule the block-end frame can itself be the second frame of a
beat. Its block end then starts only after the update of the first frame of
that beat, and the beat behind is accepted as soon as that first frame's
marker has left. The second frame of the beat behind waits for the rest of the
block end and for two updates. ``test_latency_short_frames`` (one-tag frames,
every tag doubled in one beat, blocks of 4) measured 38 of 81 markers late in
that case, the largest 4,318, 4,350 and 4,345 cycles at stimulus seeds 1, 2
and 3. With the drain rule the same test measures at most 2,678 cycles in the
total-body variant and 2,211 cycles in the clinical variant, where the rule
never applies, at stimulus seed 1.

Bank waits remain reachable under the limit. With one-tag frames the beat
right behind a closing beat is accepted while the frame ahead still drains its
bank, and its close item then waits in the output register for the credit.
That wait overlaps the hold for the count that the same beat starts. The
ingress unit tests take it on many close items.

The count also bounds the trace writer. A frame result pops the close and
staged queues of ``fw_trace_rec`` before its marker is accepted, and a close
enters the close queue three cycles after its beat, so each queue holds at most
1 + LANES entries. ``CLOSE_DEPTH`` and ``STAGED_DEPTH`` are 4, the bound
rounded up to a power of two for the pointer wrap. Staged frames and the 8
taken records that the writer may hold take at most 11 of the 16 slots of the
record buffer, so no frame is lost for want of a slot. The count cannot leak.
Every closed frame yields a marker, a disable abandons only the open frame,
which was never counted, and reset clears the count and the drain flag with the
rest of the frame path. A disable leaves the flag as it is, and the flag clears
once the markers of the frames already closed have left.

Divider credits
~~~~~~~~~~~~~~~

``fw_div`` accepts a request only when its destination has a free result slot.
It holds 8 credits for ``fw_cond`` and 4 for the solve port, spends one per
accepted request (abort items included), and gets one back each time the
destination frees a slot. Results therefore never block the divider, and
center-of-distribution traffic of frame k+1 cannot hold back the solve of
frame k. The solve port is fed by ``fw_pred_solve``, which takes every result
in the cycle it arrives.

Unit interfaces
---------------

Units talk over valid/ready handshakes unless the table says the receiver
always accepts. Types are in ``fw_pkg``. A transfer happens in a cycle with
valid and ready both high, and valid is held with its data until then.

.. list-table::
   :header-rows: 1
   :widths: 20 20 22 38

   * - From, to
     - Ports
     - Type
     - Rule
   * - ``fw_ingress`` to ``fw_trace``
     - ``close_valid``, ``close``
     - LANES x ``frame_close_t``
     - One per closed frame, with the extended time of the closing tag, in lane
       order, the inner frame of two closes in one beat included. Three cycles
       after the closing beat is accepted. Always accepted.
   * - ``fw_div`` to ``fw_cond``
     - ``cod_res``, ``cod_side``
     - ``cod_res_t``, ``cod_side_t``
     - Credit flow as described under Divider credits. ``cod_side`` travels
       with each result and carries the sums and transaxial centers.
   * - ``fw_div`` result to ``fw_trace``
     - ``cod_res``, ``cod_side``
     - same
     - ``fw_trace`` watches the results that ``fw_cond`` takes and always
       accepts them.
   * - ``fw_cond`` to ``fw_qrarr``
     - ``zone``
     - ``zone_sample_t``
     - One item per zone 0 to ZONES-1 for every closed frame, in zone order,
       ``hdr.last`` on the last zone. ``valid_sample`` marks a zone that gives
       the context a sample, ``restart`` a zone whose learned state is
       invalidated at this frame. An abort is one item with ``hdr.abort``.
       The items pass a full register slice in ``fw_ddg``, because the FIFO
       head of ``fw_cond`` and the feeder of ``fw_qrarr`` do not fit in one
       period together.
   * - ``fw_cond`` to ``fw_pred``
     - ``frame``
     - ``frame_sample_t``
     - One per closed frame or abort, once its zone items are in the zone
       output FIFO. It can be taken before they leave. It carries the
       frame's polarity vector, lock flag and disagreement bits.
   * - ``fw_pred`` to ``fw_cond``
     - ``rate``
     - bin, valid
     - One per non-abort frame, the bin for the next frame. ``fw_cond`` starts
       the biquads of frame k+1 only after the bin of frame k has arrived.
   * - ``fw_qrarr`` to ``fw_pred``
     - ``pair``
     - ``solve_pair_t``
     - The n solve pairs of a solve, from index n-1 down to 0, ``last`` on
       index 0. Pairs of different contexts may interleave. Each pair carries
       the pivot floor of the context (``floor``).
   * - ``fw_pred`` to ``fw_qrarr``
     - ``theta``
     - ``theta_ret_t``
     - One per solve, the theta that the block reset uses, ``kept`` set when
       a pivot was below the floor.
   * - ``fw_qrarr`` to ``fw_pred``
     - ``theta_load``
     - ``theta_ret_t``
     - One per full reset, ``THETA0`` of the group the context took. Always
       accepted.
   * - ``fw_qrarr`` to ``fw_pred``
     - ``operand``
     - ``pred_operand_t``, two lanes
     - Prediction operands of each context and step, written while the array
       runs, for steps 1 to 8 (``step`` = h - 1) and taps 0 to n-1 of every
       context that took a sample. Always accepted. The two lanes are valid
       together, with the same context and tap, lane 0 with an even ``step``
       and lane 1 with the next one. The taps of one step pair come in order
       in consecutive cycles. ``half`` names the bank half of the operand's
       frame, which must not be busy. An operand that needs the
       prediction of step h - L_i has ``use_pred`` set, that step minus one in
       ``src_step`` and the tap's ``negate``, which ``fw_pred`` applies. Any
       other operand is the signed value itself, negation applied.
   * - ``fw_qrarr`` to ``fw_pred``
     - ``mframe``
     - ``model_frame_t``
     - One per frame or abort, in frame order, when every context has taken
       the frame's sample, its operands have been written, and every context
       has recorded its theta for the frame. ``fresh[z]`` is set when context
       z had taken a sample since its last full reset once it was done with
       the frame. ``half`` names the bank half that holds the frame's
       operands and ``slot`` the frame slot of its records. The halves
       alternate after a closed frame, and an abort keeps its half for the
       next frame. ``fw_pred`` accepts it whenever that half is not busy.
   * - ``fw_qrarr`` to ``fw_pred``
     - ``record``
     - 4 x ZONES bits
     - Bit (s, z) pulses once when context z is done with the frame in slot
       s, after the theta take of a block end that the frame's sample
       ended. ``fw_pred_solve`` records the current theta version of the
       context for that frame.
   * - ``fw_pred`` to ``fw_qrarr``
     - ``half_busy``
     - 2 bits
     - Bit h is set from the ``mframe`` that names half h until the
       prediction of that frame has read its operands and theta, or until
       the prediction reaches it for an abort. The tap unit
       starts no fetch into a busy half.
   * - ``fw_pred`` to ``fw_div``
     - ``solve``
     - ``div_req_t``, ``div_res_t``
     - Solve ratios. A request is issued only with a free result slot.
   * - ``fw_pred`` to ``fw_gate``
     - ``frame``, ``pred``
     - ``frame_sample_t``, ``pred_fields_t``
     - One per closed frame or abort.
   * - ``fw_gate`` to ``fw_trace``
     - ``result``
     - ``frame_result_t``
     - One per marker, when the marker request is taken. Always accepted.
   * - ``fw_csr`` to ``fw_qrarr``
     - ``host_push``, ``model_rd``
     - context, y, u; address
     - Host samples, acknowledged by ``host_taken``. Model window reads,
       answered by ``fw_qrarr`` or, for theta, by ``fw_pred`` within 64
       cycles.
   * - ``fw_qrarr`` to ``fw_csr``
     - ``model_taken``
     - pulse
     - Every context has taken the pending model group.
   * - ``fw_pred`` to ``fw_csr``
     - ``pivot``
     - context, valid
     - A solve with a pivot below the floor.
   * - ``fw_csr`` and ``fw_trace``
     - trace registers, head, counts
     - levels and pulses
     - Base, slots, tail and enable to the writer. Head, overflow, drop and
       error back to the registers.
   * - ``fw_csr`` to ``fw_geom``
     - ``xtal_wr``
     - address, 32-bit data
     - Transaxial table writes, total-body only.

The ports of ``fw_qrarr`` and ``fw_pred_solve`` are listed below. A
``fw_pred_solve`` instance sits inside ``fw_pred`` and keeps the theta store
of every context.

.. list-table:: ``fw_qrarr`` ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Use
   * - ``i_zone_valid``, ``i_zone``, ``o_zone_ready``
     - in
     - Zone samples from ``fw_cond`` through the register slice in ``fw_ddg``
       (``zone_sample_t``).
   * - ``i_host_push_valid``, ``i_host_push_ctx``, ``i_host_y``
     - in
     - Host sample push, held until ``o_host_taken`` pulses.
   * - ``i_host_u``
     - in
     - ``HOST_U``, the u of host samples and of frame samples without
       ``EXT_SOURCE``.
   * - ``o_host_taken``
     - out
     - One-cycle pulse, the pushed sample was taken or discarded.
   * - ``i_model_cfg``, ``i_model_pending``
     - in
     - Shadow model group, stable while pending.
   * - ``o_model_taken``
     - out
     - One-cycle pulse, every context has taken the pending group.
   * - ``i_scanning``, ``i_zone_enable``
     - in
     - Scan state and the zone enables, for the idle rule.
   * - ``o_pair_valid``, ``o_pair``, ``i_pair_ready``
     - out
     - Solve pairs (``solve_pair_t``).
   * - ``i_theta_valid``, ``i_theta``, ``o_theta_ready``
     - in
     - Theta for the block reset (``theta_ret_t``).
   * - ``o_theta_load_valid``, ``o_theta_load``
     - out
     - ``THETA0`` at every full reset. Always accepted.
   * - ``o_operand_valid``, ``o_operand``
     - out
     - Prediction operands, two lanes of ``pred_operand_t``. Always accepted.
   * - ``o_mframe_valid``, ``o_mframe``, ``i_mframe_ready``
     - out
     - Frame completion (``model_frame_t``).
   * - ``i_pred_half_busy``
     - in
     - Operand bank halves still read by the prediction.
   * - ``o_record``
     - out
     - Theta records, one bit per frame slot and context.
   * - ``i_model_rd_valid``, ``i_model_rd_addr``
     - in
     - Model window read, context in the upper bits and byte offset in the
       lower ``MODEL_OFFSET_W`` bits.
   * - ``o_model_rd_valid``, ``o_model_rd_data``
     - out
     - Answer to every read outside the theta offsets.

.. list-table:: ``fw_pred_solve`` ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Use
   * - ``i_pair_valid``, ``i_pair``, ``o_pair_ready``
     - in
     - Solve pairs from ``fw_qrarr``.
   * - ``o_theta_valid``, ``o_theta``, ``i_theta_ready``
     - out
     - One ``theta_ret_t`` per solve, to ``fw_qrarr``.
   * - ``i_theta_load_valid``, ``i_theta_load``
     - in
     - Full reset from ``fw_qrarr``. Always accepted.
   * - ``o_div_valid``, ``o_div``, ``i_div_ready``
     - out
     - Ratio requests to the ``fw_div`` solve port, den made non-negative.
   * - ``i_div_res_valid``, ``i_div_res``, ``o_div_res_credit``
     - in
     - Ratio results into the four result slots that the divider reserves.
       One credit pulse when a result has been taken from its slot.
   * - ``o_pivot_valid``, ``o_pivot_ctx``
     - out
     - One-cycle pulse per solve with a pivot below the floor.
   * - ``i_record``
     - in
     - Theta records from ``fw_qrarr``. The current version of each context
       named is recorded for its frame slot.
   * - ``i_snap``, ``i_snap_half``, ``i_snap_slot``
     - in
     - An ``mframe`` was taken. The recorded version of every context, or
       the current one where the slot has no record, becomes the theta of
       that half.
   * - ``i_release``, ``i_release_half``
     - in
     - The prediction has read the half, or has reached an abort that
       names it.
   * - ``i_pred_rd_en``, ``i_pred_rd_half``, ``i_pred_rd_ctx``,
       ``o_pred_rd_data``
     - in, out
     - Prediction read of the 8 parameters of a context in a half, with the
       data one cycle later and held until the next read of the store. It
       always gets the read port.
   * - ``i_host_rd_valid``, ``i_host_rd_addr``
     - in
     - Model window read, same request as ``fw_qrarr`` gets.
   * - ``o_host_rd_valid``, ``o_host_rd_data``
     - out
     - Answer two or more cycles later, when the read port is free, to reads
       of offsets 0x180 to 0x19F only.

``fw_pred`` joins the frame group owners (``OWNER_PRED``), because it uses the
delay, prediction enable, residual limit, rate registers and weights of each
frame. The polarity of a frame comes with its frame sample.

Register block ports
~~~~~~~~~~~~~~~~~~~~

Beside the configuration groups and the table write ports, ``fw_csr`` has the
ports below. Pulses are one cycle wide, and a pulse input counts once per cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Rule
   * - ``o_host_push_valid``
     - out
     - 1
     - A host push is pending. Held until ``i_host_push_taken``. A push to a
       context at or above ZONES is dropped in ``fw_csr`` and never raised.
   * - ``o_host_push_ctx``, ``o_host_y``
     - out
     - 4, 24
     - Context and y of the push, copied at the push and held with the valid.
   * - ``o_host_u``
     - out
     - 24
     - u of the pending push, otherwise ``HOST_U``, which is also the external
       input of contexts in frame mode.
   * - ``i_host_push_taken``
     - in
     - 1
     - Pulse, the context has taken the push. Only while the push is pending.
   * - ``o_model_rd_valid``, ``o_model_rd_addr``
     - out
     - 1, 13
     - Pulse and byte offset of a model window read, in the decode cycle of the
       read.
   * - ``i_model_rd_done``, ``i_model_rd_data``
     - in
     - 1, 32
     - Pulse with the read data, at most 64 cycles after the request, possibly
       in the same cycle. ``RVALID`` follows one cycle later.
   * - ``i_model_taken``
     - in
     - 1
     - Pulse, every context has taken the pending model group. Only while
       ``o_model_pending`` is high.
   * - ``i_pivot_valid``, ``i_pivot_ctx``
     - in
     - 1, 4
     - Pulse per solve with a pivot below the floor. Counts ``CNT_PIVOT``, sets
       the context's ``PIVOT_FLAGS`` bit and ``IRQ_STATUS.PIVOT``.
   * - ``o_trace_enable``
     - out
     - 1
     - ``CTRL.TRACE_ENABLE``.
   * - ``o_trace_base``, ``o_trace_slots``, ``o_trace_tail``
     - out
     - 64, 16, 16
     - Ring base with bits [11:0] zero, slots and tail. Base and slots hold
       while the enable is set.
   * - ``o_trace_restart``
     - out
     - 1
     - Pulse after every accepted ``TRACE_SLOTS`` write. The writer sets its
       head to 0.
   * - ``i_trace_head``
     - in
     - 16
     - Head pointer, read as ``TRACE_HEAD``.
   * - ``i_trace_ovf``, ``i_trace_drop``, ``i_trace_error``
     - in
     - 1, 3, 1
     - Records lost to overflow (pulse), records dropped after a write error
       in this cycle (0 to 7) and a write error (pulse). They count
       ``CNT_TRACE_OVF`` and ``CNT_TRACE_DROP`` and set ``IRQ_STATUS``
       bits 7 and 6.
   * - ``o_xtal_wr_valid``, ``o_xtal_wr_addr``, ``o_xtal_wr_data``
     - out
     - 1, 10, 32
     - Transaxial table write, total-body only and only while disabled.
   * - ``i_pol_effective``
     - in
     - 16
     - Polarity vector after the last conditioned frame, read as
       ``POL_EFFECTIVE``. Unread in the clinical variant.
   * - ``i_pol_event_valid``, ``i_pol_event_zone``, ``i_pol_event_flip``
     - in
     - 1, 4, 1
     - Pulse per flip (flip 1) or disagreement (flip 0) of one zone. A flip
       counts ``CNT_POL_FLIP``. A disagreement counts ``CNT_POL_DISAGREE`` and
       sets the zone's ``POL_DISAGREE`` bit and ``IRQ_STATUS.POLARITY``.
       Unread in the clinical variant.

``fw_gate`` ports
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset.
   * - ``i_frame_valid``, ``o_frame_ready``
     - in, out
     - logic
     - Handshake of one frame sample or abort item.
   * - ``i_frame``
     - in
     - ``frame_sample_t``
     - Frame number, epoch, abort, low count, clear_window, polarity vector,
       lock flag, disagreement bits, weight, C and A.
   * - ``i_pred``
     - in
     - ``pred_fields_t``
     - Prediction of the same item (irregular flag, Chat, Ahat, residual,
       period, rate bin).
   * - ``o_marker_valid``, ``i_marker_ready``
     - out, in
     - logic
     - Handshake of one marker request per frame that is not an abort.
   * - ``o_marker``
     - out
     - ``marker_req_t``
     - Stamp k - D, retrospective and inline gate, reject flags, A.
   * - ``o_result_valid``
     - out
     - logic
     - High for one cycle in the cycle the marker request is taken. There is
       no ready, the trace writer always accepts.
   * - ``o_result``
     - out
     - ``frame_result_t``
     - Frame k, stamp, gates, reject flags, C, A, the prediction fields, the
       frame's ``ZONE_ENABLE``, polarity vector and disagreement bits. Valid
       with ``o_result_valid``.
   * - ``i_frame_cfg``
     - in
     - ``frame_cfg_t``
     - Shadow frame group, taken at the first item of a new epoch.
   * - ``o_frame_taken``
     - out
     - logic
     - Pulse when the group has been taken.
   * - ``o_reject``
     - out
     - logic
     - Pulse per frame with any reject flag set, for ``CNT_REJECT``.

``fw_trace`` ports
~~~~~~~~~~~~~~~~~~

Every input of ``fw_trace`` is always accepted. The register-side ports are
named as in ``fw_ddg``, where ``fw_csr`` drives or takes the same nets.

.. list-table::
   :header-rows: 1
   :widths: 24 8 22 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset.
   * - ``i_close_valid``
     - in
     - logic [LANES-1:0]
     - One bit per lane, a frame close in this cycle. Lane 0 is the earlier
       close when both are set.
   * - ``i_close``
     - in
     - ``frame_close_t`` [LANES-1:0]
     - Frame number and extended time of the closing tag, per lane. Driven by
       ``o_close_valid`` and ``o_close`` of ``fw_ingress``.
   * - ``i_cod_valid``
     - in
     - logic
     - A result from ``fw_div`` that ``fw_cond`` takes (``cod_res_valid``).
   * - ``i_cod_res``, ``i_cod_side``
     - in
     - ``cod_res_t``, ``cod_side_t``
     - The result and its sums and transaxial centers, from ``o_cod_res``
       and ``o_cod_side`` of ``fw_div``.
   * - ``i_result_valid``, ``i_result``
     - in
     - logic, ``frame_result_t``
     - ``o_result_valid`` and ``o_result`` of ``fw_gate``, one per marker.
   * - ``i_trace_enable``
     - in
     - logic
     - ``CTRL.TRACE_ENABLE``.
   * - ``i_trace_base``
     - in
     - logic [63:0]
     - {``TRACE_BASE_HI``, ``TRACE_BASE_LO``}. Bits [11:0] are not used.
   * - ``i_trace_slots``, ``i_trace_tail``
     - in
     - logic [15:0]
     - ``TRACE_SLOTS`` and ``TRACE_TAIL``.
   * - ``i_trace_restart``
     - in
     - logic
     - Pulse in the cycle a write of ``TRACE_SLOTS`` takes effect. Head and
       issue pointer return to slot 0.
   * - ``o_trace_head``
     - out
     - logic [15:0]
     - ``TRACE_HEAD``, registered.
   * - ``o_trace_overflow``
     - out
     - logic
     - Pulse per record dropped for a full ring or a full record buffer,
       for ``CNT_TRACE_OVF`` and ``IRQ_STATUS.TRACE_OVERFLOW``. At most one per
       cycle.
   * - ``o_trace_drop``
     - out
     - logic
     - Pulse per record dropped after a write error, for ``CNT_TRACE_DROP``.
       At most one per cycle.
   * - ``o_trace_error``
     - out
     - logic
     - Pulse per write response that is not OKAY, for
       ``IRQ_STATUS.TRACE_ERROR``.
   * - ``o_awaddr`` to ``o_awvalid``, ``i_awready``
     - out, in
     - AXI4
     - Write address channel (``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awcache``, ``awprot``), driven to ``o_m_axi_*``.
   * - ``o_wdata``, ``o_wstrb``, ``o_wlast``, ``o_wvalid``, ``i_wready``
     - out, in
     - AXI4
     - Write data channel.
   * - ``i_bresp``, ``i_bvalid``, ``o_bready``
     - in, in, out
     - AXI4
     - Write response channel.

Configuration epochs
--------------------

``fw_csr`` drives the shadow frame group to every owner and keeps it stable
while the commit is pending. The owners are ``fw_ingress``, ``fw_geom``,
``fw_div``, ``fw_cond``, ``fw_gate`` and ``fw_pred``. Only ``fw_ingress``
captures a commit, at the next frame start, and it toggles a one-bit epoch that
every item of the frame carries. Each other owner keeps an active copy and an active epoch. When
an item with a different epoch reaches it, the owner processes that item with
the shadow values, copies the shadow into its active copy and reports that it
has taken the group. ``fw_cond`` reports only after its coefficient bank copy
is done. ``fw_csr`` clears the pending bit once every owner has reported.

When the block is not scanning, ingress applies a commit at once by sending an
ABORT lane that carries the new epoch. The abort item travels through every
owner like a frame and leaves no marker. The same item is sent on a disable
while scanning, so a commit that was captured by the abandoned frame still
reaches every owner. One epoch bit is enough, because a new commit cannot be
requested until the previous one has been taken everywhere.

``fw_qrarr`` takes the model group as described under Breathing model and
reports ``model_taken`` when every context has taken it, which clears the
pending bit in ``fw_csr``.

Latency budget
--------------

The marker of a frame must leave within 4,096 cycles of its closing tag. The
budget below is for the complete block at order 8, 16 zones and a prediction
horizon of 8 at a block end, the worst case.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - geometry (with the reciprocal square root of the TOF shift) and bank handoff
     - 40
   * - drain and center-of-distribution divisions (48 requests)
     - 90
   * - conditioning, 16 zones x 4 sections
     - 100
   * - QR update of 16 contexts
     - 600
   * - solve pass of 16 contexts
     - 1,400
   * - parameter divisions (128) and theta return
     - 200
   * - prediction, 16 contexts x 8 steps x 8 taps on four multipliers
     - 310
   * - histogram update, thresholds, gate decision and marker insertion
     - 180
   * - total
     - about 2,900

``test_latency_order8`` of the gating tests measures the real figure.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Organization
   * - ring coordinate table
     - ``fw_geom``
     - RINGS x 16 packed as RINGS/4 x 64, one 1R1W copy per read
       (2 x LANES), two 128 x 64 macros per total-body copy
   * - coefficient table
     - ``fw_cond``
     - 2 banks x 16 rate bins x 4 sections x 5 coefficients x 18, 1R1W
   * - biquad state
     - ``fw_cond``
     - ZONES x 4 sections x 128, 1R1W, two 128 x 64 macros in the total-body
       variant and flops in the clinical variant
   * - zone RAM
     - ``fw_cond``
     - ZONES x 328 (hold values, baselines, delay line), 1R1W, six 128 x 64
       macros in the total-body variant and flops in the clinical variant
   * - transaxial coordinate table
     - ``fw_geom``
     - 1024 x 32 packed as 512 x 64, one 1R1W copy per read (4), four
       128 x 64 macros per copy, total-body only
   * - reciprocal square root seed
     - ``fw_geom``
     - 48 x 21 constant table per lane, total-body only
   * - context RAM
     - ``fw_qrarr``
     - six 1R1W banks of 40 bits, two of ZONES x 8 and four of ZONES x 32
   * - regressor history
     - ``fw_qrarr``
     - ZONES x 32 lags x (y, u) x 24, held twice: two 1R1W banks of even and
       odd slots for the operand fetch and one 1R1W RAM for the rows
   * - prediction operand banks
     - ``fw_pred``
     - 2 banks (step modulo 2) x 2 halves x max(ZONES, 8) x 4 steps x 2
       words x 104 (four taps of 26), 1R1W without hold register, four 128 x
       64 macros per total-body bank and two per clinical bank
   * - theta store
     - ``fw_pred``
     - 4 versions x max(ZONES, 8) x 256 (8 parameters of 32), 1R1W, four
       128 x 64 macros
   * - histogram (Fenwick tree)
     - ``fw_gate``
     - 256 nodes x 58, 1R1W, a valid bit per node in flops
   * - learning window
     - ``fw_gate``
     - 1024 frames x (bin, 48-bit weight), 1R1W
   * - polarity state
     - ``fw_cond``
     - 5 x ZONES x 64 (five averages, warm-up and wrong counts), 1R1W,
       total-body only
   * - polarity inputs
     - ``fw_cond``
     - 128 x 48 (a and v per zone), 1R1W, total-body only
   * - trace record buffer
     - ``fw_trace``
     - 16 slots x ZONES zones x 128 (clinical) or 288 (total-body), 1R1W
   * - trace polarity bits
     - ``fw_trace``
     - 16 slots x 32 (vector and disagreement bits), 1R1W in flops,
       total-body only

RAM contents are never assumed after reset. State that must start at zero is
cleared by an initialization pass or guarded by valid bits. The histogram nodes
are 58 bits wide (the 48-bit frame count plus 10 bits for 1,024 frames) so that
a full window of large frames cannot wrap.

Coefficient banks
~~~~~~~~~~~~~~~~~

The host writes the shadow bank. At the frame commit, ``fw_cond`` swaps banks
only if the table was written since the previous commit, and then copies the
newly active bank into the shadow bank before it reports the group taken. The
shadow therefore always equals the active contents, and a partial update never
exposes stale entries.

Area
----

The cells of each unit after synthesis are listed in the README, measured on
each unit alone. Four units are large for the work they do per cycle.

``fw_codacc`` keeps the sums of every zone (count, axial and transaxial
positions) in flops for both frame banks, so that the two lanes of a beat can
add into any zones in the same cycle. Each zone sum has one carry-split 48-bit
adder behind the lane merge, shared by the two banks, and the drain adds the
pending carry of a closed bank once, behind its zone multiplexer. The unit does
at most two event adds per cycle, but in the total-body variant it holds 16
zones of four sums in two banks. A RAM would need a read-modify-write per lane
and zone in every cycle, which no 1R1W bank gives. The clinical build of the
unit has 14,899 cells (``make -C syn synth-unit UNIT=fw_codacc VARIANT=0``), and
the total-body figures are given under Reduced sizes.

``fw_cond`` computes one biquad section per cycle. When its per-zone state was
kept in flops it had 126,738 cells in the total-body variant. A synthesis of
the unit with its hierarchy kept (the same flow with ``SYNTH_HIERARCHICAL=1``)
gave the parts below, before and after the state moved into the two RAMs
described under Conditioning.

.. list-table:: ``fw_cond`` cells by part, total-body variant, hierarchy kept
   :header-rows: 1
   :widths: 52 16 16 16

   * - Part
     - Flops before
     - Cells before
     - Cells after
   * - biquad state, four arrays of 16 x 128 in flops, then one RAM of 64 x
       128 on two macros
     - 8,704
     - 44,154
     - 418
   * - hold RAM of 16 x 160 in flops, then the zone RAM of 16 x 328 on six
       macros
     - 2,720
     - 13,656
     - 1,066
   * - ``fw_cond`` itself: delay lines (16 x 7 x 24 flops before), active
       frame group copies, polarity, weight and sum stages, zone FIFO
     - 4,545
     - 32,163
     - 13,791
   * - ``fw_cond_biquad`` datapath: five taps of two 16 x 19 (after, 16 x 18)
       multipliers, sums and rounding, six stages
     - 1,280
     - 24,930
     - 23,358
   * - ``fw_cond_zone``: load and step stages, entry FIFO, and after the
       change the side FIFO, last outputs and fill counts
     - 988
     - 5,734
     - 10,169
   * - result FIFO, 8 x 136
     - 1,101
     - 5,399
     - 5,399
   * - coefficient banks (six macros) and cache
     - 456
     - 1,947
     - 1,947
   * - total
     - 19,794
     - 127,983
     - 56,148

The flat synthesis of ``make -C syn synth-unit UNIT=fw_cond VARIANT=1`` gives
45,609 cells with 14 macros (126,738 with 6 before the RAMs), against a budget
of 40,000, and a setup slack of +849.6 ps at the slow corner before placement.
The table was taken before the biquad and weight products were reduced in
carry-save form (see Conditioning). With the separate multipliers the flat
count was 55,259 cells, the biquad change alone brought it to 46,209 and both
products to 45,737. Moving both into ``fw_booth_csa`` took it to 45,609 (45,593
on the current sources). The
worst setup path runs from a register through a buffer tree of wide fan-out
into the net count sum (``net_sum_r``) of ``fw_cond`` and passes through
neither product. The same run before that move gave +953.4 ps on the same end
point. The hold slack at the fast corner is -2.3 ps on 192 paths, each from a
register straight into a write data pin of the state or zone RAM macros, with
ideal clocks. The clinical variant (``VARIANT=0``) is 55,824 cells with 6
macros (65,189 before the carry-save change). At 4
zones both RAMs stay under the macro threshold, and the side FIFO and the last
outputs are added. What is left is mostly ``fw_cond`` itself, ``fw_cond_zone`` and the
8-entry FIFOs in flops. The budget is not met. ``ZONES`` can be set below the
variant's count for a layout piece, but fewer zones do not make the unit
smaller. At ``VARIANT 1 ZONES 8`` both RAMs fall under the macro threshold
again, and the flow's synthesis step reported 85,304 cells with the 6
coefficient macros before the carry-save change.

``fw_qrarr`` holds three 24-stage CORDIC pipelines of 48 bits, about 35,000
cells each, beside the row buffers of every context in flops. Storage under
Breathing model gives the reasons why the row buffers are not in a RAM.

``fw_pred`` keeps its operands and theta in register-file macros and computes
four exact 32 x 25 products per cycle on one Booth tree (see Prediction). The
table gives the total-body variant before and after the change to the shared
tree, each part synthesized alone with ``make -C syn synth-unit`` (``UNIT`` as
named, ``VARIANT=1``, and ``PARAMS="ZONES 16"`` for ``fw_pred_step``). The line
for the rest is the whole unit less the two parts, so it also holds the
difference that flattening makes.

.. list-table::
   :header-rows: 1

   * - part
     - four lanes
     - shared tree
   * - ``fw_pred``, whole unit
     - 62,589 cells, 12 macros, 8,247 flops
     - 43,465 cells, 12 macros
   * - ``fw_pred_step`` with its products
     - 44,140 cells, 8 macros
     - 23,931 cells, 8 macros
   * - ``fw_pred_solve``
     - 8,090 cells, 4 macros
     - unchanged
   * - ``fw_pred`` and ``fw_pred_rate``, by difference
     - 10,359 cells
     - 11,405 cells

Before the change each of the four ``fw_pred_mac`` lanes was about 6,270
cells, with its own theta vector (256 flops), accumulator and pipeline. The
flops of ``fw_pred_step`` were mostly the earlier predictions of every context
(16 x 7 x 24 = 2,688), the lane theta vectors (1,024) and the lane sum
pipelines (716). The shared tree keeps 672 flops of earlier predictions, 128
of held theta and one sum pipeline of 179, about 1,500 flops in all, so what
is left of ``fw_pred_step`` is mostly the four products themselves. The unit is 3,465
cells over its budget of 40,000. The clinical variant is 38,517 cells with 8
macros. The setup slack is
+838.3 ps at the slow corner. The hold slack at the fast corner is -4.9 ps on
56 paths, each from an ``i_operand`` input straight into a write address pin
of an operand bank macro, with ideal clocks and the default input delay.

Reduced sizes
~~~~~~~~~~~~~

A layout piece past about 40,000 cells can be laid out at a reduced size that
repeats less. Every datapath keeps its full width, and a pipeline loses only
stages that repeat one that stays (CORDIC iterations differ only in the
constant shift of their operands, and Newton steps not at all), so every
distinct path between two flops is still laid out somewhere. The parameters below set the size. Each
defaults to the size of the block, so the block is built as before. A value
outside its range stops elaboration with an error that names the parameter and
the range, and ``make elab`` elaborates every parameter out of range and fails
if one is accepted (``scripts/elab_bounds.sh``). ``PARAMS`` of
``make -C syn synth-unit`` sets them as name and value pairs, for example
``PARAMS="ZONES 4"``, and the run gets a folder of its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Default
     - Range
   * - ``fw_codacc``, ``fw_geom``
     - ``ZONES``
     - ZONES of the variant
     - 1 to the default
   * - ``fw_cond``
     - ``ZONES``
     - ZONES of the variant
     - 2 to the default
   * - ``fw_geom``
     - ``LANES``
     - LANES of the variant
     - 1 to the default
   * - ``fw_qr_ctx``
     - ``CONTEXTS``
     - ZONES of the variant
     - 2 to the default
   * - ``fw_qrarr``, ``fw_qr_ctx`` (``fw_qr_cordic``)
     - ``CORDIC_ITERATIONS`` (``ITERATIONS``)
     - 24 (``CORDIC_ITER``)
     - 1 to 24
   * - ``fw_geom``, ``fw_geom_shift``, ``fw_geom_rsqrt``
     - ``NEWTON_STEPS``
     - 2 (``RSQRT_STEPS``)
     - 1 to 2

A CORDIC of fewer iterations has a smaller gain, so ``fw_qr_cordic`` gives its
two compensation multipliers the constant round(2^24 / K) of its own iteration
count, computed at elaboration by ``cordic_kinv`` in ``fw_pkg``. At 24
iterations that is the specified 10188014, and an elaboration check compares
the two. The pipeline is shorter by one cycle per iteration removed, and
``fw_qrarr`` gives its scheduler the shorter latency. A reciprocal square root
with one Newton step is seven cycles shorter, and ``fw_geom_shift`` and
``fw_geom`` delay their side operands and lane fields by that much less. A
shortened unit does not match the model and is not simulated. It exists to be
laid out.

The table gives the units at full size and at the size that would be laid out,
and the submodules of ``fw_geom`` alone, each synthesized alone in the
total-body variant. Every hold violation before clock tree synthesis ends at an
address pin of a register-file macro, from an input port or a flop.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Cells
     - Macros
     - WC setup WNS (ps)
     - BC hold WNS (ps)
     - Measured by
   * - ``fw_codacc``
     - full size (16 zones, 2 lanes)
     - 86,721
     - 0
     - 969.6
     - 13.7
     - ``make -C syn synth-unit UNIT=fw_codacc VARIANT=1``
   * - ``fw_codacc``
     - ``ZONES`` 4
     - 26,892
     - 0
     - 1,166.9
     - 13.7
     - the same with ``PARAMS="ZONES 4"``
   * - ``fw_geom``
     - ``LANES`` 1
     - 52,334
     - 12
     - 732.7
     - -16.6
     - ``make -C syn synth-unit UNIT=fw_geom VARIANT=1 PARAMS="LANES 1"``
   * - ``fw_geom``
     - ``LANES`` 1, ``NEWTON_STEPS`` 1
     - 43,277
     - 12
     - 737.8
     - -16.6
     - the same with ``PARAMS="LANES 1 NEWTON_STEPS 1"``
   * - ``fw_geom_shift``
     - one lane, no parameters
     - 43,315
     - 0
     - 702.9
     - 13.7
     - ``make -C syn synth-unit UNIT=fw_geom_shift VARIANT=1``
   * - ``fw_geom_table``
     - ``ENTRY_W`` 16, ``ENTRIES`` 1024, ``READS`` 4 (ring table)
     - 2,570
     - 8
     - 1,446.9
     - -16.6
     - ``make -C syn synth-unit UNIT=fw_geom_table VARIANT=1 PARAMS="ENTRY_W 16 ENTRIES 1024 READS 4"``
   * - ``fw_qr_ctx``
     - ``CONTEXTS`` 4
     - 158,036
     - 4
     - 363.0
     - -2.2
     - ``make -C syn synth-unit UNIT=fw_qr_ctx VARIANT=1 PARAMS="CONTEXTS 4"``
   * - ``fw_qr_ctx``
     - ``CONTEXTS`` 4, ``CORDIC_ITERATIONS`` 2
     - 85,468
     - 4
     - 481.5
     - -2.2
     - the same with ``PARAMS="CONTEXTS 4 CORDIC_ITERATIONS 2"``

The full-size ``fw_geom`` (103,606 cells) is listed with the other units in the
README. ``fw_qr_ctx`` has not been synthesized at its full size of 16 contexts.
``VARIANT`` has no effect on ``fw_geom_shift`` and ``fw_geom_table``, which
take no such parameter.

``fw_geom`` with one lane keeps the TOF shift of that lane, whose two Newton
steps are alike, so one lane with one step is the ``fw_geom`` piece.
``fw_qr_ctx`` keeps its three CORDIC pipelines at any size. Pipelines of 2
iterations save about 3,270 cells per iteration removed, but the unit stays
past 80,000 cells with the scale and compensation multipliers of its pipelines
and its own context logic, so it has no piece. Its own logic alone, with the
pipelines as black boxes, is past twice the limit at 16 contexts (README,
Layout), so a piece would need the pipelines as hard blocks and a reduced
context count. The full-size pipelines are laid out as ``cordic_vec`` and
``cordic_rot``.

Breathing model
---------------

``fw_qrarr`` runs the block QR-RLS of every context on one vectoring and two
rotation CORDIC pipelines, following the reference thesis on systolic QR-RLS
identification with CORDIC (Chapter III, Sections B and C) folded onto three
pipelines. The arithmetic is fixed by the interface specification, and this
section describes how the work is scheduled. The unit is built from
``fw_qr_cordic`` (the pipelines), ``fw_qr_scale`` and
``fw_qr_comp`` (forgetting and gain compensation multipliers), ``fw_qr_ctx``
(context banks, row buffer and operand stages), ``fw_qr_sched`` (scheduler) and
``fw_qr_taps`` (history, rows and prediction operands).

Pipelines
~~~~~~~~~

The three pipelines are instances of ``fw_qr_cordic``. With ``VECTORING`` set
the instance decides each direction from the sign of x and records it, and
otherwise it takes the directions from the record of the vectoring pipeline and
also compensates and returns the rotated x. The arithmetic of both is the same.

Every pipeline takes one operation per cycle and returns it 32 cycles later:
three stages of the forgetting multiply (the stored operand times ``FORGET``
with a rounding shift of 16, or theta times sigma0 with a shift of 24 for a
reset), one pre-rotation stage, 24 iteration stages of 48 bits, and four stages
of the gain compensation multiply. Both multipliers split their operand into
four digits, add the partial products in pairs and then in one sum, so no stage
holds more than a 12 x 24 product or one add. An operation can also pass a
value through unchanged, which is how reset constants, solve placements and row
loads reach the RAMs through the same write ports.

The vectoring pipeline sends the pre-rotation bit and each direction bit d_k
as it decides them, straight from its stage registers, and each rotation
pipeline writes them into a direction record of its own. There are two
records, used by alternate jobs. Rotation stage k reads bit k of its job's
record, so a rotation issued one or more cycles after its vectoring finds every
bit already written. The next vectoring into the same record issues no earlier
than the last rotation of the job that used it, which the issue order
guarantees. Because the records sit beside the stages that read them, the
decisions cross between the pipelines from flop to flop, which keeps the long
add or subtract select of every rotation stage inside its own pipeline when
the pipelines are laid out as hard blocks.

Storage
~~~~~~~

Element (l, j) of [R | b], with q = j - l and q = 0 standing for b, lives in
the bank of the pipeline that processes it: the diagonal in the vectoring bank,
b and even q in rotation bank A, odd q in rotation bank B. The scratch triangle
S of the solve has the same layout in three more banks, so there are six 1R1W
banks and each pipeline reads and writes only its own two. The diagonal banks
hold ZONES x 8 words and the others ZONES x 32, all 40 bits wide. The row in
flight of each context (x_1 .. x_8 and x_b, 9 x 40 bits) is kept in flops, read
in the cycle after issue and written by the pipeline outputs.

The row buffer holds ZONES x 9 x 40 bits, 5,760 in the total-body variant, but
it is not placed in ``fw_ram_1r1w``, for three reasons:

* The three pipelines read it in the same cycle, because the vectoring of one
  job overlaps the last rotation pair of the job before.
* It has four write sources, the outputs of the three pipelines and the row
  words from ``fw_qr_taps``. The two results of a rotation pair are written in
  the same cycle, and the vectoring result of a row load can meet the last
  pair of the job before.
* A RAM read returns its data one cycle after the address, so the read would
  have to be made in the issue cycle. That is the cycle in which the job it
  depends on may write its last result, and the RAM returns the old word for
  a read of the address being written. The job would have to issue one cycle
  later, which changes the schedule and adds a cycle to every dependent job.

A word is not tied to one pipeline either. A word that rotation pipeline A
writes at one update level is read by pipeline B at the next, a word that B
writes is read by A or by the vectoring pipeline, and a row load writes the
words in reverse order. Splitting the buffer by pipeline therefore gives no
bank with one reader and one writer. A RAM version would need a copy per read
port and a way to merge four write ports, which the one write port of the
register-file macro does not offer.

A blank bit per row and context stands for the zeros of a reset. The reset row
sets it, and the update and load operations of a blank row, as well as the
model window, read its R_ij (j > i) as 0 instead of the bank word. The bit is
cleared when the last result of the next update of that row is written, and
every bit is set by the hardware reset.

Jobs
~~~~

Work is cut into jobs. A job belongs to one context and issues one vectoring or
pass operation followed by its rotations in pairs (bank A and bank B in the
same cycle), so a job with r rotations takes ceil(r/2) cycles after its first.

.. list-table::
   :header-rows: 1

   * - Job
     - Operations
     - Rotations
   * - update level l
     - vectoring (R_ll, x_l), rotations (b_l, x_b) and (R_lj, x_j)
     - n - l + 1
   * - load row k
     - row k of [R | b] copied into the row buffer, columns reversed
     - n - k + 1
   * - solve level l of row length m
     - vectoring (S_ll, x_l), rotations (S_lb, x_b) and (S_lj, x_j), S_lm
       read as 0
     - m - l + 1
   * - place row length m
     - S_mm = x_m and S_mb = x_b written, solve pair sent
     - 1
   * - reset row i
     - R_ii = sigma0 and b_i = sigma0 theta_i written, row i blanked
     - 1

A sample takes n update jobs. At a block end the solve takes, for m = 1 to n, a
load, m - 1 solve levels and a place, and the reset takes n row jobs. A job
normally waits until the previous job of its context has retired, because it
reads what that job wrote. Two kinds of job become ready as soon as their
predecessor has issued instead. Reset rows do not depend on each other. A load
reads only [R | b], and its first write to the row buffer comes long after the
place before it has read the buffer. The job after the last reset row and the
job after a load wait for the retirement as usual.

A job retires when its last operation is two stages from leaving the
pipelines, 32 cycles after its issue. Its successor can issue two cycles later
at the earliest, in the cycle of the last write, and reads the row buffer and
the banks one cycle after that, so it always sees the written values. The last
update level writes nothing back to the row buffer, because the residual is
not used and a new sample's row may already be arriving there.

Scheduler
~~~~~~~~~

``fw_qr_sched`` keeps the job of each context and picks ready contexts round
robin into a one-entry pick register. The issuer starts the picked job when the
current job is on its last rotation pair, so the vectoring of one job overlaps
the last rotations of the one before. When a job retires, the next job of that
context is derived from the one that finished and becomes ready in the next
cycle. After the last place the context waits for theta from ``fw_pred``. The
theta of one block reset at a time is held in ``fw_qrarr`` until its last reset
row has read it, and a full reset takes ``THETA0`` from the configuration
instead.

A place job needs a slot in the four-entry pair FIFO, and the slot is granted
when the place becomes ready, before the pick. A place that finds no free slot
is written into a wait queue of ``CONTEXTS`` entries, and each slot that
``fw_pred`` frees goes to the head of that queue. Only a place with a granted
slot is eligible for the round-robin pick, and the grant bit is cleared when the
place is picked. Places therefore get slots in the order in which they became
ready, and a freed slot never goes to a later place while another waits. Jobs
of other kinds are picked as usual while places wait.

.. list-table:: Pair slot state
   :header-rows: 1

   * - Register
     - Contents
   * - ``pair_credit_r``
     - free slots not granted to any place, 4 after reset
   * - ``granted_r``
     - one bit per context, set while its ready place holds a slot
   * - ``wait_ctx_r``, ``wait_head_r``, ``wait_tail_r``, ``wait_count_r``
     - the queue of contexts whose ready place waits for a slot

The specification gives the bound of the scheduler under Scheduling bound:
every job retires within J cycles of becoming ready, a place can wait W more
cycles for a pair slot, and a sample with a block end finishes within B(n, C).
J charges a job with the C + 1 jobs of other contexts that can be picked or
issuing before it, each holding the issuer for ceil(n_max / 2) + 1 cycles, and
one cycle more for a model window read, which stops new jobs until the running
one has issued its last operation. W counts the C - 1 places that can be
queued ahead of a place, each of which takes one slot, and a slot frees within
J + T_take cycles while every slot is held. The theta wait T_theta allows 200
cycles for the parameter divisions and theta return (n ratios behind at most 4
divider credits take about 50 cycles with the divider free). The take also waits while the block reset of each context ahead
of it in the theta queue holds the theta register, which lasts until that
reset's last row has issued, each row within a round of the other contexts.

The bound is loose because it charges every job with a full round of other
contexts and every place with the longest slot wait. In the unit smoke test at
order 8 with 16 contexts (``block_end_latency`` of the
``qrarr_smoke_total_body`` suite, ``make test``), a frame in which every
context ends its block takes 2,326 cycles from its first zone item to the model
frame, and any other frame 543 cycles, most of it the operand fetch.

At a block end the array is limited by rotation pipeline A, which takes b and
every even q, so a job of r rotations holds the issuer for ceil(r/2) cycles.
At order 8 one context needs 20 such cycles for its update, 20 for the row
loads, 62 for the solve levels, 8 for the places and 8 for the reset, about
1,900 cycles for 16 contexts. A frame without a block end is limited by the
operand fetch, which reads the 64 operands of each context two per cycle
through the two history banks and the two operand lanes of ``fw_pred``, 512
cycles for 16 contexts.

The figures below are measured by ``test_frame_all_contexts`` of the
``qrarr_total_body`` suite (``make test``), at order 8 with 16 contexts
and eight taps with random lags up to 32, from the cycle in which the parked
item of the last zone of a frame starts to the cycle in which ``mframe`` is
taken. The budgets are those of the latency budget above.

.. list-table::
   :header-rows: 1

   * - Frame
     - Measured, cycles
     - Budget, cycles
   * - without a block end (QR update)
     - 392
     - 600
   * - with a block end in every context (update, solve, theta return)
     - 2,108
     - 2,200

``test_staggered_block_ends`` of the same suite ends the blocks of a third of
the contexts in each frame and sends three frames back to back. From the
first zone item of the first frame to the ``mframe`` of the third it measures
2,701 to 3,026 cycles, against the budget of one frame with a block end and two
without (3,400 cycles), because the solves of the three frames overlap.

In every simulation the assertions of ``fw_qr_sched`` count every cycle and
check W for the slot wait of a place (``slot_within_bound``), J, or J + W for a
place (``job_within_bound``), K(n) (J + 1) + n W (``sequence_within_bound``),
T_theta (``theta_within_bound``) and B (``block_end_within_bound``). A sequence
whose block end takes a model commit is checked against the larger of its old
and new order. SymbiYosys proves the same bounds by k-induction on the
scheduler alone (``formal/fw_qrarr.sby``), with two contexts of order 1 and 2
and with three contexts of order 1 to 3, block lengths 1 to 4, the four pair
slots of the unit and the pipelines replaced by a 2-cycle delay. Each solve
pair enters a model of the pair FIFO 2 cycles after its place, as in
``fw_qr_ctx``, and the consumer takes the head after any delay up to T_take.
Model window reads arrive at any cycle in which none is pending, and a model
commit can change the order and block length of a context in any cycle in which
it starts a full reset or takes theta. T_theta and T_take are assumptions of the
proof.

Taps and samples
~~~~~~~~~~~~~~~~

One sample at a time passes through the row sequencer of ``fw_qr_taps``. It
reads the n tap values from the history, one per cycle, before the new sample
is stored, so a lag of 32 still finds its sample, writes the row into the row
buffer, and starts the update. It then stores the sample and marks the context
for an operand fetch.

The fetch sequencer runs beside the row sequencer and each fetch runs to its
end, so the fetches of a frame overlap its rows as well as the updates in the
array. A context's history must not move under its fetch, so the feeder starts
no row or full reset for a context that is marked or being fetched, and a fetch
waits while a row of its own context is read. The one exception is the full
reset that a theta take starts at a block end. It can clear the history and the
mark under a fetch, but the same take clears the context's sampled flag, so the
prediction of that frame is 0 as after any full reset.

A pick register holds the next fetch, chosen in the cycle before: the oldest
frame slot that holds a marked context and whose bank half may be filled, and
the lowest marked context in that slot. The order and taps of the picked
context are selected from the pick register and loaded into the fetch
sequencer in every cycle in which it is free. A fetch starts from the pick
register when its context is still marked and has no row in the row sequencer,
its slot may still be filled, and no theta return that could start a full
reset of the context is offered in that cycle, since a full theta take is the
only clear that can meet a marked context. These checks are enough for a pick
made a cycle earlier, because a marked context keeps its slot, and a slot that
may be filled loses that only when its half turns busy. Slots leave the ring at
the head only once nothing of them is marked, and new slots join it behind all
the others. The pick adds a cycle to a fetch that finds the sequencer free, and
none between the fetches of a frame.

The theta check (``i_fetch_hold``) holds the start of every fetch, not only that
of the picked context. It is raised in each cycle in which a theta return for
the picked context is offered whose take would be a full take, including the
cycles in which that take is held back by a pinned frame (see Frame slots). No
fetch of any context starts in that window while the context stays the pick,
which changes only to an older slot or to a lower marked context of the same
slot. A take that is not held back is made in the first cycle in which no full
reset starts, which ends the window. A pinned frame costs no latency at the top
level, because ``fw_pred`` takes a model frame as soon as its half is free and
frees its halves in frame order. While a pinned frame waits for its half, the
frame ahead of it holds the other half, so no later slot could fetch either.
The exception is an abandoned frame just ahead of the pinned one. It has the
same half as the frame after it and frees it only when ``fw_pred`` reaches it,
so after a disable a fetch of the next slot can wait that long.

A fetch reads the 8 x n prediction operands of one context, every step of
the longest horizon. The horizon of the frame that a sample counts for is not
known when the sample is taken, because a frame commit applied outside a scan,
or carried by an abandoned frame, can still change ``GATE_CTRL.DELAY`` of that
frame. ``fw_pred`` drops the steps past the horizon of the frame. Each cycle
the fetch reads one tap at the two steps 2p and 2p + 1 and sends them to
``fw_pred`` on operand lanes 0 and 1, so a context of order n takes 4n cycles,
32 at order 8. At step s a tap of lag L needs
the sample L - s - 1 places behind the newest, or the newest sample once L is
within the horizon, so the two steps of one cycle read neighbouring slots of
the ring or the same slot. The history (ZONES x 32 x (y, u)) is therefore held
in two 1R1W RAMs, one for the even slots and one for the odd slots, and the two
reads of a cycle never need different words of one RAM. The rows read a third
1R1W RAM with the same contents, written with the other two at every insert,
so a row never waits for a read port. A fetch fills the bank half of its
frame slot and starts only while that half is not busy in ``fw_pred`` and no
older slot holds it (see Prediction), so the fetches of frame k+1 overlap the
prediction of frame k.

Frame slots
~~~~~~~~~~~

The feeder in front of ``fw_qr_taps`` keeps up to four frames in four frame
slots, from the first zone item of a frame to its ``mframe``. It takes every
zone item of a frame-path context at once into a park of two items per
context, tagged with the item's slot, so a context that is still busy with the
block end of one frame holds up only its own items and the other contexts go
on with the frames behind it. Zone items of unknown zones and aborts are taken
without a park. Whether a parked item is a frame-path sample is decided when it
starts, because a model commit taken at the block end ahead of it can make the
context a host-sample context, whose parked items are then dropped, or change
its ``EXT_SOURCE`` bit. An item of a frame closed before a model commit keeps
the old ``HOST_SAMPLE`` bit in its park entry (``old_host``), set when it is
parked or, for the items already parked, in the cycle in which the commit is
copied, so it is dropped as the Model group rule requires even after the
context has taken the new group. The choice of u between the zone's transaxial signal and
``HOST_U`` is therefore made at the start as well. A host-sample context drops
its parked items even while it is busy, because the fetch of its latest host
sample can wait for a frame slot younger than those items. A context that
leaves host-sample mode with the update in flight is the exception. Its items
of the stamped frame and later ones that were parked after that update started
wait for the theta take that gives it the new group, and then start as
frame-path samples. The items parked before are marked ``old_host`` at the
start of each host sample that the context takes while it still owes a group
that clears its ``HOST_SAMPLE`` bit, because they reached the context while it
was host-sample. They are dropped whether or not that sample ends the block.
An item parked in the cycle of that start is marked with them. A new slot gets
the bank half after that of the last closed frame, and an abort gets the same half as the frame
after it.

One item at a time goes from the feeder into the tap unit, in order of
priority: the full resets pending after reset, idle contexts that take a model
commit, host samples and parked items, lowest context first. A parked item
starts when its context is not busy, not marked for a fetch, not being
fetched and has no record outstanding. It starts a full reset (restart or a
model commit owed at a disabled zone), a row, or nothing when the zone gave no
sample. A restart with a sample leaves the sample parked for the next start,
and an idle context takes a model commit only when no parked item of an
earlier frame is ahead of it. A context that turns idle at the end of a scan
takes it after the items that it had parked by then (``fence_r``). A host
sample is tagged with the slot that is still taking items, or with the next
one.

When a parked item has started, the context owes a record to its slot. The
record is made in the first cycle in which the context is neither solving nor
in the tap unit, which is right after the update of an ordinary sample and
right after the theta take of a sample that ended a block. The context's
sampled flag is then kept as the slot's fresh flag, and one cycle later
``fw_pred_solve`` records the context's current theta version for the slot.
That cycle falls after the ``THETA0`` load of a full reset, so a full take at
a block end records the new version and a fresh flag of 0. The next item of
the context starts only after the record, and its own block end cannot change
the theta until its update and solve have run, so the record always holds the
theta that the context had when it was done with the frame.

The oldest slot offers its ``mframe`` once its last item has been taken and
nothing of it, host samples tagged with it included, is parked, in the tap
unit, marked, fetched or owes a record. The contents are held in a register
while offered. Contexts without a record in the slot, which are the host-sample
contexts, give their sampled flag and their current theta at the hand-over.
Each context keeps the slot of its latest host sample (``host_slot_r``), set
when the sample starts in the tap unit. The offer also waits while a
host-sample context whose latest sample is tagged with the oldest slot is
solving, from the update that ends its block to its theta take, or has its row
written in that cycle. A context takes no host sample while it is busy, marked
or fetched, so its latest sample is the one in flight. Host samples of later
slots go on meanwhile, and the theta given at the hand-over can already hold
the solve of a block that one of them ended, while the operands in the bank
half are those of the latest host sample tagged with the oldest slot. A full
reset or full theta take after that sample leaves those operands from before
the reset, which the prediction reads as 0, so such a context gives a fresh
flag of 0 even when a later host sample has set its sampled flag again. Each
slot keeps per context whether a host sample was tagged with it
(``host_tagged_r``) and whether a full reset has come since the latest one
(``host_stale_r``), both cleared when the slot is handed over. A
context that has left host-sample mode since it dropped its item gives a fresh
flag of 0, because the change took a full reset and its samples from then on
belong to later frames. While the ``mframe`` is offered, a context without a
record in the slot and with its fresh flag set takes no full reset, no idle
model commit and no full theta take, because the flag and the theta that the
hand-over records must stay consistent. The theta return then waits until the
frame is taken. That hold starts with the offered frame, so a context whose
full reset or full theta take falls in the offer cycle itself is handed over
with a fresh flag of 0, as it has no sample since that reset. Updates that do
not end a block may still be running, because the prediction needs only the
operands and theta.

.. list-table:: Feeder state
   :header-rows: 1

   * - Register
     - Contents
   * - ``head_slot_r``, ``tail_slot_r``, ``slot_count_r``
     - ring of the frame slots, the oldest at the head
   * - ``slot_frame_r``, ``slot_abort_r``, ``slot_half_r``, ``slot_closed_r``
     - frame number, abort, bank half, and whether its last item has been
       taken
   * - ``slot_rec_r``, ``slot_fresh_r``
     - per context, whether it has recorded its theta for the slot, and its
       fresh flag
   * - ``park_r``, ``park_count_r``
     - two parked items per context: slot, sample flag, restart, zone
       disabled, dropped under the old host-sample bit (``old_host``), y and u
   * - ``owed_r``, ``owed_slot_r``
     - per context, the slot that is owed a record
   * - ``host_slot_r``
     - per context, the slot of its latest host sample
   * - ``host_tagged_r``, ``host_stale_r``
     - per slot and context, whether a host sample was tagged with the slot,
       and whether a full reset has come since the latest one
   * - ``fence_r``
     - per context, the parked items ahead of a model commit taken at the end
       of a scan
   * - ``next_half_r``
     - bank half of the next closed frame

The slots bound the work in flight but not the order of block ends, and the
solves of the frames in process run side by side in the array (see Frame
limit). A park holds two items, because a context that ends its block in one
frame can have the items of both frames of the next beat waiting. A full park
or a full ring only holds up the items behind it.

Model group
~~~~~~~~~~~

``fw_qrarr`` copies the shadow model group when ``COMMIT.MODEL`` rises and
keeps it until every context has taken it, together with the open frame number
from ``fw_ingress`` as the commit's stamp. Each update of a frame-path context
records whether its sample belongs to the stamped frame or a later one, and
only a block end with such a sample takes the group. A context uses the new copy
from the moment it takes the group, and the old active copy until then. When the last
context has taken it, the new copy becomes the active one and ``model_taken``
pulses for one cycle. ``fw_csr`` must therefore keep the commit pending until
that pulse, because a commit that rises while the previous one is still being
taken is not seen.

Model window
~~~~~~~~~~~~

A read of an [R | b] element stops new jobs from starting. In the first cycle
without an operation the element's bank is read, and the answer follows two
cycles later. Reads of the status word answer in the same way, and reads of
theta are answered by ``fw_pred_solve``.

Prediction
----------

``fw_pred`` predicts every context of a frame from the operands that the tap
unit has fetched and from the theta that each context had when it was done with
the frame. ``fw_pred_step`` holds the operands and computes the steps on
one shared datapath of four products per cycle, and ``fw_pred_solve`` holds
theta. The arithmetic is that of the interface specification and is exact.

Operand banks
~~~~~~~~~~~~~

The operands sit in two 1R1W banks. Bank l holds the steps whose lowest bit is
l, so each bank is written only from operand lane l. An entry is 26 bits: a
reference flag and either the signed operand or, for a reference, the negate
bit and the source step. A bank word of 104 bits holds the entries of four
taps of one step (taps 0 to 3 or 4 to 7), which is what the datapath reads in
one cycle. The taps of a step arrive in order, one per cycle, and each is
written together with the earlier taps of its word, held in flops, and with
zeros above it, because the macro has no write mask. Taps above the order
therefore read as zero within their word. The word address is
{half, context, step / 2, tap / 4}.

Each bank has two halves, and each frame slot of the array gets one of them,
alternating from one closed frame to the next. Every operand carries the half
of its frame. A half is busy from the ``mframe`` that names it until the
prediction of that frame has read it, and the tap unit starts no fetch into a
busy half or into a half that an older frame slot still fills. The fetches of
a frame therefore wait only for the prediction of the frame two ahead of it.
For each half and
context, flops hold the written extent (a written flag, the highest tap and
the highest step), which is cleared when the half is released. An operand
outside the extent reads as zero, as an unwritten entry must.

An abort clears the busy bit of its half but keeps the written extent, and the
array fills the same half for the next frame. The operands of host samples taken after the last
closed frame, in the abandoned frame or while the block is disabled, are
therefore still in the half when the first frame of the next scan is
predicted, which the host-sample rule of the interface specification
requires.

Frame input
~~~~~~~~~~~

A frame sample from ``fw_cond`` is taken into an input register while the
frame ahead of it is still predicted, and its rate bin is formed there and
sent back at once. ``fw_cond`` waits for that bin before it starts the next
frame, so the zone samples of the frame behind reach the array during the
prediction instead of after it. The rate fields of a new frame group are taken
when its first frame enters the register, the other fields when that frame
leaves it for the prediction, and ``o_frame_taken`` pulses then. The group
stays pending in between, so both see the same values. An abort has no rate bin
and leaves the register without one.

Schedule
~~~~~~~~

A step of a context takes two cycles, taps 0 to 3 in the first and taps 4 to 7
in the second, one tap on each of the four products. The contexts go in groups
of four (of ZONES when ZONES is below four). A group computes step 0 of each of
its contexts, then step 1 of each, and so on to step 7, and the next group
follows at once. A step therefore starts ROUND = max(2 x 4, 5) = 8 cycles
after the step before it of the same context.

.. list-table:: Stages of one half of a step
   :header-rows: 1

   * - stage
     - work
   * - issue
     - operand bank read, written extent
   * - read
     - entries from the bank output, earlier predictions and negation, theta
       read in the first half
   * - product
     - ``fw_booth_csa`` with four terms on the registered operands and the
       theta words straight from the store (the upper four held for the
       second half), one sum and one carry row
   * - sum
     - the rows added to the step sum, which the first half starts from the
       rounding half 2^23
   * - done
     - shift by 24, saturation, the earlier prediction written

The prediction of a step is written in the fifth cycle after its first half
was issued, and the read stage of a step issued 5 or more cycles after that
first half sees it, so the 8 cycles of a round leave 3 to spare. Only the four
contexts of the group in flight keep their earlier predictions, in flops of 4
x 7 x 24 bits, one row per context modulo 4. The next group writes a row only
after the last step of the group before it has read it. All four products of a
cycle belong to one context and one step, so they share one theta read, one
row of earlier predictions and one adder. The theta store is read once a step,
in every second cycle, and the other cycles are left to the solve.

The operand banks are read only in the cycle after each read, so they are
built without the hold register that ``fw_ram_1r1w`` otherwise keeps behind a
macro (``HOLD`` = 0). The theta store keeps its hold register, because the
prediction read port of ``fw_pred_solve`` holds its data.

The schedule is fixed. Every context and every step is computed, and the
results of contexts with nothing to predict and of steps past the horizon are
dropped. The last issue is at cycle ZONES / 4 x 8 x 8 - 1, and the done pulse
comes with the last result 5 cycles later. A run takes 261 cycles in the
total-body variant (``pred_step::test_fetch_overlaps_prediction`` prints it)
and, by the same count, 69 in the clinical one.

The first and the last step of every predicted zone are weighted and summed
as they come out, so Chat and Chat1 are ready a few cycles after the run.

Theta versions
~~~~~~~~~~~~~~

``fw_pred_solve`` keeps up to four versions of the theta of each context in
one 1R1W RAM of 4 x ZONES words of 256 bits: the current version, the versions
recorded for the frames in process and the version that a solve is building. A
record from ``fw_qrarr`` copies the number of the context's current version
for one frame slot, and the ``mframe`` of that slot moves the recorded numbers
into the snapshot of its half, taking the current version for a context
without a record. No write goes to a recorded or snapshot version until the
half is released. A solve builds its version by a read-modify-write for each
quotient, starting from the current version, and makes it current with its
last quotient unless a pivot was below the floor. A full reset writes
``THETA0`` into a free version and makes it current. The prediction of frame k
therefore reads the theta of frame k even when a solve of a later frame or a
full reset has already replaced it, and assertions check that no write hits a
recorded or snapshot version and that each slot records a context once.

Four versions are enough. The three frames that can be in process refer to at
most three versions of a frame-path context, the newest of them current.
Three different ones need two changes within three frames, a block end and a
full reset or two full resets, and then no solve can be in flight, because
block ends are at least four samples apart, a full reset restarts the count
and a reset starts only after the context's solve has been taken. A
host-sample context has no records, only the snapshots of the two halves, the
current version and a solve.

The read port serves, in order, the prediction (one read per step start), the
quotients, the theta return and host reads. Ratio results wait in the four
slots that the divider reserves, and each credit goes back when its result has
been taken. A full reset takes the write port in its cycle, and a quotient
write waits for the next.

Trace
-----

``fw_trace`` is split into record assembly (``fw_trace_rec``) and the write
master (``fw_trace_axi``). Every input is always accepted, so the frame path
never waits on host memory.

Record assembly
~~~~~~~~~~~~~~~

A frame reaches the writer in three parts, in frame order on each input: the
close from ``fw_ingress`` with the extended time of the closing tag (up to
LANES per cycle), the ZONES center of distribution results that ``fw_cond``
takes from ``fw_div`` with their sums, and the frame result of ``fw_gate`` when
the marker request is taken. Closes wait in a 4-entry queue with one write
port per lane.

The record buffer has 16 slots. Each slot holds the zone words of one frame in
a 1R1W RAM (one entry per zone, 128 bits in the clinical variant and 288 in the
total-body variant) and the four header words in flops. The first zone result
of a frame takes the lowest free slot from a free mask, and the zone results
are written into it as they arrive. If no slot is free the frame is marked
lost, which the frame limit rules out inside the block. An abort item between
frames leaves nothing behind, and one that found a frame half staged would
free its slot. When the last zone arrives, the slot, the lost flag and the
below-threshold flags go into a staged queue.

The frame result pops the staged queue and the close queue in the same cycle
and forms the header. The record is taken when ``CTRL.TRACE_ENABLE`` is set,
the frame was not lost and fewer than 8 taken records are held. A taken record
writes its header into the slot and its slot number into the record queue. In
the total-body variant it also writes the frame's polarity vector and
disagreement bits into a 16 x 32 register file by slot, which is read with
every zone word and gives bits 32 and 33 of the last word of each zone.
Otherwise the slot is freed, and the record counts as an overflow if the
enable was set. A slot is freed again when the write master has read its last
beat or has left the record out. Staging therefore always has a free slot,
because at most 1 + LANES frames are in process (`Frame limit`_).

Write master
~~~~~~~~~~~~

The head of the record queue is discarded while the enable is clear, waits
during an error drain, is dropped as an overflow when the ring is full on the
issue pointer, or is issued. An issue loads the address register with
{base[63:12] + offset[25:12], offset[11:0]}, where the offset is the issue
pointer shifted by 7 or 10, and puts the slot in a four-entry write queue. An
overflow at the queue head waits while a frame result is being processed, so
the two sources of overflow never pulse in the same cycle.

A beat reader takes slots from the write queue and issues one buffer read per
cycle, header words first and then every word of every zone, while the
four-entry beat FIFO in front of ``WDATA`` has room for the read in flight. The
zone word is selected from the RAM entry after the read. The slot is released
as its last read is issued. The read captures the RAM word at the end of that
cycle, and a new owner can write the slot one cycle later at the earliest.

The outstanding count rises when an address is loaded and falls at each write
response, so a loaded address that waits for ``AWREADY`` counts. An OKAY
response moves the head unless an error drain is running. A response that is
not OKAY starts the drain. Every response in the drain pulses the drop output,
and when the count reaches zero the issue pointer is loaded from the head. A
``TRACE_SLOTS`` write clears both pointers and the drain, and marks every
outstanding burst stale, so its response is taken without effect.

The overflow, drop and error outputs are registered one-cycle pulses, at most
one of each per cycle, and ``fw_csr`` counts them.
