Fireweed-DDG design review
==========================

The architecture was reviewed against the requirements before design work began,
by working concrete cases through it. Every finding was accepted and its fix is
part of the architecture and the interface specification. A second review of
the same architecture added the cases SR-1 to SR-5. The two-lane operand fetch
and the input hold at 8 frames in process were reviewed the same way when they
were added, which gave the cases AR-1 and AR-2. The frame limit taken from the
latency budget and the double-buffered prediction were reviewed before their
design began (DR-16 to DR-19). Each later change, the input hold at one frame
in process, the pair slot queue of the scheduler, the shared accumulator
adders, the conditioning state in RAM, the rebuilt prediction and the tap unit
with separate row and fetch sequencers, was then
reviewed independently of its design (CR-1 to CR-17).
The conditioning products in Booth rows, the two prediction fixes and the
prediction datapath shared by the four taps of a step were reviewed the same
way (CR-18 to CR-30). The drain rule of the input hold was reviewed against
the measured miss of the short frames before its design began (DR-20 and
DR-21), and independently of its design once it was built (CR-31 to CR-34).
That review also worked a beat that closes two frames in the cycle of the
marker pulse of the frame ahead, from 4 cycles before the pulse to 4 after,
and found the rule kept, which ``dv/unit/ingress/test_ingress.py``
``test_two_closes_at_marker_pulse`` checks.
Automatic polarity was reviewed before its design began (DR-22 to DR-26), and
independently of its design once it was built (CR-35 to CR-40). CR-41 and
CR-42 are faults of the breathing model found in the built design, and CR-43
a marker that left ahead of its closing beat while the output was stalled.
A marker latency miss with block ends in different frames gave DR-27, which
the overlap of block-end work across frames in the model path fixes.
CR-44 to CR-51 are faults of that overlap found in the built design, and
CR-52 a fault of the split into hard blocks found in a layout.

Tests are named by file and function. Top-level tests run in both variants
unless the case needs the total-body variant. A test named as failing is in the
testbench's list of known failures for the variants given, and it covers its
case only where it passes. A case with no passing test is marked not covered.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A frame commit lands while frame k is still in the frame path. Units
       swap at different frames, so frame k+1 mixes two configurations.
     - high
     - Only ingress captures a commit, at the next frame start, and stamps a
       one-bit epoch in band. Each unit swaps when the stamped frame reaches
       it, and pending clears when every owner has swapped.
     - ``dv/top/test_frame.py`` ``test_commit_random_midscan`` and
       ``dv/top/test_reconfig.py`` ``test_reconfig_random``, which also changes
       the model group, in both variants.
   * - DR-2
     - Total-body, frame length 1. One beat carries two closing tags while
       only one bank is free, so a third bank would be needed.
     - high
     - A frame that opens and closes inside one beat takes no bank and is
       sent downstream with zero sums.
     - Bank ownership assertions in ``fw_codacc``, and the bank ownership and
       credit proofs in ``formal/fw_codacc.sby`` (``make formal``),
       ``dv/top/test_stream.py`` ``test_two_closes_one_beat`` in both
       variants, and ``dv/top/test_trace.py``
       ``test_double_closes_back_to_back`` (runs of double-close beats back to
       back, every marker and record against the model and the stimulus) in
       both variants.
   * - DR-3
     - A model commit while zones or the block are disabled never reaches a
       block boundary. It stays pending and every later model write is
       refused.
     - high
     - Idle contexts take the model group at once with a reset.
     - ``dv/top/test_reconfig.py`` ``test_commit_with_disable``, and
       ``test_commit_idle_contexts`` (zones and then the block disabled) in
       both variants. ``dv/top/test_regs.py``
       ``test_commit_while_disabled`` and ``dv/top/test_model.py``
       ``test_model_commit_idle`` and ``test_model_commit_running`` in both
       variants, and ``dv/unit/qrarr/test_qrarr.py`` ``test_model_commits``
       in both variants.
   * - DR-4
     - A trace burst gets an error while a later one succeeds, so the head
       publishes the failed slot, or a full test on the head lets records
       overwrite unread slots.
     - high
     - Separate write pointer with the full test on it, head advance over
       contiguous OKAY records only, and drain, rewind and drop count on an
       error.
     - ``dv/top/test_trace.py`` ``test_trace_overflow`` in both variants and
       ``test_trace_error_rewind`` in both variants, and
       ``dv/unit/trace/test_trace_writer.py`` ``test_error_rewind``.
   * - DR-5
     - Host memory holds the write response for several frames. The trace
       FIFO fills and back-pressure reaches ``s_axis``.
     - medium
     - The trace writer always accepts a record and drops a whole record,
       counted, when its FIFO is full.
     - ``dv/top/test_trace.py`` ``test_trace_stalled_master`` in both
       variants.
   * - DR-6
     - Enable cleared mid-frame and set again. The open bank keeps its partial
       sums, which leak into the first frame of the next scan.
     - medium
     - Disable abandons the open frame and clears its bank. Closed frames
       still finish.
     - ``dv/top/test_stream.py`` ``test_enable_toggle_midframe`` in both
       variants.
   * - DR-7
     - With a filter delay of 3 frames, the retrospective gate of frame k
       describes frame k-3 but is stamped k.
     - medium
     - The marker sent after frame k is stamped k - D, with D from
       ``GATE_CTRL.DELAY``.
     - ``dv/top/test_frame.py`` ``test_marker_delay_stamp`` (D of 0 and of the
       filter's delay, stamps against the rule, gates against the model, and
       better agreement with the phantom's true gate at the filter's delay)
       in both variants.
   * - DR-8
     - A u tap in a multi-step prediction reaches past the newest sample, and
       the RTL and the model would each invent a value.
     - medium
     - Such a u tap uses the newest u, held. A y tap uses the earlier steps'
       predictions.
     - ``dv/unit/pred/test_pred_step.py`` ``test_u_taps_past_newest``,
       ``dv/unit/qrarr/test_qrarr.py`` ``test_taps_past_newest`` and
       ``test_fetch_every_step`` in both variants, and ``dv/top/test_gating.py``
       ``test_u_taps_past_newest`` in both variants.
   * - DR-9
     - The reference plant needs negated output lags. Taps without a sign
       converge to parameters of the wrong sign.
     - medium
     - A negate bit per tap (``TAP[i].NEGATE``), used in update and
       prediction.
     - ``dv/top/test_model.py`` ``test_plant_noiseless`` and
       ``test_plant_noise`` in both variants, and
       ``dv/unit/qrarr/test_qrarr.py`` ``test_plant_sweep``.
   * - DR-10
     - At a block end the array must reset with sigma0 times the new theta,
       but no path returns theta to it and the scheduler bound ignores the
       division round trip.
     - medium
     - A theta channel from ``fw_pred`` to ``fw_qrarr``. The reset waits for
       it and the bound includes the round trip.
     - ``dv/top/test_model.py`` ``test_block_end_theta`` in both variants,
       and ``dv/unit/qrarr/test_qrarr.py`` ``test_random_sweep`` (theta
       returns delayed by up to 40 cycles). The scheduler bound with the
       theta wait is proved in ``formal/fw_qrarr.sby`` for up to three
       contexts of order 1 to 3 and asserted in every simulation.
   * - DR-11
     - Eight long-lag taps with a horizon of 8 need 1,024 history reads
       through one port, far over the prediction budget.
     - medium
     - The tap unit prefetches prediction operands into per-tap banks while
       the array runs.
     - ``dv/top/test_gating.py`` ``test_latency_order8``
   * - DR-12
     - The solve reads rows and the scratch triangle from the same three
       banks and needs more reads than the banks have cycles.
     - medium
     - Six 1R1W banks, [R | b] and scratch separate for each pipeline.
     - ``dv/top/test_gating.py`` ``test_latency_order8`` for the marker
       latency at order 8, and ``dv/unit/qrarr/test_qrarr.py``
       ``test_frame_all_contexts`` (block-end completion at order 8 with every
       context, within the latency budget of the array) in both variants.
       The netlist of ``make -C syn synth-unit UNIT=fw_qr_ctx VARIANT=1
       PARAMS="CONTEXTS 16" SYNTH_BLACKBOXES=fw_qr_cordic`` on 5db173b holds
       the six banks, an [R | b] bank and a scratch bank for each of the
       three pipelines, in 18 register-file macros. That each pipeline reads
       only its own two banks was checked by reading.
   * - DR-13
     - The TOF shift needs a reciprocal of the LOR length per event, and no
       datapath gives it without a divide operator.
     - medium
     - A per-lane reciprocal square root pipeline (seed table and Newton
       steps) in ``fw_geom``.
     - ``dv/top/test_geometry.py`` ``test_tof_positions_random`` (random
       crystal pairs at every TOF bin, three bin widths) and
       ``test_tof_extremes`` (L of 0 and 1, the longest LOR, every exponent
       of the reciprocal square root, clamped positions), total-body, against
       the sums of every trace record. ``dv/unit/geom/test_geom_shift.py`` for
       the unit.
   * - DR-14
     - Equal-count and quiescent thresholds from a running-sum scan of the
       histogram RAM form a loop that searches a RAM.
     - low
     - A Fenwick tree with fixed-step add, remove and descent.
     - ``dv/unit/gate/test_gate.py`` ``test_equal_count_descent`` and
       ``test_quiescent_descent``, ``dv/top/test_gating.py``
       ``test_histogram_thresholds``
   * - DR-15
     - R = sigma0 I implies a covariance of sigma0^-2 I, not sigma0 I, except
       at sigma0 = 1.
     - low
     - The specification states the reference thesis convention (initial
       data matrix sigma0 I) and the model follows it.
     - ``dv/top/test_model.py`` ``test_sigma0_convention`` (sigma0 = 1 and
       8 against ``numpy.linalg.lstsq``) in both variants.
   * - SR-1
     - A commit is captured at the start of a frame and the block is disabled
       in that frame. Later units never see the stamped frame, the commit
       stays pending, and setup writes for the next bed are refused.
     - high
     - The disable sends an in-band abort item with the epoch through every
       owner, so each takes the group. The same item applies commits made
       while not scanning.
     - ``dv/top/test_regs.py`` ``test_disable_after_capture`` and
       ``test_commit_while_disabled`` in both variants.
   * - SR-2
     - The host rewrites one rate bin and commits. The newly active bank holds
       stale or power-up values in every other bin.
     - high
     - A bank swaps only if the table was written. After a swap the active
       bank is copied into the shadow bank, and the commit stays pending until
       the copy is done.
     - ``dv/top/test_frame.py`` ``test_coef_partial_update``
   * - SR-3
     - Event-weighted histogram nodes of 32 bits wrap within a window of
       large frames, giving wrong thresholds with no error flag.
     - high
     - Frame weights are stored at the full 48-bit count width, and the nodes
       and total are 58 bits wide.
     - ``dv/unit/gate/test_gate.py`` ``test_large_window_sums``, at the
       ports of ``fw_gate`` only
   * - SR-4
     - A polarity flip leaves the learning window and the regressor history
       with the old sign, so gates and the fit stay wrong for hundreds of
       frames. Weight and zone map changes act alike.
     - medium
     - Such a change clears the learning window and resets the affected
       contexts with their history at the stamped frame.
     - ``dv/top/test_frame.py`` ``test_polarity_flip`` and
       ``dv/top/test_gating.py`` ``test_polarity_flip_learned`` for polarity,
       ``dv/top/test_reconfig.py`` ``test_learned_state_reset`` for a weight
       change and zone edge changes in mid-block, and
       ``test_commit_unaffected_zones`` (polarity and weight of one zone) and
       ``test_commit_outside_scan`` (changes between scans), all in both
       variants.
   * - SR-5
     - The rate bin switches to a coefficient set with a different delay, but
       the marker stamp and the horizon keep the old delay.
     - medium
     - Each set carries a padding delay word so that every set has the same
       total delay, from which the stamp and horizon are derived.
     - ``dv/top/test_gating.py`` ``test_rate_switch_padding``
   * - AR-1
     - One-tag frames at order 8 with every zone and H = 8 close far faster
       than the frame path takes them (about 1,600 cycles a frame in the
       total-body variant), so markers queue and leave later than 4,096
       cycles after their closing tag although ``m_axis.tready`` is high.
     - medium
     - The frame limit of the input hold is one frame in process (DR-16,
       DR-17), and the prediction overlaps the array with four multipliers
       (DR-18, DR-19). The clinical variant met the figure with these, and
       the total-body variant meets it with the drain rule (DR-20).
     - ``dv/top/test_trace.py`` ``test_latency_short_frames``, passing in
       both variants at stimulus seeds 1 to 3.
   * - AR-2
     - The bank credits hold the input before the frame path holds 8 frames,
       so no traffic at the ports reaches the frame limit of the input hold,
       and a fault in the hold could pass every top-level test.
     - low
     - The limit is now one frame in process, which one-tag frames at the
       ports reach at most of their closing beats. The ingress testbench still checks the
       rule in every cycle.
     - ``dv/top/test_trace.py`` ``test_frames_in_flight_hold`` and
       ``test_frames_in_flight_paired_tags``, and
       ``dv/unit/ingress/test_ingress.py`` ``test_frames_in_process_limit``.
   * - DR-16
     - Frame limit F = 0 with the close item held in ingress until the count
       allows it: the first close never reaches the accumulator and the count
       never falls. With F = 1, a total-body beat with closing tags in both
       lanes needs two free places forever.
     - hang
     - The close item goes on at once and waits only for a bank. Each close
       counts from its beat's acceptance, and the beats behind wait while more
       than one frame is in process.
     - ``dv/top/test_trace.py`` ``test_frames_in_flight_paired_tags`` with
       output backpressure and ``test_paired_tags_ready_high`` with
       ``m_axis.tready`` high (no watchdog expiry, the frame limit and the
       drain at every beat, every marker and record against the model), both
       variants.
   * - DR-17
     - F = 1 with a held close item: a beat closes frame k two cycles after a
       block-end frame. Its item waits about 3,000 cycles for that frame's
       marker, then frame k takes its own latency, 4,420 cycles in all.
     - missed figure
     - The same fix as DR-16, so the hold falls on the beats behind.
     - ``dv/top/test_trace.py`` ``test_latency_short_frames``, passing in
       both variants at stimulus seeds 1 to 3 since the drain rule (CR-4,
       DR-20).
   * - DR-18
     - Operand banks that hold one frame: the fetch for frame k overwrites
       the operands that the prediction of the frame ahead still reads, or the
       array waits and update and prediction run in series.
     - data corruption or missed figure
     - Operand banks in two halves by frame parity, with a busy flag per half
       towards the array. The prediction of a frame reads a theta version
       recorded when its model frame was taken, so a later solve cannot
       overwrite it.
     - ``dv/top/test_trace.py`` ``test_two_closes_after_block_end`` (every
       marker, inline gate and record against the model, both variants),
       ``dv/unit/pred/test_pred_step.py``
       ``test_fetch_overlaps_prediction`` and the assertion
       ``snapshot_not_written`` of ``fw_pred_solve``.
   * - DR-19
     - Two prediction multipliers take about 550 cycles a frame, so the
       second frame of a two-close beat behind a block end leaves after about
       4,200 cycles.
     - missed figure
     - Four products per cycle. The four taps of one step and context are
       read as one operand bank word and share one theta read and one adder.
       A prediction takes 261 cycles at 16 contexts, H = 8 and eight taps.
     - ``dv/unit/pred/test_pred_step.py`` ``test_fetch_overlaps_prediction``
       for the prediction time, and ``dv/top/test_trace.py``
       ``test_two_closes_after_block_end`` (largest 3,793 cycles in the
       total-body variant).
   * - DR-20
     - Frame limit alone. A beat closes two frames, and the second of them
       (B) ends a block in every context. The next beat that closes two
       frames (C and D) is taken as soon as the marker of the first frame
       leaves, so D waits for the rest of the block end of B and for the
       updates of C and D, 4,350 cycles at order 8 with 16 zones and blocks
       of 4.
     - missed figure
     - The drain rule. A flag beside the count is set by a beat that closes
       two frames, and ``s_axis.tready`` then stays low until no frame is in
       process.
     - ``dv/top/test_trace.py`` ``test_latency_short_frames`` at stimulus
       seeds 1 to 3 in both variants, passing (largest 2,869, 2,900 and 2,899
       cycles in the total-body variant), ``dv/top/test_drain.py``
       ``test_drain_after_block_end`` and ``test_drain_staggered_block_ends``,
       and the drain tests of ``dv/unit/ingress/test_ingress.py``. On the RTL
       without the rule, ``test_drain_staggered_block_ends`` leaves 21 of 47
       markers late, up to 4,271 cycles.
   * - DR-21
     - The latency budget adds up to about 3,980 cycles for the worst case
       with the drain rule (a block end with nothing ahead, then a beat that
       closes two frames), 116 cycles within the limit, and cannot be
       reconciled with the 4,350 cycles measured without the rule.
     - missed figure (margin)
     - The derivation that the specification refers to uses the measured
       marker time of each step (Fireweed-DDG architecture, Frame limit), and
       the worst case is measured with the drain rule in place.
     - ``dv/top/test_trace.py`` ``test_two_closes_after_block_end`` (3,793
       cycles in the total-body variant, 2,048 in the clinical variant) and
       ``dv/top/test_drain.py`` ``test_drain_after_block_end`` (3,253 and
       2,206 cycles).
   * - DR-22
     - Every automatic flip empties the learning window. A zone that starts
       with the wrong polarity flips after its warm-up, and every frame is then
       rejected as window not filled for up to 1,024 more frames. This happens
       again at each later flip, even in a zone of zero weight.
     - missed figure (gated yield)
     - Polarity is decided in a lock phase at the scan start, in which the
       window takes no frame. After the lock phase the polarity is held, and a
       zone that would flip sets ``POL_DISAGREE``, ``CNT_POL_DISAGREE`` and
       the interrupt instead. A frame commit with ``POL_CTRL.REARM`` set
       starts a new lock phase.
     - ``dv/top/test_polarity.py`` ``test_lock_phantom`` (every zone locked
       within a lock phase of 60 frames, no flip after it, the window filled
       once) and ``test_disagree_rearm`` (disagreements after the lock phase,
       then a re-arm that empties the window once), total-body.
   * - DR-23
     - The averages are not centered. An axial drift of 5 mm and an
       anterior-posterior drift of -3 mm over 600 frames leave offsets whose
       product (-0.68 mm^2) swamps the breathing term (+0.18 mm^2). The
       uncentered r is then about -0.54 while the centered coefficient is
       +0.71, and the zone locks to the wrong polarity.
     - wrong polarity, missed agreement
     - Leaky means of both signals, and a test on the covariance and the two
       variances of the deviations from them.
     - ``dv/top/test_polarity.py`` ``test_lock_phantom``, whose phantom has
       axial and anterior-posterior drift of opposite signs in alternate
       zones, and ``dv/unit/cond/test_cond_polarity.py``
       ``test_polarity_phantom`` (drift in both directions against the
       reference).
   * - DR-24
     - A zone without transaxial motion. At K = 4 the spread of r is about
       0.18, so rho^2 = 26/256 passes with the wrong sign about 4% of the
       time, in runs longer than HOLD = 4, and the zone flips on noise. Near
       the threshold the integer and floating-point tests differ on single
       frames, which moves a flip by up to HOLD frames.
     - wrong polarity, missed agreement
     - ``POL_FLOOR`` on both variances, below which no test is made. The
       floating-point model takes the polarity vector of the integer model.
     - ``dv/top/test_polarity.py`` ``test_noise_zone_floor`` (noise-only
       zones never test or flip, although they test without the floor) and
       ``test_edges_directed`` (each variance at the floor and one below it).
       The floating-point model of every top-level test takes the vector of
       the bit-exact model, and ``test_lock_phantom`` compares its gates.
   * - DR-25
     - A flip decided in frame k and a commit of ``POLARITY`` stamped on frame
       k+1 both set the polarity of the zone for frame k+1. The outcome
       depends on their order, so the RTL and the model can differ in every
       later frame.
     - data corruption
     - The commit wins and sets the zone's polarity to ``POLARITY[z]``. The
       specification, the model and the RTL state the rule.
     - ``dv/top/test_polarity.py`` ``test_commit_meets_flip`` and
       ``dv/unit/cond/test_cond_polarity.py`` ``test_polarity_commits``.
   * - DR-26
     - The common shift brought the largest term within 24 bits unsigned,
       which is 25 bits signed, so the top bit read as the sign on the signed
       24 x 24 Booth rows.
     - data corruption
     - The shift brings every term within the signed operand width of the
       shared rows.
     - ``dv/top/test_polarity.py`` ``test_edges_directed`` (rho^2 at its
       edge at the largest shift of 23) and
       ``dv/unit/cond/test_cond_polarity.py`` ``test_polarity_edges``
       (averages up to 2^46, shifts 23 and 24).
   * - CR-1
     - Nothing in simulation checks that a freed pair slot goes to the oldest
       waiting place. A fault that lets a newly ready place take it first
       passes the array tests.
     - low
     - Assertions in ``fw_qr_sched`` that a new place is granted only with
       an empty queue, that the queue never overflows, that a grant is held
       only by a ready place and that the head has waited longest.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_pair_stall_waits`` (the fault
       fires ``grant_new_only_empty``), and the proofs of ``make formal``.
   * - CR-2
     - The array tests reach the pair slot queue only a few times, never more
       than one place deep, and never with a reset or a model commit while a
       place waits.
     - low
     - A test with every context ending a block together and the pair
       consumer stalled for up to 39 cycles at a time, with a reset and a
       model commit while places wait. The clinical variant, with 4
       contexts, reaches no wait.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_pair_stall_waits``
       (total-body, queue up to 13 deep).
   * - CR-3
     - The proof of the scheduling bound assumes that the head solve pair is
       taken within 40 cycles, and no simulation checks it.
     - low
     - The take time is a package constant used by the scheduler's bound, and
       an assertion in ``fw_qrarr`` checks it in every simulation.
     - The assertion ``pair_head_taken``, in every array and top-level test.
   * - CR-4
     - One-tag frames with every tag doubled at order 8, blocks of 4, H = 8
       and 16 zones: the second frame of a closing beat leaves up to 4,468
       cycles after its beat, and behind a block end of every context 4,177,
       because each frame behind another adds about 690 cycles to the array
       and prediction, not the 600 of the budget.
     - missed figure
     - The update rows of the tap unit no longer wait for the operand fetch
       of other contexts, so a frame behind another adds about 540 cycles and
       the two frames behind a block end leave within 3,792 cycles. The short
       frames still reached 4,318 cycles, when the block-end frame ahead was
       itself the second frame of its beat. The drain rule removes that case
       (DR-20).
     - ``dv/top/test_trace.py`` ``test_two_closes_after_block_end`` and
       ``test_latency_short_frames``, both passing in both variants.
   * - CR-5
     - The top-level hold and stall tests still expected the limit of 8, so
       their checks could not fail with the new limit.
     - medium
     - The tests take the limit from the model's configuration and check the
       count at every accepted beat.
     - ``dv/top/test_trace.py`` ``test_frames_in_flight_hold``,
       ``test_frames_in_flight_paired_tags`` and ``dv/top/test_counters.py``
       ``test_stall_count_exact``, both variants.
   * - CR-6
     - The specification said that a closing beat never waits for the count,
       yet the beat itself waits whenever it is the beat behind another.
     - low
     - The text says that the frames of an accepted beat go on at once.
     - Text only.
   * - CR-7
     - No test disables the block or resets it while the input waits.
     - low
     - Directed ingress tests, cycle by cycle against the rule.
     - ``dv/unit/ingress/test_ingress.py`` ``test_disable_during_bank_wait``,
       ``test_disable_during_count_hold`` and ``test_reset_during_wait``.
   * - CR-8
     - The accumulator change moved the lines of three mutant rows, so the
       mutant run failed on them.
     - low
     - The rows were moved to their lines.
     - ``make mutants``.
   * - CR-9
     - The new zone, lane and context count parameters of ``fw_codacc``,
       ``fw_geom`` and ``fw_qr_ctx`` have no bound check, so a zone count
       above 16 would wrap silently in a layout piece.
     - low
     - Each size parameter, and the CORDIC iteration and Newton step counts
       added since, stops elaboration with an error outside the range given
       in the architecture description (Reduced sizes).
     - ``make elab`` (``scripts/elab_bounds.sh``), which elaborates every
       parameter out of range and fails if one is accepted, and elaborates
       the smallest sizes.
   * - CR-10
     - A full reset of a context after a block end whose pivot was below the
       floor, while both frame halves hold a theta snapshot, finds no free
       theta version and overwrites the snapshot of a frame that is still to
       be predicted.
     - data corruption
     - A stage version left by a kept theta counts as free for the load.
     - ``dv/unit/pred/test_pred_solve.py`` ``test_load_after_kept_theta``.
       At the top level ``dv/top/test_model_blocks.py``
       ``test_breath_hold_frame_path`` takes a model commit with a full
       reset at the block end of a solve below the floor, with two frames in
       process, and compares every marker, record and context with the
       model. It cannot reach the failing case, which needs the two frame
       halves and the current theta to hold three different versions. That
       takes two theta changes in consecutive frames, and a frame-path
       context ends a block at most once in four frames. A host-sample
       context reaches it only with host samples taken while frames are in
       process, which CR-29 leaves without a fixed frame, so the top-level
       case is not covered.
   * - CR-11
     - A host-sample context fetched twice into one frame half, the second
       time at a lower order, keeps the first fetch's operands for the taps
       above the new order, so the prediction sums taps that the
       specification leaves out.
     - data corruption
     - Every fetch starts at tap 0 of step 0, which starts a new written
       extent for the context.
     - ``dv/unit/pred/test_pred_step.py``
       ``test_second_fetch_lower_word_and_horizon`` (CR-23), the assertion
       ``fetch_starts_at_first_tap`` (CR-24), and at the top level
       ``dv/top/test_model_blocks.py`` ``test_second_fetch_lower_order``
       (order 6, then order 3 with ``THETA0`` large at taps 4 and 5, in one
       frame).
   * - CR-12
     - The conditioning tests never use coefficients at the 18-bit extremes,
       cods past 2^24, baselines outside 2 to 8, or a reset in mid-frame.
     - low
     - Directed conditioning tests.
     - ``dv/unit/cond/test_cond.py`` ``test_extremes`` and
       ``test_reset_mid_frame``.
   * - CR-13
     - The conditioning tests never hold the frame sample output back, so the
       paths that wait for the prediction unit are not run at unit level.
     - low
     - No change to the design. The unit test below was added and passes.
     - ``dv/unit/cond/test_cond.py`` ``test_frame_backpressure``, in both
       variants. At the top level, a monitor on the ports of ``fw_cond`` at
       run seed 1 found the frame sample held back by ``fw_pred`` in
       ``top_stream_clinical`` ``test_passthrough_random`` (61 of 85 samples,
       up to 616 cycles) and ``test_short_frames_stall`` (104 of 120), each
       rate bin 5 cycles after the transfer. These tests check the samples
       only through the markers and trace records.
   * - CR-14
     - A full reset at a block end clears the history of a context while its
       operand fetch runs, although the architecture description said that no
       row or full reset starts under a fetch.
     - low
     - None. The same theta take clears the context's sampled flag, so the
       prediction of that frame is 0 as the specification requires after a
       full reset. The description names the exception.
     - Not reached by a test.
   * - CR-15
     - The rows of frame k+1 still wait for every fetch of frame k, because
       the feeder waits for the tap unit to be quiet, and a pending fetch does
       not hold back a sample insert of its context. A later change that lets
       the rows of the next frame start early would let the prediction of
       frame k read y(k+1).
     - low
     - The overlap of block ends across frames (DR-27) lets the rows of the
       next frame start early. The feeder starts no row or full reset for a
       context whose fetch mark is pending, so the history of a context never
       moves before its fetch.
     - Assertion ``mark_not_pending`` of ``fw_qr_taps`` in every test that
       runs the array, and ``dv/unit/qrarr/test_qrarr.py``
       ``test_staggered_block_ends``.
   * - CR-16
     - The tap unit change moved three lines of ``fw_qrarr`` that mutant rows
       23, 24 and 33 name, so the mutant run failed on them.
     - medium
     - The rows were moved to their lines by hand, because the text of row 33
       stands three times in the file.
     - ``make mutants``.
   * - CR-17
     - A test listed as a known failure that passes is reported as a plain
       pass, so the list can go out of date without notice.
     - low
     - The test runner fails the run for a listed test that passes, for a
       list entry that names no test of the run and for a listed test that
       was skipped.
     - ``dv/test_known_failures.py``, the runner's self-test, which
       ``make test`` runs before any suite.
   * - CR-18
     - The conditioning tests draw zone weights within 0x4000 of zero, apart
       from exactly -2.0, so the top Booth digit of +2 of the weight product
       is never formed. A fault in that digit (weight 0x6000 times sample 1
       giving -8192 instead of 24576) passes every conditioning test.
     - medium
     - A test with zone weights over the whole signed 16-bit range and a new
       frame group every frame.
     - ``dv/unit/cond/test_cond.py`` ``test_full_weight_range``, which fails
       on that fault.
   * - CR-19
     - An error of one LSB in the biquad sum (the +1 of a negated Booth row
       left out) does not show at the unit's ports in any conditioning test.
     - medium
     - A directed test that puts the biquad sum exactly on a rounding tie,
       one section with b0 of plus and minus one LSB and inputs of plus and
       minus 32,640, so y is 1 and a sum one LSB low gives 0.
     - ``dv/unit/cond/test_cond.py`` ``test_rounding_ties``, which fails on
       both planted faults.
   * - CR-20
     - The weight product formed WEIGHT_W / 2 Booth rows without sign
       extension, which is correct only for an even weight width (16 today).
     - low
     - Both conditioning products and the Booth product cell now use
       (W + 1) / 2 rows on the sign-extended operand.
     - ``dv/unit/booth/test_booth_csa.py``, whose odd-width suite
       (``booth_csa_odd``) fails on a zero-extended operand.
   * - CR-21
     - In the weighted combination a clear wins over an add, so a product
       that arrived in a clear cycle would be lost without notice. The
       conditioning sequencer never does this.
     - low
     - Assertion ``no_add_while_clear`` in ``fw_cond_weight``.
     - Every conditioning and top-level frame test, through the assertion.
   * - CR-22
     - The second half of a prediction step takes taps 4 to 7 of theta from
       a register loaded in the first half. The testbench's theta store held
       its output until the next read, so a step that used the store's output
       in its second half (87 of 128 predictions wrong once other readers use
       the store) passed every prediction and top-level test.
     - medium
     - The testbench theta store changes its output in every cycle without a
       prediction read, as the solve and host readers may.
     - ``dv/unit/pred/test_pred_step.py`` ``test_theta_from_other_readers``.
   * - CR-23
     - The test named for CR-11 lowers the order from 4 to 2, which the
       zero-filled rewrite of the first tap word already hides, so a step
       without the extent reset passed it.
     - medium
     - A second fetch at order 4 and H = 2 after one at order 8 and H = 8,
       which leaves the upper tap word and steps 2 to 7 of the first fetch.
     - ``dv/unit/pred/test_pred_step.py``
       ``test_second_fetch_lower_word_and_horizon``, which fails with the
       reset removed (step 1 expected 40, seen 4040).
   * - CR-24
     - The extent reset rests on every fetch starting at tap 0 of step 0.
       The tap unit does so, but nothing checked it.
     - low
     - Assertion ``fetch_starts_at_first_tap`` in ``fw_pred_step``.
     - Every prediction and top-level test, through the assertion.
   * - CR-25
     - A theta load in the same cycle as the first solve result of the same
       context would give both the same free version, so the quotients would
       overwrite the loaded theta. ``load_not_while_staging`` checks only the
       registered staging flag. By reading, the array never issues this pair.
     - low
     - Assertion ``load_not_with_first_result`` in ``fw_pred_solve``.
     - Every prediction and top-level test, through the assertion. No test
       drives the pair.
   * - CR-26
     - The prediction unit suite builds the step datapath at 16 zones only,
       so the clinical case of one context group with a one-bit group count
       is run only by the top-level clinical tests.
     - low
     - None in this release.
     - Top-level clinical tests only.
   * - CR-27
     - No test resets the step datapath in mid-prediction. By reading, all
       control state resets and the data left unreset is rewritten before
       use.
     - low
     - No change to the design. The test below was added and passes.
     - ``dv/top/test_reconfig.py`` ``test_reset_mid_prediction``, which
       resets the block at a sweep of offsets through the array update, the
       prediction, the marker and the record of a block-end frame at order 8
       and H = 8, and checks each scan after the reset against the model.
   * - CR-28
     - The host-sample rule names the samples of frame k by the marker of
       frame k-1. The first frame of a scan, and the frame after one that a
       disable abandons without a marker, have no such marker, so the rule
       does not say which host samples they take. The model counts every
       host sample since the last closed frame or since reset.
     - medium
     - The rule now names the previous closed frame, which can belong to an
       earlier scan, so a disable discards no host sample. The design
       discarded them. An abort took a bank half of the operands like a
       closed frame, and its release cleared the operands of every host
       sample taken before the abort reached the array feeder, up to 77 to
       127 cycles after the disable in the total-body variant. An abort now
       keeps its half for the next frame in ``fw_qrarr`` and ``fw_pred`` and
       frees it without clearing it. By reading, the abort that a frame
       commit sends while the block is disabled discarded host samples the
       same way and now keeps them as well.
     - ``dv/top/test_model.py`` ``test_host_context_between_scans`` pushes
       host samples before the first scan, between scans (77 and 1,077
       cycles after the disable) and in frames that a disable abandons, and
       checks markers, records and the model window against the model. It
       passes in both variants. No test pushes a host sample before a frame
       commit applied while the block is disabled.
   * - CR-29
     - A host sample taken while a frame is in process can count for that
       frame or the next, and a sample is counted by the cycle of its take,
       but the model counts a push for the next frame to close after its
       register write. A design that takes the other allowed outcome, or
       takes a push late, would fail the model tests.
     - medium
     - The host-sample tests that follow the model push only while no frame
       is in process and wait for each push to be taken before the next
       closing tag.
     - ``dv/top/test_model.py`` ``test_host_push_in_process`` pushes at a
       sweep of cycles through the closing cycle and the processing of a
       frame, and accepts a frame only where a replay of the model with each
       push counted for an allowed frame gives its marker and record. It
       passes in both variants. Pushes written up to 32 cycles (clinical) and
       92 cycles (total-body) after the closing beat counted for the frame in
       process, and later ones for the next frame.
   * - CR-30
     - A host that pushes more slowly than the frames close gets a
       prediction of 0 in the frames without a sample. With ``PRED_EN`` and a
       nonzero ``RESID_LIMIT`` the frame after such a frame has a residual of
       its whole measured signal and is likely flagged irregular. A host that
       pushes right after ``FRAME`` changes can land in the previous frame's
       processing window every time, and no register shows when a marker has
       left.
     - medium
     - Listed in the known issues of the release.
     - Not covered.
   * - CR-31
     - ``test_frames_in_flight_paired_tags`` and
       ``test_paired_tags_ready_high`` of ``dv/top/test_trace.py`` still
       required at least 40 of the 81 frames to close with three frames in
       process in the total-body variant. The drain rule leaves only 2 such
       frames, so the trace suite failed.
     - high
     - ``LimitCheck`` checks the drain at every accepted beat, and in the
       total-body variant both tests require the beat behind at least 38 of
       the 40 beats that close two frames to wait at the drain.
     - Both tests, passing at stimulus seeds 1 to 3.
   * - CR-32
     - No top-level test checked the drain rule. ``LimitCheck`` knew only the
       frame limit, and the bench took the cycles held at the drain as
       uncertain ``CNT_STALL`` increments.
     - medium
     - ``LimitCheck`` checks the drain at every accepted beat, and the bench
       counts every cycle held at the drain as a certain ``CNT_STALL``
       increment, like a cycle held over the limit.
     - ``dv/top/test_drain.py`` ``test_drain_backpressure`` and the trace
       suites.
   * - CR-33
     - The list of known failures still held ``test_latency_short_frames``
       of the total-body variant at three seeds, and the documents still
       described the miss, after the drain rule had met the figure. The
       runner fails a listed test that passes.
     - medium
     - The entries were removed, and the specification, the architecture
       description and the test plan describe the drain rule.
     - ``make test`` (the runner's check of the list, CR-17).
   * - CR-34
     - The derivation said that everything ahead of a beat has left once it
       is accepted. That alone does not bound the remaining work of the frame
       ahead, which may have queued behind a frame that has left. The
       measured chains stay within the limit, and four frames closed one per
       beat ahead of a beat that closes two gave at most 3,404 cycles.
     - low
     - The Frame limit section of the architecture description says so and
       gives the measured chains.
     - ``dv/top/test_drain.py`` ``test_drain_staggered_block_ends`` and
       ``dv/top/test_trace.py`` ``test_two_closes_after_block_end``. The
       chains of four frames were measured by directed runs that are not
       part of the testbench.
   * - CR-35
     - A commit that raised ``POL_LOCK.LEN`` after the lock phase had ended
       opened a second lock phase without a re-arm. The window took no frame
       in it but kept its entries, and a zone flipped.
     - medium
     - A lock-done flag, cleared only at the scan start and at a re-arm
       (Fireweed-DDG interface, Automatic polarity).
     - ``dv/unit/cond/test_cond_polarity.py``
       ``test_polarity_no_second_lock`` and ``test_polarity_lock_done``, and
       ``dv/top/test_polarity.py`` ``test_no_second_lock``.
   * - CR-36
     - The rho^2 test passed at a correlation near 0 when the common shift
       cut one variance to 0. With an axial variance about 2^20 times the
       transaxial one, pv was 0, 256 c^2 >= 0 held and the zone flipped 10
       times.
     - medium
     - With a shift above 0, a test is made only when both shifted variances
       are at least 2^12.
     - ``dv/unit/cond/test_cond_polarity.py``
       ``test_polarity_rho2_truncated_variance`` and
       ``test_polarity_variance_guard``, and ``dv/top/test_polarity.py``
       ``test_coarse_variance``.
   * - CR-37
     - Automatic polarity adds 26, 44, 63 and 64 cycles to the conditioning
       with three, two, one and no biquad sections, against the figure of 20,
       because the unit takes a zone every five cycles. Four sections add 8.
     - low
     - None in this release. Listed in the known issues.
     - ``dv/unit/cond/test_cond_polarity.py``
       ``test_polarity_latency_every_rate``, failing.
   * - CR-38
     - ``test_latency_short_frames_auto`` failed on a branch without the
       drain rule, with 38 of 81 markers late and up to 4,318 cycles, the
       same as without automatic polarity.
     - low (bookkeeping)
     - None. The test passes with the drain rule (largest 2,869 cycles).
     - ``dv/top/test_polarity_auto.py`` ``test_latency_short_frames_auto``.
   * - CR-39
     - The rule that a zone decides when w reaches H did not say what
       happens when HOLD is lowered below the current count.
     - low
     - The zone decides when w is at or above H after a wrong frame.
     - ``dv/unit/cond/test_cond_polarity.py``
       ``test_polarity_hold_lowered``.
   * - CR-40
     - The architecture description gave the polarity state as one 232-bit
       row written once per frame, while the design keeps five 64-bit rows of
       a register file and takes a zone every five cycles. The specification
       resets the model contexts of a zone on a change of ``POL_CTRL.AUTO``,
       although the model fits the zone signal before polarity.
     - low
     - The architecture description now gives the five rows. The model reset
       is kept, as for a change of ``POLARITY``, and listed in the known
       issues.
     - Not a test case (documents).
   * - CR-41
     - Clinical variant, ``EXT_SOURCE`` 0xF, ``HOST_U`` 1000 and order 1 with
       a u tap of lag 1. Every context takes the zone's v_z, which is 0, as
       u instead of ``HOST_U``, so R_00 stays at sigma0 and the u tap adds
       nothing to the update, the prediction or the inline gate.
     - high
     - ``fw_qrarr`` takes the zone's u only in the total-body variant. A
       commit that changes ``EXT_SOURCE`` still gives the context a full
       reset in both variants.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_ext_source_every_context`` in
       both variants, and ``dv/top/test_model.py``
       ``test_host_input_ext_source``.
   * - CR-42
     - A host sample is taken with ``GATE_CTRL.DELAY`` 2 while no scan runs,
       and a frame commit applied at once raises it to 5. The fetch of the
       sample held only the three steps of the old horizon, so frame 0 of
       the next scan predicted 0 for that zone. A commit carried by an
       abandoned frame loses the steps in the same way.
     - medium
     - The tap unit fetches all eight steps of every sample, and ``fw_pred``
       drops the steps past the horizon of the frame. A fetch takes 4n cycles
       at any horizon, as it did at H = 8, so the marker latency at order 8
       does not change.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_fetch_every_step`` checks that
       every operand set holds all eight steps, in both variants.
       ``dv/top/test_model.py`` ``test_host_sample_before_delay_commit`` runs
       the case and the one with the commit carried by an abandoned frame.
   * - CR-43
     - ``FRAME_LEN`` 1 and ``m_axis.tready`` low for 6,000 cycles. One to
       three beats of events and then a beat that closes the open frame are
       accepted and wait in the ingress beat slice and the tagger's output
       slice. The frame path offers the marker before the closing beat reaches
       the tagger, and the marker goes first. It leaves ahead of its closing
       beat, and in the total-body variant the lane-0 event of that beat
       carries the marker's inline gate.
     - high
     - Ingress flags every lane whose tag closes a frame (``close`` of
       ``stream_lane_t``). The tagger counts the flags of the beats it has
       taken less the markers it has sent, and a marker goes only while the
       count is above zero.
     - ``marker_after_close_in``, ``marker_after_close_out``,
       ``marker_waits_for_close`` and ``marker_first`` of
       ``formal/fw_tag.sby`` (``make formal``) and the same assertions in
       ``fw_tag`` in every top-level test. ``dv/unit/ingress/test_ingress.py``
       ``test_close_flags_through_stalls`` for the flags, and
       ``dv/top/test_stream.py`` ``test_marker_after_stalled_close`` with one
       to four beats ahead of the closing beat.
   * - DR-27
     - Total-body, 16 zones with ``MIN_COUNT`` 1, order 8, blocks of 4, H = 8,
       one-tag and two-tag beats in turn with random events. The zones take
       their first valid cod in different frames, so each of the three frames
       in process ends the blocks of some contexts. Each frame waited for the
       solves of the frame ahead, because the array took no item of a frame
       before the model frame of the one ahead, and that waited for every
       solve. The second frame of a two-tag beat left up to 6,033 cycles after
       its closing tag. The Frame limit derivation counted one block end per
       chain, which holds only when every context ends its block in the same
       frame.
     - high
     - Zone items are parked per context in frame slots, and each context
       records its theta and fresh flag for a frame when it is done with it,
       so the block ends of the frames in process overlap in the array and the
       prediction arithmetic is unchanged. ``fw_pred`` takes the next frame
       sample into an input register, so conditioning delivers the frame
       behind during a prediction. The Frame limit derivation bounds the
       block ends of the three frames together by one block end of every
       frame-path context (host-sample contexts in CR-49).
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_staggered_block_ends`` covers the
       overlap in the array. ``dv/top/test_drain.py``
       ``test_latency_staggered_block_ends`` (random events) and
       ``test_latency_staggered_block_ends_directed`` measure the marker
       latency of the case.
   * - CR-44
     - Context 15 is host-sample at order 2 with blocks of 4 and has taken 3
       host samples. A commit clears its ``HOST_SAMPLE`` bit with the stamp at
       frame 0, and a 4th host sample ends the block. While its theta is
       outstanding, items of frames 0xFFFF and 0 are parked. The first item of
       frame 0 cleared the record of the old host-sample bits, and after the
       full theta take the item of frame 0xFFFF started a frame-path row.
     - high
     - Each parked item carries a flag for a frame closed before the stamp of
       a context that was host-sample in the active group. It is set when the
       item is parked and, at the commit, on the items already parked, so the
       item is dropped however late it starts.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_host_sample_off_old_frame`` in
       the total-body variant. In the clinical variant the test also runs, but
       the tap unit is free soon enough that the item of frame 0xFFFF is
       dropped before the theta take, so the case is not reached there.
   * - CR-45
     - Context 0 is host-sample with its block just ended, and frame 0x10 is
       offered with ``mframe_ready`` low and a fresh flag of 1 for context 0.
       A commit with a new ``THETA0`` is then taken at once by the idle
       context. ``fw_pred_solve`` snapshots its current theta at the take,
       which is then ``THETA0``, against the fresh flag of the offer.
     - high
     - While a frame is offered, a context without a record in it and with a
       fresh flag of 1 is held out of every full reset, and a theta return
       that would give it a full take waits, until the frame has been taken.
       The offered flags therefore stay stable, as the ``mframe`` handshake
       requires.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_fresh_flag_full_reset`` in both
       variants, and the assertion ``offer_fresh_kept`` in ``fw_qrarr``.
   * - CR-46
     - As in CR-44 in the clinical variant, where the items of frames 0xFFFF
       and 0 leave the park before the theta take. The context is still
       host-sample until that take, so the item of frame 0 is dropped as well,
       and frame 0 predicts 0 for the context although its sample follows the
       block end that took the group.
     - high
     - A context whose update in flight takes a group that clears its
       ``HOST_SAMPLE`` bit drops only the items flagged as closed before the
       stamp. Its other items wait for the theta take and then start as
       frame-path samples.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_host_sample_off_old_frame`` in
       the clinical variant, which compares the fresh flags of frames 0xFFFF
       and 0 and the operands of frame 0 with the model.
   * - CR-47
     - As in CR-44 in the total-body variant. The item of frame 0xFFFF is
       dropped after the full theta take, and the row of frame 0 starts before
       frame 0xFFFF is handed over. The context has no record in the slot of
       frame 0xFFFF, so its fresh flag there is taken from the sampled flag,
       which the sample of frame 0 has set.
     - medium
     - A context without a record in the slot gives its sampled flag only while
       it is host-sample. One that has left host-sample mode took a full reset
       with the change, so it gives 0.
     - ``dv/unit/qrarr/test_qrarr.py`` ``test_host_sample_off_old_frame`` in
       the total-body variant.
   * - CR-48
     - A commit clears ``HOST_SAMPLE`` of a host-sample context whose next
       sample ends its block. The context's item of frame 0, at or after the
       stamp, is parked while other rows hold the taps, and that host sample
       is taken ahead of it, because host samples start before parked items.
       The item then waits for the theta take as an item of a context leaving
       host-sample mode and starts a frame-path row, although it reached the
       array while the context was still host-sample and must be ignored.
     - high
     - A host sample that starts while its context owes a group that clears
       its ``HOST_SAMPLE`` bit marks the items parked up to then, and one
       parked in the same cycle, as ``old_host``, so they are dropped whether
       or not that sample ends the block. Only items parked after it wait for
       the theta take.
     - ``dv/unit/qrarr/test_qrarr.py``
       ``test_host_sample_off_item_before_push`` in both variants, and the
       assertion ``park_leave_marked`` in ``fw_qrarr``.
   * - CR-49
     - Total-body, zones 0 and 1 on the frame path and contexts 2 to 15
       host-sample at order 8 with blocks of 4, one-tag frames, and the host
       pushing the host-sample contexts back to back, four pushes to each in
       turn. The hand-over of the oldest frame waited while any host-sample
       context had a row in the tap unit or a solve in flight. Host samples
       taken meanwhile counted for later frames, and with a block end of one
       of them always in flight the marker of the last frame was not presented
       while the host pushed. With one push to each context in turn a marker
       left 5,727 cycles after its closing tag, and with frames of more than
       4,096 cycles the input was held low for 1,988 cycles while 15 markers
       were inserted. The Frame limit derivation counted frame-path contexts
       only.
     - high
     - Each context keeps the slot of its latest host sample, and the
       hand-over waits only for the rows and solves of host samples tagged
       with the oldest slot. No host sample taken after the last zone item of
       a frame counts for it, so a frame waits for at most one block end of
       each host-sample context, and later host work only shares the array
       with it. The Frame limit derivation and the Input hold of the
       specification count the two kinds of context apart.
     - ``test_latency_host_four_pushes``, ``test_latency_host_one_push``,
       ``test_latency_host_one_sample`` and ``test_latency_host_four_samples``
       of ``dv/top/test_host_load.py`` and ``test_host_ready_one_push`` and
       ``test_host_ready_four_pushes`` of ``dv/top/test_host_ready.py``, the
       ``host_load`` suites in both variants, and
       ``test_host_block_end_later_slot``, ``test_host_block_end_head_slot``,
       ``test_host_row_ends_at_handover``, ``test_host_block_ends_every_context``
       and ``test_host_load_handover_latency`` of ``dv/unit/qrarr/test_qrarr.py``
       in both variants, and the assertions ``host_tag_open``,
       ``host_slot_in_ring`` and ``handover_after_head_host_solves`` in
       ``fw_qrarr``.
   * - CR-50
     - A host-sample context owes a model commit that changes its order and
       ``THETA0``, and the theta return of a block end tagged with a later slot
       is taken in the cycle in which the oldest frame is offered. Likewise an
       idle host-sample context takes such a commit in that cycle. The hold of
       full resets and full theta takes under an offered frame starts a cycle
       after the offer, so the context was handed over fresh and its
       prediction read the new ``THETA0`` against operands from before the
       reset.
     - medium
     - A context whose full reset or full theta take falls in the offer cycle
       is handed over with a fresh flag of 0, because it has no sample since
       that reset. The assertion ``offer_fresh_backed`` checks that a fresh
       flag given without a record stays backed by the sampled flag while the
       frame is offered.
     - ``test_full_take_in_offer_cycle`` and
       ``test_idle_full_take_in_offer_cycle`` of
       ``dv/unit/qrarr/test_qrarr.py`` in both variants.
   * - CR-51
     - A host-sample context whose latest host sample is tagged with a slot
       that is not yet handed over takes a later host sample that ends a block
       with a full theta take (a model commit changing its order and
       ``THETA0``), and then one more host sample, all before the hand-over of
       that slot. The sampled flag was set again by the last sample, so the
       context was handed over fresh with the new ``THETA0`` against operands
       fetched before the reset, and predicted from samples that read as 0.
     - medium
     - Each slot keeps per context whether a host sample was tagged with it
       and whether a full reset or full theta take has come since the latest
       one. Such a context is handed over with a fresh flag of 0.
     - ``test_full_take_before_handover`` of ``dv/unit/qrarr/test_qrarr.py``
       in both variants.
   * - CR-52
     - ``qr_ctx`` laid out with the CORDIC pipelines as hard blocks. The
       direction record sat in the vectoring pipeline, and every rotation
       stage read its bit from the record through the block boundary as the
       add or subtract select of a 48-bit stage. The path from the record flop
       through both block edges and the wire between the blocks missed setup
       by 312.1 ps at the slow corner after the timing repair of global
       routing.
     - high
     - The vectoring pipeline sends each decision with its slot and write
       strobe straight from its stage registers, and each rotation pipeline
       keeps its own copy of the two records, so the decision crosses the
       boundary from flop to flop. The cycle of every record write is
       unchanged.
     - Not covered: ``make pnr-qr_ctx`` has not been run with the change.
       ``make pnr-cordic_rot`` and ``make pnr-cordic_vec`` pass with it. The behaviour is checked by the
       ``qrarr`` and ``top_model`` suites in both variants, and a Yosys
       equivalence run (``equiv_make``, ``equiv_simple -seq 2``,
       ``equiv_induct``) proved the ports and flops of ``fw_qr_ctx`` at
       VARIANT 0, CONTEXTS 2 and CORDIC_ITERATIONS 2 equal before and after the
       change from any common start state, with the records of both rotation
       pipelines starting equal to the old record. That run is not part of
       ``make formal`` and its script is not kept in the repository.
