Fireweed-DDG test plan
======================

Fireweed-DDG is tested mainly at the top level. A cocotb testbench drives
``fw_ddg`` in both variants and compares each output beat, gate marker,
register response, register read and interrupt level with one
transaction-level reference model, written from the interface specification.
The divider, the conditioning unit, the Booth product cell, the gate, the
trace writer, the QR array, the prediction step and the TOF shift also have
testbenches of their own, because their exact values and corner cases are
easier to reach at their ports than through the frame path. Expected values
come from the model, from arithmetic written out in the test, or from NumPy
and SciPy, and never from the design.

All RTL simulations run on Verilator with the concurrent assertions of the RTL
compiled in, from a random initial state, on fixed seeds and under a cycle
watchdog. The synthesized netlist runs in Icarus Verilog from an unknown
initial state. SymbiYosys proves ordering in the tagger, bank ownership in the
frame accumulator, shadow atomicity in the register block and the QR scheduler
bound with its theta wait, each at a small size. One-line faults from a fixed
mutant table are applied to copies of the RTL to show that the tests catch
them.

Reference model
---------------

The model lives in ``dv/model``. Its parts are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Part
     - Code
     - Contents
   * - Register file and stream model
     - ``fw_model.py`` (``FwModel``)
     - Register map with access types, legality checks and SLVERR reasons,
       shadow and active copies, commit states and deadlines, both coefficient
       banks, word classes, time-tag extension and gap counting, scan and frame
       counting, the expected output beats and the expected gate markers.
   * - Bit-exact frame path
     - ``frame_path.py`` (``FramePath``)
     - Positions (with the TOF shift and its reciprocal square root in the
       total-body variant), accumulation, centers of distribution, hold,
       baseline removal, biquad cascade with the coefficient set of the rate
       bin, padding delay, transaxial signal, polarity and combination,
       breathing rate and rate bin, prediction combination (Chat, Ahat) and
       residual, reject flags, learning window with 48-bit weights and
       per-bin totals, equal-count and quiescent thresholds, gate, inline gate
       with hysteresis (from Ahat with ``PRED_EN``), the clearing of learned
       state at a changed zone, and the marker fields, all in integer
       arithmetic as the specification writes them. Each closed frame is kept
       with its configuration and intermediate values.
   * - Gate decision
     - ``frame_path.py`` (``GateStage``)
     - Flags, learning window (emptied at a scan start, at a changed zone and
       at a new ``WINDOW_LEN``, ``AMP_MIN`` or ``HIST_SHIFT``), thresholds,
       retrospective and inline gate of one frame. The frame path and the
       ``fw_gate`` testbench share it.
   * - Floating-point twin
     - ``frame_path.py`` (``FloatFramePath``, ``FloatModels``)
     - The same chain in double precision with the same quantized
       coefficients, without rounding or saturation, and a block least-squares
       fit per context with the same taps, block ends and prediction rule. The
       rate, window and threshold rules are applied to its float values. It
       gives the gates that the 99% agreement target is measured against.
   * - Automatic polarity
     - ``polarity.py`` (``AutoPolarity``, ``Correlation``)
     - The five leaky averages and the warm-up and wrong-frame counts of each
       zone, the test with its floor, zero covariance, common shift, limit on
       the shifted variances and strength compare, the lock count, lock-done
       flag and lock flag, flips and
       disagreements, and the scan starts, re-arms and commits that set or
       clear them. The frame path combines and predicts each frame with its
       vector and keeps lock-phase frames out of the learning window. The
       floating-point twin takes the vector, lock flag and re-arm of the
       bit-exact path and decides nothing itself.
   * - Motion trace
     - ``trace.py`` (``record_words``, ``TraceRing``)
     - The exact record of each frame, and the ring rules: issue slot, full
       test on the issue pointer, frame order, head advance over contiguous
       OKAY records, and the rewind and drop count after an error response.
   * - Bit-exact breathing model
     - ``breathing.py`` (``Context``, ``Block``)
     - One model context per zone in Python integers: CORDIC vectoring and
       rotation as written, gain compensation, forgetting scale, update,
       block end, the solve with reversed rows, theta division and pivot
       floor, block and full resets, taps with lag and negate, history,
       model commit rules and multi-step prediction. Every CORDIC
       intermediate is checked against 48 bits. Each finished block is kept
       with its rows, the theta it started from, its solve pairs and its
       theta, and each update with the squared norms of [R | b] before and
       after it.
   * - Breathing model reference
     - ``breathing.py`` (``FloatContext``, ``block_system``)
     - Exact Givens QR in double precision on the same rows, and the
       augmented system [sigma0 I ; Phi] theta = [sigma0 theta_prev ; Y] of
       each block (rows weighted by the forgetting scale when it is enabled)
       for ``numpy.linalg.lstsq``.

Register timing constants, the register map and the decoding of the active
frame group into a ``FrameConfig`` are in ``config.py``. The testbench feeds
the model in cycle order. At each clock edge the model first applies the
writes whose BVALID was first seen at that edge, then evaluates the reads
whose register value is taken in that cycle, and then takes the beat accepted
on ``s_axis``. Each closed frame is handed to the frame path, whose result
becomes the expected marker.

Counters and interrupt status bits that beats drive are kept as tallies of
occurrences, each stamped with the cycle of its cause. An occurrence reaches
the register between one and four cycles later, as the specification allows,
so a read is compared with the range of values that the register may hold in
its cycle. A read narrows the later ranges. Once the stream has drained, the
tests read the stream registers they name and require exact agreement.

Where the specification leaves a moment open (a commit that may or may not
have completed), the model accepts either outcome and is then bound by the
response or value that the block gave. The moment has limits. A frame commit
must read 1, and shadow writes must be refused, until the first frame that
uses it has closed. It must clear within 4,096 cycles of that close, of the
commit taking effect outside a scan, or of a disable that found it pending,
whichever comes first, and every later read must show 0. A model commit
reads 1 for certain while a host-sample context that was running when it took
effect has not reached its block end, and may read either value otherwise,
because frame-path contexts take it at block ends that the register model does
not follow. A read that shows such a bit as 0 completes the commit that was
open in the cycle in which the register was sampled. A commit written while
the read data is on its way is not completed by it.

The register model runs the breathing model for the host sample port. A push
is applied when its write completes, and ``HOST_PUSH`` bit 31 may read either
value until a read shows 0. A push counts as a sample of the frame whose
closing tag comes after its write, which the specification allows for a push
while a frame is in process. The model also counts every host sample taken
since the last closed frame for the first frame of the next scan, including
samples taken while the block is disabled and during a frame that a disable
abandons, as the specification requires. The model window of
a host-sample context is compared in full once 4,096 cycles have passed since
the last push or commit, and is free before that, so the tests compare it
themselves. Pivot events reach ``CNT_PIVOT``, ``PIVOT_FLAGS`` and
``IRQ_STATUS.PIVOT`` within the same 4,096 cycles. A window read may take up
to 64 cycles. A test whose frames may take either allowed outcome of a push
sets the scoreboard and the ring model to pass it the markers and records
that differ from the model, instead of failing on them, and judges every
frame itself.

The ring model follows the bursts and responses on ``m_axi``: each burst must
go to the issue slot, must not fill the ring, and must carry the next record in
frame order, exactly. A record that never appears is an overflow, and after the
drain ``CNT_TRACE_OVF`` must equal the records produced less those published and
those dropped after an error. ``TRACE_HEAD``, both trace counters and interrupt
bits 6 and 7 are exact only then, and are left out of reads during traffic.

After each drain the ring model also judges every record against the issue
rules of the specification. A record is formed at the hand-off of its marker,
which lies between the closing beat and the cycle in which the marker beat is
first presented on ``m_axis``, and within 17 cycles before that presentation
when ``m_axis.tready`` was high all that time. It is held from then until the
handshake of its last W beat, and certainly until its address is presented.
A record must be dropped when 8 earlier records are certainly held at its
formation, or when the ring is certainly full (next(issue) equal to
``TRACE_TAIL``, or fewer than 2 slots) while the record is certainly next in
line and no error is drained. It must be written when neither can happen. The
issue pointer is taken from the addresses, the tail from the ``BVALID`` cycle
of each ``TRACE_TAIL`` write, and any two events at different ports are
allowed 4 cycles of skew. A written record that had to be dropped, or a
missing one that had to be written, is an error. Records whose outcome the
ports leave open are counted and reported, and a test that requires exact
drops fails on any such record. A clear of ``CTRL.TRACE_ENABLE`` with records
waiting is not modelled, and no test makes one.

The inline gate, ``GATE_EVENTS``, ``GATE_DWELL``, ``CNT_MARKERS`` and
``IRQ_STATUS.FRAME_DONE`` depend on where markers land in the output stream,
so the model takes them from the checked output stream. There the inline gate
changes at each marker and at the first beat of each scan.

``CNT_STALL`` and ``IRQ_STATUS.STALL`` are tallied from the cycles in which a
beat is held on ``s_axis`` with ``tready`` low right behind an accepted beat
that closed a frame. The model counts the frames in process from the closing
beats it has taken and the markers seen on ``m_axis``. A held cycle with more
than one frame in process must be counted, and so must a held cycle with a
frame in process behind a beat that closed two frames (the drain). Otherwise
the beat can also wait for a marker slot or for output backpressure, which the
ports do not tell apart from a missing bank. A test can therefore ask for
strict counting while ``m_axis.tready`` stays high. Each frame closed since
then excuses one held cycle, for its marker, and every further held cycle must
be counted. Any other held cycle raises only the upper bound.

Phantom
-------

The phantom (``dv/phantom``) generates short list-mode scans with time tags
at a fixed period. A breathing trace varies period and depth from breath to
breath (log-normal period spread 0.15, depth spread 0.2), has the long
end-exhale rest of a cos^2n waveform, and carries a slow drift (linear plus a
sinusoid) that is kept apart from the breathing itself. Breath holds can freeze
the phase over a span of time, phase jumps move it ahead at an instant, and
depth steps scale the breathing over a span, the last two without easing. Each zone holds one Gaussian source that moves
with the breathing trace, every third one against it, over uniform prompt
randoms and uniform delayed events. Positions are turned into ring pairs
through a ring table with gaps between detector modules.

The phantom also gives the truth for each frame, the mean breathing value
over the frame without drift, and the equal-count gate of that value over the
scan. Agreement with this true gate is reported and not required, except that
``test_marker_delay_stamp`` requires it to be higher with the marker stamp at
the filter's delay than with no delay. For directed frames, ``scripted_words``
turns lists of (position, delayed) events into a word stream with one closing
tag per frame. For automatic polarity, ``polarity_sources`` gives each source
an anterior-posterior position, motion and drift as well, and
``TransaxialTable`` places each event's crystal pair so that pos_y follows
them. ``coefficients.py`` designs Butterworth, Chebyshev and random
stable biquad sets with SciPy and quantizes them to the coefficient table
format.

Top-level testbench
-------------------

Each top-level test is a pyuvm ``uvm_test`` subclass of ``FwTest``
(``dv/env/uvm.py``). Its environment ``FwEnv`` holds the ``Bench``
(``dv/env/bench.py``), which the run phase starts before it runs the test body,
and a coverage component writes the cover points in the report phase. Any
exception in the body fails the test. The check phase fails the test on any
error the bench collected, and on any expected beat or marker that never left.

The DUT is wrapped in ``fw_ddg_tb`` (``dv/tb``), which exposes the stream beats
and a byte of handshake flags so that one sampler coroutine reads the whole
interface once per clock. The stream ports are driven by cocotbext-axi
``AxiStreamSource`` and ``AxiStreamSink`` with seeded pause generators for
input gaps and output backpressure. The register port is driven by a small
AXI4-Lite master (``dv/env/axil.py``) that places AW, W and AR in chosen
cycles, so a write can have its address or data lead and a read can start in
the same cycle as a write.

The trace and gating tests add a host memory (``dv/env/hostmem.py``) on
``m_axi``: an AXI4 write slave with its own random ``AWREADY`` and ``WREADY``,
W beats accepted ahead of their address, write responses held back by a random
number of cycles or until released, and SLVERR or DECERR on chosen bursts.
Bytes of OKAY bursts land in a cocotbext-axi ``SparseMemory``. It checks that
``AWSIZE`` is 3, ``AWBURST`` INCR, ``WSTRB`` all ones, ``WLAST`` on the last
beat of the record, that no burst crosses 4 KB, and that ``AWVALID`` and
``WVALID`` are held with their data until taken. A reset drops every burst in
progress and every held response. The cocotbext-axi write slave was not used
because it needs ID signals, which ``m_axi`` does not have, and answers only
SLVERR.

.. list-table:: Checks made in each top-level test
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - Output beats
     - Each beat must equal the next expected input beat or the next expected
       marker. Words keep their lane and order, and only the gate field of a
       well-formed event accepted while enabled may differ. An empty or
       dropped lane has ``tkeep`` 0 and ``tdata`` 0, and ``tlast`` must match.
   * - Gate markers
     - Each marker word must equal the model's marker in frame order, as a beat
       of its own with lane 1 empty and ``tlast`` 0, after the beat of its
       closing tag. A mismatching marker is reported field by field.
   * - Event gates
     - The gate field of each tagged event must equal the inline gate at its
       place in the output stream, with no tolerance. The gate is 0 after
       reset. A marker sets it to its inline_gate. The first forwarded beat
       accepted in or after the BVALID cycle of an enable is the first beat of
       the scan, and it sets the gate to 0 where it leaves, even when the block
       has been disabled again before that beat.
   * - Marker latency
     - Where a test sets a limit (4,096 cycles), each marker must leave within
       that many cycles of the acceptance of its closing tag.
   * - Register writes
     - BVALID must rise three cycles after the later of the AW and W
       handshakes, and BRESP must be a response the model allows.
   * - Register reads
     - RVALID must rise three cycles after the AR handshake, and RDATA and
       RRESP must match the model's value two cycles after the handshake,
       under its care mask or count range. This holds for ``COMMIT`` and
       ``STATUS`` against the commit deadlines above, and for ``CNT_STALL``
       against its bounds.
   * - Reset
     - The ready, valid and interrupt outputs listed in the specification
       (section Reset) must be low while ``i_rst_n`` is low and in the first
       cycle it is sampled high, from the first reset on. A violation is an
       error in every test.
   * - End of test
     - All expected beats and markers must have left.
   * - Watchdog
     - The test fails when it runs past its cycle limit (120,000 to 900,000
       cycles), or when ``s_axis`` or the output makes no progress for
       20,000 cycles while the test waits for the stream to drain. A commit
       that a test waits for and that stays pending for 20,000 cycles is an
       error.

Running the tests
-----------------

Each folder under ``dv`` with a ``suite.py`` adds suites. ``make test`` runs
``dv/run_tests.py``, which builds the Verilator models in ``build/sim`` and runs
the suites in parallel, each in ``build/sim/<suite>``. Suites with the same top
module, sources, parameters and build options share one model, which is built
once in ``build/sim/models`` (the top-level suites use two, one per variant). A
model of one suite is built in that suite's folder. Builds and runs wait in one
queue, longest first, by the wall times in ``dv/run_times.txt``. The order
changes no result. Every run writes its own times to ``build/sim/run_times.txt``
in the same form, so the table can be refreshed from a full run. The
per-cycle code of each model is compiled at ``-O2`` and the rest of the model
at Verilator's ``-Os``. ``--quick-build`` keeps ``-Os`` for the per-cycle code
too, which builds faster and suits short runs.
``python3 dv/run_tests.py --list`` lists the suites, and a suite or one test
(``suite::test``) can be named on the command line.

.. list-table::
   :header-rows: 1
   :widths: 34 14 36 16

   * - Suite
     - Top module
     - Tests
     - Tests per suite
   * - ``regmap_clinical``, ``regmap_total_body``
     - ``fw_ddg``
     - ``dv/regmap/test_regmap.py``
     - 5
   * - ``csr_ports_clinical``, ``csr_ports_total_body``
     - ``fw_csr``
     - ``dv/regmap/test_csr_ports.py``
     - 8
   * - ``top_stream_clinical``, ``top_stream_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_stream.py``
     - 13
   * - ``top_regs_clinical``, ``top_regs_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_regs.py``
     - 12
   * - ``top_frame_clinical``, ``top_frame_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_frame.py``
     - 11
   * - ``top_model_clinical``, ``top_model_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_model.py``, ``dv/top/test_model_blocks.py``
     - 17
   * - ``top_trace_clinical``, ``top_trace_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_trace.py``, ``dv/top/test_drain.py``
     - 21
   * - ``top_gating_clinical``, ``top_gating_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_gating.py``
     - 8
   * - ``top_geometry_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_geometry.py``
     - 2
   * - ``top_counters_clinical``, ``top_counters_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_counters.py``
     - 2
   * - ``top_reconfig_clinical``, ``top_reconfig_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_reconfig.py``
     - 10
   * - ``top_host_load_clinical``, ``top_host_load_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_host_load.py``, ``dv/top/test_host_ready.py``
     - 6
   * - ``top_cover_frame_clinical``
     - ``fw_ddg_tb``
     - ``dv/top/test_cover_frame.py``
     - 1
   * - ``top_polarity_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_polarity.py``
     - 7
   * - ``top_polarity_auto_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_polarity_auto.py``
     - 8
   * - ``top_polarity_fields_clinical``
     - ``fw_ddg_tb``
     - ``dv/top/test_polarity_fields.py``
     - 1
   * - ``booth_csa_weight``, ``booth_csa_odd``, ``booth_csa_biquad``,
       ``booth_csa_small``
     - ``fw_booth_csa``
     - ``dv/unit/booth/test_booth_csa.py``
     - 2 (3 in ``booth_csa_small``)
   * - ``cond_clinical``, ``cond_total_body``
     - ``fw_cond``
     - ``dv/unit/cond/test_cond.py``
     - 7
   * - ``div``, ``div_total_body``
     - ``fw_div``
     - ``dv/unit/div/test_div.py``
     - 11
   * - ``gate``
     - ``fw_gate``
     - ``dv/unit/gate/test_gate.py``
     - 7
   * - ``geom_shift``
     - ``fw_geom_shift``
     - ``dv/unit/geom/test_geom_shift.py``
     - 4
   * - ``geom_clinical``, ``geom_total_body``
     - ``fw_geom``
     - ``dv/unit/geom/test_geom.py``
     - 2
   * - ``ingress_clinical``, ``ingress_total_body``
     - ``fw_ingress``
     - ``dv/unit/ingress/test_ingress.py``
     - 11
   * - ``pred_step``
     - ``fw_pred_step``
     - ``dv/unit/pred/test_pred_step.py``
     - 11
   * - ``pred_solve``
     - ``fw_pred_solve``
     - ``dv/unit/pred/test_pred_solve.py``
     - 1
   * - ``pred_clinical``, ``pred_total_body``
     - ``fw_pred``
     - ``dv/unit/pred/test_pred_frame.py``
     - 1
   * - ``qrarr_clinical``, ``qrarr_total_body``
     - ``fw_qrarr_tb``
     - ``dv/unit/qrarr/test_qrarr.py``
     - 27
   * - ``qrarr_smoke``, ``qrarr_smoke_total_body``
     - ``qrarr_smoke_top``
     - ``dv/unit/qrarr_smoke/test_qrarr_smoke.py``
     - 6
   * - ``trace_clinical``, ``trace_total_body``
     - ``fw_trace``
     - ``dv/unit/trace/test_trace_writer.py``
     - 9

The suites hold the tests listed in the sections below. Verilator builds
with ``--assert``, so the concurrent assertions of the RTL units run in all
tests, and a failing assertion stops the simulation and fails the test. ``--x-assign unique`` and
``--x-initial unique`` with ``+verilator+rand+reset+2`` give flops and RAMs
random initial values. The run seed (``--seed``, ``SEED`` in the Makefile,
default 1) seeds that initial state and cocotb. Each test draws its stimulus
from a fixed seed given in the test, so a run is repeatable.

The stream, trace, gating, counter and reconfiguration tests take a new
stimulus at every run seed other than 1: the test's own seed s becomes
s + 1000 N at run seed N, in the bench's gaps and backpressure, the test's
random choices, the phantom scans and the host memory alike. Run seed 1 keeps
the seeds given in the test. ``dv/top/suite.py`` lists the stream, trace,
gating and counter suites with the stimulus seeds 2 and 3, and
``--stimulus-seeds`` runs each of them again at those seeds from the same
build, in ``build/sim/<suite>/seed<N>``. Their results are named
``<suite>::<test>@seed<N>``, and their coverage files are not merged.

A test passes only when its results file reports it as passed. A skipped test,
a missing results file, a simulator that stops early and a build that fails are
all failures. A test named in ``dv/known_failures.txt`` with a reason is
printed as KNOWN and does not fail the run. The file lists the tests that
fail against the present RTL, each with the short case.

The list is checked against every run, and the summary names each entry that
breaks one of the rules below as an error. Any such error fails the run, and
the last line gives their count after the passes and failures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Entry
     - Outcome
   * - the test failed
     - KNOWN, not counted as a failure
   * - the test passed
     - error, because a fixed fault must leave the list
   * - the test was skipped
     - FAIL, since a skipped test is not the failure that was listed
   * - the suite ran at the entry's seed, with all its tests or with this
       one named, but no result carries the name
     - error
   * - the suite does not exist, the test name is empty, or the seed is not
       one of the suite's stimulus seeds
     - error in every run
   * - the suite, the seed or the test was not part of the run
     - not judged

``make test`` first runs ``dv/test_known_failures.py`` (``make test-runner``),
which passes made-up results and lists to the runner's own functions for
reading the list, reading a results file and judging a run. It checks every
row of the table above, a failure at a stimulus seed counted as known, a
failure that is not listed and a failed build, and a case in a results file
marked skipped read as a failure. A failure of this check stops ``make test``
before any suite is built.

Stream tests
------------

Each top-level test also passes the checks listed under `Top-level
testbench`_. The tables give what each test adds. The top-level tests run in
both variants, except the geometry tests, which need the total-body variant
(`Geometry tests`_), and the coverage test, which runs in the clinical variant
only (`Coverage tests`_). Where a case needs two words per beat, the clinical
run sends the same sequence one word per beat.

.. list-table:: ``dv/top/test_stream.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_passthrough_random``
     - ``RING_COUNT`` = RINGS - 8 and ``XTAL_COUNT`` = 1000, 40 beats before
       enable, then 2,800 beats of a random mix (events with 30% delayed,
       range-malformed events, reserved words, input markers, partial
       ``tkeep``, empty lanes and beats, ``tlast``, a tag every 8 words with
       2% tag gaps). Input gaps and backpressure of 30%. Three random
       frame-group commits and continuous counter and ``IRQ_STATUS`` reads
       during traffic.
     - Each read during traffic lies in the model's range. After the drain,
       all registers match the model and twelve stream registers match in
       full. At least 100 reads during traffic, at least 50 markers, and
       more than one inline gate value.
     - Stream framing, Word classes, Tagger, Counters
   * - ``test_ready_rule``
     - Frame length 8, all zones enabled, four Butterworth low pass sections,
       550 x LANES events per tag, so frames last about 4,400 cycles. No input
       gaps. Five frames with ``m_axis.tready`` high, then five frames with
       30% backpressure.
     - Every frame since the scan start lasts at least 4,096 cycles between
       closing beats. Each cycle with ``s_axis.tvalid`` and ``m_axis.tready``
       high and ``s_axis.tready`` low must be paired with a marker of its own.
       That marker's closing beat was accepted before the cycle, and the
       marker left ``m_axis`` at most one pipeline latency of ready cycles
       earlier, where the pipeline latency is the longest time a beat took
       from ``s_axis`` to ``m_axis`` with output ready high throughout. Each
       phase has at least 4 markers and at least one paired cycle. Markers
       leave within 4,096 cycles in the first phase. ``CNT_STALL`` reads 0.
     - Tagger (stream timing), Input hold
   * - ``test_ready_rule_order8``
     - Order 8 with eight taps at lags up to 32, blocks of 4, H = 8
       (``GATE_CTRL.DELAY`` 7 with ``PRED_EN``), every zone, four Butterworth
       sections and a frame length of 1 with 4,200 x LANES events per tag,
       so eight frames of more than 4,200 cycles close at full rate and
       frames 3 and 7 end a block. Both crystals of an event lie on one ring,
       so that every zone is above threshold. No input gaps, ``m_axis.tready``
       high.
     - Every frame lasts at least 4,096 cycles between closing beats.
       ``s_axis.tready`` is low with ``m_axis.tready`` high in at most as
       many cycles as markers left, whatever ``s_axis.tvalid``, and every
       such cycle with ``s_axis.tvalid`` high pairs with a marker as in
       ``test_ready_rule``. Every marker leaves within 4,096 cycles, and the
       largest latency is printed. Every context ends at least one block.
       ``CNT_STALL`` reads 0 and all registers match the model.
     - Tagger (stream timing), Input hold
   * - ``test_malformed_classes``
     - ``RING_COUNT`` = RINGS - 1, ``XTAL_COUNT`` = 1000. A well-formed event,
       three range-malformed events, a reserved word and markers of subtype
       0 and 7 in each lane, partial ``tkeep`` 0x01, 0x7F, 0x80 and 0xFE in
       each lane with and without ``tlast``, and empty beats with and without
       ``tlast``. Sent once disabled and once enabled, with 20% gaps and
       backpressure.
     - Disabled, ``CNT_KEEP`` = 8 x LANES + 8, ``CNT_TYPE`` = LANES and
       ``CNT_RANGE`` = 3 x LANES, and MALFORMED is set. Enabled, one
       marker per closed frame (3 clinical, 7 total-body).
     - Word classes, Stream framing
   * - ``test_time_tag_wrap``
     - A first tag of 0xFFFFFFF0 while disabled, then tags through the 32-bit
       wrap with events, then tags 20, 21, 30, 29, 0xFFFFFFFF, 5 and 6.
     - The first tag after reset is no gap. After the wrap ``TIME_HI`` = 1
       and ``CNT_GAP`` = 0. After the jumps ``CNT_GAP`` = 5, ``TIME_HI`` = 3
       and TAG_GAP is set. Frames close across the wrap (at least 8 markers).
     - Time tags
   * - ``test_event_and_tag_same_beat``
     - Frame length 1, zone 0 over the whole axis, ``MIN_COUNT`` 1, four gates
       with reject. Total-body beats alternate [event, closing tag] and
       [closing tag, event].
     - The low-count flags of the first seven markers are off, on, off, on,
       off, on, off in the total-body variant, so a lane 0 event belongs to the
       closing frame and a lane 1 event to the next. No clinical frame is low
       count.
     - Scans and frames, Ordering
   * - ``test_two_closes_one_beat``
     - Frame length 1, ``MIN_COUNT`` 0. Twenty rounds of three event beats and
       two beats that each carry two closing tags (one in the clinical
       variant).
     - ``CNT_FRAMES`` = 80 (total-body) or 40 (clinical). Markers leave for
       frames 0 to N-1 in order. At least 20 beats close two frames, and the
       inner frames are low count.
     - Scans and frames, DR-2
   * - ``test_reset_mid_traffic``
     - Three rounds of a random frame group, enable and 2,000 random beats with
       20% gaps and 30% backpressure. A reset of 1 to 5 cycles lands 300 to
       2,500 cycles into the traffic. A beat, a write and a read are presented
       in the first cycle in which they may be accepted.
     - The first reset shows no violation of the reset rule. The first
       ``s_axis``, AW, W and AR handshakes after each reset happen in the
       second cycle in which ``i_rst_n`` is sampled high. All registers match
       the model after the drain.
     - Reset
   * - ``test_short_frames_stall``
     - Frame length 1, all zones enabled, 120 tags with 3 events each, so
       frames are far shorter than the processing time. ``m_axis.tready``
       stays high and the bench counts stalls strictly. ``CNT_STALL`` and
       ``IRQ_STATUS`` are read continuously during traffic.
     - ``m_axis.tready`` never fell. With W the cycles in which a beat was held
       on ``s_axis`` behind a closing beat and U those that a marker may explain
       (at most one per closed frame), W - U <= ``CNT_STALL`` <= W, and W and ``CNT_STALL``
       are above 0. At least 20 reads during traffic, each within the model's
       bounds. STALL is set. 119 markers leave, none lost.
     - Input hold
   * - ``test_enable_toggle_midframe``
     - Frame length 4, zone 0 over the whole axis, ``MIN_COUNT`` 40. Two
       frames, then 60 prompts in an open frame and a disable. Tags while
       disabled. Re-enable with 8 events in the first frame. Then a disable and
       re-enable while markers of the previous scan are still to leave.
     - ``CNT_ABORT`` = 1 after the disable. The first marker of the new scan
       is frame 0 and low count, so the abandoned events did not leak into it.
     - Scans and frames, DR-6
   * - ``test_enable_with_marker_held``
     - Frame length 1, no zone enabled, sixteen gates with thresholds that put
       amplitude 0 in a chosen gate from 1 to 15. Eight scans hold the marker
       of frame 0 on ``m_axis`` (``tready`` low) across a disable and an
       enable. In four scans the marker is in the output register before the
       enable. In the other four the closing tag holds the register, and the
       marker, ready after 4,200 cycles, can take it only after the enable.
       Events, a scan start tag and one closed frame follow the enable.
     - At the enable ``m_axis`` holds the marker, or its closing tag. The
       marker announces the chosen gate, leaves in or after the BVALID cycle
       of the enable and ahead of the first beat of the new scan, and events
       follow that beat, so the events carry 0. With the marker held and no
       beat of the new scan taken, ``INLINE_GATE`` reads the marker's gate.
       ``GATE_EVENTS`` and ``GATE_DWELL`` of gate 0 and the chosen gate are
       exact after each scan. All eight scans exercise the case.
     - Tagger, Ordering
   * - ``test_enable_with_words_behind_marker``
     - As above with the marker in the output register before the enable, in
       three scans (gates 3, 8 and 13). Disabled words (events, a reserved
       word and a tag) are queued behind the held marker before the enable.
     - As above, and disabled beats leave between the marker and the first
       beat of the new scan, unchanged. The events from that beat on carry 0.
       All three scans exercise the case.
     - Tagger, Ordering
   * - ``test_marker_after_stalled_close``
     - Frame length 1, no zone enabled, sixteen gates with thresholds that
       put amplitude 0 in a chosen gate and no hysteresis. Five rounds in one
       scan with 1, 2, 3, 4 and 1 event beats. In each round
       ``m_axis.tready`` goes low for 6,000 cycles, and the event beats and a
       beat with the closing tag (an event in lane 0 and the tag in lane 1 in
       the total-body variant) are sent at once. The first round closes frame
       0 with gate 0 before it. In the others a frame commit with new
       thresholds is captured by a filler tag, so the stalled frame announces
       another gate than the marker before it.
     - The output after each stall is exactly the accepted beats in order,
       every well-formed event with the inline gate of the model's previous
       marker of the scan (0 in the first round), and then the model's
       marker of the stalled frame. Every marker announces a gate other than
       the one before it. At least one closing beat with two or more event
       beats ahead and a gate other than 0 before it must be taken during the
       stall, and the rounds in which the block took the closing beat during
       the stall are logged.
     - Tagger, Ordering
   * - ``test_marker_after_held_close_cases``
     - Frame length 1, every zone enabled. Nine rounds in which
       ``m_axis.tready`` is low for 6,000 cycles while zero to three beats of
       events and the closing beat are sent: plain, two closes in one beat,
       a disable while the closing beat is held, two closes and a disable, a
       reset while held, and a closing tag sent after the disable.
     - The scoreboard checks that every marker follows its closing beat and
       carries the model's fields. After each release the markers that leave
       are counted: one per close, none for the close after the disable.
     - Tagger, Ordering

Register tests
--------------

.. list-table:: ``dv/top/test_regs.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_slverr_cases``
     - Unmapped and unaligned unmapped addresses, reads and writes through
       address bits [1:0] of RO, RW, counter, ``IRQ_STATUS`` and window
       addresses, writes to RO registers, reads of the windows, WSTRB 0x0,
       0x1, 0x3, 0x7, 0x8 and 0xE, the illegal field values and the legal
       values at the edges, ring entries at or above RINGS, the transaxial
       window in each variant, table and count writes while enabled, and
       shadow, coefficient and ``COMMIT`` writes while the frame commit waits
       for a close.
     - Each access gets the required response, and a refused access changes
       nothing (all registers read back against the model). An unaligned
       access acts on the register that holds the byte. Model shadows are
       accepted while the frame group is pending. ``COMMIT`` reads 1 while the
       commit waits and 0 once its frame has passed. All seven SLVERR reasons
       occur.
     - SLVERR, Access, Table windows
   * - ``test_read_write_same_cycle``
     - Seven registers, each written and read with eleven AW, W and AR timings
       that place the read from one cycle before to four cycles after the
       write. Then ``CNT_TYPE`` is read while it counts.
     - BVALID three cycles after the later write handshake. A read accepted
       in the cycle of the write or earlier returns the old value, one cycle or
       more later the new value. Read leads of -1 to 4 cycles all occur.
       ``CNT_TYPE`` is exact after the drain.
     - Access, Ordering
   * - ``test_commit_pending``
     - Twelve frame commits at random points during a scan of one- or
       two-tag frames, each followed by a shadow, a coefficient and a model
       write. Then commits with frame lengths 24 and 40 while ``COMMIT`` is
       polled without pause.
     - The model write gets OKAY, COMMIT_DONE is set, and over 300 markers
       leave. ``COMMIT.FRAME`` does not read 0 before the first frame that uses
       the group has closed, nor 1 more than 4,096 cycles after that
       close, and the polls cover the pending window.
     - Frame group, Ordering
   * - ``test_commit_while_disabled``
     - Two frame commits while disabled. Two model commits with ``ORDER`` 8,
       ``BLOCK_LEN`` 32 and ``TAP0`` while disabled, then a frame commit with
       only zone 0 enabled. With the block enabled and no tag yet, a model
       commit, a commit of both groups together and a frame commit with frame
       length 2, then 30 tags.
     - Each commit is accepted and so is the next one. Each frame commit is
       polled back to back and must read 0 within 4,096 cycles of its BVALID
       cycle. COMMIT_DONE is set. The scan uses the committed frame length
       (14 markers over 30 tags).
     - Frame group, Model group, DR-3, SR-1
   * - ``test_commit_read_overlap``
     - A model commit while every context is idle, left unread. A scan with
       zone 0 enabled and no event. A ``COMMIT`` read and a second model
       commit started in the same cycle, so that the read data arrives in the
       commit's ``BVALID`` cycle.
     - The read shows the first commit complete and the register model
       keeps the second open. ``COMMIT.MODEL`` then reads 1 and a model
       shadow write gets SLVERR, because context 0 runs and reaches no block
       end.
     - Model group, Access
   * - ``test_disable_after_capture``
     - Frame length 4. A commit (frame length 3) captured at a close, then a
       disable inside the captured frame. A new scan of 31 tags. Then a commit
       still waiting for a close when the block is disabled.
     - The model holds the first commit captured and the second waiting when
       the disable comes. Each reads 0 within 4,096 cycles of the disable
       taking effect. The new scan gives frames 0 to 9 with the new values
       everywhere, as the markers show.
     - Frame group, SR-1
   * - ``test_irq``
     - MALFORMED, TAG_GAP, COMMIT_DONE and FRAME_DONE caused by traffic and
       commits, ``IRQ_ENABLE`` writes, W1C writes of chosen bits, and a
       malformed beat at offsets of -10 to +5 cycles around a W1C.
     - ``IRQ_STATUS`` holds the expected bits and no others, set whether or not
       enabled. ``o_irq`` changes one cycle after the BVALID cycle of the
       write that changes it. A beat accepted in or after the BVALID cycle of
       the W1C keeps the bit, and one accepted more than four cycles before it
       does not.
     - ``IRQ_STATUS``, Ordering
   * - ``test_counter_clear``
     - Ten clears of ``CNT_TYPE`` during 300 reserved words, and one reserved
       word at offsets of -10 to +5 cycles around a clear.
     - The count after each clear lies between the words accepted in or after
       the BVALID cycle and that number plus the words of the four cycles
       before, and the model's range equals the range the bench counts. The
       single-word sweep gives the same window.
     - Counters, Ordering
   * - ``test_regmap_header``
     - Reads of all header addresses and all-ones writes to the RW and shadow
       registers that have no legality check.
     - At least 150 registers in the header, each at the specification's
       address, all specification registers in the header, reset values
       equal (``RING_COUNT`` excepted), every header address answers OKAY,
       and each all-ones write reads back the header mask. The header is
       matched name for name against the register package in
       ``test_header_against_package``.
     - Register map
   * - ``test_reset_all_in_flight``
     - A scan with the trace writer on, write responses held 300 to 600
       cycles, 30% ready on ``m_axi`` and ``IRQ_ENABLE.FRAME_DONE`` set. Once a
       burst is part-way through its data and ``o_irq`` is high, a ``HOST_Y``
       write and a model window read are accepted in one cycle, and a reset of
       2 to 5 cycles starts in the next. A beat, an ``IRQ_ENABLE`` write and a
       ``SIGMA0`` read are presented in the first cycle in which they may be
       accepted. The tables are loaded again and a scan of 10 frames writes to
       a new ring of 16 slots.
     - Stream words and the burst are inside the block at the reset. In each
       reset cycle and the first cycle after it the ``s_axis`` and ``s_axil``
       readies, ``BVALID``, ``RVALID``, the ``m_axis`` and ``m_axi`` valids,
       ``BREADY`` and ``o_irq`` are low, and ``BREADY`` is high from then on.
       The two accesses in flight get no response. The first ``s_axis``, AW,
       W and AR handshakes fall in the second cycle after reset, the write
       answers OKAY and ``SIGMA0`` reads its reset value. No output beat,
       register response or burst from before the reset appears, no burst
       starts before the first frame of the new scan closes, and every record
       of the new scan is published and equals the model.
     - Reset, Enable, slots write and reset
   * - ``test_frame_len_limit``
     - A scan of three-tag frames, and a commit of ``FRAME_LEN`` 65,535 that
       the close of frame 1 captures. Frame 2 then takes 65,534 tags with an
       event behind about one tag in 64, and after a drain its closing tag
       and two more tags follow. A disable abandons frame 3.
     - One tag before the close, two markers have left and ``FRAME`` reads 2.
       After the closing tag the marker of frame 2 leaves within 4,096 cycles
       and equals the model, and ``FRAME`` reads 3. ``CNT_FRAMES``,
       ``CNT_MARKERS`` and ``CNT_ABORT`` equal the model, and the commit
       completes.
     - Scans and frames (upper end of ``FRAME_LEN``)
   * - ``test_time_hi_wrap``
     - Tags that each fall below the tag before, from 0xFFFFFFFF down, so
       every tag after the first increments the high part of the extended
       time. 65,531 of them pass with the block disabled. The trace writer
       and one-tag frames are then enabled, and eight more tags follow in
       three groups with events between them.
     - ``TIME_HI`` reads 0xFFFA and ``CNT_GAP`` 65,530 before the enable,
       then 0xFFFF, 0 and 2 after the groups, all equal to the model.
       ``TIME_LO`` and ``CNT_GAP`` equal the model at the end. The seven
       records are published, equal the model, and carry the extended times
       of their closing tags, with high parts 0xFFFC to 0xFFFF, 0, 1 and 2.
     - Time tags (wrap of ``TIME_HI``), Record layout

The upper ends of ``FRAME_LEN`` and of the high part of the extended time are
run at the top level, because each takes about 65,000 beats in the clinical
variant and half as many in the total-body variant, which is under 30 s of
simulation. The upper ends of ``BLOCK_LEN`` and ``WINDOW_LEN`` are run in the
QR array and gate testbenches (``test_block_len_limit`` and
``test_window_len_limit``). At the top level they would need more than a
thousand frames, each of which takes hundreds of cycles in the frame path and
the breathing model.

The register map suites (``regmap_clinical``, ``regmap_total_body``) run on
``fw_ddg`` itself with the cocotbext-axi ``AxiLiteMaster`` at a 10 ns clock and
no model. Each access must answer OKAY within 200 cycles, and each test fails
past its simulated time limit (2 ms, or 5 ms for ``test_shadow_readback``).

.. list-table:: ``dv/regmap/test_regmap.py``
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Checks
     - Covers
   * - ``test_header_against_package``
     - Every name of the register header is matched in the register and base
       packages, and every package name in the header, unless it is listed
       with a reason as hardware only or header only. Offsets of registers and
       windows, field positions and widths, constants and array entry counts
       agree. A value field has the width of its configuration struct member
       or package parameter, a whole-word register is 32 bits in the package,
       and the header has IRQ_W interrupt bits. Each mask is contiguous and
       starts at its shift. Each register but ``ID``, ``CONFIG`` and
       ``RING_COUNT`` has a header reset value. The window entry macros and
       the variant codes are checked. Each register word is aligned and taken
       once. ``CONFIG.RINGS`` and the reset of ``RING_COUNT`` read RINGS from
       the block.
     - Register map, Register fields
   * - ``test_identity_and_reset``
     - ``ID`` matches, the ``CONFIG`` fields give the variant, LANES, ZONES,
       RINGS and REC_VERSION, ``RING_COUNT`` resets to RINGS, and over 100
       registers read their header reset values.
     - Register map, Reset
   * - ``test_shadow_readback``
     - Each RW, frame-group and model-group register, written with all ones,
       all zeros and two random patterns made legal, reads back the value
       under its header mask. In the clinical variant the total-body only
       registers and ``IRQ_ENABLE`` bit 8 read 0.
     - Register map, Access
   * - ``test_polarity_registers``
     - ``POL_CTRL``, ``POL_LOCK`` and ``POL_FLOOR`` keep their mask in the
       total-body variant and nothing in the clinical one, with OKAY in both.
       ``POL_EFFECTIVE``, ``POL_DISAGREE`` and the two polarity counters read 0
       after reset, writes to the last three answer OKAY, and a write to
       ``POL_EFFECTIVE`` gives SLVERR. With one time tag sent, so a scan runs
       and the frame commit waits for a close, every write to the three
       shadows gives SLVERR in both variants and changes nothing, and after
       the disable they take writes again.
     - Register map, Automatic polarity, SLVERR
   * - ``test_ports_outside_groups``
     - ``HOST_PUSH`` keeps its context, ``PIVOT_FLAGS`` reads 0 after a clear,
       model window reads answer OKAY and writes SLVERR, transaxial writes are
       accepted only in the total-body variant while disabled, and
       ``TRACE_BASE_LO``, ``TRACE_BASE_HI`` and ``TRACE_SLOTS`` are refused
       and unchanged while ``CTRL.TRACE_ENABLE`` is set, ``TRACE_TAIL`` not.
     - Register map, SLVERR

The register block port suites (``csr_ports_clinical``,
``csr_ports_total_body``) run on ``fw_csr`` alone, with the same master, and
drive the ports towards the QR array, the prediction unit and the trace writer
directly. Expected values follow the register map and the register block ports
in the architecture description.

.. list-table:: ``dv/regmap/test_csr_ports.py``
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Checks
     - Covers
   * - ``test_pivot_reports``
     - Three pivot pulses give ``CNT_PIVOT`` 3, one ``PIVOT_FLAGS`` bit per
       context and ``IRQ_STATUS.PIVOT``. A W1C write clears only its bit.
     - Counters, Interrupts
   * - ``test_trace_registers``
     - Overflow and drop pulses give ``CNT_TRACE_OVF`` 2 and ``CNT_TRACE_DROP``
       15, with interrupt bits 7 and then 6. ``TRACE_HEAD`` reads the head
       input. The base leaves with bits [11:0] clear, one ``TRACE_SLOTS``
       write gives one restart pulse, and base and slots are locked while the
       writer is enabled.
     - Trace registers, SLVERR
   * - ``test_host_push``
     - A push raises the port with its context and pair, reads PUSH 1, holds
       through rewrites of ``HOST_Y`` and ``HOST_U``, refuses a second push and
       drops on the taken pulse. A push to a context at or above ZONES is
       accepted and never raised.
     - Host sample port, SLVERR
   * - ``test_model_window``
     - Window reads answered after 3 and 60 cycles return the model's data,
       not before, with the byte offset of context and entry on the request.
       A window write is refused and never reaches the model.
     - Model read-back
   * - ``test_model_commit_handshake``
     - ``COMMIT.MODEL`` stays pending until the taken pulse, model shadow and
       second commit writes are refused meanwhile, and ``COMMIT_DONE`` is set
       when it clears.
     - Model group
   * - ``test_transaxial_writes``
     - A transaxial write reaches the write port with its crystal and data in
       the total-body variant while disabled, and is refused while enabled and
       in the clinical variant.
     - Table windows
   * - ``test_polarity_events``
     - Two flip events and four disagreement events (one zone twice) give
       ``CNT_POL_FLIP`` 2, ``CNT_POL_DISAGREE`` 4, one ``POL_DISAGREE`` bit per
       zone and ``IRQ_STATUS.POLARITY``, which flips leave clear. A W1C write
       clears only its bit, counter writes clear, ``IRQ_ENABLE`` bit 8 drives
       ``o_irq``, ``POL_EFFECTIVE`` reads its input and refuses writes, and
       ``CONFIG.REC_VERSION`` matches the header. The clinical variant reads
       0 everywhere and drops the events.
     - Automatic polarity, Counters, Interrupts
   * - ``test_polarity_group``
     - Every field of ``POL_CTRL`` and ``POL_LOCK`` and ``POL_FLOOR`` reaches
       its ``frame_cfg_t`` member, the three shadows are refused and unchanged
       while the frame commit is pending and written again after every owner
       has taken it. The clinical variant keeps no bit.
     - Automatic polarity, Frame group

Frame path tests
----------------

The frame path tests run ``TwinFramePath``, which is the bit-exact frame path
with the floating-point twin run on the same frames. The ring table has module
gaps and the zones split the axis evenly, except in the resolution scans of
``test_filter_vs_sosfilt``. At the end of each test each frame of the model
must have been matched to a marker, a minimum frame count must be reached,
and ``CNT_FRAMES``, ``CNT_MARKERS``, ``CNT_LOW_ZONE`` and ``CNT_REJECT`` must
match the model in full.

Two tests resolve a frame-path value to one LSB through the marker amplitude
A, which the scoreboard has already matched to the model bit for bit. With
``BASELINE`` 0, d is the change x(k) - x(k-1) of the held center of
distribution. Four sections of gain -2 (b0 = -2.0, exact in the coefficient
format) at weight 1.0 then give y = 16 d and A = d while the change stays
below 2^15 LSB. Without the gain sections, zones at weight -2.0 that carry the
same signal scale C to a multiple of y.

.. list-table:: ``dv/top/test_frame.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_cod_sums_exact``
     - Zones overlapping by 150, an axial window 300 narrower on each side,
       zone 1 disabled, random weights and polarity, frame length 2, forty
       scripted frames of prompts, delayed events and strays. Then zone 0 and
       the last zone alone at weight 1.0 with ``BASELINE`` 15, twelve frames
       each. Then a scan of its own for each of the two zones at the gain of
       16 above, ``MIN_COUNT`` 6, twenty frames of prompts within 50 of a
       wandering centre, every fifth frame below the threshold, with strays
       in the other zones.
     - Each marker (amplitude, flags and gates) equals the model, which forms
       sums and centers of distribution without rounding. In the two one-LSB
       scans, A equals the change of the held center of distribution worked
       out in the test from the words alone, with at least 2 held frames and
       12 nonzero changes per scan. At least 95 frames.
     - Geometry and accumulation, Center of distribution, Hold
   * - ``test_filter_vs_sosfilt``
     - Four biquad designs, each in a scan of its own on one zone at weight 1.0
       (Butterworth low pass with 4 sections, Chebyshev with 3, random with 2,
       Butterworth band pass with 2), phantom scans of 48 frames with
       ``CTRL.TRACE_ENABLE`` set and a ring of 256 slots. Then the
       same four designs in resolution scans of 48 frames with a uniform ring
       table, where replica zones carry translated copies of one event
       pattern. Clinical: four zones at weight -2.0 behind an added section of
       gain -2 (the Butterworth low pass cut to 3 sections), so
       A = floor(-y' / 2) with y' the output of that section. Total-body:
       eight zones at weight -2.0 with their polarity set, so A = y.
     - The model's filter output y is within 4 LSB of ``scipy.signal.sosfilt``
       run on the same input with the quantized coefficients. In the first
       scans the combined signal C of every written record, which is the
       block's own y for one zone at weight 1.0, is within 4 LSB of
       ``sosfilt`` in both variants, no record overflows or is dropped, and
       each marker amplitude satisfies 16A - 4 <= y_sosfilt <= 16A + 19. In
       the resolution scans all replica zones have equal y, A - y is 0
       (total-body) or 0 or -1 (clinical), and A lies within 4 LSB
       (total-body) or 5 LSB (clinical) of ``sosfilt``. The clinical bound is
       on A = floor(-y' / 2), which can lie 1 LSB below y, so it is not a
       bound on y. Peak y exceeds 200 and A does not saturate in every scan.
       At least 340 frames.
     - Biquad cascade
   * - ``test_below_threshold``
     - ``MIN_COUNT`` 20 with zone 1 empty for three frames and every fourth
       frame below threshold in all zones, then reject enabled, then
       ``MIN_COUNT`` 0.
     - The stimulus reaches at least 8 low-count frames, 10 held zones with
       nonzero d and 3 rejected frames. At least 49 frames.
     - Center of distribution, Hold, Gating
   * - ``test_delayed_outnumber_prompts``
     - Delayed events up to five more than prompts per zone. Zone 0 over the
       whole axis with prompts and delayed events at opposite ends, so the
       center of distribution saturates. Then ``MIN_COUNT`` = 2^31.
     - The stimulus reaches at least 10 negative net counts and 4 saturated
       results. Each frame with ``MIN_COUNT`` = 2^31 is low count (unsigned
       compare). At least 42 frames.
     - Geometry and accumulation, Center of distribution
   * - ``test_polarity_flip``
     - Two-section low pass, hysteresis 40, a 120-frame phantom scan. Three
       commits at random points flip the polarity of all zones, of a random
       subset, and of all zones.
     - All three flips reach a frame. At least 100 frames.
     - Polarity and combination, Frame group, SR-4
   * - ``test_gate_agreement``
     - Phantom scan of 160 frames of 2 tags, 4 gates (clinical) or 6
       (total-body) with equal-count thresholds from the floating-point model,
       ``GATE_CTRL.DELAY`` set to the filter's group delay at the breathing
       rate, hysteresis 30, 5% gaps and 10% backpressure.
     - The retrospective and inline gates of the bit-exact model equal those
       of the floating-point twin in at least 99% of frames, and the misses are
       printed. Agreement with the phantom's true gate is printed. At least
       150 frames.
     - Gating, Inline gate
   * - ``test_marker_latency``
     - Four sections, all zones enabled, eight gates with reject, frame
       length 1. Forty frames of a few hundred events, then forty frames of a
       few events, shorter than the processing time.
     - Each marker leaves within 4,096 cycles of the acceptance of its
       closing tag. At least 78 frames.
     - Tagger (stream timing)
   * - ``test_commit_random_midscan``
     - A 200-frame phantom scan with 10% gaps and 20% backpressure. Frame
       commits at intervals of 50 to 900 cycles, each changing a random subset
       of frame length, zones and their edges, axial window, ``MIN_COUNT``,
       baseline, sections, polarity, gate count, reject, delay and mode,
       hysteresis, amplitude range, thresholds and weights, and in 30% of
       commits the coefficients.
     - Each marker and tag equals the model frame by frame. At least 8
       commits, 8 frames with a new configuration and 80 frames.
     - Frame group, DR-1
   * - ``test_marker_delay_stamp``
     - Two 70-frame phantom scans with a breathing period of 14 frames,
       two Butterworth sections, and ``GATE_CTRL.DELAY`` of 0 and of the
       filter's phase delay at the breathing frequency, rounded (3 frames).
     - Marker k carries the frame stamp (k - D) mod 2^16 in the model and at
       the output. Agreement of the retrospective gate with the phantom's true
       gate of the stamped frame is printed for both delays, and must be
       higher at the filter's delay than at 0, because the stamp at that delay
       names the frame whose breathing the gate describes. At least 130
       frames.
     - Marker contents, DR-7
   * - ``test_coef_partial_update``
     - All 16 rate bins loaded with different sets and committed. During the
       scan, bin 7 and the padding word of bin 3 are rewritten and committed,
       then only section 1 of bin 0.
     - Each marker equals the model, which keeps the entries that were not
       rewritten, so bin 0 must survive each swap and copy. Exactly two bin 0
       sets are used. At least 80 frames.
     - Coefficient table, SR-2
   * - ``test_hysteresis``
     - Zone 0 alone with a frozen baseline, so A is 16 times the position
       offset. A staircase through seven thresholds with jitter inside a band
       of 200, then no band, then a band of 0xFFFF. Sixteen gates with A
       jittering across ``THRESHOLD[14]``, then a switch to eight gates.
       Rejects by low count and by range, alone and back to back, then flags
       without reject.
     - ``INLINE_GATE`` reads the last marker's inline gate after each scan.
       The model's inline gates equal the rule as written out in the test. The
       stimulus separates the rule from a restart after gate 15 and from a
       step from gate 0 at a scan start. At least 240 frames.
     - Inline gate, Gating

Gating tests
------------

The gating tests run prediction and histogram gating together: a model group
of order 3 with y taps at lags 1 to 3 (order 8 with lags up to 32 for the
latency test), committed while the block is disabled, ``GATE_CTRL.PRED_EN``,
mode 1 or 2, ``HIST_SHIFT`` 5 over an amplitude range of -4096 to 4095, and
the reject gate. The float twin is run on the same frames. Each marker and each
event gate is checked against the bit-exact model as in the frame tests.

.. list-table:: ``dv/top/test_gating.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_gated_full_rate``
     - Four frames of 8 tags at 550 x LANES events per tag with no input gaps
       and output ready high, then a new scan of 160 two-tag phantom frames
       with the filter delay as ``GATE_CTRL.DELAY`` and a window of 16.
     - Input ready drops at most once per marker while output ready is high.
       At least 99% of the short frames get the retrospective and inline gates
       of the float twin, every miss is printed with both gates and
       amplitudes, and agreement with the phantom's true gate is printed.
     - Use case 1
   * - ``test_latency_order8``
     - Order 8, every zone, H = 8, taps at lags 1 to 32, block length 4 so
       every fourth frame ends a block, four biquad sections, one-tag frames
       of about 5,000 cycles, output ready high.
     - Every marker leaves within 4,096 cycles of its closing tag. The
       largest latency is printed.
     - Use case 3, DR-11, DR-12
   * - ``test_u_taps_past_newest``
     - Taps y lag 1, y lag 2 and u lag 1 with H = 3. u is ``HOST_U`` held at
       1,500 (clinical) or the zone's transaxial signal (total-body, with a
       transaxial table loaded).
     - Markers and event gates equal the model, whose steps 2 and 3 use the
       newest u. The prediction moves.
     - DR-8, Prediction
   * - ``test_histogram_thresholds``
     - Window of 24 frames, G stepped from 2 to 16 by commits during one
       scan, then mode 2 at two quiescent fractions.
     - Markers equal the model. At least 12 gate counts, 10 learning frames
       and some quiescent frames are reached.
     - DR-14, Histogram gating
   * - ``test_polarity_flip_learned``
     - Two polarity changes during a phantom scan (all zones, then zones 0
       and 2), window 16.
     - Markers equal the model, which clears the window and resets the
       changed zones' contexts at the stamped frame. Both changes reach a
       frame, whose window then holds at most one frame and which carries
       the learning flag.
     - SR-4, Corner cases
   * - ``test_rate_switch_padding``
     - Rate bin 0 holds a Butterworth set and bin 1 a narrower one, each with
       the padding delay that brings it to the same total delay. A fast
       breathing scan is followed by a slow one, with a rate edge between
       them.
     - Markers equal the model, and both bins condition frames.
     - SR-5, Breathing rate, Padding delay
   * - ``test_corners_predicted``
     - Frames below ``MIN_COUNT`` 20, every fifth frame empty, then
       ``MIN_COUNT`` 0 with delayed events outnumbering prompts.
     - Markers equal the model. At least 6 low-count frames and 10 negative
       zone counts.
     - Corner cases
   * - ``test_residual_limit``
     - One scan of 180 one-tag phantom frames with the trace writer on and a
       ring that holds every record. The breathing varies by a few percent
       from breath to breath, until its depth steps to 2.5 times for frames
       84 to 107. Its phase then stops for 10 frames at the first breath peak
       after frame 122 and jumps by half a breath at the first peak after
       frame 158. ``AMP_MIN`` and ``AMP_MAX`` span the signed range with
       ``HIST_SHIFT`` 8, so no frame is out of range. ``RESID_LIMIT`` is
       committed during the scan: 0 from frame 0, the largest residual of
       frames 60 to 83 from frame 60, 2^31 + 1 from frame 120, 2^24 + 1 from
       frame 130, 1 with ``PRED_EN`` clear from frame 140, and the median
       residual of frames 155 to 179 with ``REJECT_EN`` clear from frame 155.
       The residuals come from a copy of the model run over the scan before
       it starts. The stream stops after every closing beat until its marker
       has left.
     - Markers, event gates and every trace record equal the model, and the
       residual, flags and gates of each frame's record are read back from
       host memory. The model's irregular flag follows the rule of Residual
       as written out in the test, and a rejected frame carries gate 15 in
       both gates. After every frame ``CNT_REJECT`` equals the number of
       frames with a flag, and ``GATE_EVENTS[15]`` and ``GATE_DWELL[15]``
       equal the model. The stimulus must reach residuals above the crossed
       limit while the limit is 0, flagged and unflagged frames at the
       crossed limit with one residual equal to it, frames rejected by the
       irregular flag alone, no flag while the limit is out of reach or
       ``PRED_EN`` is clear although the residuals exceed the limit's low 24
       bits, and flagged frames that keep their gates with rejection off.
     - Residual, Gating

The top-level case of SR-3 (window sums past 2^32) needs windows of frames
with about 2^22 events each, far beyond a simulation, so it is covered only at
the ports of ``fw_gate`` below.

Trace tests
-----------

Each trace test enables ``CTRL.TRACE_ENABLE`` with the block, with a model
group of order 2 so that every record carries a prediction, and rate edges so
that the rate bin moves. The total-body runs load a transaxial table, so that
the transaxial sums and centers of each record are defined. The ring model checks every burst as it completes.
After the drain the host memory must be idle, and ``TRACE_HEAD``,
``CNT_TRACE_OVF`` and ``CNT_TRACE_DROP`` must match the model in full. Every
slot from the tail to the head must hold, in memory, the whole OKAY record
that was last written to it.

.. list-table:: ``dv/top/test_trace.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_trace_records``
     - A ring of 16 slots, 48 one-tag phantom frames, 10% input gaps and
       output backpressure, 30% backpressure on ``AWREADY`` and ``WREADY``
       and responses held 0 to 12 cycles. The host reads the head every 300
       cycles, checks the records up to it and releases them.
     - Every record, including the 48-bit sums of every zone, equals the
       model. The issue rules decide the outcome of every record, and with
       these releases every record must be written, so no record overflows or
       is dropped. At least 30 slots are checked in memory.
     - Motion trace, use case 5
   * - ``test_trace_overflow``
     - A ring of 4 slots that the host never releases.
     - The issue rules decide every record. Records 0 to 2 are written, the
       head stops at slot 3, every later record is required to overflow and
       is counted in ``CNT_TRACE_OVF``, no published record is corrupted, and
       ``TRACE_OVERFLOW`` is set.
     - Motion trace, use case 5
   * - ``test_trace_error_rewind``
     - A ring of 8 slots, responses held 150 to 450 cycles so that bursts
       overlap, SLVERR on the third burst, DECERR on the eighth and SLVERR
       on the ninth, the host releasing slots every 1,500 cycles.
     - Issue stops until every outstanding response is taken, the next burst
       goes to the failed slot, the failed and later records are counted in
       ``CNT_TRACE_DROP``, only whole OKAY records stand behind the head, and
       ``TRACE_ERROR`` is set.
     - DR-4
   * - ``test_trace_reset_midburst``
     - A reset of three cycles while bursts are in progress and responses
       are held for 200 to 400 cycles. The ring is configured again from the
       first cycle after reset, and a new scan of ten frames follows.
     - The reset rule holds on ``m_axi``, no burst from before the reset
       reappears, and the ten new records land in slots 0 to 3 of a five-slot
       ring with the head at 4.
     - Reset, Motion trace
   * - ``test_trace_stalled_master``
     - Every write response held until 14 markers have left, frames of 8
       tags at 540 x LANES events per tag, four sections, output ready high,
       ``AWREADY`` and ``WREADY`` always high, a ring of 32 slots.
     - Input ready drops at most once per marker and every marker leaves
       within 4,096 cycles. The first 12 records (four bursts outstanding and
       eight records held) are written, and so is every record formed after
       the last beat of record 4 once the responses return. Every other
       record is formed before the release and must be dropped, at least one
       such record and one written after the release. The test fails if a
       record is formed between the release and that last beat. The records
       written and dropped, ``CNT_TRACE_OVF`` (the dropped count), a zero
       ``CNT_TRACE_DROP``, the head and ``TRACE_OVERFLOW`` are checked, and
       the ring model decides every record the same way.
     - DR-5
   * - ``test_frames_in_flight_hold``
     - 64 one-tag phantom frames of 4 x LANES events, a model group of order 8
       with lags up to 32 and block length 8, ``GATE_CTRL.DELAY`` 7 (H = 8)
       with ``PRED_EN``, four sections, 30% output backpressure, a ring of 32
       slots that the host releases every 400 cycles.
     - Frames in process are counted at the ports, from the cycle in which a
       closing tag is accepted to the cycle after its marker is accepted. No
       beat is accepted with more than one frame in process besides the frames
       it closes, none with a frame in process behind a beat that closed two
       frames, and never more than 1 + LANES are in process. Every frame
       closes a few beats after the one before, long before the earlier
       frame's marker can be formed, so at least half of the frames must close
       with one frame in process, and at least a quarter as many closing beats
       as frames must hold the beat behind them over the limit with
       ``m_axis.tready`` high. ``CNT_STALL`` is at least the number of cycles
       in which a beat waited over the limit. There is one marker and one
       record per frame, no record overflows or is dropped, and every record
       is checked in memory.
     - Input hold, DR-16
   * - ``test_frames_in_flight_paired_tags``
     - Order 8 with eight taps at lags up to 32, blocks of 4, H = 8, every
       zone, four sections, one-tag frames from a phantom of 40 tags with
       each tag doubled (in one beat in the total-body variant, so that the
       inner frame takes no bank), 30% output backpressure and a ring of
       1,024 slots with fast responses.
     - The limit and the drain are checked as in
       ``test_frames_in_flight_hold``. Each pair of tags closes a few beats
       after the last, so in the clinical variant at least 40 of the 81
       frames must close with 1 + LANES frames in process, and in the
       total-body variant the beat behind at least 38 of the 40 beats that
       close two frames must wait at the drain. ``CNT_STALL`` is above 0 and
       at least the number of cycles waited over the limit and at the drain,
       and every record lands and equals the model, with no overflow and no
       drop.
     - Input hold, DR-16, Motion trace
   * - ``test_latency_short_frames``
     - The scan of ``test_frames_in_flight_paired_tags`` with
       ``m_axis.tready`` always high.
     - Every marker leaves within 4,096 cycles of its closing tag, and the
       largest latency is printed. The limit and the drain hold at every
       beat, with a marker and a record for every frame and no record lost.
     - Stream timing, DR-16, DR-17
   * - ``test_paired_tags_ready_high``
     - The scan of ``test_latency_short_frames``.
     - The checks of ``test_frames_in_flight_paired_tags``, and markers in
       frame order. The scan must finish before the cycle watchdog with no
       port stuck. The marker latency is printed and not checked, so the data
       and hold checks of this scan count apart from the latency figure.
     - Input hold, DR-16
   * - ``test_double_closes_back_to_back``
     - Frame length 1, ``MIN_COUNT`` 0, the model and frame group of the other
       trace tests with ``GATE_CTRL.DELAY`` 2, 30% output backpressure, a host
       memory with 60% ready and responses held 20 to 150 cycles, and a ring
       of 32 slots that the host releases every 250 cycles. 24 groups of one
       to three event beats, then two to four beats that each carry two
       closing tags, one after the other or, in every third group, with one
       event beat between them. A beat [event, closing tag] may lead a group's
       tags and a beat [closing tag, event] may follow them. The clinical
       variant sends every word as a beat of its own. Events are prompts with
       a TOF bin of 0 at random ring pairs.
     - Every marker and record equals the model, with no overflow and no
       drop, and every record is checked in memory. Marker and record k carry
       frame k and the stamp (k - 2) mod 2^16, and the record the time of tag
       k + 1. The zone sums sum_w and sum_z and the below-threshold flags of
       each record equal those of the events that the stimulus places in its
       frame by word order, and a frame without events has every zone word 0
       apart from the polarity bits, and the low-count flag. The limit and the
       drain hold at every beat. In the total-body variant every beat with two
       tags closes two frames, and the beat behind each of them but the last
       must wait at the drain.
     - Scans and frames, Record layout, DR-2
   * - ``test_two_closes_after_block_end``
     - The model and frame group of ``test_frames_in_flight_paired_tags`` with
       ``m_axis.tready`` high. Scripted one-tag frames with events in every
       zone, so that every context ends a block at frames 3, 7 and 11. Each
       of these frames is sent once the stream has drained, and its closing
       beat is followed at once by a beat with two closing tags for two
       frames without events (two one-tag beats in the clinical variant).
     - In the model every context ends a block at each of the three frames.
       The first of the two frames closes before the marker of the block end
       leaves. Both markers leave within 4,096 cycles of their closing beats,
       and the latencies are printed. Every marker, inline gate and record
       equals the model.
     - DR-18, DR-19, Stream timing
   * - ``test_limit_wait_disable``
     - One-tag phantom frames of 4 x LANES events with the model and frame
       group of ``test_frames_in_flight_paired_tags``, 20% output
       backpressure. After 8 frames, ``CTRL.ENABLE`` is cleared as soon as a
       beat waits at the frame limit. A new scan of 16 frames follows.
     - The disable takes effect while the beat waits, and the beat is taken
       no earlier than the first cycle with at most one frame in process.
       ``CNT_ABORT`` matches the model. Both scans keep the limit, the second
       closes at least half of its frames at it, and every word, marker and
       record equals the model.
     - Input hold, Scans and frames
   * - ``test_limit_wait_model_commit``
     - The same traffic for 40 frames. A model group of order 6 with block
       length 6 is written to the shadow during the scan and committed as soon
       as a beat waits at the limit after 8 frames.
     - The commit takes effect while the beat waits. Every context has taken
       the new order once the scan is ended by a disable, and ``COMMIT.MODEL``
       clears. At
       least half of the frames close at the limit, and every word, marker
       and record equals the model.
     - Input hold, Model group commit
   * - ``test_limit_wait_reset``
     - The same traffic, and a reset of 1 to 5 cycles as soon as a beat waits
       at the limit after 8 frames. A beat, a write and a read are presented
       in the first cycle in which they may be accepted. The tables, both
       groups and the ring are loaded again, and a new scan of 16 frames
       follows.
     - The reset rule holds, and the first ``s_axis``, AW, W and AR
       handshakes happen in the second cycle in which ``i_rst_n`` is sampled
       high. The new scan keeps the limit and closes at least half of its
       frames at it, and every word, marker and record equals the model.
     - Reset, Input hold

The drain tests run the model and frame group of
``test_frames_in_flight_paired_tags`` with a ring of 1,024 slots. Behind every
beat accepted after one that closed two frames, the frames in process counted at
the ports must be 0, and this is checked at every accepted beat together with
the frame limit. A beat that carries two closing tags exists only in the
total-body variant, so the clinical runs send each pair of tags as two
consecutive one-tag beats. They meet the frame limit instead of the drain and
check the limit only.

.. list-table:: ``dv/top/test_drain.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_drain_after_block_end``
     - Scripted one-tag frames with events in every zone in frames 0 to 2
       and 4r + 2, and ``m_axis.tready`` high. In each of six rounds a beat
       closes frames 4r + 2 and 4r + 3, the second of which ends a block in
       every context, and a second beat closing frames 4r + 4 and 4r + 5
       follows at once. The first three rounds start once the stream has
       drained, and the last three follow the round before at once.
     - Every context ends a block at each frame 4r + 3. Every marker leaves
       within 4,096 cycles of its closing tag, and the largest latency and
       the latencies of each round are printed. In the total-body variant the
       second beat of a round waits at the drain with ``m_axis.tready`` high
       and is taken after the cycle that follows the block end's marker, and
       12 beats close two frames. Every marker, inline gate and record equals
       the model, with no record lost.
     - Input hold, Stream timing
   * - ``test_drain_staggered_block_ends``
     - Scripted one-tag frames with every tag doubled from the scan start and
       ``m_axis.tready`` high, 24 beats of two tags. Every odd frame carries
       events, the zones of even index from frame 1 and the others from frame
       3, so that every even frame from 4 on, the second frame of its beat,
       ends a block in half of the contexts.
     - The model ends a block at each even frame from 4 on in exactly the
       contexts that the stimulus gives. Every marker leaves within 4,096
       cycles of its closing tag, and the largest latency is printed. The
       limit and the drain hold at every beat, in the total-body variant the
       beat behind at least 22 of the 23 beats that close two frames waits at
       the drain, and every marker, inline gate and record equals the model.
     - Input hold, Stream timing
   * - ``test_latency_staggered_block_ends``
     - Order 8 with blocks of 4, H = 8 with ``PRED_EN``, ``MIN_COUNT`` 1 and
       taps at lags 1, 5, 9, 13, 17, 21, 25 and 32, of which the second,
       fifth and seventh take u (the transaxial signal in the total-body
       variant, ``HOST_U`` in the clinical variant) and the first, third,
       sixth and eighth are negated. ``m_axis.tready`` is high. Twelve rounds
       of 10 beats of two events, a beat with one tag, 10 beats of two events
       and a beat with two tags. Rings and crystals of the events are
       uniform, so the zones take their first valid cod in different frames.
       The clinical variant sends 5 events per group, one to a beat, so that
       a zone is hit as often as with 16 zones.
     - Every marker is presented within 4,096 cycles of the acceptance of its
       closing beat. The largest latency, the number of late markers and the
       late markers with their place in the beat are printed, as are the
       contexts that end a block in each frame of a round. In the total-body
       variant at least one round must end a block in each of its three
       frames, and 12 beats close two frames. The limit and the drain hold at
       every beat, and every word, marker, inline gate and record equals the
       model.
     - Stream timing, Input hold
   * - ``test_latency_staggered_block_ends_directed``
     - The configuration of ``test_latency_staggered_block_ends``. The zones
       are split into three sets of consecutive zones (6, 5 and 5 zones, or
       2, 1 and 1), whose events start in frames 0, 1 and 2 and which end
       their blocks in frames 4r + 3, 4r + 4 and 4r + 5. In each of six rounds
       frame 4r + 3 is closed by a beat of its own, frames 4r + 4 and 4r + 5
       by one beat with two tags, and frame 4r + 6 by a beat of its own. The
       first three rounds start once the stream has drained, and the last
       three follow the round before at once.
     - The model ends a block in exactly the stimulus's set of contexts in
       each frame of a round and in none in frame 4r + 6. The beat with two
       tags is taken before the marker of frame 4r + 3 is presented. Every
       marker is presented within 4,096 cycles of its closing beat, and the
       latencies of every round and the largest are printed. The limit and
       the drain hold at every beat, and every word, marker, inline gate and
       record equals the model.
     - Stream timing, Input hold
   * - ``test_drain_backpressure``
     - One-tag phantom frames of 4 x LANES events, three phases of 24 tags
       with 15%, 40% and 70% output backpressure. Each tag after the first
       is doubled with a probability of 0.5, and a tag left single is packed
       with the events around it.
     - The frame limit and the drain hold at every accepted beat. In the
       total-body variant the beats with two tags are the beats that close
       two frames, at least half as many of them as tag pairs hold the beat
       behind them at the drain with ``m_axis.tready`` high, and at least a
       quarter as many closing beats as tag pairs are taken with one frame in
       process. In the clinical variant at least as many frames as tag pairs
       close at the limit. ``CNT_STALL`` is at least the number of cycles
       held over the limit and at the drain, and every marker and record
       equals the model.
     - Input hold, DR-16
   * - ``test_drain_wait_disable``
     - Tag pairs from one-tag phantom frames of 4 x LANES events, 20% output
       backpressure. After 8 frames, ``CTRL.ENABLE`` is cleared as soon as a
       beat waits at the drain with a frame in process (at the frame limit in
       the clinical variant). A new scan of 12 tag pairs follows.
     - The disable takes effect while the beat waits, and the beat is taken
       no earlier than the first cycle with no frame in process (at most one
       in the clinical variant). ``CNT_ABORT`` matches the model. Both scans
       keep the limit and the drain, the input is held at the drain behind at
       least half of the pairs of the second scan (at the limit for as many
       frames as pairs in the clinical variant), and every word, marker and
       record equals the model.
     - Input hold, Scans and frames
   * - ``test_drain_wait_frame_commit``
     - The same traffic for 24 tag pairs. A new gate count, low-count floor
       and thresholds are written to the shadow during the scan and
       committed as soon as a beat waits at the drain after 8 frames.
     - The commit takes effect while the beat waits, is captured by a later
       tag and closes, and at least 8 frames close on the new group. The
       scan keeps the limit and the drain as above, and every word, marker
       and record equals the model.
     - Input hold, Frame group
   * - ``test_drain_wait_model_commit``
     - The same traffic for 24 tag pairs. A model group of order 6 with block
       length 6 is written to the shadow during the scan and committed as
       soon as a beat waits at the drain after 8 frames.
     - The commit takes effect while the beat waits. Every context has taken
       the new order once the scan is ended by a disable, and ``COMMIT.MODEL``
       clears. The scan keeps the limit and the drain as above, and every
       word, marker and record equals the model.
     - Input hold, Model group commit
   * - ``test_drain_wait_reset``
     - The same traffic for 16 tag pairs, and a reset of 1 to 5 cycles as
       soon as a beat waits at the drain after 8 frames. A beat, a write and
       a read are presented in the first cycle in which they may be accepted.
       The tables, both groups and the ring are loaded again, and a new scan
       of 12 tag pairs follows.
     - The reset rule holds, and the first ``s_axis``, AW, W and AR
       handshakes happen in the second cycle in which ``i_rst_n`` is sampled
       high. The new scan keeps the limit and the drain as above, and every
       word, marker and record equals the model.
     - Reset, Input hold

Host load tests
---------------

The host load tests keep the host-sample contexts busy behind one-tag frames
and measure the marker latency of the Tagger. Zones 0 and 1 take their samples
from the frame path, and every other context is a host-sample context whose
zone is disabled, so the markers and records do not depend on the frame for
which a host sample counts. The ring table places ring r at z = 100 + 2r, the
total-body transaxial table puts the crystals on a circle of radius 400, and
the zones split the axial range into equal parts. The frame group has
``MIN_COUNT`` 1, ``FRAME_LEN`` 1, four identity sections and ``GATE_CTRL``
with 4 gates, ``DELAY`` 7 and ``PRED_EN``. The model group has order 8, blocks
of 4, ``SIGMA0`` 0x1000 and taps at lags 1, 5, 9, 13, 17, 21, 25 and 32, of
which ``TAP[2]`` and ``TAP[5]`` take u and ``TAP[1]``, ``TAP[3]``, ``TAP[5]``
and ``TAP[7]`` are negated. ``HOST_U`` is 12345, and the trace runs with a
ring of 1,024 slots.

The stream opens a scan and then carries 100 frames back to back, each of ten
beats of two random events (five events, one to a beat, in the clinical
variant) and a beat with one tag, with ``m_axis.tready`` high. From the first
beat on, the host writes ``HOST_Y`` (random) and ``HOST_PUSH`` back to back
and visits the host-sample contexts in turn. It stops once every marker has
been presented, or 4,160 cycles after the last closing tag, which is the
latency limit and a margin of 64 cycles for the write in flight. A marker
missing at that point fails the test, and the marker is then collected after
the host has stopped so that its latency is printed.

.. list-table:: ``dv/top/test_host_load.py`` and ``dv/top/test_host_ready.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_latency_host_four_pushes``
     - Four pushes to each host-sample context in turn. A push refused
       because the one before is still pending counts as one of the four.
     - Every marker is presented within 4,096 cycles of the acceptance of its
       closing tag, and none is missing when the host stops. The largest
       latency, the late markers and the pushes written, taken and refused
       are printed. Every host-sample context takes host samples before the
       last closing tag, two blocks per context on average. The limit and the
       drain hold at every beat, and every word, marker and record equals the
       model.
     - Stream timing, Samples
   * - ``test_latency_host_one_push``
     - One push to each host-sample context in turn, taken or refused.
     - As ``test_latency_host_four_pushes``.
     - Stream timing, Samples
   * - ``test_latency_host_one_sample``
     - One host sample to each host-sample context in turn. A refused push is
       written again at once until it is taken, so the contexts take their
       samples in step and end their blocks in the same round of pushes.
     - As ``test_latency_host_four_pushes``.
     - Stream timing, Samples
   * - ``test_latency_host_four_samples``
     - Four host samples to each host-sample context in turn, each refused
       push written again at once, so every visit ends a block of the
       context.
     - As ``test_latency_host_four_pushes``.
     - Stream timing, Samples
   * - ``test_host_ready_one_push``
     - The host load of ``test_latency_host_one_push`` with 15 frames of
       4,300 beats of events (one event a beat in the clinical variant) and a
       beat with one tag, with no input gaps.
     - Each cycle with ``s_axis.tvalid`` and ``m_axis.tready`` high and
       ``s_axis.tready`` low pairs with a marker of its own as in
       ``test_ready_rule``, at most one per marker, every marker leaves within
       4,096 cycles of its closing tag, and ``CNT_STALL`` reads 0. The low
       cycles, the markers, the largest latency and the block ends of every
       host-sample context are printed.
     - Tagger (stream timing), Input hold
   * - ``test_host_ready_four_pushes``
     - As ``test_host_ready_one_push``, with four pushes to each host-sample
       context in turn.
     - As ``test_host_ready_one_push``.
     - Tagger (stream timing), Input hold

Geometry tests
--------------

The geometry tests run in the total-body variant only. They write rings with
axial coordinates 0, 1, 0xFFFE, 0xFFFF and 0x8000 and a random transaxial
table with both corners of the coordinate range, a crystal one unit from a
corner, a crystal at the origin and a ladder of crystals at x = 2^k. Sixteen
disjoint zones of 8,192 position units cover the whole axial range, so every
placed event is accumulated. Each trace record's sums and centers of every zone
must equal the geometry model in ``dv/model/geometry.py``, which the frame
path uses for its positions. A zone that differs is reported with its events
and their intermediate values (s, e, y2 and the shifts). Records outside the
zone words are left to the trace tests. Each test first checks the model's
integer reciprocal square root against floating point over 20,000 random and
every power-of-two length (within 3 parts in 10^6, never above 2^20) and its
direction cosines against d / L.

.. list-table:: ``dv/top/test_geometry.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_tof_positions_random``
     - Three scans with ``TOF_CTRL.BIN_WIDTH`` 16, a random width and 0xFFFF.
       Each has 16 one-tag frames of 32 events, 30% of them on the special
       pairs below, 20% delayed, and every TOF bin from -128 to 127 twice.
       10% input gaps and output backpressure.
     - Every record's zone sums and centers equal the model, and at least
       14 records per scan are written.
     - Total-body positions, DR-13
   * - ``test_tof_extremes``
     - One event per frame on 24 crystal pairs (L = 0 on one crystal and on
       two crystals at one position, L = 1 along x and along z, the longest
       LOR both ways and across, and s = 4^k for k of 0 to 15) at TOF bins
       -128, -1, 1 and 127 with bin width 0xFFFF, and -128 and 127 with bin
       width 1.
     - Each record holds one event, so its sums are the event's positions
       exactly. At least 8 events reach a clamp at the largest width.
     - Total-body positions, DR-13

Counter tests
-------------

``CNT_LOW_ZONE`` and ``CNT_REJECT`` are read while the stream runs, at the
points where their values are fixed: every closed frame's marker has left, 32
cycles have passed, and no later frame has closed. They must then equal the
model's tallies of every closed frame exactly. ``CNT_STALL`` is exact where no
marker can share a cycle with a bank wait.

.. list-table:: ``dv/top/test_counters.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_frame_counters_exact``
     - 36 one-tag frames with zones empty, thin, dominated by delayed events
       or full, reject enabled and a narrow amplitude range, 20% gaps and
       backpressure. After each closing tag the first half of the next
       frame's events is sent, and a frame commit changes the zones halfway.
     - Both counters equal the model after every frame, and at least one
       frame is rejected and one zone is low.
     - Center of distribution, Gating, counters
   * - ``test_stall_count_exact``
     - Twelve bursts of one frame of events followed by three closing tags in
       consecutive beats and further events, output ready high, no gaps.
       Each burst starts after every earlier marker has left.
     - No marker leaves within two cycles of a wait with at most one frame in
       process (a stimulus check), and ``CNT_STALL`` then equals the number
       of cycles in which a beat was held behind a closing beat.
       ``CNT_LOW_ZONE`` and ``CNT_REJECT`` are exact after every burst.
     - Input hold

Reconfiguration tests
---------------------

The reconfiguration tests run use case 4 with prediction enabled, histogram
gating, two biquad sections, the trace writer on, and a model group of order
3 and block length 8 committed while disabled. Frames are two tags long. The
model owes a context the group from a model commit until the context's block
end, and the tests judge every read of ``COMMIT.MODEL`` by it: the bit must
read 1 while a running context still owes the group, and 0 once no context
owes it, every closed frame's marker has left and 64 cycles have passed.
Reads of ``COMMIT`` never overlap a commit write, because the owed contexts
are taken before and after each read. Markers, tags and every trace record are
compared with the model frame by frame, so a context that resets at the wrong
frame, or a context that resets without cause, shows in Chat, Ahat, the
residual or the inline gate. Once the stream is quiet, every test reads
[R | b], theta and the status word of each context through the model window
and compares them with the model.

A running context that owes the model group and turns idle takes it with a
full reset after the samples of the earlier frames, at the first frame in
which its zone is disabled or at the end of the scan. Changes of learned state
made outside a scan reach the first closed frame after them, one commit at a
time. A change of learned state resets no host-sample context. The frame
commit deadline counts only cycles in which ``m_axis.tready`` is high. A
suite seed (``--seed``) other than 1 gives every test new stimulus.

.. list-table:: ``dv/top/test_reconfig.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_reconfig_random``
     - A phantom scan with 15% gaps and backpressure, sent a few tag periods
       ahead of the open frame. Every 2 to 6 frames up to frame 58 either a
       model commit (random order, block length 4 to 12, taps with lags,
       sources and negation, forgetting, ``EXT_SOURCE`` and at times one
       host-sample context) or a frame commit (gate count 2 to 8, gate mode,
       zone enable, zone edges, weights, polarity and, in 40% of commits, a
       new coefficient table). Traffic goes on until no running context owes
       the model group and no frame commit waits for a frame.
     - Markers, tags, records, context state and ``COMMIT.MODEL`` as above.
       At least three accepted commits of each group and one frame with a
       reset context.
     - Use case 4, DR-1
   * - ``test_commit_unaffected_zones``
     - A frame commit at frame 8 to 12 that flips the polarity and halves and
       negates the weight of one zone and changes the gate count.
     - Only that zone's context resets, at the stamped frame. Every context
       ends, in the model and in the block, as a replay of its own samples
       ends, without the commit for the other zones and with a full reset at
       the stamped frame for the flipped one.
     - Use case 4, SR-4
   * - ``test_commit_idle_contexts``
     - Half the zones enabled, a model commit at frame 5, a second one as
       soon as the first clears, then a disable and a model commit with the
       block disabled, followed by one more commit.
     - The first commit clears once the running contexts reach their block
       end. The commit while disabled clears within 64 cycles, and the next
       commit is accepted. Context state after the scan and after the
       commits while disabled.
     - DR-3
   * - ``test_commit_last_frame_of_block``
     - Block length 5, tag periods sent one by one. The model commit (order 3
       to 5) is written while the frame that holds the last sample of some
       context's block is open.
     - Once that frame has closed and the stream is quiet, those contexts
       have taken the group (order 5, reset to ``THETA0``) in the model and
       in the block, and the others still owe it. No context owes the group
       at the end.
     - Model group
   * - ``test_commit_with_disable``
     - A frame and a model commit in one write at frame 6, followed at once by
       a disable that keeps the trace writer on.
     - Both commits clear within 6,000 cycles without another frame, the
       contexts that owed the model group take it at the end of the scan, and
       the markers and records of the closed frames equal the model.
     - Frame group, Model group, DR-3
   * - ``test_commit_then_zone_off``
     - Block length 12. A model commit (order 5, block length 4, nonzero
       ``THETA0``) at frame 4 while every zone runs, then a frame commit that
       turns one zone off. Later the zone is turned on again.
     - The context of that zone takes the group at the stamped frame with a
       full reset, in the model and in the block. ``COMMIT.MODEL`` clears
       once the other contexts reach their block ends. Records and context
       state follow the model to the end.
     - Model group, DR-3
   * - ``test_commit_outside_scan``
     - A 16-frame scan, a disable, a frame commit that flips the polarity of
       one zone and a second that restores it and flips another, then a new
       scan of 16 frames.
     - Both contexts reset at the first frame of the new scan and no other
       frame resets a context. Context state between the scans and at the end.
     - Changes that invalidate learned state
   * - ``test_commits_back_to_back``
     - A frame commit, a second frame commit written while it is pending, a
       third as soon as the first clears, then a model commit in the next
       frame and a second one as soon as it clears, block length 4.
     - The commit written while pending gets SLVERR, the others are
       accepted, and markers, records and context state follow the model.
     - Frame group, Model group
   * - ``test_learned_state_reset``
     - Equal-count gating with a window of 12 frames, nonzero ``THETA0`` and
       tag periods sent one frame at a time. With the window full and the
       contexts two to six samples into their blocks of 8, a frame commit
       changes the weight of one zone. With the window full again, a commit
       writes the same weight, a new hysteresis and, in the clinical variant,
       entries above the zones. Then a commit raises the lower edge of one zone
       and moves the upper edge of another into its neighbour.
     - At each stamped frame the window, full before, holds at most one frame
       and sets the learning flag, and only the contexts of the changed zones
       reset. Read back right after that frame, they hold ``THETA0`` and one
       sample taken with a cleared history, in the model and in the block. The
       commit that changes no zone's entry resets nothing and keeps the
       window, and the neighbour whose events moved keeps its context. At the
       end every context equals, in the model and in the block, a replay of
       its own samples with full resets at the two stamped frames, and each
       reset fell inside a block.
     - SR-4, Changes that invalidate learned state
   * - ``test_reset_mid_prediction``
     - Order 8 with eight taps at lags 1 to 32, blocks of 4, H = 8, fixed
       thresholds, ``m_axis.tready`` high, host memory always ready and each
       write response held 24 cycles. A scan from reset drains frames 0 to 2,
       then closes frame 3, a block end in at least half the contexts, and
       gives its marker and record times at the ports. The same events then
       run again from reset with a new ``THETA0`` each time, and a reset of 1
       to 4 cycles lands at one offset of a sweep after frame 3's closing tag:
       1 and 115 cycles, three points evenly between the 230 cycles of
       geometry, divisions and conditioning of the latency budget and the
       prediction, points every half prediction run (69 or 261 cycles) from
       the 180 cycles of gate decision and marker insertion plus one run ahead
       of the marker up to it, the marker's cycle and the one before, and
       three points while the record's burst is issued, in its data beats and
       while its response is held. After the last reset a scan of 12 frames
       with new events runs to the end.
     - The marker of frame 3 had not left at the frame path, array and
       prediction resets, and at the record resets it had left and the
       record's burst was issued and unanswered. Right after every reset each register that the model
       knows exactly reads the register map's reset value, and theta and the
       status word of every context read the reset state. Every scan after a
       reset equals the model started from reset: theta and status once
       configured, then the pass-through words, gate fields, markers, records
       in memory, trace counters, theta and status of the frames ahead of the
       next reset, and in the last scan [R | b] once configured and at the
       end. A scan that makes no progress for 20,000 cycles fails the test.
     - Reset, CR-27

Automatic polarity tests
------------------------

The automatic polarity tests run in the total-body variant (suites
``top_polarity_total_body`` and ``top_polarity_auto_total_body``), and the
clinical variant has one test of its own (``top_polarity_fields_clinical``).
Every vector, flip, disagreement, lock flag and window clear is compared with
the bit-exact model through the markers, the inline gate of every event, the
polarity and disagreement bits of every trace record, ``POL_EFFECTIVE``, the
two counters, ``POL_DISAGREE`` and ``IRQ_STATUS``. The phantom scans load the
transaxial table of ``TransaxialTable`` and place each event's crystal pair so
that pos_y follows its source. Their sources move in y with the breath, the
same way in every zone, while zones 1, 2, 5, 8, 11 and 14 move axially against
it, so their true polarity is 1 with ``REF_SIGN`` 0. Axial and AP drift have
opposite signs, which alternate from zone to zone (DR-23). They run prediction
of order 3 and equal-count gating with a window of 32 frames, 16 events per
zone per one-tag frame and 10% randoms.

The directed tests use the tables of ``phantom/directed.py``. With exactly
256 prompts in a zone its cod is the sum of their positions, so every cod and
cod_y is placed exactly. ``BASELINE`` 0 makes a and v the changes of cod and
cod_y from the last valid frame. ``SignPlan`` picks each frame's positions so
that Sav has a chosen sign at K = 0, and ``solve_moments`` finds the a and v
of two updates at K = 1 whose three moments take chosen values after a common
shift of 23, the largest there is. The model decides every expected value, and
each test also asserts from the model that its frames reached the intended
edge, run or flip.

.. list-table:: ``dv/top/test_polarity.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_lock_phantom``
     - 200 phantom frames started with ``POLARITY`` wrong in zones 2, 3, 5,
       8, 11 and 14, every zone taking part, a lock phase of 60 frames, K 4,
       HOLD 4, RHO2 40.
     - Every record from the end of the lock phase on carries the true vector,
       which ``POL_EFFECTIVE`` also reads. Flips fall in the lock phase and
       take exactly the wrong zones. No disagreement. The window takes no frame
       in the lock phase, every lock frame carries the learning flag, and the
       window fills once after it and is never emptied. At least 99% of the
       frames get the float twin's gates, which use the model's vector. The
       frame of each flip and the agreement are printed.
     - Automatic polarity, DR-22, DR-23
   * - ``test_noise_zone_floor``
     - 160 phantom frames in which zones 4, 9 and 14 have no AP motion, the
       whole scan in the lock phase, K 4, HOLD 4, RHO2 26 and a floor of
       2.4 x 10^8 between the noise zones' Svv and the others'.
     - The noise zones make no test and never flip, every other zone makes a
       test in more than half the frames, and the vector ends true. A copy of
       the model without the floor must let the noise zones make tests, so
       the floor is what stops them.
     - DR-24
   * - ``test_disagree_rearm``
     - The lock phantom with a lock phase of 40 frames, then from frame 80 a
       second phantom in which zones 8 and 11 move with the AP motion and
       zone 3 against it. ``IRQ_ENABLE.POLARITY`` set. After 140 frames a
       frame commit with ``REARM`` set.
     - Only zones 3, 8 and 11 disagree, only between the lock phases, and the
       vector does not change there. ``CNT_POL_DISAGREE``, ``POL_DISAGREE``,
       ``IRQ_STATUS.POLARITY`` and ``o_irq`` follow. One frame re-arms, its
       lock phase lasts 40 frames, the three zones flip to the new truth in
       it, and the window is emptied exactly once, at the re-arm. W1C clears
       the sticky bits and the interrupt.
     - Automatic polarity, Interrupts
   * - ``test_edges_directed``
     - Fifteen scans of zone 0 alone at K 1 and HOLD 1, each of three valid
       frames and one below threshold: the rho^2 test at equality (RHO2 225,
       c = -15m, pa = pv = 16m, every moment's top bit set after the shift of
       23), RHO2 one above, c one nearer 0, the polarity already right,
       ``REF_SIGN`` 1, Svv and Saa each at the floor and one below it (the
       other variance near 2^42, a shift of 17), a floor of 2^32 - 1 against
       moments near 2^45, a zero covariance with ``POLARITY`` 1, and pv and
       pa each at 2^12 and one below after the shift of 23 (RHO2 128).
     - The model makes the test, rejects it at the strength, at the floor or
       at the shifted variance, or finds Sav = 0 as planned, with the planned
       margin. The flip happens exactly where the test is made and wrong, seen
       in the record of the fourth frame and ``POL_EFFECTIVE``.
     - DR-26, DR-24, Automatic polarity (shifted variance)
   * - ``test_hold_and_k_ends``
     - K 0 with HOLD 255 in four zones: a plain run of wrong frames, one with
       a right frame after 100, one with a below-threshold frame after every
       10 wrong ones and one with a frame of Sav = 0 after every 12. Then K 15
       for 40 frames and a commit of K 0 in the scan, and last HOLD 0.
     - Flips at frames 255, 280 and 276 and none in the broken run. No test
       at K 15, a test in the first frame at K 0. HOLD 0 flips on each wrong
       frame.
     - Automatic polarity (HOLD, K, w)
   * - ``test_commit_meets_flip``
     - K 0, HOLD 1, four zones. Zones 0, 1 and 2 decide a flip in frame 6,
       zone 0 its second. A commit stamped on frame 7 changes ``POLARITY[0]``
       and ``POLARITY[3]`` and clears ``AUTO[1]``, and a commit stamped on
       frame 12 sets ``AUTO[1]`` again.
     - The vector of frame 7 is 1101 (the commit wins in zones 0 and 1, zone
       2 flips). Both overridden flips stay counted. Zone 1 flips again after
       it rejoins.
     - DR-25, Ordering
   * - ``test_no_second_lock``
     - Zone 0 at K 0, HOLD 1 and LEN 4 with equal-count gating and a window
       of 64 frames. A commit stamped on frame 11 raises LEN to 1,000 with
       ``REARM`` clear, and frame 11 is wrong. A commit stamped on frame 17
       sets ``REARM`` with LEN 4, and frame 17 is wrong.
     - Lock frames are 0 to 3 and 17 to 20 only, although L is below the
       raised LEN at frame 11. Frame 11 raises a disagreement and keeps the
       polarity, frame 17 flips. The window takes every frame from 4 to 16
       and is emptied only at the re-arm. ``POL_DISAGREE``,
       ``CNT_POL_DISAGREE``, ``CNT_POL_FLIP`` and ``POL_EFFECTIVE`` read 1.
     - Automatic polarity (lock-done flag), Learning window
   * - ``test_coarse_variance``
     - Zone 0 alone, 28 updates with axial steps of +-2^21 (period 2) and
       transaxial steps of +-2^11 (period 4), so Saa is about 2^20 times Svv
       and the true correlation is 0. K 2, RHO2 16, ``POL_FLOOR`` 1,000,
       HOLD 1, the whole scan in the lock phase.
     - Every test after warm-up is rejected at the shifted variance (shift
       above 0, pv below 2^12, pa not), and the zone never flips. The shifted
       moments alone would pass RHO2 and be wrong in at least four frames,
       which the test asserts, so the limit is what stops the flips.
     - Automatic polarity (shifted variance)
   * - ``test_restart_and_reset``
     - A phantom scan with a lock phase of 100 frames in which zones 2 and 3
       leave the feature at frame 25 and return at frame 35, a disable at
       frame 90 and a new scan, a reset of 3 cycles at frame 40 of that scan
       with a beat, a write and a read in the first cycle after it, and a
       third scan after the reset.
     - Zones 2 and 3 hold ``POLARITY`` while out and lock again after their
       return. Each scan starts from ``POLARITY`` in a lock phase and ends
       true. After the reset every polarity register reads 0.
     - Automatic polarity, Reset

``dv/top/test_polarity_auto.py`` runs the marker latency, input ready and
agreement tests again with automatic polarity in every zone, as subclasses
that set ``auto_polarity`` of ``FwTest``. The shadows are written, with the
transaxial table of ``TransaxialTable``, before the test body, whose first
frame commit makes them active. The latency and ready tests use K 0, HOLD 1,
no floor, RHO2 0 and the whole scan in the lock phase, so every zone tests in
every valid frame and flips on every wrong one. The agreement tests use K 2,
HOLD 2 and a lock phase of 24 frames, after which the window learns.

.. list-table:: ``dv/top/test_polarity_auto.py``
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Test it repeats
   * - ``test_marker_latency_auto``
     - ``test_marker_latency``
   * - ``test_latency_order8_auto``
     - ``test_latency_order8``
   * - ``test_latency_short_frames_auto``
     - ``test_latency_short_frames``
   * - ``test_two_closes_after_block_end_auto``
     - ``test_two_closes_after_block_end``
   * - ``test_ready_rule_auto``
     - ``test_ready_rule``
   * - ``test_ready_rule_order8_auto``
     - ``test_ready_rule_order8``
   * - ``test_gate_agreement_auto``
     - ``test_gate_agreement``
   * - ``test_gated_full_rate_auto``
     - ``test_gated_full_rate``

.. list-table:: ``dv/top/test_polarity_fields.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_polarity_fields_clinical``
     - All ones written to ``POL_CTRL``, ``POL_LOCK``, ``POL_FLOOR``,
       ``POL_DISAGREE`` and ``IRQ_ENABLE``, the counters cleared, then a trace
       scan of 40 frames with ``POLARITY`` 0110 and a frame commit in it
       followed by a write of ``POL_CTRL``.
     - ``CONFIG.REC_VERSION`` is 0, every polarity register reads 0 and
       ``IRQ_ENABLE`` keeps bit 8 clear. The write while the commit is pending
       gives SLVERR. Every frame combines with ``POLARITY``, and no record
       carries a polarity or disagreement bit.
     - Automatic polarity (clinical)

Gate testbench
--------------

The gate testbench (``dv/unit/gate``) drives ``fw_gate`` at its ports. The
struct layouts are read from ``fw_pkg`` and ``fw_reg_pkg``
(``dv/env/packages.py``), and the widths of the ports are checked
against them first. Items are presented with random gaps, and marker requests
are taken with random backpressure. Each marker request and each frame result
is compared with ``GateStage``, in order. A configuration change travels with
a new epoch on the next item, and an abort item starts a new scan.
``o_reject`` pulses are counted against the frames with a flag set. Every
item carries random polarity and disagreement vectors, which the frame result
must carry. The lock flag of an item keeps it out of the learning window of
``GateStage``. ``HIST_SHIFT`` is driven only when ``frame_cfg_t`` has a ``hist_shift`` field,
and each test logs which shifts it ran.

.. list-table:: ``dv/unit/gate/test_gate.py``
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Drives and checks
     - Covers
   * - ``test_equal_count_descent``
     - Mode 1 for each G from 2 to 16, a scan of 70 frames each with a window
       of 40, so the window is first partly and then fully learned. Weights
       up to 6,000, amplitudes around a random centre and some out of range.
     - DR-14
   * - ``test_quiescent_descent``
     - Mode 2 at ten random quiescent fractions, as above.
     - DR-14
   * - ``test_large_window_sums``
     - Weights near 2^47, at 2^48 - 1 and 0, window 64, modes 1 and 2. The
       window total passes 2^32 within two frames and nears 2^54.
     - SR-3
   * - ``test_flags_and_prediction``
     - Twelve rounds cycling modes 0, 1 and 2 with random G, window lengths
       of 1, 8 and 30 changed without a new scan, fixed thresholds, reject
       enable, ``PRED_EN``, hysteresis, low-count and irregular flags, window
       clears and aborts, with marker backpressure of 60%.
     - Gating, Prediction and the inline gate
   * - ``test_reset_group``
     - 120 frames of the first epoch after reset, so no frame group is taken.
       The model uses the frame group built from the reset values of the
       register map, so the hysteresis is 0, and the amplitudes cross the
       reset threshold often enough to move the inline gate at least 20
       times.
     - Reset values of the frame group
   * - ``test_window_len_limit``
     - Mode 1 with G = 4 and bins of one amplitude unit, in two scans with
       ``WINDOW_LEN`` 1,024 and 2,047. Each scan gives 1,024 frames in the
       low half of the bins and then 400 or 320 frames in the high half, with
       weights of 1 to 3,999. ``window_len`` of ``frame_cfg_t`` must be at
       least 11 bits wide. In both scans the learning flag is set in frames 0 to 1,022 and clear
       from frame 1,023 on, as for W = 1,024. After the window has filled,
       every new frame removes the oldest entry, so the model's top
       threshold moves into the high half, and every marker and result
       equals the model.
     - Learning window (upper end and clamp of ``WINDOW_LEN``)
   * - ``test_lock_frames``
     - Modes 1, 2 and 0 with a window of 12 frames. Each scan has a lock
       phase of 20 frames at its start and a second one behind a window
       clear, as a re-arm gives, with some clears and low-count frames inside
       the lock phases. Besides the model, the learning flag of every frame
       must follow the rule alone: set until 12 frames outside a lock phase
       have been admitted since the last clear.
     - Automatic polarity (lock phase), Learning window

Breathing model tests
---------------------

The breathing model tests of ``dv/top/test_model.py`` use the host sample port.
Each sample is written to ``HOST_Y`` and ``HOST_U`` and pushed, the test waits
for ``HOST_PUSH`` bit 31 to clear, and then reads the context through the model
window until it equals the bit-exact model or 4,096 cycles have passed. Theta
is compared bit for bit after every block end. [R | b] is read after every row
of the first blocks, compared bit for bit, and used for the norm check: the
squared norm of the read-back must grow by the row's squared norm (after the
forgetting scale of the stored part) less the squared residual that the row
keeps in its b column, within 2^-20 of the exact figure plus 2(n+1)(n+2) times
its square root. Each block's theta read back must lie within 1e-3 relative
norm of ``numpy.linalg.lstsq`` on the block's augmented system, built with the
theta the block started from.

Samples of the reference plant carry 2^12 LSB per plant unit, so sigma0 = 1
is ``SIGMA0`` = 0x100000 and the largest plant output stays far inside the
24-bit host sample. The input is the four-sinusoid input of the reference
thesis on systolic QR-RLS identification with CORDIC, Chapter IV, Section A,
with frequencies 3 pi/10, 3 pi/5, 3 pi/2 and 9 pi/5. With noise, independent
Gaussian noise of variance 0.5 is added to the measured y and u.

.. list-table:: ``dv/top/test_model.py``
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Drives
     - Checks and covers
   * - ``test_plant_noiseless``
     - Reference plant, regressor [-y(t-1), -y(t-2), -y(t-3), u(t-1)] by
       negate bits, sigma0 = 1, theta0 = 0, block lengths 5, 10 and 15, 20
       blocks each.
     - Theta and [R | b] bit-exact, lstsq agreement, norm growth, and theta
       within 1% of [-1.5, 0.75, -0.125, 1.3] at block 20. DR-9.
   * - ``test_plant_noise``
     - The same plant with noise variance 0.5, 12 blocks of each length.
     - Bit-exact, lstsq agreement and norm growth. The distance from theta is
       printed.
   * - ``test_sigma0_convention``
     - The plant at sigma0 = 1 and 8 (``SIGMA0`` 0x100000 and 0x800000).
     - lstsq agreement at both, and the reset [R | b] read back as sigma0 I
       and (sigma0 theta + 2^23) >>> 24. DR-15.
   * - ``test_random_orders``
     - Three random groups (order, taps with lags, sources and signs, block
       length, sigma0, THETA0, forgetting on in one), four host contexts fed
       in a shuffled order.
     - Bit-exact after every row, lstsq agreement, norm growth.
   * - ``test_breath_hold``
     - Plant with ``PIVOT_FLOOR`` 1.25 sigma0. One block with zero y and u,
       so the u column keeps only sigma0.
     - Theta kept, ``PIVOT_FLAGS`` bit, ``CNT_PIVOT`` 1, ``IRQ_STATUS.PIVOT``
       and ``o_irq``, W1C of the flag, theta moves again after the hold.
   * - ``test_block_end_theta``
     - Plant on the last context, blocks of 6 at sigma0 = 2.
     - After every block end the reset b read back equals sigma0 times the
       theta just solved, and the sample count reads 0. DR-10.
   * - ``test_model_commit_idle``
     - Model commits with the block disabled, then enabled and scanning with
       every zone disabled, two each.
     - Every commit clears and the next one is accepted. DR-3.
   * - ``test_model_commit_running``
     - A commit that changes the order while a host-sample context is three
       samples into its block.
     - ``COMMIT.MODEL`` reads 1, a shadow write and a second commit get
       SLVERR, the commit clears after the block end, the context restarts
       from ``THETA0`` at the new order, and a further commit is accepted.
       DR-3.
   * - ``test_host_context_without_sample``
     - A scan whose only enabled zone has a host-sample context (order 2,
       taps y lag 1 and 2, blocks of 4, H = 3, ``PRED_EN``, fixed
       thresholds). Host samples of a sine come before frames 1, 5, 6 and 8
       only, so frames 2 to 4 and 7 close with no host sample since the frame
       before, and the samples resume after them, once across a block end.
       Each frame closes after its pushes and after the outputs of the frame
       before have left.
     - The inline gate of every marker and the trace record of every frame
       (Chat, Ahat and residual among its fields) against the model. The
       context's own prediction in each frame without a sample must fall in
       another gate than a prediction of 0, so the test tells the two rules
       apart.
   * - ``test_host_context_learned_state``
     - The same scan with one host sample before every frame from frame 1
       on, and a frame commit in frame 4 that changes the weight of the zone,
       which invalidates its learned state at frame 5.
     - Marker and trace record of every frame against the model, which
       leaves the context and its history as they were at frame 5.
   * - ``test_host_context_between_scans``
     - The same zone over six scans, each ended by a disable that abandons
       its open frame. The first frame of each scan gets host samples from
       before the first scan, from the abandoned frame only, from the time
       between the scans only (first push 77 or 1,077 cycles after the
       disable), from both, or none. Every push is taken while no frame is
       in process.
     - Marker and trace record of every frame against the model, which
       counts every host sample since the last closed frame, and the model
       window after the pushes between scans and at the end. In each first
       frame the context's own prediction and a prediction of 0 must fall in
       different gates, so the test tells the two outcomes apart.
   * - ``test_host_push_in_process``
     - One host sample per frame over 35 frames of one scan. The push is
       written at a sweep of cycles from 8 before the closing beat to 12
       after it, at 32, 92 and 202 cycles after it, and around the cycle
       after the marker. Each frame closes after the outputs of the frame
       before have left.
     - Each push may count for the frames that its take window allows, from
       its write to the first read of ``HOST_PUSH`` bit 31 as 0: the frame
       in process or the next while a frame is in process, and otherwise the
       next frame to close. A replay of the model with the pushes moved to
       the closing beats of chosen frames must give the marker and trace
       record seen in every frame, and the log gives the frame each push
       counted for. The sweep must include writes in the cycle before the
       closing beat, in its cycle and in the two after it, at least ten pushes
       with two allowed frames, and two outcomes for each of those frames.
       The replayed outcomes of one push counted a frame late and of one
       counted a frame early must be refused. The model window is compared
       at the end.
   * - ``test_host_input_ext_source``
     - Every zone enabled on a frame-path context with ``HOST_U`` = 1000,
       ``EXT_SOURCE`` = 0xF, order 1 with one tap from u at lag 1,
       ``THETA0`` 3.0 at that tap, sigma0 0x1000, blocks of 64, ``PRED_EN``,
       H = 3 and fixed thresholds. Six one-tag frames with 24 events in every
       zone, each sent after the outputs of the one before have left.
     - After every frame, each context's [R | b], theta and sample count read
       back equal the model, which takes u from ``HOST_U`` in every clinical
       context and in total-body zones 4 to 15, and from the transaxial
       signal in total-body zones 0 to 3. In the contexts fed by ``HOST_U``,
       R_00 must grow above sigma0 from the second sample on. Markers and
       trace records of every frame equal the model, and in the clinical
       variant the prediction of every frame must put the inline gate in
       another gate than a prediction of 0.
   * - ``test_host_sample_before_delay_commit``
     - A host-sample context on zone 3 of order 8 with taps 0x203, 3, 4,
       0x11, 2, 2, 1 and 4, whose only weight is ``THETA0`` tap 5 (y at lag
       2) = 25,243,800. Every zone enabled at weight 1/ZONES, sigma0 0x1000,
       blocks of 64, ``PRED_EN``, four gates at fixed thresholds and
       ``GATE_CTRL.DELAY`` 2. Enabled with no scan, a sample of 13,642 is
       pushed, and a frame commit of ``DELAY`` 5 is applied at once before
       the scan start and the close of frame 0. Then a scan at ``DELAY`` 2
       closes frame 0, a sample of -12,000 is pushed in its open frame 1, a
       commit of ``DELAY`` 5 is left pending, and a disable abandons frame 1
       and completes it. The next scan closes frame 0.
     - The marker and trace record of every frame equal the model, which
       predicts zone 3 at H = 6 from the sample in both first frames (46,470
       and -40,878). The commit reads pending before the disable, and the
       context read back equals the model at the end. In both frames the
       prediction must put the inline gate in another gate than a
       prediction of 0.

The tests of ``dv/top/test_model_blocks.py`` run in the same suites as those
of ``dv/top/test_model.py``, from the same build. They cover a breath hold on
frame-path contexts, a host-sample context fetched twice into one frame half,
and lstsq agreement at every order and on long blocks.

.. list-table:: ``dv/top/test_model_blocks.py``
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Drives
     - Checks and covers
   * - ``test_breath_hold_frame_path``
     - A directed scan of 56 one-tag frames with every zone enabled,
       ``PRED_EN``, H = 3, no biquads and ``BASELINE`` 0, so y is the frame
       to frame change of the cod. Each zone takes its events from two fixed
       sets, and the share of the second set moves the cod. The even zones
       keep their share over frames 14 to 23 and 32 to 41, which makes the
       blocks of frames 18 to 23 and 36 to 41 all zero. Order 3, y taps at
       lags 1 to 3, blocks of 6, sigma0 0x100 and ``PIVOT_FLOOR`` 0x1000.
       A model commit to order 2 with its own ``THETA0`` is written in frame
       37, and frames 37 to 41 are sent back to back.
     - Markers and records of every frame against the model. At frame 23
       the model's held contexts, and only they, are below the floor, keep
       their theta, and would have got another theta from the solve. Every
       context's theta, status and [R | b] read back equals the model,
       ``PIVOT_FLAGS`` equals the held zones, ``CNT_PIVOT`` counts one per
       held context, ``IRQ_STATUS.PIVOT`` and ``o_irq`` are set. After a W1C
       of the flags, the held zones move again on the kept theta. At frame
       41 every context takes the group with a full reset, the read-back
       equals the model, the flags are set again and ``CNT_PIVOT`` counts
       two per held context. The frames in process at the close of frame 41
       are logged. Design review CR-10.
   * - ``test_second_fetch_lower_order``
     - The host-sample scan of ``dv/top/test_model.py`` with a group of order
       6 (y taps at lags 1 to 6, blocks of 8) and pushes of 0, 3, 3, 3, 2 and
       1 samples ahead of frames 0 to 5. In frame 3 one sample, a model
       commit to order 3 whose ``THETA0`` is large at taps 4 and 5, the
       sample that ends the block and the first sample after the full reset
       are taken, 64 cycles apart.
     - The context read back after the reset equals the model, and the
       marker and trace record of every frame equal the model. The test
       requires that the order-6 operands at taps 4 and 5 would move the
       prediction of frame 3 by at least 64. Design review CR-11.
   * - ``test_every_order_lstsq``
     - Orders 1 to 8 in a shuffled sequence, two blocks each on a host
       context of its own, taps of distinct source and lag with random
       signs, random sigma0 and ``THETA0``, forgetting on every other order.
       Blocks of 4 to 16, and of 80 at order 8, with random Gaussian y and u.
     - Theta bit-exact with the model after every block, and within 1e-3
       relative norm of lstsq on the block's augmented system. [R | b] read
       back after each of the first 10 rows of the first block of every
       order, bit-exact, with the norm growth within its bound. Every order
       must have both blocks compared, and a block of at least 64 samples
       with them.

Divider testbench
-----------------

The divider testbench (``dv/unit/div``) drives the center-of-distribution and
solve request ports of ``fw_div`` directly, with 48 and 40 result slots. It
first checks that the widths of the request, result and frame configuration
structs match the test's packing. Requests are presented with random gaps, and
the destinations return credits at random rates. Each result is compared in
order with arithmetic written in the test. The quotient is truncated toward
zero and saturated to signed 32-bit, a solve with a zero denominator gives the
signed limit of the numerator's sign, a zone is below threshold when its net
count is below max(``MIN_COUNT``, 1), and a solve is below its floor when the
denominator is less than the floor. A result that arrives while all slots of
its destination are full is an error. The low-zone and frame-taken pulses are
counted against the model. Requests and credits are held off during a reset.
A drain that takes more than 20,000 cycles fails, and each test has a
simulation time limit.

.. list-table:: ``dv/unit/div/test_div.py``
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Drives and checks
     - Covers
   * - ``test_cod_random``
     - 3,000 center-of-distribution requests of many magnitudes with gaps and
       slow drains. All results exact, over 100 below threshold.
     - Center of distribution
   * - ``test_solve_random``
     - 3,000 solve requests of many magnitudes, tags passed through. All
       results exact.
     - Divider
   * - ``test_edge_operands``
     - Zero, unit and most negative operands, saturation at both limits,
       exact and truncated quotients, and floors at the boundary.
     - Center of distribution
   * - ``test_full_rate_both_ports``
     - Both ports valid every cycle. One grant per cycle with no idle cycle,
       alternating between the ports, and all 3,000 results exact.
     - Divider throughput
   * - ``test_credits_withheld``
     - Each destination full in turn, then both with random release. A full
       destination stops only its port, after as many requests as it has
       slots, and release resumes without loss.
     - Divider credits
   * - ``test_abort_order``
     - Abort items between frames. They pass in order and never count as low
       zones.
     - Scans and frames
   * - ``test_threshold_boundary``
     - Net counts at ``MIN_COUNT`` and one below, ``MIN_COUNT`` of 0, 1, 77,
       2^31 and 2^32 - 1.
     - Center of distribution
   * - ``test_epoch_swap``
     - Shadow changes while items of the old epoch are queued, and an abort
       item carrying a new epoch. ``MIN_COUNT`` and ``ZONE_ENABLE`` change on
       the first item of the new epoch and not before, with 15 swaps.
     - Frame group, DR-1
   * - ``test_low_zone_count``
     - 800 results over 16 zones. One low-zone pulse for each below-threshold
       result of an enabled zone.
     - Center of distribution
   * - ``test_reset_mid_traffic``
     - A reset of three cycles with divisions in flight, then new requests
       from the first cycle after it with both destinations full. Both result
       valids, the low-zone and the frame-taken outputs must be low and not X
       in each reset cycle and in the first cycle after it (four cycles
       checked). All credits are restored, and no result from before the
       reset appears after it.
     - Reset
   * - ``test_reset_defaults``
     - Requests before any epoch swap use the reset values of the active copy,
       whatever the shadow holds.
     - Reset

Conditioning testbench
----------------------

The conditioning testbench (``dv/unit/cond``) drives ``fw_cond`` alone in both
variants (suites ``cond_clinical`` and ``cond_total_body``). It sends
center-of-distribution results under the 8 result credits, answers every frame
sample other than an abort with a rate bin three cycles after its transfer (up
to 400 cycles in ``test_frame_backpressure``), writes all 16 rate bins of
quantized Butterworth and Chebyshev sets with random padding delays into the
shadow bank, and swaps banks with the frame group of the first frame. A new
frame group is driven only after ``fw_cond`` has taken the one before. Every
zone sample (frame, zone, last, valid sample, restart, and y and u of enabled
zones) and every frame sample is compared in the cycle it is transferred with
the hold, baseline, filter, padding, transaxial, polarity and combination steps
of the model's frame path, which gets the same results and rate bins.

Two rules of the unit interfaces are checked in every test. A zone or frame
sample that is not taken must stay valid with the same data until its transfer,
and no zone sample of a frame may leave before the rate bin of the frame ahead
of it in the scan has been given.

.. list-table:: ``dv/unit/cond/test_cond.py``
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Drives and checks
     - Covers
   * - ``test_conditioning_latency``
     - All zones enabled at 4 sections, 10% of the zones below threshold, a
       new rate bin every frame, frames one at a time, results back to back
       and then every third cycle. Every sample must equal the model. The log
       gives the worst number of cycles from the first result of a frame to
       its last zone sample and to its frame sample.
     - Conditioning latency
   * - ``test_reconfig_and_backpressure``
     - 40 frames and aborts with frame groups that change the sections (0 to
       4), zone enables, polarities, weights and zone bounds, bank swaps after
       new coefficient writes, up to all zones below threshold, and random
       ready on the zone output. Every sample must equal the model, so
       restarts, held zones, delay lines of zones enabled again and the rate
       bin reset at an abort are checked.
     - Hold, padding delay, reconfiguration
   * - ``test_extremes``
     - Coefficient words at the 18-bit extremes (a1 = -2^17, a2 = -2^17 or
       2^17 - 1) so the feedback saturates, cods up to 2^31, baselines of 0
       to 15 frames, random padding delays, 80 frames with enables toggled,
       aborts and zone ready at 30%. Every sample must equal the model.
     - Biquad saturation, baseline lengths
   * - ``test_reset_mid_frame``
     - Reset while a frame is halfway through the zone pipeline with live
       state in every RAM row, then 12 frames of a new scan with 30% of the
       zones below threshold against a fresh model.
     - Reset, RAM contents after reset
   * - ``test_full_weight_range``
     - 40 frames, each with a new frame group whose zone weights come from
       the whole signed 16-bit range or from its edges (-2.0, 2.0 less one
       LSB, -1.5 less one LSB, 1.5 and others), cods up to 2^31. Every sample
       must equal the model. The other tests here keep weights within -1.0
       to 1.0, where the top Booth digit of the weight product is never +2.
     - Weight product at every weight
   * - ``test_rounding_ties``
     - One section with b0 of one LSB and every other coefficient 0, zone
       inputs d = 32640, then b0 of minus one LSB and d = -32640. Both put
       the section sum exactly on the rounding tie of v and give v = 128,
       again a tie for y, so y = 1 where a sum one LSB low gives 0. The test
       fails if the model misses the tie.
     - Exact biquad sum, round half up
   * - ``test_frame_backpressure``
     - Three phases of eight bursts of 3 to 6 frames, queued back to back so
       the results of later frames wait behind a held frame sample. The frame
       sample ready is random at 50%, 20% or 5% in the first phase, low for
       stalls of 101 to 1,500 cycles in the second, and low in the cycle a
       sample is first offered, for 1 to 80 cycles, in the third. Rate bins
       follow the transfer after 3, 1 to 40 or 100 to 400 cycles. Zone ready
       at 100% or 50%, results at full or half rate, new frame groups within
       bursts, and aborts and bank swaps after new coefficient writes between
       bursts. Every sample must equal the model. Each phase must hold a
       sample in its first offered cycle and hold one while results wait for
       a credit, and the second must hold one for at least 100 cycles.
     - Frame sample backpressure, late rate bins

Booth product testbench
-----------------------

The Booth product testbench (``dv/unit/booth``) drives ``fw_booth_csa`` alone
in four shapes, one suite each. The cell has no clock, so each set of operands
is applied and the outputs are read 1 ns later. The expected result is
OFFSET plus the products of the operands, each negated where its ``SUBTRACT``
bit is set, formed with Python integers and taken modulo 2^OUT_W. It must equal
o_sum + o_carry modulo 2^OUT_W.

.. list-table:: ``fw_booth_csa`` shapes
   :header-rows: 1
   :widths: 22 8 8 8 8 14 12 20

   * - Suite
     - TERMS
     - A_W
     - B_W
     - OUT_W
     - SUBTRACT
     - OFFSET
     - Stands for
   * - ``booth_csa_weight``
     - 1
     - 24
     - 16
     - 44
     - 0
     - 0
     - the weight product, even ``B_W``
   * - ``booth_csa_odd``
     - 1
     - 17
     - 9
     - 26
     - 0
     - 0
     - odd ``B_W``
   * - ``booth_csa_biquad``
     - 5
     - 32
     - 18
     - 55
     - 0b11000
     - 2^15
     - the biquad section
   * - ``booth_csa_small``
     - 2
     - 4
     - 3
     - 6
     - 0b10
     - 0x2B
     - a result that wraps, small enough to sweep

The corner values of a width are 0, 1, 2, -1 (all ones), -2, the most
negative and most positive values and their neighbours, and the two
alternating bit patterns.

.. list-table:: ``dv/unit/booth/test_booth_csa.py``
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Drives and checks
   * - ``test_corner_operands``
     - Every pair of corner values in all products at once and, with more
       than one product, in each product alone with the others zero, then
       2,000 sets of corner values drawn at random for each product.
   * - ``test_random_operands``
     - 4,000 sets of uniform operands over the whole range, every fourth with
       one operand of a product and one of another (or the same) product
       replaced by a corner value.
   * - ``test_every_operand``
     - Every combination of operands (16,384 sets), in ``booth_csa_small``
       only. The other shapes have too many, and a skipped test would fail.

Faults planted in a copy of the cell were caught as follows. Leaving out the
offset or the negation by ``SUBTRACT`` fails ``booth_csa_biquad`` and
``booth_csa_small``, a wrong decode of the doubled digit fails every shape,
and a zero-extended Booth operand fails ``booth_csa_odd`` and
``booth_csa_small`` only, because an even ``B_W`` needs no extension.

Geometry testbench
------------------

The geometry testbench (``dv/unit/geom``) has two parts. The suite
``geom_shift`` drives ``fw_geom_shift``, the TOF shift of one lane, with the
coordinates of one crystal pair per cycle and compares each position with the
total-body position rule of the specification written out in NumPy
(reciprocal square root seed, two Newton steps, direction cosines, shift and
clamps). The suites
``geom_clinical`` and ``geom_total_body`` drive ``fw_geom`` with the lanes of
``fw_ingress``, load its coordinate tables through the write ports and compare
every output lane in order with the same rule, the axial window and the zone
select. In the clinical variant the position is the sum of the two ring
coordinates, so the bin width has no effect there.

.. list-table:: ``dv/unit/geom/test_geom_shift.py``
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Drives and checks
   * - ``test_extremes``
     - L = 0 at the origin and at the far corner, the longest LOR both ways,
       L = 1 along each axis, LORs along one axis and at the range edges, at
       TOF bins -128, -127, -1, 0, 1 and 127 with bin widths 0, 1, 0x8000 and
       0xFFFF, and axial and transaxial LORs of lengths 1 to 65,535 at the
       largest width.
   * - ``test_every_tof_bin``
     - 1,024 crystal pairs on a ring of radius 4,000 units, back to back, with
       every TOF bin from -128 to 127 four times and bin widths up to 4,095.
   * - ``test_random_pairs``
     - 4,000 pairs of random coordinates over the whole range with random TOF
       bins and bin widths.
   * - ``test_short_lors``
     - 2,000 short LORs whose coordinate differences reach 2^k for random k
       from 0 to 15, so the squared length takes every exponent.

.. list-table:: ``dv/unit/geom/test_geom.py``
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Drives and checks
   * - ``test_positions_and_zones``
     - Both tables written in ascending order back to back, then in a
       shuffled order with some entries written twice, neighbours of one
       packed word in consecutive writes and gaps in 30% of the cycles. Then
       3,000 beats of random lanes (events, empty lanes and closes) with a
       gap every 17 beats, a random axial window, zone 0 disabled and zone 3
       overlapping the zones below it. Every lane must carry its kind, epoch
       and frame, and every placed event its zone, delayed flag and position.
       Events outside the window or every enabled zone must leave as empty
       lanes.
   * - ``test_bin_width_epoch``
     - Five bin widths (0x0800, 0xFFFF, 0, 1 and 0x0123), each with a new
       epoch and written while lanes of the previous epoch are still in the
       unit. In the total-body variant one beat carries the old epoch in
       lane 0 and the new epoch in lane 1. Every lane must use the width of
       its own epoch.

Ingress testbench
-----------------

The ingress testbench (``dv/unit/ingress``) drives ``fw_ingress`` alone in
both variants (suites ``ingress_clinical`` and ``ingress_total_body``) with
frame length 1, so every tag after the first closes a one-tag frame and a
total-body beat with two tags closes two. Events and an empty second lane are
mixed in. A model of the frame path returns one bank credit some cycles after
each close item leaves and pulses the marker input later for each of its
frames, in frame order and at most once a cycle.

The testbench keeps its own count of frames in process from the Input hold
section of the specification. A frame counts from the cycle in which its beat
is accepted up to and including the cycle of its marker pulse, and a beat is
checked against the frames of earlier beats only. A close item waits for a
bank while no credit is held. The testbench also keeps the drain of the rule.
It starts with the acceptance of a beat that closes two frames and ends in the
first cycle with no frame in process. Reset ends it, and a disable does not.
In every cycle the testbench checks that:

* ``o_s_axis_tready`` is low while more than one frame is in process, while a
  close item waits for a bank and during a drain,
* every beat is accepted with at most one frame in process besides its own,
  and with none when the last closing beat before it closed two frames,
* a waiting close item leaves in the first cycle in which a credit is held,
  whatever the count, and carries the closes of its beat,
* the stall increments equal the cycles held for any of the three reasons
  with a beat presented, and the frame increments equal the closes,
* every accepted beat reaches the tagger once and in order with its words and
  a ``close`` flag on exactly the lanes whose tags close a frame.

The drain tests send every tag doubled. The total-body variant carries both
tags of a pair in one beat, so every pair after the first closes two frames
in one beat, and the clinical variant sends them in two consecutive beats,
which meet the count instead of the drain. A test that held a beat by the
drain alone, with one frame in process and no bank wait, hits the cover point
``ingress.drain_hold``.

.. list-table:: ``dv/unit/ingress/test_ingress.py``
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Drives and checks
     - Covers
   * - ``test_frames_in_process_limit``
     - 250 beats with input valid in every cycle and the tagger always ready.
       Credits return 20 to 150 cycles after a close item leaves and markers
       200 to 600 cycles after it, so the frame ahead often still drains its
       bank. ``o_s_axis_tready`` must also be high in every other cycle. At
       least 50 closing beats are taken with one frame in process, at least
       1,000 cycles are held for the count, at least 20 close items wait for
       a bank, and 1 + LANES frames are in process at the peak.
     - Input hold
   * - ``test_frames_in_process_backpressure``
     - 300 beats with the input valid 70% of the time and the tagger ready
       60%. Credits return after 2 to 300 cycles and markers after 20 to 500,
       so either may come first. ``o_s_axis_tready`` must be high whenever
       nothing holds the input and the tagger can take a beat. At least 40
       closing beats are taken with one frame in process and at least 20
       close items wait for a bank.
     - Input hold
   * - ``test_close_flags_through_stalls``
     - 200 beats with the input valid 80% of the time and the tagger taking
       nothing for 300 cycles and then every beat for 40, so closing beats
       wait in the beat slice behind other beats. Credits return after 4 to
       40 cycles and markers after 20 to 200. At least 50 frames close, and
       closing beats wait at the tagger in at least 50 cycles.
     - Tagger (close flags)
   * - ``test_disable_during_bank_wait``
     - Single-tag beats with markers back 4 cycles and credits 80 cycles
       after a close item leaves, so the second close waits for a bank
       alone. ``i_enable`` is cleared 20 cycles into that wait.
       ``o_scanning`` must be low in the next cycle, the item must leave in
       the first cycle with a credit held, ``o_s_axis_tready`` must stay low
       in that cycle and follow the rule exactly after it, and the beats
       taken while disabled close nothing. The stall increments must count
       the extra cycle.
     - Input hold, disable
   * - ``test_disable_during_count_hold``
     - Credits back 4 cycles and markers 150 cycles after a close item
       leaves, so the beat behind the second close waits for the count
       alone. ``i_enable`` is cleared 30 cycles into that hold.
       ``o_s_axis_tready`` must stay low until the marker of the frame
       ahead allows the beat, with no extra cycle.
     - Input hold, disable
   * - ``test_reset_during_wait``
     - Credits back 80 and markers 150 cycles after a close item leaves, so
       the beat behind the second close waits for both. ``i_rst_n`` is held
       low for 4 cycles 20 cycles into the wait with the beat presented.
       ``o_s_axis_tready`` must be low in reset and in the first cycle after
       it, and the new scan must start with no frame in process and a free
       bank, which the exact rule checks on the beats that follow. A stall
       pulse of the last cycles before reset is not checked, because reset
       clears the counter.
     - Input hold, reset
   * - ``test_drain_after_two_closes``
     - 40 tag pairs, each followed by a beat of events with a probability of
       0.3, with the input valid in every cycle and the tagger always ready.
       Credits return 4 to 40 cycles and markers 100 to 300 cycles after a
       close item leaves. ``o_s_axis_tready`` must also be high in every
       other cycle. In the total-body variant at least 30 beats close two
       frames, the drain alone holds the input for at least as many cycles
       as there are such beats, and at least 29 closing beats are taken
       behind a drain. In the clinical variant the drain never starts and
       the count holds the input. 1 + LANES frames are in process at the
       peak.
     - Input hold, ``ingress.drain_hold``
   * - ``test_drain_backpressure``
     - 40 tag pairs, each followed by a beat of events with a probability of
       0.5, with the input valid 70% of the time and the tagger ready 60%.
       Credits return after 2 to 300 cycles and markers after 20 to 500.
       ``o_s_axis_tready`` must be high whenever nothing holds the input and
       the tagger can take a beat. The drains are counted as in
       ``test_drain_after_two_closes``.
     - Input hold, ``ingress.drain_hold``
   * - ``test_disable_while_draining``
     - 16 tag pairs with the input valid in every cycle, credits back 4
       cycles and markers 150 to 400 cycles after a close item leaves. After
       8 frames ``i_enable`` is cleared as soon as a beat is held by the drain
       alone (in the clinical variant, by the count with two frames in
       process), and set again once that hold has ended. ``o_scanning`` must
       be low in the next cycle, ``o_s_axis_tready`` must stay low until no
       frame is in process (at most one in the clinical variant) with no
       extra cycle, and the beats taken while disabled close nothing. The
       drains are counted as in ``test_drain_after_two_closes``, with at
       least 10 beats that close two frames in the total-body variant.
     - Input hold, disable
   * - ``test_reset_while_draining``
     - The traffic of ``test_disable_while_draining``, and ``i_rst_n`` held
       low for 4 cycles as soon as a beat is held as there, with the beat
       presented. ``o_s_axis_tready`` must be low in reset and in the first
       cycle after it. The drain must be over after reset, so the held beat is
       taken in the cycle after the first one with ``i_rst_n`` high. The
       drains are counted as in ``test_disable_while_draining``.
     - Input hold, reset
   * - ``test_commit_while_draining``
     - The traffic of ``test_disable_while_draining`` with a beat of events
       after a pair with a probability of 0.3. ``i_frame_pending`` is raised
       as soon as a beat is held as there. ``o_frame_taken`` must pulse once,
       in the cycle after the next closing beat is accepted, which comes only
       once the hold has ended, and never before or after it. The drains are
       counted as in ``test_disable_while_draining``.
     - Input hold, frame group commit
   * - ``test_two_closes_at_marker_pulse``
     - A beat that closes one frame, 26 to 34 beats of events, a beat that
       closes two frames and 3 beats of events, nine times, with the input
       valid in every cycle, the tagger always ready, credits back in 4
       cycles and markers exactly 30 cycles after their close item. The beat
       that closes two frames is therefore taken before, in and after the
       cycle of the marker pulse of the frame ahead, and the beat behind each
       drain is presented in the cycle in which the count reaches zero.
       ``o_s_axis_tready`` and the stall increments must follow the rule
       exactly in every cycle. In the total-body variant all nine beats close
       two frames, at least one is taken in the cycle of a marker pulse, both
       two and three frames are in process in the cycle after such a beat,
       the drain alone holds the input for at least 9 cycles, and the count
       holds it too. The clinical variant never drains.
     - Input hold

Trace writer testbench
----------------------

The trace writer testbench (``dv/unit/trace``) drives ``fw_trace`` in both
variants (suites ``trace_clinical`` and ``trace_total_body``). A frame source
presents closes (two in one beat now and then in the total-body variant),
zone results with random sums, centers and below-threshold flags, abort items
between frames, and frame results with random polarity and disagreement
vectors, in the order of the unit interface table
and with up to 1 + LANES frames between close and frame result, the most that
the Input hold of the specification lets into the frame path. The host memory is an AXI4 write slave
written in the test with random ready on AW and W, random ``BVALID`` delay,
responses held back for a chosen number of cycles, and SLVERR or DECERR on
chosen or random bursts. A failed burst leaves random data in its slot. The
host reads the ring from its tail to ``TRACE_HEAD`` at random times and moves
the tail.

The checks come from the Motion trace section of the specification and from
AXI4, never from the design:

* AWLEN, AWSIZE, AWBURST and WSTRB, ``WLAST`` on the last beat of each burst,
  no burst across a 4 KB boundary, AW and W held stable until taken, and at
  most four bursts outstanding.
* Every burst address is the slot of a model issue pointer, which rewinds to
  the head after an error drain, and never a slot between tail and head or the
  one that would fill the ring.
* Every burst carries the record of the next expected frame, word for word
  against a record built from the layout tables, and every record the host
  reads between tail and head is the record of a later frame than the one
  before it.
* ``TRACE_HEAD`` equals the model head every cycle, one cycle after the
  response that moves it. The drop and error pulses equal the model's counts,
  and published plus overflow plus dropped records equal the records produced.
* ``AWVALID``, ``WVALID`` and ``BREADY`` are low in reset and in the first
  cycle after it.

.. list-table:: ``dv/unit/trace/test_trace_writer.py``
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Drives and checks
     - Covers
   * - ``test_every_record_lands``
     - 60 spaced frames, a base with nonzero low bits, random ready on every
       channel. Every record is published and none overflows.
     - Motion trace
   * - ``test_full_rate_four_outstanding``
     - Frames back to back with responses held 30 to 120 cycles. Four bursts
       outstanding and 1 + LANES frames in flight are reached, and records
       overflow whole.
     - Motion trace, DR-5
   * - ``test_error_rewind``
     - A ring of 9 slots, SLVERR and DECERR on bursts 0, 5 and 6 and on 12% of
       the others, responses held up to 60 cycles. Rewind, drops and head
       against the model.
     - DR-4
   * - ``test_ring_full``
     - A ring of 4 slots and a slow host. Overflows are counted and no unread
       slot is written.
     - DR-4, overflow
   * - ``test_responses_held``
     - No response for 3,000 cycles while 40 frames arrive. The inputs never
       wait and the records in excess overflow whole.
     - DR-5
   * - ``test_tiny_rings``
     - Rings of 0, 1 and 2 slots after ``TRACE_SLOTS`` writes. No record is
       written to the first two, and the third publishes one at a time.
     - Ring pointers
   * - ``test_disable_and_restart``
     - Enable cleared with bursts outstanding, then a slots write. The late
       responses move no pointer and count nothing, and the new ring is
       checked in full.
     - Enable, slots write
   * - ``test_reset_mid_burst``
     - Reset with two or more bursts outstanding and a burst in its data
       phase, then 40 frames from a clean start.
     - Reset
   * - ``test_header_layout``
     - The record layout macros of the register header against the record
       built from the specification's tables, the polarity and disagreement
       bits of the last zone word included.
     - Register header

QR array testbench
------------------

The QR array testbench (``dv/unit/qrarr``) drives ``fw_qrarr`` through a
wrapper with flat ports, so that the packing of the package structs stays in
SystemVerilog. The testbench plays ``fw_cond`` (zone items, aborts and
restarts), ``fw_csr`` (the shadow model group with its pending level, the scan
state and zone enables, host pushes and window reads) and ``fw_pred`` (it
takes the solve pairs, forms theta with the division rule and pivot floor of
the specification, and returns it on the theta channel after a random delay).
Every solve pair, every theta load at a full reset, every operand set and
every frame completion is compared with the bit-exact model, and [R | b] and
the status word of every context are read through the window port after each
phase until they equal the model, at most 4,096 cycles.

The u of a frame sample is ``HOST_U`` (the total-body variant takes the zone's
own u when ``EXT_SOURCE`` is set), so tests that mix host pushes and frames
hold ``HOST_U`` at one value, as the specification asks. ``fresh`` of a frame
completion marks the contexts with a sample since their last full reset, the
contexts whose prediction is not 0. The bits of frame-path contexts are
compared with the model. The bits of host-sample contexts are compared with the
hand-over rule of the architecture (Frame slots), which the testbench follows
on the ports: the sampled flag in the offer cycle, or 0 after a full reset in
that cycle or after the latest host sample that counts for the frame. A host
sample starts in the cycle of ``host_taken`` and counts for the frame whose
items are still being taken, or else for the next frame to arrive. A full
reset falls one cycle before its theta load, and the offer one cycle before
``mframe_valid`` rises. The bit of a context whose ``HOST_SAMPLE`` bit changes
while the frame is in the array is not compared, because the block end that
takes the change can fall on either side of the frame. An operand set ends
where a tap and step repeat. Sets of a context with no sample since its full
reset are not compared, because such a context predicts 0. Model commits are made while every context is idle, except in
``test_model_commits``, because a commit that meets a push in flight may find
the context idle or running. Frame completion is measured from the last zone
item of a frame that found the array idle, and must stay within the
architecture's latency budget at order 8 with 16 contexts: 600 cycles for an
update and 2,200 cycles for a frame that ends blocks (update, solve, parameter
divisions and theta return).

The array fetches every step whatever the horizon, so each operand set must
hold exactly the model's operands of steps 1 to 8. ``test_fetch_every_step``,
``test_taps_past_newest`` and ``test_ext_source_every_context`` change
``HOST_U`` only while the array is drained, because the specification does
not say in which cycle the array reads it. The first two also check how the
fetch uses its two lanes. Lane 0 carries the even steps, lane 1 carries the
next step of the same tap in the same cycle, and the taps of a step pair
follow in order in consecutive cycles.

``test_pair_stall_waits`` and ``test_pair_slow_consumer`` read the wait queue
depth, a head wrap and a grant from the queue in the cycle of a push on extra
wrapper outputs, which only confirm that deep waits took place. The frame
budget is not checked in these tests, because it assumes that ``fw_pred``
takes pairs at the rate of the divider, whereas the tests take at most 3 pairs
after each stall of up to 39 cycles, or one pair every T_take cycles. The
scheduler bounds of ``fw_qr_sched`` are asserted there as in every simulation.
In the clinical variant no place waits in ``test_pair_stall_waits``, so its
wait checks apply to the total-body variant only.

``test_pair_slow_consumer`` makes places wait with four contexts. Its
consumer raises ``pair_ready`` for one cycle in every 40, so the pair at the
head is taken within T_take of reaching it, as the specification allows. The
first place of each context takes one of the four slots. The second place of
a context follows one row load and one solve level later, at least two job
latencies L, and at most two pulses fall in that time. At least two of the
four second places therefore find every slot held.

.. list-table:: ``dv/unit/qrarr/test_qrarr.py``
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Drives and checks
   * - ``test_host_random_orders``
     - Four random groups, forgetting off and on, three blocks of host samples
       per context in a shuffled order.
   * - ``test_frame_all_contexts``
     - Order 8, every context active through zone items, all contexts ending
       their blocks in the same frame, then frames with random missing
       samples. Latency against the budget.
   * - ``test_reset_mid_block``
     - Restarts of single contexts in mid-block and an abort item.
   * - ``test_hardware_reset_mid_block``
     - Two resets with samples, solves and theta returns in flight. No output
       carries a transfer from the first edge in reset to the edge that
       samples its release, and the array works from a fresh commit after it.
   * - ``test_reset_group_scan``
     - A scan with the reset values of the model group, whose taps have lag 0,
       read as 0 by the model.
   * - ``test_model_commits``
     - Commits with the block off and with every zone off (taken at once),
       then with running host and frame contexts (taken at their block ends,
       with a block reset for the same structure and a full reset for a new
       order).
   * - ``test_plant_sweep``
     - The reference plant on every context, six blocks at block lengths 5,
       10 and 15 and three at 64.
   * - ``test_random_sweep``
     - Six random groups with host and frame contexts mixed, backpressure on
       the pair and frame outputs and theta returns delayed by up to 40
       cycles.
   * - ``test_pair_stall_waits``
     - Order 8, every context ending its blocks in the same frame, and
       ``pair_ready`` held low for 1 to 39 cycles at a time with 1 to 3
       cycles high between. A hardware reset and a model commit with a new
       order are each made while at least two places wait for a pair slot,
       and [R | b] is compared after each. In the total-body variant the wait
       queue must reach a depth of two, its head must wrap and a grant from
       the queue must meet a push. The frame budget is not checked.
   * - ``test_pair_slow_consumer``
     - The scan of ``test_pair_stall_waits`` with one pair taken every 40
       cycles. In both variants the hardware reset and the model commit each
       meet at least two waiting places, the queue must reach a depth of two
       and its head must wrap. Every solve pair, theta load, operand set and
       frame completion is compared with the model, and [R | b] after each
       phase. The frame budget is not checked.
   * - ``test_fetch_every_step``
     - Order 8 with lags 1, 2, 3, 4, 6, 8, 16 and 32, y taps at the even
       and u taps at the odd positions, 27 frames with about a fifth of the
       samples missing after the first two frames. ``HOST_U`` changes every
       frame, and in the total-body variant the even zones take their own u.
       Every sample's operand set must be compared with all eight steps, and
       each set must hold 14 references to a prediction step (8 - L for each
       y tap of lag L below 8).
   * - ``test_taps_past_newest``
     - Taps y lag 1, y lag 2 and u lag 1, as in the top-level test of that
       name, then the same lags with y lag 1 and u lag 1 negated and a fourth
       tap of u lag 2, 12 frames each. ``HOST_U`` changes every frame, so the
       newest u differs from the one before it, and in the total-body variant
       the even zones take their own u. Steps 2 to 8 must take the newest u
       for u lag 1, and every set must hold 13 references to earlier steps.
   * - ``test_ext_source_every_context``
     - ``EXT_SOURCE`` 0xFFFF at order 3 with taps u lag 1, u lag 2 (negated)
       and y lag 1, three blocks of 8 frames in every context. ``HOST_U`` and
       the zone u differ in every frame. The clinical variant must take
       ``HOST_U`` and the total-body variant the zone u, in [R | b] and in
       every operand set.
   * - ``test_staggered_block_ends``
     - Order 8 with blocks of 4. The zones give their first sample in frames
       0, 1 and 2, so each frame ends the blocks of about a third of the
       contexts, and three frames arrive back to back. A second run sends
       every frame back to back and fills the parks. The third model frame
       comes within one block-end frame and two update frames of the first
       item of the first, so the block ends of the later frames do not wait
       for those of the first. Every solve pair, theta load, operand set and
       frame completion equals the model.
   * - ``test_host_solves_frame_handover``
     - Three host-sample contexts at order 8 with blocks of 4 are pushed again
       as soon as each is free, beside frame-path contexts. Every model frame
       of the frame-path contexts is handed over within 4,096 cycles, and
       every result equals the model.
   * - ``test_host_sample_off_old_frame``
     - A commit clears ``HOST_SAMPLE`` of the last context with its stamp at
       frame 0. The block end that takes it falls after the first item of
       frame 0, while the item of frame 0xFFFF, closed before the commit, is
       still parked. The context starts no frame-path row for frame 0xFFFF
       (CR-44), predicts 0 in frame 0xFFFF (CR-47) and takes the sample of
       frame 0 from the frame path (CR-46). The total-body variant reaches the
       parked item at the theta take. In the clinical variant the item of frame
       0xFFFF leaves the park before it and that of frame 0 waits for it. The
       fresh flags and operand sets are compared with the model.
   * - ``test_host_sample_off_item_before_push``
     - A commit clears ``HOST_SAMPLE`` of the last context with its stamp at
       frame 0, and the next host sample of the context ends its block. The
       context's item of frame 0 is parked while the rows of the lower zones
       hold the taps, and that host sample is pushed only then, so it starts
       ahead of the item. The context is host-sample when the item arrives,
       so it starts no frame-path row for frame 0 (CR-48), and its state is
       compared with the model.
   * - ``test_fresh_flag_full_reset``
     - Context 0 is a host-sample context whose block has just ended. Frame
       0x10 is offered with ``mframe_ready`` low, and a model commit with a
       new ``THETA0`` is requested. The model frame is taken with a fresh bit
       for context 0 that matches the theta snapshot of the take, and the
       ``THETA0`` load follows the take (CR-45).
   * - ``test_host_block_end_later_slot``
     - A host-sample context ends a block with a sample taken after the last
       item of the oldest frame, so the sample counts for a later slot. The
       oldest frame is handed over while that context still solves, before
       its theta take (CR-49). The bench checks in every cycle that a done
       oldest slot is offered at once unless a host block end taken up to its
       last item is in flight.
   * - ``test_host_block_end_head_slot``
     - The host block end is taken before the last item of the oldest frame,
       so it counts for that frame, and the frame is offered only after the
       context's theta take.
   * - ``test_host_row_ends_at_handover``
     - A host row tagged with a later slot is written in the cycle in which
       the oldest slot is done, and the offer is not delayed by it.
   * - ``test_host_block_ends_every_context``
     - Every context but the frame-path ones takes host samples, pushed so
       that a host block end is in flight in at least 95% of the cycles
       (total-body), while frames arrive. Every model frame is handed over
       within 4,096 cycles of its first item.
   * - ``test_host_load_handover_latency``
     - Host-sample contexts are pushed in five load patterns behind frames.
       Every host row is followed to the end of its fetch and its theta take,
       and no frame is offered while a row of its own slot is in flight. The
       hand-over time of every frame after its last item is printed.
   * - ``test_full_take_in_offer_cycle``
     - A host-sample context owes a model commit that changes its order and
       ``THETA0``, and the theta return of a block end tagged with a later
       slot is taken in the cycle in which the oldest frame is offered. The
       frame is handed over with a fresh bit of 0 for that context (CR-50).
   * - ``test_idle_full_take_in_offer_cycle``
     - An idle host-sample context takes a commit with a new ``THETA0`` in
       the cycle in which the oldest frame is offered, and is handed over
       with a fresh bit of 0 (CR-50).
   * - ``test_full_take_before_handover``
     - The oldest frame is held at the hand-over while a host-sample context
       takes samples tagged with the next slot, then a sample tagged with a
       later slot that ends its block with a full theta take, then one more
       sample. The bench follows these events on internal signals and fails
       if they come in another order. The next frame is handed over with a
       prediction of 0 for that context, because its samples of the frame are
       older than the reset (CR-51).
   * - ``test_full_reset_before_offer_then_push``
     - The same case with the block-ending sample tagged with the next slot
       itself and the sample after the full theta take tagged with the slot
       after it. The next frame is handed over with a fresh bit of 0 for that
       context (CR-51).
   * - ``test_discarded_push_after_full_take``
     - The case of ``test_full_take_before_handover`` with the next frame in
       slot 0 and a push to a frame-path context, which is discarded, between
       the full theta take and the hand-over. The discarded push is not a host
       sample, so the frame is still handed over with a fresh bit of 0 and a
       prediction of 0 for the host-sample context.
   * - ``test_host_sample_of_abort``
     - Four frames take every frame slot once. A host-sample context then
       takes one sample, tagged with the next slot, which an abort takes. The
       frame after the abort has no sample of the context and reuses a slot,
       and it has the abort's bank half, which holds the operands of that
       sample. It is handed over with the context's sampled flag, a fresh bit
       of 1.
   * - ``test_block_len_limit``
     - ``BLOCK_LEN`` 1,024 on context 0, a host-sample context, with the
       reference plant at order 4. [R | b] and the status word are compared
       with the model after 1,023, 1,024 and 1,025 samples, where the count
       must be 1,023, 0 and 1 with exactly one solve. The solve pairs are
       compared with the model, and the theta formed from them must lie
       within 1e-3 relative norm of lstsq over the block's 1,024 rows.

Prediction step testbench
-------------------------

The prediction step testbench (``dv/unit/pred``) drives ``fw_pred_step`` at 16
contexts. It writes the operands as the tap unit forms them, two steps of one
tap per cycle, each into the half of its frame, and plays the theta store,
which answers a read with the theta of the half and context one cycle later.
Every step of every context is compared with the prediction rule written out
in NumPy. Steps past the horizon and contexts without operands in the half
must predict 0.

.. list-table:: ``dv/unit/pred/test_pred_step.py``
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Drives and checks
   * - ``test_u_taps_past_newest``
     - y lags 1 and 2 and a u lag of 1 at H = 3, and a model of one u tap
       whose steps repeat u(k).
   * - ``test_eight_long_taps_horizon_eight``
     - Eight taps with lags up to 32 at H = 8, full-scale samples and theta.
   * - ``test_saturation_and_short_history``
     - Saturation at both limits and a history shorter than the lags.
   * - ``test_random_frames``
     - Twelve frames of random orders, taps, horizons and contexts in both
       halves in turn. Taps above a frame's order were written in an earlier
       frame of the half and must read as zero.
   * - ``test_lag_zero``
     - Taps of lag 0, which read as zero.
   * - ``test_fetch_overlaps_prediction``
     - Four frames at H = 8, the operands and theta of each next frame written
       into the other half during the run. Prints the cycles of a run.
   * - ``test_second_fetch_lower_order``
     - One context fetched twice into half 0, at order 4 with operands of 1000
       and then at order 2 with operands of 10, every theta word at 1.0. Steps
       1 and 2 must predict 20, so taps 2 and 3 of the first fetch read as
       zero.
   * - ``test_chained_steps_any_context_count``
     - y taps at lags 1 to 7 and a u tap, so every step reads each earlier
       step of its context, the one just before it among them, with 1, 2, 3,
       4, 5, 8, 13 and 16 contexts at H = 1 and H = 8. Two contexts share a
       slot of the earlier predictions in different groups (0 and 4). Every
       run must take at most 310 cycles, the prediction line of the latency
       budget.
   * - ``test_second_fetch_lower_word_and_horizon``
     - One context fetched twice into one half, at order 8 and H = 8 and then
       at order 4 and H = 2, every theta word at 1.0. The taps of the upper
       word and the steps above 2 of the first fetch must read as zero.
   * - ``test_theta_from_other_readers``
     - Every context at order 8 and H = 8 in both halves, with the theta
       store's output changing in every cycle without a prediction read, as
       the solve and host readers may change it.
   * - ``test_run_length``
     - The run takes exactly the cycle count of the fixed schedule (261
       cycles at 16 contexts).

Prediction solve testbench
--------------------------

The prediction solve testbench (``dv/unit/pred``) drives ``fw_pred_solve`` of
the clinical variant. It plays the divider results, the theta loads of a full
reset, the hand-over and release of each half and the prediction and host
reads. Expected theta follows from the loaded values and quotients of the
sequence. The assertions of the module are enabled, and a failed one stops the
run.

.. list-table:: ``dv/unit/pred/test_pred_solve.py``
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Drives and checks
   * - ``test_load_after_kept_theta``
     - Context 0 is loaded with 0x100 in every word and handed over in half 0.
       A block end solves word 0 to 0x111, the frame is handed over in half 1
       and two more block ends follow, the second with its pivot below the
       floor. A full reset with 0x999 must then leave half 1 at 0x111 in word
       0 and half 0 at 0x100, and a host read must return 0x999. The returned
       theta and the kept flag of each block end and the pivot report are
       checked as well.

Prediction unit testbench
-------------------------

The prediction unit testbench (``dv/unit/pred``) drives ``fw_pred`` whole in
both variants (suites ``pred_clinical`` and ``pred_total_body``). It loads a
random theta into every context through the full reset port, and for each
frame writes random operands for every step and tap of every context, hands
over the model frame with a random set of fresh contexts and then presents
the frame sample. Chat, Ahat and the residual are compared with the
prediction rule and the combination of the specification written out in
Python. The frame group changes every six frames with random zone enables,
weights and delay.

.. list-table:: ``dv/unit/pred/test_pred_frame.py``
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Drives and checks
   * - ``test_frame_polarity_vector``
     - 24 frames, each with its own random polarity vector and ``POLARITY`` of
       the frame group random and unrelated to it (once its complement). Chat
       and Ahat of frame k must use the vector of frame k, and the residual of
       frame k + 1 the Chat1 formed with it. At least half of the frames must
       give a Chat that ``POLARITY`` would have changed, and the vector must
       leave with the frame sample unchanged.

QR array smoke testbench
------------------------

The QR array smoke testbench (``dv/unit/qrarr_smoke``) builds ``fw_qrarr``
with ``fw_div`` and ``fw_pred_solve`` in ``qrarr_smoke_top``, so theta comes
from the divider and solve unit of the design rather than from a testbench
rule. It runs in both variants (suites ``qrarr_smoke`` and
``qrarr_smoke_total_body``). Expected theta comes from ``numpy.linalg.lstsq``
on the block system augmented by sigma0 I and sigma0 times the previous theta,
and a block's theta must lie within 1e-3 relative norm of it.

.. list-table:: ``dv/unit/qrarr_smoke/test_qrarr_smoke.py``
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Drives and checks
   * - ``reference_plant_host_samples``
     - The reference plant (theta = [-1.5, 0.75, -0.125, 1.3], four
       sinusoids) through the host sample port of the last context, 20
       blocks of 10 samples. Every block against ``lstsq``, and the final
       theta within 1% of the plant.
   * - ``frame_samples``
     - Order 8, blocks of 24 and 60 frames of zone samples in every context,
       10% of the samples missing and a restart of context 1 in frame 17.
       Every model frame number, every prefetched operand of every context
       against the tap rule at all eight steps, and theta at every block end
       against ``lstsq``.
   * - ``frame_samples_forgetting``
     - The same at order 5 with forgetting 0.97, against ``lstsq`` on the
       weighted block system.
   * - ``block_end_latency``
     - Order 8, blocks of 4 and eight taps in every context for 8 frames.
       Each frame must reach its model frame within 4,096 cycles of its first
       zone item. Prints the cycles of every frame.
   * - ``model_window_and_norm``
     - A host-sample context at order 4 with sigma0 of 1.5 and a nonzero
       theta(0), read through the model window. After reset, R must equal
       sigma0 I, b must equal sigma0 theta(0) within 1 LSB, theta must read
       back as theta(0), every upper word must be sign-extended and the
       status word must show no sample and the idle flag. After ten samples
       it must count them with the idle flag clear. Each of two further samples
       must grow the squared norm of [R | b] by its row's squared norm, within
       2^-20 of the sum plus 2 (n + 1) (n + 2) times its square root, and
       leave no negative diagonal element of R.
   * - ``model_commit``
     - Contexts 0 and 1 running at order 4 with blocks of 6 and the others
       idle, then a commit of order 3 with blocks of 5 in frame 2. The idle
       contexts must hold the new theta(0) at once, the running ones keep
       theirs, the commit must be taken in frame 5 at their block end, and
       the sample count of context 0 must follow the new block length.

Cover points
------------

The top-level environment collects the cover points below with
cocotb-coverage. Hits are tallied in counters while the test runs and are
sampled into the coverage database once, in the report phase, to keep Python
out of the per-cycle path. Each test writes its own file,
``build/sim/<suite>/coverage_<test>.yml``. The database is zeroed before each
test samples it, so a file holds the hits of one test only and a bin reads 1
when the test hit it. Frame, commit and stall points are taken from the model's
frame history and commit log when the file is written, and also before each
reset, where the model forgets them. The register map and divider suites
collect no cover points.

.. list-table:: Cover points (``dv/env/coverage.py``)
   :header-rows: 1
   :widths: 34 30 36

   * - Cover point
     - Bins
     - Sampled from
   * - ``top.stream.word_class``
     - event, range, time_tag, marker, reserved, keep, empty
     - Each lane of each beat accepted on ``s_axis``
   * - ``top.stream.event_gate``
     - 0 to 15
     - Gate field of each tagged event that leaves
   * - ``top.stream.marker_inline_gate``
     - 0 to 15
     - Inline gate of each marker that leaves
   * - ``top.stream.marker_retro_gate``
     - 0 to 15
     - Retrospective gate of each marker that leaves
   * - ``top.stream.markers_per_test``
     - none, one, few (2 to 9), many (10 or more)
     - Markers that left in the test
   * - ``top.stream.two_closes_one_beat``
     - hit
     - Beats that close two frames
   * - ``top.stream.stall``
     - none, stalled
     - Whether a beat was held on ``s_axis`` behind a closing beat in the test
   * - ``top.stream.frame_limit_hold``
     - hit
     - A beat held behind a closing beat with more than one frame in process
       and ``m_axis.tready`` high (``test_frames_in_flight_hold`` and the
       other tests of the input hold)
   * - ``top.stream.drain_hold``
     - hit
     - A beat held behind a beat that closed two frames with one frame in
       process and ``m_axis.tready`` high (``test_drain_backpressure`` and the
       other tests of the input hold, total-body variant)
   * - ``top.reset.traffic``
     - idle, mid traffic
     - Each reset, mid traffic when beats, markers or a register access were
       in flight
   * - ``top.regs.slverr``
     - wstrb, unmapped, read only, enabled, pending, illegal value, write only
     - Reason of each SLVERR write or read response
   * - ``top.regs.commit_timing``
     - while disabled, scan start, at close, carried by abort, pending at
       disable
     - Each frame commit answered OKAY: applied while disabled or while
       enabled before the first tag, captured and closed by its first frame,
       captured and then carried by the abandoned frame of a disable, or
       still waiting for a close at a disable
   * - ``top.frame.reject_flags``
     - none, low count, out of range, low count and out of range
     - Reject flags of each closed frame
   * - ``top.frame.gate_count``
     - 2 to 16
     - Gate count of each closed frame
   * - ``top.frame.delay``
     - 0 to 7
     - Closed frame number minus marker stamp
   * - ``top.frame.sections``
     - 0 to 4
     - Biquad sections of each closed frame
   * - ``top.frame.retro_gate_by_count``
     - (G, g) for every gate g below G and every G from 2 to 16, and
       (G, 15) for G below 16, 149 bins
     - Gate count and retrospective gate of each closed frame
   * - ``top.frame.inline_gate_by_count``
     - as above
     - Gate count and inline gate of each closed frame
   * - ``top.polarity.events``
     - flip, rejected at the rho2 edge, rejected at the floor edge, rejected
       by the shifted variance, rejected at the shifted variance edge, broken
       run, disagreement after the lock, LEN raised after the lock, commit
       meets a flip
     - Each closed frame of the model: a flip decided, a test that would pass
       with RHO2 one lower, a floor rejection that would pass with
       ``POL_FLOOR`` one lower, a test stopped by a shifted variance below
       2^12, the same with that variance at 2^12 - 1, a right test that
       clears a run of wrong frames, a disagreement, a frame outside the lock
       phase with L below LEN, and a commit that sets a zone whose flip the
       frame before decided

The ingress testbench adds one cover point of its own, in
``dv/unit/ingress/test_ingress.py``.

.. list-table:: Cover points of the ingress testbench
   :header-rows: 1
   :widths: 34 30 36

   * - Cover point
     - Bins
     - Sampled from
   * - ``ingress.drain_hold``
     - hit
     - A beat held by the drain alone, with one frame in process and no bank
       wait (``test_drain_after_two_closes`` and ``test_drain_backpressure``,
       total-body variant)

Its file, ``build/sim/ingress_total_body/coverage_<test>.yml``, is written
only by a test that hit the bin. The ingress suite runs in one simulator
process, so the file can also hold the hits of earlier tests of the suite.

``make coverage`` forms the union of these files over all suites and requires
every bin to be hit (see `Code coverage`_). Some tests also assert that
their stimulus reached the intended condition, and these checks fail the test
when missed.

.. list-table:: Stimulus conditions asserted by tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Condition
   * - ``test_slverr_cases``
     - All seven SLVERR reasons occur.
   * - ``test_passthrough_random``
     - At least 100 reads during traffic, 50 markers and two inline gate
       values.
   * - ``test_ready_rule``
     - Frames of at least 4,096 cycles, and in each phase at least 4 markers
       and one input stall paired with a marker.
   * - ``test_short_frames_stall``
     - ``m_axis.tready`` high throughout, closing beats held and counted, and
       at least 20 reads during traffic.
   * - ``test_two_closes_one_beat``
     - At least 20 beats close two frames (total-body).
   * - ``test_frames_in_flight_hold``
     - At least 32 of the 64 frames close with one frame in process, and at
       least 16 closing beats hold the input at the frame limit with
       ``m_axis.tready`` high.
   * - ``test_drain_backpressure``
     - In the total-body variant, at least half as many beats as tag pairs
       hold the input at the drain with ``m_axis.tready`` high.
   * - ``test_reset_mid_traffic``
     - Beats accepted before each reset.
   * - ``test_enable_with_marker_held``
     - The marker, or its closing tag, held on ``m_axis`` at the enable in all
       eight scans, and ``INLINE_GATE`` read with the marker held in the four
       scans that take it first.
   * - ``test_enable_with_words_behind_marker``
     - Disabled beats between the marker and the first beat of the new scan in
       all three scans.
   * - ``test_read_write_same_cycle``
     - Read leads of -1 to 4 cycles against the write.
   * - ``test_irq``, ``test_counter_clear``
     - Beat offsets before, inside and after the four-cycle window of a
       clear.
   * - ``test_commit_pending``
     - Polls between the capture and the close, and a poll that reads 0.
   * - ``test_disable_after_capture``
     - A captured commit whose frame is open at the disable, and a commit
       waiting for a close at the disable.
   * - ``test_cod_sums_exact``
     - In each one-LSB scan, at least 2 held frames and 12 nonzero changes of
       the center of distribution, all below 2^15 LSB.
   * - ``test_filter_vs_sosfilt``
     - Peak y above 200 and A below saturation in every scan, and equal y in
       all replica zones.
   * - ``test_below_threshold``
     - 8 low-count frames, 10 held zones with nonzero d, 3 rejected frames.
   * - ``test_delayed_outnumber_prompts``
     - 10 negative net counts, 4 saturated results, frames with
       ``MIN_COUNT`` = 2^31.
   * - ``test_polarity_flip``, ``test_commit_random_midscan``
     - All three flips, and at least 8 commits, reach a frame.
   * - ``test_noise_zone_floor``
     - Without the floor the noise zones make tests, and with it every moving
       zone tests in more than half the frames.
   * - ``test_edges_directed``
     - Each scan reaches its planned verdict and margin, the rho^2 cases at a
       common shift of 23 with both variances at or above 2^22 after it.
   * - ``test_hold_and_k_ends``
     - 25 below-threshold frames and 21 frames without a test inside the runs.
   * - ``test_no_second_lock``
     - The commit that raises LEN is stamped on frame 11 with L below the new
       LEN, and the re-arm on frame 17.
   * - ``test_coarse_variance``
     - Saa / Svv between 2^19 and 2^21, and at least four frames whose
       shifted moments alone would pass RHO2 and be wrong.
   * - ``test_hysteresis``
     - Held frames, ups and downs through all eight gates, and restarts that
       differ from a hysteresis step.
   * - ``test_reset_mid_traffic`` (divider)
     - Divisions in flight when the reset comes, and four cycles checked
       quiet.
   * - ``test_drain_after_two_closes``, ``test_drain_backpressure``
       (ingress)
     - In the total-body variant at least 30 beats close two frames, at
       least 29 closing beats are taken behind a drain, and the drain alone
       holds the input for at least as many cycles as there are drains.
   * - ``test_two_closes_at_marker_pulse`` (ingress)
     - In the total-body variant a beat that closes two frames is taken in
       the cycle of a marker pulse, and both two and three frames are in
       process in the cycle after such beats.

Code coverage
-------------

Every suite is built with Verilator's ``--coverage-line``, so ``make test``
leaves one ``coverage.dat`` per suite in ``build/sim/<suite>``, next to the
cover point files. The runner deletes both kinds of file before it runs a
suite, so a file left by an earlier run is never counted. ``make coverage``
runs ``scripts/coverage.py``, which merges the data files with
``verilator_coverage`` into ``build/sim/coverage/merged.dat`` (and an lcov
file beside it), applies the exclusions and prints line and branch coverage
per RTL file, per unit and in total. Uncovered lines and branch arms are
listed in ``build/sim/coverage/holes.txt``. Only files under ``rtl/`` are
counted, so the testbench wrappers are not. A point is summed over instances,
parameter sets and suites before it is judged.

.. list-table:: Coverage measures
   :header-rows: 1
   :widths: 18 82

   * - Measure
     - Definition
   * - Branch
     - Each arm of an ``if`` (including the implicit ``else``), each
       ``case`` item and default, and each side of a ``?:`` that Verilator
       reports as a branch point. An arm is covered when it was taken at
       least once.
   * - Line
     - Each source line that lies in the statements of a line or branch
       point, so the lines inside an arm count as lines too. A line is
       covered when at least one point that holds it was taken.

The target fails when line or branch coverage is below 90% (each on its own),
when a suite has a results file but no data file or a data file older than
the newest RTL file, when any suite of ``--list`` has not run, when a line
of the merged data cannot be parsed, when an exclusion matches nothing or
names a cover bin that was hit, and when a bin of the cover point table is
not hit. ``--partial`` merges only the suites that ran, for a look at one
unit. It still applies the targets, but not the file and exclusion checks.

Exclusions are kept in ``dv/coverage_exclusions.yml``, each with its reason.
An entry names a file pattern and either a region (```ifndef SYNTHESIS``
blocks), the exact text of source lines (a function header stands for the
whole function), or a word that an excluded arm contains, or it names a cover
point and a bin. Every pattern must match at least one point, and an excluded
bin must stay unhit.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - ```ifndef SYNTHESIS`` blocks of every RTL file
     - Assertions and their reference copies are checker code, not
       synthesized logic.
   * - ``if``, ``else`` and ``case`` arms that leave a function by
       ``return``
     - Verilator 5.052 takes the count after the jump, so these arms read 0
       whatever the stimulus. The function body that holds them is counted.
   * - Functions called only in parameter expressions (``lanes_of``,
       ``zones_of``, ``rings_of``, ``crystals_of``, ``slot_of``, ``bit_at``
       the record size functions of ``fw_trace_pkg`` and the step tables of
       ``fw_gate_hist``)
     - Verilator evaluates them at elaboration, so their bodies never run in
       simulation.
   * - The default arm of the ``fw_pred`` state machine
     - The state enum has seven values in three bits, each with its own arm,
       and the eighth code is never entered.
   * - The default arm of the host register read mux in ``fw_csr_host``
     - The read slot has two bits, and all four host slots have their own
       arm.
   * - ``fw_ram_1rw.sv`` and ``fw_reg_pkg.sv``
     - The single-port RAM wrapper is not instantiated, and the register
       package holds only constants, so neither holds a point. Every other
       file of ``rtl/fw_ddg.f`` must hold points.

The measured line, branch and cover point figures of the last full run are
given in the README (Measured results). The uncovered lines and arms were left
without a test because the totals are far above the target. They are listed in
``holes.txt`` after each run.

Coverage tests
~~~~~~~~~~~~~~

.. list-table:: ``dv/top/test_cover_frame.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_cover_gate_counts``
     - One scan per gate count from 2 to 16 with thresholds 300 apart, zone
       0 alone at unit weight and a frozen baseline, one frame in each gate,
       then a low-count frame with the reject gate enabled (G below 16). A
       last scan with 16 gates holds each gate for six frames.
     - Every gate and the reject gate appear as retrospective and inline gate
       in each scan, and all 16 gate values reach the events.
     - ``top.frame.retro_gate_by_count``, ``top.frame.inline_gate_by_count``,
       ``top.stream.event_gate``

Formal proofs
-------------

``make formal`` runs ``formal/run.sh``, which runs the nineteen SymbiYosys tasks
below in order in ``build/formal``, each under a time limit
(``FORMAL_TIMEOUT``, 600 s unless set). It prints PASS or FAIL for each task
and a closing count, and it fails unless every task passes. A task that
errors, ends UNKNOWN, leaves a cover unreached or runs past the limit fails.
For ``cover_queue`` the script also names the three cover properties of
``fw_qr_sched``, and the task fails unless its summary lists each of them as
reached, so a cover that drops out of the read cannot pass unseen.
Each unit is proved in a harness of its own in ``formal``. The harness
releases reset in the first cycle and then asserts it at will, holds each
offered request until it is taken, and states the properties as single
expressions over the ports and a few internal signals.

.. list-table:: Tasks run by ``make formal``
   :header-rows: 1
   :widths: 16 26 20 20 18

   * - File
     - Task
     - Mode
     - Engine
     - Depth
   * - ``fw_tag.sby``
     - ``prove_clinical``, ``prove_total_body``
     - prove
     - abc pdr
     - unbounded
   * - ``fw_tag.sby``
     - ``cover_clinical``, ``cover_total_body``
     - cover
     - smtbmc yices
     - 12
   * - ``fw_codacc.sby``
     - ``ownership_clinical``
     - prove (k-induction)
     - smtbmc yices
     - 12
   * - ``fw_codacc.sby``
     - ``credit_clinical``
     - prove
     - abc pdr
     - unbounded
   * - ``fw_codacc.sby``
     - ``cover_clinical``
     - cover
     - smtbmc yices
     - 24
   * - ``fw_codacc.sby``
     - ``ownership_total_body``
     - prove (k-induction)
     - smtbmc yices
     - 7
   * - ``fw_codacc.sby``
     - ``credit_total_body``
     - prove
     - abc pdr
     - unbounded
   * - ``fw_codacc.sby``
     - ``cover_total_body``
     - cover
     - smtbmc yices
     - 40
   * - ``fw_csr.sby``
     - ``prove_clinical``, ``prove_total_body``
     - prove (k-induction)
     - smtbmc yices
     - 12
   * - ``fw_csr.sby``
     - ``cover_clinical``, ``cover_total_body``
     - cover
     - smtbmc yices
     - 16
   * - ``fw_qrarr.sby``
     - ``prove``, ``prove_three``
     - prove (k-induction)
     - smtbmc yices
     - 6, 8
   * - ``fw_qrarr.sby``
     - ``cover``, ``cover_wait``
     - cover
     - smtbmc yices
     - 30
   * - ``fw_qrarr.sby``
     - ``cover_queue``
     - cover
     - smtbmc bitwuzla
     - 34

.. list-table:: Properties
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Size
     - Properties
   * - ``fw_tag``
     - Both variants (one and two lanes), one tracked item chosen by the
       solver
     - The tracked beat or marker leaves after every earlier item, with its
       data, ``tkeep`` and ``tlast`` unchanged but for the gate field of
       retagged lanes. Nothing leaves that did not enter, an item in flight is
       always offered, and at most two items are in flight. A marker is taken,
       and leaves, only behind the beat that closes its frame, counted by the
       ``close`` flags of the beats that passed less the markers (at most
       1 + LANES, an assumption of the harness). A marker whose closing beat
       has passed goes ahead of the input beat, and one that waits for its
       closing beat holds back no beat. The inline gate is the last marker's, or
       0 after the first beat of a scan (the restart beat), and each retagged
       event leaves with the inline gate of the last marker that left after
       the last restart beat, or 0. The output is held until taken, and
       nothing is offered in reset or in the cycle after.
   * - ``fw_codacc``
     - Both variants (4 zones and one lane, 16 zones and two lanes), two
       banks, a drain queue of 4, one watched bank and zone chosen by the
       solver
     - At most one bank is on the drain side. The accumulate side never holds,
       adds to or restarts a bank that the drain side owns, and the drain side
       reads and clears only its own bank. Drained sums hold until cleared,
       and the bank that neither side holds is clear. At most one credit is
       out, and it returns only once its bank is clear. The ownership tasks
       prove all of these. The credit tasks prove the control assertions and
       that a credit returns within ZONES x LANES + 5 ready cycles, leaving
       out the sums.
   * - ``fw_csr``
     - Both variants, the whole register block with a free AXI4-Lite master,
       owners and model
     - The frame and model group shadows hold while their commit is pending,
       and no coefficient write reaches the shadow bank. Frame pending clears
       only after every owner has taken the group, and model pending only
       after the model has taken it, each then at once. Shadow,
       coefficient and commit writes to a pending group are refused, a refused
       commit changes neither pending bit, and an accepted frame commit reads
       pending in its response cycle.
   * - ``fw_qr_sched``
     - Two contexts of order 1 to 2 (``prove``, k-induction of depth 6) and
       three contexts of order 1 to 3 (``prove_three``, depth 8), block
       length 1 to 4, the four pair slots of the unit, pipelines replaced by a
       2-cycle return delay, each solve pair pushed into a model of the pair
       FIFO 2 cycles after its place and taken from its head after any delay
       up to T_take (40 cycles), theta offered at any cycle of the wait up to
       T_theta (229 and 330 cycles), model window reads at any cycle without a
       read pending, and model commits that change the order and block length
       of a context where it starts a full reset or takes theta
     - A place waits at most W cycles for its pair slot, and every job of
       every context leaves the pipelines within the job bound J of becoming
       ready, or J + W for a place (see Scheduling bound in the
       specification). Every sequence (a sample, its solve and its reset)
       takes at most K(n) (J + 1) + n W cycles outside the theta wait, the
       wait ends within T_theta, and the sequence takes at most B(n, C)
       cycles in all, n being the larger of the order before and after a
       commit taken at the block end. The harness adds invariants that tie
       each context's record to the single token of its job in the pick
       register, the issuer or the return delay, keep the free, granted, in
       flight and queued pair slots at four, tie the wait queue to the places
       without a slot, bound the wait of a job with a slot by the round-robin
       picks ahead of it, bound the time without a free slot by the age of
       every slot holder and of the FIFO head, and tie the cycle counts to the
       number of jobs done.

The cover tasks show that the cases the assertions speak of are reachable: a
marker gate on an event, a restart that clears the gate, a marker gate after a
restart, a tracked beat and a tracked marker, and two items in flight
(``fw_tag``). A second handover, a drain beside adds, an abort while draining
and, in the total-body variant, a zero frame (``fw_codacc``). A refused frame
write, a refused model write, a completed frame commit, a completed model
commit and a changed shadow (``fw_csr``). A theta return after a wait of
three cycles, a job held behind the other context, the last reset row of a
block end, a load made ready by the issue of its place, a picked job held by a
model window read and a block end that takes a new order (``fw_qrarr``). The
``cover_wait`` task shows a waiting place that is granted a freed pair slot.
It runs with one pair slot, because with four a place first waits only after
five places, beyond a depth that the cover run reaches in a few minutes.
The ``cover_queue`` task reaches the cover properties of ``fw_qr_sched``
itself, again with one pair slot: ``grant_head_with_push`` at step 29,
``wait_two_deep`` at step 30 and ``wait_head_wraps`` at step 31, together
with the covers of the ``cover`` task. The unit's assertions are kept behind
a SYNTHESIS guard, because the front end of the proofs defines SYNTHESIS and
cannot read their implications. The covers are read wherever SYNTHESIS is not
defined, and also where FORMAL is, which only ``cover_queue`` defines. The
task runs on bitwuzla, because yices took minutes a step from step 26 on and
had not passed step 28 after 15 minutes.

The same bounds run as concurrent assertions of ``fw_qr_sched`` in every
simulation, at the unit's own sizes and latency: ``slot_within_bound``,
``job_within_bound``, ``sequence_within_bound``, ``theta_within_bound`` and
``block_end_within_bound``. They count every cycle. The theta wait T_theta,
which the proof assumes, is asserted there. The take time T_take, which the
proof also assumes, is not asserted. It follows from ``fw_pred_solve`` and the
solve credits of ``fw_div`` (see Scheduling bound in the specification).

Further assertions of ``fw_qr_sched`` check that slots are granted in queue
order: a newly ready place takes a slot only with the queue empty
(``grant_new_only_empty``), a place joins the queue only when it has room
(``wait_push_has_room``), a context holds a grant only while its place is
ready (``granted_only_ready_place``), the head of a non-empty queue is a
waiting place (``wait_head_is_waiting``), and the head has waited at least
as long as every other waiting place (``wait_head_oldest``). The cover
properties ``wait_two_deep``, ``wait_head_wraps`` and ``grant_head_with_push``
mark a queue two deep, a head pointer wrap and a grant from the queue in the
cycle of a push. They are reached in the ``cover_queue`` task at two
contexts with one pair slot, which was not run with the unit's four slots.
Verilator counts cover properties only with ``--coverage-user``, which the
simulation builds do not use, so at the unit's own sizes the wait checks of
``test_pair_stall_waits`` (total-body variant) and
``test_pair_slow_consumer`` (both variants) stand in for them. A planted fault that
lets a newly ready place take a slot ahead of the queue is caught by
``grant_new_only_empty`` alone, in ``qrarr_smoke_total_body`` and in
``test_pair_stall_waits``, because the place that overtakes never waits.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the mutant table. Its rows are deliberate
test bugs, each a one-line fault applied to a copy of the RTL. Each row gives
an id, the unit, file and line, whether the line is control or data, the old
and new text, the test that must catch the fault (``suite::test``, or a whole
suite), and a last column that either names the proofs that show the fault
changes nothing (``equivalent: FILE ...``, eqy or SymbiYosys) or gives a
written waiver with its reason (``waived: REASON``). At most two rows may be
waived.

``scripts/mutants.py draw`` adds rows for one unit. It splits the unit's
candidate lines into control and data lines by keyword, picks half of the
unit's share from each with ``shuf`` on a fixed random source, and takes the
first operator of a fixed list that applies to the line. ``--lines`` keeps only
the candidate lines in the given ranges of a file, so that a draw for a new
feature falls on the lines that the feature added. Rows are only ever
appended, and an id is never reused.

``make mutants`` runs ``scripts/mutants.py run`` with one row per job and as
many jobs as the machine has cores, and ``.ci/run`` gives it a quarter of them
while the suites run beside it. Each row is applied to a copy of ``rtl`` in
``build/mutants``, and its test is run on that copy with ``dv/run_tests.py
--rtl-root --no-coverage --quick-build``. The fault is applied only where
the row's line still holds the old text exactly. When edits have moved the
line, the row fails as ``line moved`` and is never looked for elsewhere.
``scripts/mutants.py narrow`` then moves the line number of each row to where
its old text now stands, when that text is unique, and the moved rows are
checked and committed. The same command replaces the suite of a killed row
with the first test that failed on it in the last run.

A mutant is killed only when the named test fails, or for a row that names a
suite, one of its tests. The cycle watchdogs and concurrent assertions of the
testbench fail the test, so they kill. A copy that does not build, a simulator
that stops without a test result, a named test that did not run and a test
listed in ``dv/known_failures.txt`` are never kills. A row's test runs under a
wall-clock limit of 30 minutes (``--limit``), after which its process group is
stopped and the row fails as ``time-out``. A mutant that survives passes only
if every proof its row names succeeds again on that copy, each within the same
limit, or if its row is waived. A row that names proofs is decided by them
even when its test fails, because such a failure comes from the simulator (row
35 below), and it fails as ``proof failed`` when a proof does not pass. Every
other outcome, and a table with more than two waivers, fails the run. The
simulation build of a row (about 200 MB) is removed once its log is kept,
unless it did not build. ``--ids`` reruns chosen rows. The rows with proofs and
the rows on the whole block start first, because they take longest. These
failure paths were checked on rows written for the purpose: a survivor without
a proof, a fault that breaks the build, a test name that does not exist, a line
number off by one, a run stopped by a limit of 20 seconds and a fault at the
line of row 28 that the proof rejects all failed the run, and only a real
failing test counted as a kill. A row that named the proof of row 35 with the
loop starting at 1, which its test kills and the proof rejects, failed as
``proof failed``.

The tests were chosen by running whole suites on each faulty copy: the unit's
own testbench, or the clinical top-level suite where the unit has none or its
testbench does not catch the fault. Each killed row names the failing test
with the shortest time to its failure. Tests that failed only because an
earlier test had stopped the simulator were not counted. Row 18 keeps
``test_below_threshold``, although the simulator stopped in
``test_cod_sums_exact`` before it. A row with a proof or a waiver names a
short test that runs the faulty line, to show that the fault survives it. The
build takes most of a row's time, so a unit testbench is preferred over a
top-level suite wherever it catches the fault. Row 26 names
``test_trace_records`` because its fault changes only the residual and the
irregular flag, and when the row was last run no test of
``top_gating_clinical`` compared either with the model.

.. list-table:: Mutant rows and their last runs
   :header-rows: 1
   :widths: 7 10 10 45 14 14

   * - Row
     - Module
     - Kind
     - Test
     - Result
     - Seconds
   * - 1
     - ``fw_div``
     - control
     - ``div::test_reset_defaults``
     - killed
     - 31
   * - 2
     - ``fw_div``
     - control
     - ``div::test_reset_defaults``
     - killed
     - 31
   * - 3
     - ``fw_div``
     - data
     - ``div::test_reset_defaults``
     - killed
     - 33
   * - 4
     - ``fw_ingress``
     - control
     - ``top_stream_clinical::test_reset_mid_traffic``
     - killed
     - 141
   * - 5
     - ``fw_ingress``
     - control
     - ``top_stream_clinical::test_passthrough_random``
     - killed
     - 120
   * - 6
     - ``fw_ingress``
     - data
     - ``top_stream_clinical::test_passthrough_random``
     - killed
     - 109
   * - 8
     - ``fw_tag``
     - data
     - ``top_stream_clinical::test_malformed_classes``
     - killed
     - 104
   * - 9
     - ``fw_csr_axil``
     - control
     - ``csr_ports_clinical::test_host_push``
     - killed
     - 37
   * - 10
     - ``fw_csr_axil``
     - control
     - ``csr_ports_clinical::test_host_push``
     - killed
     - 38
   * - 11
     - ``fw_csr_axil``
     - data
     - ``csr_ports_clinical::test_host_push``
     - killed
     - 39
   * - 12
     - ``fw_geom``
     - control
     - ``geom_clinical::test_bin_width_epoch``
     - killed
     - 40
   * - 13
     - ``fw_geom``
     - data
     - ``geom_total_body::test_bin_width_epoch``
     - waived
     - 44
   * - 14
     - ``fw_codacc``
     - control
     - ``top_frame_clinical::test_cod_sums_exact``
     - killed
     - 94
   * - 15
     - ``fw_codacc``
     - control
     - ``top_frame_clinical::test_cod_sums_exact``
     - killed
     - 105
   * - 16
     - ``fw_codacc``
     - data
     - ``top_frame_clinical::test_cod_sums_exact``
     - killed
     - 113
   * - 17
     - ``fw_cond``
     - control
     - ``top_frame_clinical::test_cod_sums_exact``
     - killed
     - 113
   * - 18
     - ``fw_cond``
     - control
     - ``top_frame_clinical::test_below_threshold``
     - killed
     - 115
   * - 19
     - ``fw_cond_biquad``
     - data
     - ``top_frame_clinical::test_filter_vs_sosfilt``
     - proved
     - 399
   * - 21
     - ``fw_gate``
     - data
     - ``gate::test_reset_group``
     - killed
     - 37
   * - 22
     - ``fw_tag``
     - control
     - ``top_stream_clinical::test_short_frames_stall``
     - killed
     - 113
   * - 23
     - ``fw_qrarr``
     - control
     - ``qrarr_smoke::model_commit``
     - killed
     - 69
   * - 24
     - ``fw_qrarr``
     - control
     - ``qrarr_smoke::model_window_and_norm``
     - killed
     - 70
   * - 26
     - ``fw_pred``
     - control
     - ``top_trace_clinical::test_trace_records``
     - killed
     - 117
   * - 28
     - ``fw_gate_hist``
     - control
     - ``gate::test_flags_and_prediction``
     - proved
     - 230
   * - 29
     - ``fw_gate_hist``
     - data
     - ``gate::test_flags_and_prediction``
     - killed
     - 36
   * - 30
     - ``fw_trace_axi``
     - control
     - ``trace_clinical::test_full_rate_four_outstanding``
     - killed
     - 36
   * - 31
     - ``fw_trace_axi``
     - data
     - ``trace_clinical::test_error_rewind``
     - killed
     - 36
   * - 32
     - ``fw_geom_shift``
     - control
     - ``geom_shift::test_random_pairs``
     - proved
     - 382
   * - 33
     - ``fw_qrarr``
     - control
     - ``qrarr_smoke::model_commit``
     - killed
     - 71
   * - 34
     - ``fw_pred_solve``
     - control
     - ``pred_solve::test_load_after_kept_theta``
     - waived
     - 36
   * - 35
     - ``fw_pred_step``
     - data
     - ``pred_step::test_chained_steps_any_context_count``
     - proved
     - 227
   * - 36
     - ``fw_pred_step``
     - data
     - ``pred_step``
     - proved
     - 416
   * - 37
     - ``fw_pred_step``
     - data
     - ``pred_step::test_run_length``
     - killed
     - 35
   * - 38
     - ``fw_pred_solve``
     - data
     - ``pred_solve``
     - proved
     - 117
   * - 39
     - ``fw_cond_zone``
     - data
     - ``cond_total_body::test_extremes``
     - killed
     - 38
   * - 40
     - ``fw_cond``
     - data
     - ``cond_total_body::test_conditioning_latency``
     - killed
     - 31
   * - 41
     - ``fw_cond_biquad``
     - data
     - ``cond_total_body``
     - proved
     - 216
   * - 42
     - ``fw_codacc``
     - data
     - ``top_frame_total_body::test_cod_sums_exact``
     - killed
     - 133
   * - 43
     - ``fw_codacc``
     - data
     - ``top_frame_total_body::test_cod_sums_exact``
     - killed
     - 130
   * - 44
     - ``fw_codacc``
     - data
     - ``top_frame_clinical::test_cod_sums_exact``
     - proved
     - 183
   * - 45
     - ``fw_cond_polarity``
     - control
     - ``cond_polarity::test_polarity_edges``
     - killed
     - 11
   * - 46
     - ``fw_cond_polarity``
     - control
     - ``cond_polarity::test_polarity_commits``
     - killed
     - 13
   * - 47
     - ``fw_cond_polarity``
     - control
     - ``cond_polarity::test_polarity_edges``
     - killed
     - 9
   * - 48
     - ``fw_cond_polarity``
     - data
     - ``cond_polarity::test_polarity_edges``
     - killed
     - 12
   * - 49
     - ``fw_cond_polarity``
     - data
     - ``cond_polarity::test_polarity_edges``
     - proved
     - 35
   * - 50
     - ``fw_csr``
     - control
     - ``csr_ports_total_body::test_polarity_events``
     - killed
     - 5
   * - 51
     - ``fw_csr_counters``
     - data
     - ``csr_ports_total_body::test_polarity_events``
     - killed
     - 6
   * - 52
     - ``fw_gate``
     - data
     - ``gate::test_lock_frames``
     - killed
     - 5

.. list-table:: Rows with an equivalence proof or a waiver
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Fault
     - Reason
   * - 13
     - The active geometry configuration of ``fw_geom`` resets to all ones.
     - Waived. The active copy is used only before the first frame group. At
       reset no zone is enabled and the active TOF bin width is 0, so every
       position is a plain midpoint sum of at most 0x1FFFE. With all ones the
       axial window and every zone start at 0x1FFFF, above every such
       position, so no event is kept either way.
   * - 19
     - A loop bound of ``fw_cond_biquad`` becomes ``i <= STAGES``.
     - Equivalent. The fault writes one element past the end of the stage
       array, which elaboration drops. ``dv/mutants/m19.ys`` reads both copies
       of ``fw_cond_biquad`` at ZONES = 16 and proves every cell of the two
       netlists equal with ``equiv_make``, ``equiv_simple`` and
       ``equiv_induct`` (two cycles), closing with ``equiv_status -assert``.
   * - 28
     - The learning flag of ``fw_gate_hist`` is updated in every state except
       the last, instead of only in the last.
     - Equivalent at the ports of ``fw_gate``. The faulty flag follows the
       window count while a request is in flight, and it holds in the last
       state the value taken in the state before. The count and the window
       length do not change between those two states and the done pulse, and
       ``fw_gate`` reads the flag only when it passes a finished frame on,
       between the done pulse and its next request. Two proofs show it (see
       below).
   * - 32
     - The lower clamp compare of ``fw_geom_shift`` becomes ``<=``.
     - Equivalent, since at the boundary the clamped value equals the value
       itself. ``dv/mutants/m32.eqy`` puts every register in one partition
       and maps the seed table to logic, so the SAT strategy proves every
       partition.
   * - 34
     - The version that ``free_version`` of ``fw_pred_solve`` returns when
       none is free becomes 3 instead of 0.
     - Waived. A result excludes the current version and the two snapshots,
       so one of the four versions is always free for it. A load also
       excludes the stage, but only while its context is staging, and the
       assertion ``load_not_while_staging`` shows that a load never meets a
       solve of its context. The default is therefore never returned. A
       proof would need that assertion as an assumption on the inputs of
       ``fw_pred_solve``, and none has been written.
   * - 35
     - The loop of ``fw_pred_step`` that forms the four operands of the read
       stage runs to ``m <= MULTS``.
     - Equivalent. The extra pass reads past the end of the quad word and the
       live bits and writes one operand past the end of the four-operand
       array, which elaboration drops. ``dv/mutants/m35.ys`` proves both
       copies equal at ZONES = 4 with the passes of row 19. The test of the
       row fails in simulation all the same (see below).
   * - 36
     - A loop of ``fw_pred_step`` that sets the bank read enables runs to
       ``l <= PRED_LANES``.
     - Equivalent. The extra pass writes one enable past the end of the
       two-lane vector, which elaboration drops. ``dv/mutants/m36.ys`` proves
       both copies of ``fw_pred_step`` equal at ZONES = 4 with the passes of
       row 19.
   * - 38
     - The store read version of ``fw_pred_solve`` in a cycle without a
       reader becomes 3 instead of 0.
     - Equivalent. The address changes only while the read enable is low,
       and the store keeps its read data then. ``dv/mutants/m38.ys`` hides
       the read address wires from ``equiv_make``, because they do differ,
       and proves every other wire, register and output of the two copies
       equal at VARIANT = 0 with the passes of row 19. It reads the flop form
       of ``fw_ram_1r1w``, because the macro is a black box.
   * - 41
     - A loop of ``fw_cond_biquad`` over the valid bits of the zone states
       runs to ``z <= ZONES``.
     - Equivalent. The extra pass clears or sets the bits of one zone past
       the end of the array, which elaboration drops. ``dv/mutants/m41.ys``
       proves both copies equal at ZONES = 4 with the passes of row 19.
   * - 44
     - The accumulate loop of ``fw_codacc`` runs to ``z <= ZONES``.
     - Equivalent. The extra pass reads and writes one zone past the end of
       the sum arrays, which elaboration drops. ``dv/mutants/m44.ys`` proves
       both copies equal at VARIANT = 0 with the passes of row 19.
   * - 49
     - The Booth digit select of the rho^2 edge in ``fw_cond_polarity`` starts
       from ``'1`` instead of ``'0``.
     - Equivalent. The digit bits 111 and 000 both select a digit of 0, so
       only the select wire itself differs. ``dv/mutants/m49.ys`` hides that
       wire and proves every other point of the two copies equal at ZONES = 4
       with the passes of row 19.

Row 28 changes ``o_learning`` of ``fw_gate_hist`` between requests, so it is
proved in ``fw_gate``. ``dv/mutants/m28.sby`` is a miter
(``dv/mutants/m28_miter.sv``) that runs the unchanged ``fw_gate`` and feeds a
copy of the faulty ``fw_gate_hist``, renamed ``fw_gate_hist_mutant`` by the
mutant run, with the very requests that the reference histogram receives. It
asserts the flag of both histograms equal in every cycle in which ``fw_gate``
passes a frame from its input stage on, and the ready and done outputs equal in
every cycle. The invariants that the induction needs are assertions of the
same miter and are proved with it: the two sequencers, window counts, window
lengths and request copies are equal, a done pulse comes only in the idle
state, both flags equal the window count compare while a result is held, and
the input stage of ``fw_gate`` sends no request while one is in flight and
reads a result only while it is held. The miter starts in reset and takes
every input at will afterwards. SymbiYosys proves it by k-induction of depth 4
with smtbmc and yices in a few seconds (bitwuzla also passes).
``dv/mutants/m28.eqy`` then removes ``o_learning`` from both histograms and
proves every other output equal, with the sby strategy (bitwuzla, depth 2) on
every partition. The row counts as proved only when both pass.

Each proof was checked against a fault that does change behaviour on the same
line: the loop stopping one element early (row 19, and the former row 27), the
clamp moved up by one (row 32) and, for row 28, the flag taken in the state
that reads the request, before the frame's admission. eqy fails on the first
three. On the row 28 fault the k-induction of ``m28.sby`` fails, and a bounded
run of the same miter to depth 45 finds a counterexample at step 38 in which
``fw_gate`` passes a frame on with the two flags different. ``m28.eqy`` fails
when the done pulse is moved to another state. The SAT strategy passed the
early loop stop of the former row 27, which left one register unwritten, and
it passed the moved done pulse of ``fw_gate_hist`` as well, so the partitions
that such faults write go to the sby strategy.

The proofs of rows 35, 36, 41 and 44 fail when the loop starts at 1 instead,
with 25, 2, 4 and 192 unproven cells (for row 35 the bits of operand 0, for
row 36 the read enable of bank 0, for row 41 the valid bits of zone 0). The
proof of row 38 fails with 1,280 unproven cells when the prediction reads the
version of the other half (line 248 of ``fw_pred_solve``). The proof of row 44
also passed at VARIANT = 1, but took about 17 minutes at a load average of
about 30, so the proofs of rows 35 to 44 run at the clinical size. The proof
of row 35 also passed at ZONES = 16, the size of the ``pred_step`` testbench,
in about 9 minutes at a load average of about 15.

Row 19 was proved with eqy until the biquad formed its products as Booth rows
in one carry-save tree. eqy then left one gold and one gate input of two
partitions unmatched, because they are unnamed wires, and reported them not
equivalent. The Yosys equivalence script that replaces it needs no names. It
fails with 9 unproven cells when the loop instead starts at 2, so stage 1 is
no longer loaded. After the biquad products moved into ``fw_booth_csa``, the
script reads that file as well, and it passed on the row and again failed with
9 unproven cells on the loop that starts at 2.

Earlier attempts at row 28 used eqy on ``fw_gate`` with the flag unmatched,
and ``abc pdr`` on the partition that registers the reject flags. Both
returned counterexamples from sequencer states the design cannot reach,
because a partition sees the sequencer state as a free input. The miter keeps
the whole sequencer and input stage and states the invariants instead.

The table holds 40 rows (ids 1 to 44), 20 in control logic and 20 in data.
Ids 7, 20, 25 and 27 have left it because their lines are gone. Row 27's line
went when ``fw_pred_step`` was rewritten, and its proof went with it. Row 34
was drawn in its place with ``scripts/mutants.py draw --count 1`` on
``fw_pred_step``, ``fw_pred_mac`` and ``fw_pred_solve``. ``fw_pred_mac`` has
since been removed, when the prediction moved to one shared product datapath.
A draw of one row takes it from the control lines, which left 20 control rows
and 10 data rows. Rows 35 to 44 were then drawn from the data lines alone
(``--kind data``) on the units whose area was reduced (``fw_pred``,
``fw_cond``, ``fw_codacc``), with the counts and tests below. Rows 13 and 34 hold the two waivers.

.. list-table:: Data rows drawn to even out the kinds
   :header-rows: 1
   :widths: 12 12 46 30

   * - Rows
     - Unit
     - Files
     - Test of the draw
   * - 35 to 38
     - pred
     - ``fw_pred_step``, ``fw_pred_solve``
     - ``pred_step``
   * - 39 to 41
     - cond
     - ``fw_cond``, ``fw_cond_biquad``, ``fw_cond_weight``, ``fw_cond_zone``
     - ``cond_total_body``
   * - 42 to 44
     - codacc
     - ``fw_codacc``
     - ``top_frame_clinical::test_cod_sums_exact``

Row 38 fell in ``fw_pred_solve``, which the ``pred_step`` testbench does not
build, so it was given the ``pred_solve`` suite before its first run. The
first run of rows 35 to 44 (``--ids``, 2 jobs) killed rows 35, 39 and 40, and
``scripts/mutants.py narrow`` then named their first failing tests. Rows 42
and 43 survived the clinical test. Both change only the sums of events that
follow a frame close in the same beat, and a clinical beat has one lane, so
the clinical variant never adds to the next bank. The total-body run of the
same test, with two lanes a beat, failed on both with amplitudes off the
model, so they name it. Rows 36, 38, 41 and 44 survived their tests and are
proved equivalent (see the table of proofs).

Row 35 was killed in that run, but the kill comes from Verilator and not from
the design. The extra pass (m = 4) writes ``rd_phi[4]``, one past the end of
the array, and the language drops such a write, so its reads past the end of
``rd_quad`` and ``rd_live_r`` reach nothing. Verilator instead masks the write
index to two bits, and the pass overwrites ``rd_phi[0]``. In the generated
model that pass takes the live bit of tap 0, bit 1 of the entry of tap 0 as
its prediction flag, and X fill (a constant under ``--x-assign unique``) for
the bits past the end of the quad word. Waveform dumps of the test on both
copies (seed 1, the build options of ``dv/run_tests.py`` with tracing added)
agree in every signal up to 423 ns, apart from the variables local to the loop
body, which keep the values of the last pass and are read nowhere else. At
423 ns the read stage holds the first issue with live taps (taps 0 to 3 of
step 0 of context 14, 198 cycles after the start), and ``rd_phi[0]`` holds the
X fill in place of the operand of tap 0. The prediction of that step then comes
out as -7486961 instead of -1090509. Row 36 survives Verilator by chance,
because its extra pass wraps to lane 0 and writes the same enable as the pass
of lane 0. Row 35 therefore names ``dv/mutants/m35.ys`` and still names the
test, which shows that the copy builds and runs.

Row 37 starts the run counter of ``fw_pred_step`` at all ones. The done pulse
and the end of busy then come one cycle late, while every result is still
right. No test checked the length of a run exactly, only against the latency
budget, so ``pred_step::test_run_length`` was written from the schedule in the
architecture description: groups of four contexts, eight steps a context,
rounds of 8 cycles and the done pulse 5 cycles after the last issue, which
gives 261 cycles at 16 contexts. It runs one, five and sixteen contexts at
horizons 1, 3 and 8, checks the results as the other tests do, and passes on
the design. On row 37 it fails with 262 cycles.

The last full run, ``python3 scripts/mutants.py run --jobs 3`` on all 40
rows, killed 31 rows, proved rows 19, 28, 32, 36, 38, 41 and 44 equivalent
and reported rows 13 and 34 as waived. It took 1,439 seconds while other runs
kept the 8-core machine busy (load average about 20 to 30). The results and
seconds in the table come from that run, each row's seconds including its
build and any proof, except for row 35. That row counted as killed in the full
run, was then given its proof and was rerun alone (``--ids 35``, 1 job), which
proved it in 227 seconds. ``make mutants`` in the last CI run on commit
774a009, with 8 jobs on an 8-core machine loaded by one layout, gave the same
results with row 35 proved, in 410 seconds. Neither run was timed on an idle
machine.

Gate-level simulation
---------------------

``make gls`` simulates the synthesized netlist of each variant in Icarus
Verilog. The netlist is read from the synthesis build folder
(``build/syn/<variant>/results/asap7/fw_ddg/base/1_2_yosys.v``, written by
``make synth-<variant>``), and ``make gls-clinical NETLIST=<path>`` or
``make gls-total_body NETLIST=<path>`` runs one variant on another netlist.
The cells are simulated with the ASAP7 RVT standard-cell models and
``empty.v`` from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``. The
``fakeregfile_128x64`` macros that ``fw_ram_1r1w`` places behind the larger
RAMs use the behavioural model in ``dv/gls``. It writes the bits selected by
``wmask_in`` and returns the addressed word after an edge with ``ren_in``
high. After an edge with ``ren_in`` low its output is unknown, and a write
with an unknown enable or address makes the whole array unknown.

The run is a release check and is not part of ``.ci/run``. A variant fails
when its netlist is missing, when the netlist instantiates a cell that has no
model, when the stream width of the netlist does not match the variant, when
either of the two steps below fails, and when the variant takes longer than
``GLS_LIMIT`` (4 hours by default).

Start from X
~~~~~~~~~~~~

``dv/gls/fw_ddg_xstart_tb.sv`` starts the netlist with every flop and every
macro word unknown, since the library's flop models and the macro model are
never initialized, and with ``i_rst_n`` unknown. ``i_rst_n`` falls a quarter
cycle before the first rising edge and is held low for one edge, the
shortest reset that the specification allows because it sets no minimum
(``+reset_cycles=N`` gives a longer one). The other inputs stay idle: valid
inputs low, ready inputs high and data inputs 0. The outputs are sampled a
quarter period before each rising edge, in the cycles of reset, in the first
cycle in which ``i_rst_n`` is sampled high and in the 200 cycles that follow.
``+dump=<file>`` writes a VCD of the netlist, from which an unknown output
can be traced back to the flop where it starts.

.. list-table:: Outputs checked after a start from X
   :header-rows: 1
   :widths: 34 33 33

   * - Output
     - In reset and the first cycle sampled high
     - 200 cycles after
   * - ``o_s_axis_tready``, ``o_m_axis_tvalid``
     - 0
     - 0 or 1
   * - ``o_s_axil_awready``, ``o_s_axil_wready``, ``o_s_axil_arready``
     - 0
     - 0 or 1
   * - ``o_s_axil_bvalid``, ``o_s_axil_rvalid``
     - 0 or 1
     - 0 or 1
   * - ``o_m_axi_awvalid``, ``o_m_axi_wvalid``
     - 0
     - 0 or 1
   * - ``o_m_axi_bready``
     - 0 or 1
     - 0 or 1
   * - ``o_irq``
     - 0
     - 0 or 1

An X or Z on any of these eleven outputs in any sampled cycle fails the
check. The check also fails if all eleven are known before reset, because the
start was then not from X. The payload outputs (``tdata``, ``tkeep``,
``tlast``, ``rdata``, ``bresp``, ``rresp``, the AW fields, ``wdata``,
``wstrb`` and ``wlast``) are only counted, since their valid is low.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gls/test_gls.py`` runs ``test_event_and_tag_same_beat`` of the stream
tests, unchanged and with the reference model's expected values, on the
netlist. The wrapper is ``dv/tb/fw_ddg_tb.sv``, copied into the build folder
without its ``VARIANT`` override because the netlist has no parameters.
It is one of the shortest top-level tests that take events and closing time
tags through the frame path to gate markers. It loads the ring table, commits a
frame group of one time tag per frame, and sends an event into each of six
frames. In the total-body variant the event and the closing time tag share a
beat, in either order. The low-count flag of every marker is checked against
the frame that holds the event, and every output word, marker and final
register value is compared with the model. The test takes 3,777 cycles on the
clinical RTL and 6,981 on the total-body RTL.

Before the bench starts, the wrapper is clocked for two edges with
``i_rst_n`` low, because the bench samples the port flags from the first edge
and the netlist's flops start unknown. The bench then applies its own
reset of 8 cycles. cocotb stops the test after 80 us of simulated time
(40,000 cycles). The run also fails if the test ends within 1,000 cycles,
because loading the ring table alone takes longer.

Results
~~~~~~~

The clinical and total-body netlists of commit 5db173b, the clinical netlists
of commits ded51b7, 8e71536 and 2d1b03e, and the total-body netlist of commit
8e71536 have been simulated. The results are below, with the
run times in Icarus on one core of a shared machine. The top-level test ran on
one total-body netlist. No total-body netlist was started from X with a reset
of two cycles.

.. list-table:: Gate-level results
   :header-rows: 1
   :widths: 20 22 14 22 22

   * - Netlist
     - Start from X, reset of one cycle
     - Start from X, reset of two cycles
     - ``test_event_and_tag_same_beat``
     - Icarus build and run
   * - Clinical, commit 5db173b, 426,129 cells
     - Passes.
     - Not run
     - Passes with 3,779 cycles.
     - Start from X 48 s and 61 s, test 54 s and 520 s.
   * - Total-body, commit 5db173b, 581,443 cells
     - Passes.
     - Not run
     - Passes with 7,847 cycles.
     - Start from X 62 s and 63 s, test 58 s and 1,221 s.
   * - Clinical, commit ded51b7, 490,300 cells
     - Passes.
     - Not run
     - Passes with 3,731 cycles.
     - Start from X 50 s and 58 s, test 50 s and 537 s.
   * - Clinical, commit 8e71536, 489,000 cells
     - Fails. ``o_m_axis_tvalid`` is unknown from cycle 98 after reset.
     - Passes.
     - Passes with 3,777 cycles and 7 markers, as on the RTL.
     - Start from X 69 s and 82 s, test 57 s and 639 s.
   * - Clinical, commit 2d1b03e, 486,593 cells
     - Fails. ``o_m_axis_tvalid`` is unknown from cycle 63 after reset.
     - Passes.
     - Passes with 3,777 cycles and 7 markers, as on the RTL.
     - Start from X 71 s and 89 s, test 66 s and 666 s.
   * - Total-body, commit 8e71536, 1,003,018 cells
     - Passes, and a run of 1,000 cycles after reset passes too.
     - Not run
     - Not run
     - Start from X 105 s and 150 s.

The unknown of the one-cycle reset starts in the scheduler of ``fw_qrarr``
and reaches the output through a marker. The array copied its model group
from ``fw_csr`` in reset, while ``fw_csr`` was still unknown on that edge.
It now copies the group in the first cycle after reset, and the clinical
netlist of commit ded51b7 (490,300 cells) passes the start from X with a
reset of one cycle (build 50 s, run 58 s).

Known failures
--------------

Tests that fail are listed with their reasons in ``dv/known_failures.txt``.
They stay in their suites and cover nothing until they pass. The list holds
``test_polarity_latency_every_rate`` of ``cond_polarity``, which measures more
than 20 cycles added to the conditioning at 3 biquad sections or fewer.

Acceptance targets
------------------

The table maps the acceptance targets of the requirements to the tests that
exist for them.

.. list-table::
   :header-rows: 1
   :widths: 32 30 38

   * - Target
     - Tests
     - Extent
   * - Every event word leaves once, in order, changed only in its gate field
     - Scoreboard in all top-level tests, ``test_passthrough_random``
     - The scoreboard runs in every top-level test, and
       ``test_passthrough_random`` runs in both variants.
   * - Input ready low at most one beat per frame boundary while output ready
       is high
     - ``test_ready_rule``, ``test_ready_rule_order8``,
       ``test_gated_full_rate``, ``test_host_ready_one_push``,
       ``test_host_ready_four_pushes``
     - ``test_gated_full_rate`` checks the rule per marker with output ready
       high. ``test_ready_rule`` checks it in both variants and also runs
       under random backpressure. ``test_ready_rule_order8`` checks it at
       order 8 with H = 8, every zone and block ends.
       The two ``test_host_ready`` tests check it while the host keeps
       host-sample contexts in block ends.
   * - At least 99% of frames gated as the floating-point model, misses
       printed, true gate reported
     - ``test_gate_agreement``, ``test_marker_delay_stamp``,
       ``test_gated_full_rate``
     - Fixed thresholds without prediction in the frame tests, and prediction
       with histogram thresholds in ``test_gated_full_rate``. No agreement
       figure with the true gate is required. ``test_marker_delay_stamp``
       requires only that it rise when the stamp moves to the filter's delay.
   * - Center-of-distribution sums equal the model
     - ``test_cod_sums_exact``, ``test_below_threshold``,
       ``test_delayed_outnumber_prompts``, ``test_trace_records``, ``fw_div``
       tests
     - Markers and counters match the model in full. Scans of one zone
       resolve the center of distribution to one LSB through A. Trace records
       carry the sums and centers, which ``test_trace_records`` compares in
       both variants. The divider testbench runs in both variants.
   * - Filter output within 4 LSB of ``sosfilt``
     - ``test_filter_vs_sosfilt``
     - The model's y is checked to 4 LSB. The block's y, written exactly as
       the record's C in the one-zone scans, is checked to 4 LSB in both
       variants. Through A the block's y is also resolved exactly in the
       total-body variant and to one LSB in the clinical variant, and A lies
       within 4 LSB (total-body) or 5 LSB (clinical) of ``sosfilt``.
   * - Marker within 4,096 cycles of its closing tag at order 8 with 16 zones
     - ``test_latency_order8``, ``test_marker_latency``,
       ``test_latency_short_frames``, ``test_two_closes_after_block_end``,
       ``test_drain_after_block_end``, ``test_latency_staggered_block_ends``,
       ``test_latency_staggered_block_ends_directed``,
       ``dv/top/test_host_load.py``
     - ``test_latency_order8`` runs order 8 with H = 8 and taps up to lag 32
       (see `Gating tests`_). ``test_latency_short_frames`` runs the same
       configuration with one-tag frames at stimulus seeds 1 to 3,
       ``test_two_closes_after_block_end`` closes two frames behind a block
       end of every context, and ``test_drain_after_block_end`` closes two
       frames, the second of which ends a block of every context, with a
       second such beat right behind. The two staggered tests close one frame
       and then two with a block end of different contexts in each of the
       three. The host load tests close one-tag frames while the host keeps
       host-sample contexts in block ends.
   * - Reconfiguration during a scan without loss
     - ``test_commit_random_midscan``, ``test_polarity_flip``,
       ``test_coef_partial_update``, ``dv/top/test_reconfig.py``,
       ``test_commit_pending``
     - Frame group through ``test_polarity_flip``, ``test_coef_partial_update``
       and ``test_commit_random_midscan``, and the pending state through
       ``test_commit_pending``. Model group through
       ``test_commit_last_frame_of_block`` and ``test_commit_idle_contexts``,
       and unaffected contexts through
       ``test_commit_unaffected_zones``, and the rest of
       ``dv/top/test_reconfig.py`` in both variants.
   * - Corner cases
     - ``test_below_threshold``, ``test_delayed_outnumber_prompts``,
       ``test_polarity_flip``, ``test_corners_predicted``,
       ``test_time_tag_wrap``, ``test_time_hi_wrap``,
       ``test_event_and_tag_same_beat``, ``test_breath_hold``,
       ``test_breath_hold_frame_path``
     - Every test runs in both variants. ``test_breath_hold`` makes the model
       rank-deficient for one block through the host sample port, and
       ``test_breath_hold_frame_path`` for two blocks of several frame-path
       contexts. ``test_time_hi_wrap`` wraps the high part of the extended
       time.
   * - Each reset alone, in mid-traffic, with an access in the first cycle
       after it
     - ``test_reset_mid_traffic`` (top level and divider),
       ``test_reset_all_in_flight``, ``test_reset_mid_prediction``, reset rule
       in every top-level test
     - ``test_reset_mid_traffic`` at the top level and in the divider
       testbench, in both variants. ``test_reset_all_in_flight`` in both
       variants resets the block with stream words, a trace burst, a register
       write and a model window read in flight. ``test_reset_mid_prediction``
       in both variants resets it at a sweep of offsets through the array
       update, the prediction, the marker and the record of a block-end frame.
       The reset rule is checked in every top-level test. The block has one
       clock domain and one reset.
   * - Breathing model against lstsq, norm growth, 1% by block 20, breath
       hold
     - ``dv/top/test_model.py``, ``dv/top/test_model_blocks.py``,
       ``dv/unit/qrarr/test_qrarr.py``
     - In both variants ``test_plant_noiseless`` checks lstsq agreement,
       norm growth and theta within 1% at block 20,
       ``test_every_order_lstsq`` checks lstsq agreement at every order and
       on blocks of 80, and ``test_breath_hold`` and
       ``test_breath_hold_frame_path`` check the breath hold. The QR array testbench runs in both variants.
   * - Motion trace
     - ``dv/top/test_trace.py``, trace writer testbench
     - The trace writer testbench, and the top-level trace tests in both
       variants. At top level every record is judged against the issue rules
       after each drain, and ``test_trace_records``, ``test_trace_overflow``
       and ``test_trace_stalled_master`` require every record's outcome to be
       fixed by them.

Design review cases
-------------------

Every case of the design review is listed in the Fireweed-DDG design review
with the test or run that covers it.

Not verified
------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - Formal proofs
     - The QR scheduler bound is proved only with up to three contexts of
       order 1 to 3 and a pipeline return delay of 2 cycles. At the unit's
       sizes it is checked by the concurrent assertions in simulation. T_take
       is derived from the RTL of ``fw_pred_solve`` and ``fw_div`` and is not
       checked by any assertion. T_theta and B at 16 contexts are above the
       marker latency, so their assertions would fire only after a late
       marker. The tagger order,
       bank ownership and shadow atomicity properties also run as concurrent
       assertions in ``fw_tag``, ``fw_codacc`` and ``fw_csr`` in every
       top-level test. The tagger order assertions compare the output with a reference copy of
       every item taken, in place of the harness's single tracked item.
   * - Line and branch coverage
     - Toggle and expression coverage are not measured.
   * - Gate-level simulation
     - The synthesized netlists are simulated without timing, and no routed
       netlist exists. The top-level test has run on the total-body netlist of
       one commit only (see `Results`_).
   * - Place and route
     - Not part of this plan.
   * - Filter outputs
     - The trace record carries the combined signal, the amplitude and the
       below-threshold flags but no per-zone filter output, so filter outputs
       are checked through the marker amplitude, to one LSB only in the
       dedicated scans.
   * - ``CNT_STALL``
     - Exact in ``test_stall_count_exact``. ``test_short_frames_stall``
       bounds it from both sides, and ``test_ready_rule`` and
       ``test_ready_rule_order8`` require it to be 0. Elsewhere a read is
       bounded from below only by the waits with more than one frame in
       process and the waits at the drain.
   * - Seeds
     - The stream, trace, gating and counter tests run at three stimulus
       seeds and the reconfiguration tests at one in ``make test``. Every other
       test runs one fixed stimulus seed, and a different run seed changes only
       its random initial state.
