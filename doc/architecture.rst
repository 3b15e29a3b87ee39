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
   :widths: 14 56 16 14

   * - Unit
     - Job
     - Rate
     - This build
   * - ``fw_csr``
     - AXI4-Lite slave, shadow and active configuration, commit and pending,
       table write ports, counters, interrupt
     - one read and one write in flight
     - present
   * - ``fw_ingress``
     - lane parse, word classes, time-tag continuity and wrap, frame counting,
       commit capture and epoch, bank credit check, enable and abort
     - LANES words per cycle
     - present
   * - ``fw_geom``
     - ring coordinate lookup, axial midpoint, axial window, zone select,
       weight
     - LANES events per cycle, fixed latency
     - present, axial only
   * - ``fw_codacc``
     - per-zone sums in two frame banks, lane merge, drain to the divider
     - LANES events per cycle
     - present
   * - ``fw_div``
     - shared pipelined divider for centers of distribution and solve ratios,
       count threshold
     - one division per cycle
     - present
   * - ``fw_cond``
     - hold, baseline, biquad cascade, polarity, weight, combined signal
     - one biquad section per cycle
     - present
   * - ``fw_gate``
     - thresholds, hysteresis, reject decision, marker request
     - one frame at a time
     - fixed thresholds only
   * - ``fw_tag``
     - gate field write, marker insertion, output register, gate statistics
     - LANES words per cycle
     - present
   * - ``fw_qrarr``
     - folded QR-RLS array, CORDIC pipelines, context RAM, regressor taps,
       solve pass
     - one vectoring and two rotations per cycle
     - present
   * - ``fw_pred``
     - solve ratios, theta return, multi-step prediction, residual, rate
       estimate
     - one prediction step per cycle
     - not built
   * - ``fw_trace``
     - per-frame records to a host ring buffer over ``m_axi``
     - one record per frame
     - not built

Common cells sit behind wrappers in ``rtl/common``. ``fw_ram_1r1w`` is a
behavioral model in simulation. When synthesized for ASAP7 it maps an array over
4,096 bits onto tiles of the 128 x 64 register file macro (``fw_ram_1r1w_macro``)
and keeps smaller arrays in flops. ``fw_ram_1rw`` is the single-port wrapper for
the units that are not built yet. ``fw_fifo`` is a show-ahead FIFO in flops, and
``fw_reg_slice`` is a full-throughput skid buffer with registered outputs.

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
``fw_tag`` can take it and, if it contains a closing tag, when a bank credit is
available. The accepted beat goes to ``fw_tag`` with two flags per lane:
``retag`` for a well-formed event while enabled, and ``dwell`` for a time tag
while enabled. The enable is sampled with the beat, so a later change never
reaches a beat that was already accepted.

``fw_tag`` writes the inline gate into every lane flagged ``retag`` and passes
every other lane unchanged. When ``fw_gate`` offers a marker, the tagger sends
the marker as a beat of its own ahead of the waiting input beat and switches the
inline gate in the same cycle. The reset of the inline gate at an enable travels
in band. Ingress flags the first beat it forwards after the enable takes effect,
and the tagger tags that beat from a cleared gate. A marker that already sits in
the output register at the enable therefore keeps its place in the order, and
the stream alone tells which gate every event carries. The output leaves through a register slice.
Because the marker takes one output slot, the input loses at most one beat per
marker. The tagger also reports, per accepted output beat, the current inline
gate with the number of retagged events and dwell tags it carried, which
``fw_csr`` adds to the per-gate counters.

Frame path
----------

Ingress sends the frame path one lane record per word slot, with a kind of
NONE, EVENT, CLOSE or ABORT, the frame number and the configuration epoch.
This interface has no back-pressure, because ``fw_geom`` and ``fw_codacc``
run at the full event rate. The frame close travels in band at the exact lane,
so ``fw_codacc`` switches bank at the right event.

``fw_geom`` is a four-stage pipeline: coordinate read, midpoint sum, window
and zone compares, and lowest-zone select. The ring table has one copy per
read port (two per lane). When the first lane of a newly stamped frame arrives,
it is compared against the shadow values in the same cycle in which the active
copy takes them, so both lanes of a beat that straddles the swap see the right
values.

``fw_codacc`` merges the lanes of one beat that hit the same zone, so every
zone register takes at most one add per cycle. The 48-bit sums are split 24/24
with a registered carry. The upper half settles one cycle after the last add,
and drain requests reach the drain queue one cycle after the close, so a drain
never reads a half-settled sum. At a close the open bank passes to the drain
side, which sends ZONES requests to ``fw_div`` and clears the bank on the edge
that loads its last zone. A second close in the same beat queues a zero frame
behind the drain without a bank. On an abort the open bank is cleared and one
abort item follows the earlier requests. Back-to-back aborts fold into one at
the tail of the queue, which leaves the same state downstream.

``fw_div`` is one restoring divider with one quotient bit per pipeline stage,
fed round-robin by two requesters: center-of-distribution requests and, later,
solve ratios from ``fw_pred``. Sign handling, the threshold compare and an
overflow check that selects saturation sit in stages ahead of the 32 divide
stages. A port without a free result credit steps aside, so a waiting port is
served within two cycles and results leave each port in request order.

``fw_cond`` keeps per-zone hold values, baselines and biquad states, and runs
one section per cycle. It sends one frame sample to ``fw_gate`` per closed
frame and, for the QR array, one zone sample per zone, which ``fw_qrarr``
takes as described under Breathing model. ``fw_gate`` computes the amplitude gate,
the hysteresis and the reject decision and sends one marker request per
closed frame. Abort items reset the scan state in ``fw_cond`` and ``fw_gate``
and produce no marker.

Every item carries its frame number, zone and a last-of-frame flag. Every unit
takes frames in order, and a unit may start frame k+1 while a later unit still
works on frame k.

Bank credits
~~~~~~~~~~~~

Ingress holds one credit after reset, which stands for the bank that is not
open. A beat that contains a closing tag is accepted only with a credit and
spends it. ``fw_codacc`` returns the credit when the drained bank is cleared
and its drain, with any zero frame queued behind it, has been handed to
``fw_div``. Two frames can therefore be held at once, and a frame shorter than
the processing time stalls the input at its closing beat. The stall is counted
and nothing is lost.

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
     - ``close``
     - ``frame_close_t``
     - One per closed frame, with the extended time of the closing tag. Always
       accepted.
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
   * - ``fw_cond`` to ``fw_pred``
     - ``frame``
     - ``frame_sample_t``
     - One per closed frame or abort, after its zone items.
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
     - ``pred_operand_t``
     - Prediction operands of each context and step, written while the array
       runs, for steps 1 to H (``step`` = h - 1, H set by ``i_fetch_skip``)
       and taps 0 to n-1 of every context that took a sample. Always accepted. An operand that needs the
       prediction of step h - L_i has ``use_pred`` set, that step minus one in
       ``src_step`` and the tap's ``negate``, which ``fw_pred`` applies. Any
       other operand is the signed value itself, negation applied.
   * - ``fw_qrarr`` to ``fw_pred``
     - ``mframe``
     - ``model_frame_t``
     - One per frame or abort, when every context has taken the frame's
       sample, its operands have been written, and any solve that the frame
       started has returned its theta. ``fresh[z]`` is set when context z has taken a sample since its last
       full reset. ``fw_pred`` accepts it only after it has read the
       operands of that frame, because the next frame's operands overwrite
       them.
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
     - Zone samples from ``fw_cond`` (``zone_sample_t``).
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
   * - ``i_fetch_skip``
     - in
     - 8 - H, the prediction steps left out of the operand fetch (0 fetches
       all 8).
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
     - Prediction operands (``pred_operand_t``). Always accepted.
   * - ``o_mframe_valid``, ``o_mframe``, ``i_mframe_ready``
     - out
     - Frame completion (``model_frame_t``).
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
     - Ratio results, always taken. One credit pulse per result.
   * - ``o_pivot_valid``, ``o_pivot_ctx``
     - out
     - One-cycle pulse per solve with a pivot below the floor.
   * - ``i_theta_rd_ctx``, ``o_theta_rd``
     - in, out
     - Prediction read. ``o_theta_rd`` holds the 8 parameters of the
       context given one cycle earlier.
   * - ``i_host_rd_valid``, ``i_host_rd_addr``
     - in
     - Model window read, same request as ``fw_qrarr`` gets.
   * - ``o_host_rd_valid``, ``o_host_rd_data``
     - out
     - Answer one cycle later to reads of offsets 0x180 to 0x19F only.

``fw_pred`` joins the frame group owners (``OWNER_PRED``), because it uses the
delay, prediction enable, residual limit, rate registers, polarity and weights
of each frame.

Configuration epochs
--------------------

``fw_csr`` drives the shadow frame group to every owner and keeps it stable
while the commit is pending. The owners are ``fw_ingress``, ``fw_geom``,
``fw_div``, ``fw_cond`` and ``fw_gate``. Only ``fw_ingress`` captures a commit,
at the next frame start, and it toggles a one-bit epoch that every item of the
frame carries. Each other owner keeps an active copy and an active epoch. When
an item with a different epoch reaches it, the owner processes that item with
the shadow values, copies the shadow into its active copy and reports that it
has taken the group. ``fw_cond`` reports only after its coefficient bank copy
is done. ``fw_csr`` clears the pending bit once all five owners have reported.

When the block is not scanning, ingress applies a commit at once by sending an
ABORT lane that carries the new epoch. The abort item travels through every
owner like a frame and leaves no marker. The same item is sent on a disable
while scanning, so a commit that was captured by the abandoned frame still
reaches every owner. One epoch bit is enough, because a new commit cannot be
requested until the previous one has been taken everywhere.

``fw_qrarr`` takes the model group as described under Breathing model. The
register block in this build still clears the pending bit in the cycle after
the commit instead of waiting for ``model_taken``.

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
   * - prediction, 16 contexts x 8 steps
     - 150
   * - gate decision and marker insertion
     - 30
   * - total
     - about 2,600

In this build the geometry, drain, division, conditioning, QR array and gate
steps are present, and ``fw_qrarr`` returns each frame's model frame only to a
tied-ready sink, so the marker does not yet wait for the array.
``test_marker_latency`` measures the real figure.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Organization
     - This build
   * - ring coordinate table
     - ``fw_geom``
     - RINGS x 16, one 1R1W copy per read (2 x LANES)
     - present
   * - coefficient table
     - ``fw_cond``
     - 2 banks x 16 rate bins x 4 sections x 5 coefficients x 18, 1R1W
     - present
   * - transaxial coordinate table
     - ``fw_geom``
     - 1024 x 32, one copy per read (4), total-body only
     - not built
   * - reciprocal square root seed
     - ``fw_geom``
     - constant table per lane
     - not built
   * - context RAM
     - ``fw_qrarr``
     - six 1R1W banks of 40 bits, two of ZONES x 8 and four of ZONES x 32
     - present
   * - regressor history
     - ``fw_qrarr``
     - ZONES x 32 lags x (y, u) x 24, 1R1W
     - present
   * - prediction operand banks
     - ``fw_pred``
     - 8 banks x ZONES x 8 steps x 24, flops
     - not built
   * - histogram (Fenwick tree)
     - ``fw_gate``
     - 256 nodes x 58, 1R1W
     - not built
   * - learning window
     - ``fw_gate``
     - 1024 frames x (bin, 48-bit weight), 1R1W
     - not built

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

Breathing model
---------------

``fw_qrarr`` runs the block QR-RLS of every context on one vectoring and two
rotation CORDIC pipelines, following the reference thesis on systolic QR-RLS
identification with CORDIC (Chapter III, Sections B and C) folded onto three
pipelines. The arithmetic is fixed by the interface specification, and this
section describes how the work is scheduled. The unit is built from
``fw_qr_vec`` and ``fw_qr_rot`` (pipelines), ``fw_qr_scale`` and
``fw_qr_comp`` (forgetting and gain compensation multipliers), ``fw_qr_ctx``
(context banks, row buffer and operand stages), ``fw_qr_sched`` (scheduler) and
``fw_qr_taps`` (history, rows and prediction operands).

Pipelines
~~~~~~~~~

Every pipeline takes one operation per cycle and returns it 32 cycles later:
three stages of the forgetting multiply (the stored operand times ``FORGET``
with a rounding shift of 16, or theta times sigma0 with a shift of 24 for a
reset), one pre-rotation stage, 24 iteration stages of 48 bits, and four stages
of the gain compensation multiply. Both multipliers split their operand into
four digits, add the partial products in pairs and then in one sum, so no stage
holds more than a 12 x 24 product or one add. An operation can also pass a
value through unchanged, which is how reset constants, solve placements and row
loads reach the RAMs through the same write ports.

The vectoring pipeline writes the pre-rotation bit and each direction bit d_k
into a direction record as it decides them. There are two records, used by
alternate jobs. Rotation stage k reads bit k of its job's record, so a rotation
issued one or more cycles after its vectoring finds every bit already written.
The next vectoring into the same record issues no earlier than the last
rotation of the job that used it, which the issue order guarantees.

Storage
~~~~~~~

Element (l, j) of [R | b], with q = j - l and q = 0 standing for b, lives in
the bank of the pipeline that processes it: the diagonal in the vectoring bank,
b and even q in rotation bank A, odd q in rotation bank B. The scratch triangle
S of the solve has the same layout in three more banks, so there are six 1R1W
banks and each pipeline reads and writes only its own two. The diagonal banks
hold ZONES x 8 words and the others ZONES x 32, all 40 bits wide. The row in
flight of each context (x_1 .. x_8 and x_b, 9 x 40 bits) is kept in flops, read
at issue and written by the pipeline outputs.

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
     - R_ii = sigma0, b_i = sigma0 theta_i, R_ij = 0
     - n - i + 1

A sample takes n update jobs. At a block end the solve takes, for m = 1 to n, a
load, m - 1 solve levels and a place, and the reset takes n row jobs. Every job
except a reset row waits until the previous job of its context has left the
pipelines, because it reads what that job wrote. Reset rows do not depend on
each other and issue back to back, and the job after the last one waits for it
to leave.

Scheduler
~~~~~~~~~

``fw_qr_sched`` keeps the job of each context and picks ready contexts round
robin into a one-entry pick register. The issuer starts the picked job when the
current job is on its last rotation pair, so the vectoring of one job overlaps
the last rotations of the one before. When the last operation of a job leaves
the pipelines, the next job of that context is derived from the one that
finished and becomes ready in the next cycle. A place job is picked only with a
free slot in the four-entry pair FIFO. After the last place the context waits
for theta from ``fw_pred``. The theta of one block reset at a time is held in
``fw_qrarr`` until its last reset row has read it, and a full reset takes
``THETA0`` from the configuration instead.

With C contexts, n_max the largest order in use and L the issue-to-retire
latency of a job (34 cycles), every job leaves the pipelines within

::

   J = (C + 2) * (ceil(n_max / 2) + 1) + L + 2

cycles of becoming ready: at most C + 1 jobs of other contexts are picked or
issuing before it, each holding the issuer for at most ceil(n_max / 2) + 1
cycles. A context of order n runs K(n) = n + n(n + 1)/2 + 2n jobs for a sample
with a block end (n for a sample without), so its update, solve and reset
finish within

::

   B(n, C) = K(n) * J + T_theta

cycles of its sample reaching the array, where T_theta is the time from the
last solve pair to the theta return through ``fw_pred_solve`` and ``fw_div``
(n ratios behind at most 4 divider credits, about 50 cycles with the divider
free). At order 8 with 16 contexts J = 126 and K = 60, so B is a worst case of
about 7,600 cycles plus T_theta. The bound is loose because it charges every
job with a full round of other contexts. In the unit smoke test at order 8
with 16 contexts and H = 8, a frame in which every context ends its block takes
2,616 cycles from its first zone item to the model frame, and any other frame
1,202 cycles, which is the time of the operand fetch. Each model window read can
delay the issue of new jobs by up to ceil(n_max / 2) + 2 cycles.

``sequence_within_bound`` and ``job_within_bound`` in ``fw_qr_sched`` check B
(without T_theta) and J in every simulation, leaving out the cycles in which a
model window read holds the issue. A sequence whose block end takes a model
commit is checked against the larger of its old and new order. SymbiYosys checks J on the
scheduler alone with two contexts, orders 1 and 2, block lengths 1 to 4 and the
pipelines replaced by a 2-cycle delay, as a bounded check to a depth of 32
cycles from reset (``formal/fw_qrarr.sby``). A solve first reaches its theta
return at step 17, so the depth covers complete sequences of both contexts.

Taps and samples
~~~~~~~~~~~~~~~~

One sample at a time passes through ``fw_qr_taps``. It reads the n tap values
from the history RAM (ZONES x 32 x (y, u), one read per cycle) before the new
sample is stored, so a lag of 32 still finds its sample, writes the row into
the row buffer, and starts the update. It then stores the sample and reads the
H x n prediction operands while the update runs, H being 1 plus
``GATE_CTRL.DELAY`` (8 while a frame commit is pending, so either setting is
covered). A feeder in front of it takes,
in order of priority, the full resets pending after reset, idle contexts that
take a model commit, host samples and zone items. A zone item waits while its
context is busy. After the last item of a frame the feeder waits until every
operand of the frame has been fetched and no context is in a solve or waiting
for theta, and then offers ``mframe``. Updates that do not end a block may
still be running, because the prediction needs only the operands and theta. It takes no item of the next frame
before ``fw_pred`` has accepted ``mframe``, so the operands of frame k stay in
the prediction banks until then.

Model group
~~~~~~~~~~~

``fw_qrarr`` copies the shadow model group when ``COMMIT.MODEL`` rises and
keeps it until every context has taken it. A context uses the new copy from the
moment it takes the group, and the old active copy until then. When the last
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

Trace
-----

``fw_trace`` is not built. It will take every frame record into a small FIFO,
dropping a whole record and counting an overflow when the FIFO or the ring is
full, so the frame path never waits on the write master. It keeps a write
pointer ahead of the head and tests for a full ring on it, and the head moves
only over contiguous records with OKAY responses. On an error response it
stops, drains, rewinds to the failed slot and counts the failed and later
records as dropped. In this build ``m_axi`` is held idle at the top level.
