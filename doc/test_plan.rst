Fireweed-DDG test plan
======================

Fireweed-DDG is verified mainly at the top level. A cocotb testbench drives
``fw_ddg`` in both variants and compares each output beat, gate marker,
register response, register read and interrupt level with one
transaction-level reference model, written from the interface specification.
The divider (``fw_div``) also has a testbench of its own, because its exact
quotients, thresholds and credit flow are easier to reach at its ports
than through the frame path. Expected values come from the model, from
arithmetic written out in the test, or from NumPy and SciPy, and never from the
design.

All simulations run on Verilator with the concurrent assertions of the RTL
compiled in, from a random initial state, on fixed seeds and under a cycle
watchdog. SymbiYosys proof tasks for ordering, bank ownership and shadow
atomicity cover the tagger, the frame accumulator and the register block. One-line faults from
a fixed mutant table are applied to copies of the RTL to show that the tests
catch them.

Reference model
---------------

The model lives in ``dv/model`` and has three parts.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Part
     - Code
     - Contents
   * - Register file and stream model
     - ``fw_model.py`` (``FwModel``)
     - Register map with access types, legality checks and SLVERR reasons,
       shadow and active copies, commit states, both coefficient banks, word
       classes, time-tag extension and gap counting, scan and frame counting,
       the expected output beats and the expected gate markers.
   * - Bit-exact frame path
     - ``frame_path.py`` (``FramePath``)
     - Accumulation, center of distribution, hold, baseline removal, biquad
       cascade, polarity and combination, reject flags, gate, inline gate with
       hysteresis and the marker fields, all in integer arithmetic as the
       specification writes them.
   * - Floating-point twin
     - ``frame_path.py`` (``FloatFramePath``)
     - The same chain in double precision with the same quantized
       coefficients, without rounding or saturation. It gives the gates that
       the 99% agreement target is measured against.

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
its cycle. A read narrows the later ranges, and once the stream has drained
the tests require the full value. Where the specification leaves a moment open
(a commit that may or may not have completed), the model accepts either outcome
and is then bound by the response or value that the block gave. A captured
frame commit must complete within 4,096 cycles of the close of the first frame
that uses it.

The inline gate, ``GATE_EVENTS``, ``GATE_DWELL``, ``CNT_MARKERS`` and
``IRQ_STATUS.FRAME_DONE`` depend on where markers land in the output stream,
so the model takes them from the checked output stream. ``CNT_STALL`` and
``IRQ_STATUS.STALL`` depend on processing time and are not modelled. The
stream tests bound ``CNT_STALL`` instead.

Phantom
-------

The phantom (``dv/phantom``) generates short list-mode scans with time tags
at a fixed period. A breathing trace varies period and depth from breath to
breath (log-normal period spread 0.15, depth spread 0.2), has the long
end-exhale rest of a cos^2n waveform, and carries a slow drift (linear plus a
sinusoid) that is kept apart from the breathing itself. Breath holds can freeze
the phase over a span of time. Each zone holds one Gaussian source that moves
with the breathing trace, every third one against it, over uniform prompt
randoms and uniform delayed events. Positions are turned into ring pairs
through a ring table with gaps between detector modules.

The phantom also gives the truth for each frame, the mean breathing value
over the frame without drift, and the equal-count gate of that value over the
scan. Agreement with this true gate is reported and not required. For directed
frames, ``scripted_words`` turns lists of (position, delayed) events into a
word stream with one closing tag per frame. ``coefficients.py`` designs
Butterworth, Chebyshev and random stable biquad sets with SciPy and quantizes
them to the coefficient table format.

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
     - The gate field of each tagged event must equal the inline gate of the
       last marker before it, or 0 if no marker has left since the last
       enable. After a marker that leaves in the window around an enable
       (specification, section Tagger), the events up to the next marker may
       carry its inline gate or 0.
   * - Marker latency
     - Where a test sets a limit (4,096 cycles), each marker must leave within
       that many cycles of the acceptance of its closing tag.
   * - Register writes
     - BVALID must rise three cycles after the later of the AW and W
       handshakes, and BRESP must be a response the model allows.
   * - Register reads
     - RVALID must rise three cycles after the AR handshake, and RDATA and
       RRESP must match the model's value two cycles after the handshake,
       under its care mask or count range.
   * - Reset
     - The ready, valid and interrupt outputs listed in the specification
       (section Reset) must be low while ``i_rst_n`` is low and in the first
       cycle it is sampled high. A violation is an error in
       ``test_reset_mid_traffic`` and a warning elsewhere.
   * - End of test
     - All expected beats and markers must have left.
   * - Watchdog
     - The test fails when it runs past its cycle limit (120,000 to 900,000
       cycles), or when ``s_axis`` or the output makes no progress for
       20,000 cycles while the test waits for the stream to drain. A commit
       that stays pending for 20,000 cycles is an error.

Running the tests
-----------------

Each folder under ``dv`` with a ``suite.py`` adds suites. ``make test`` runs
``dv/run_tests.py``, which builds each suite on Verilator in ``build/sim`` and
runs the suites in parallel. ``python3 dv/run_tests.py --list`` lists them, and
a suite or one test (``suite::test``) can be named on the command line.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Suite
     - Top module
     - Tests
   * - ``top_stream_clinical``, ``top_stream_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_stream.py``
   * - ``top_regs_clinical``, ``top_regs_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_regs.py``
   * - ``top_frame_clinical``, ``top_frame_total_body``
     - ``fw_ddg_tb``
     - ``dv/top/test_frame.py``
   * - ``regmap_clinical``, ``regmap_total_body``
     - ``fw_ddg``
     - ``dv/regmap/test_regmap.py``
   * - ``div``
     - ``fw_div``
     - ``dv/unit/div/test_div.py``

Verilator builds with ``--assert``, so the concurrent assertions of the RTL
units run in all tests, and a failing assertion stops the simulation and fails
the test. ``--x-assign unique`` and ``--x-initial unique`` with
``+verilator+rand+reset+2`` give flops and RAMs random initial values.
The run seed (``--seed``, ``SEED`` in the Makefile, default 1) seeds that
initial state and cocotb. Each test draws its stimulus from a fixed seed,
given in the test class, so a run is repeatable.

A test passes only when its results file reports it as passed. A skipped test,
a missing results file, a simulator that stops early and a build that fails are
all failures. A test named in ``dv/known_failures.txt`` with a reason is
printed as KNOWN and does not fail the run. That file does not exist in this
build.

Stream tests
------------

Each top-level test also passes the checks listed under `Top-level
testbench`_. The tables give what each test adds. All top-level tests run in
both variants. Where a case needs two words per beat, the clinical run sends
the same sequence one word per beat.

.. list-table:: ``dv/top/test_stream.py``
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_passthrough_random``
     - RING_COUNT and XTAL_COUNT below their maxima, 40 beats before enable,
       then 2,800 beats of a random mix (events with 30% delayed,
       range-malformed events, reserved words, input markers, partial
       ``tkeep``, empty lanes and beats, ``tlast``, a tag every 8 words with
       2% gaps). Input gaps and backpressure of 30%. Three random frame-group
       commits and continuous counter and ``IRQ_STATUS`` reads during traffic.
     - Each read during traffic lies in the model's window. After the drain,
       all registers match the model and twelve stream registers match in
       full. At least 100 reads during traffic, at least 50 markers, and
       more than one inline gate value.
     - Stream framing, Word classes, Tagger, Counters
   * - ``test_ready_rule``
     - Frame length 8 with 550 x LANES events per tag, so frames last about
       4,400 cycles. Five frames, no gaps, no backpressure.
     - Cycles with ``s_axis`` tvalid high, tready low and ``m_axis`` tready
       high do not exceed the number of markers. ``CNT_STALL`` reads 0. Each
       marker leaves within 4,096 cycles. At least 4 markers.
     - Tagger (stream timing), Bank stall
   * - ``test_malformed_classes``
     - RING_COUNT = RINGS - 1, XTAL_COUNT = 1000. A well-formed event, three
       range-malformed events, a reserved word and markers of subtype 0 and 7
       in each lane, partial ``tkeep`` 0x01, 0x7F, 0x80 and 0xFE in each lane
       with and without ``tlast``, and empty beats with and without ``tlast``.
       Sent once disabled and once enabled, with 20% gaps and backpressure.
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
     - Frame length 1, zone 0 over the whole axis, MIN_COUNT 1, four gates with
       reject. Total-body beats alternate [event, closing tag] and
       [closing tag, event].
     - The low-count flags of the first seven markers are off, on, off, on,
       off, on, off in the total-body variant, so a lane 0 event belongs to the
       closing frame and a lane 1 event to the next. No clinical frame is low
       count.
     - Scans and frames, Ordering
   * - ``test_two_closes_one_beat``
     - Frame length 1, MIN_COUNT 0. Twenty rounds of three event beats and two
       beats that each carry two closing tags (one in the clinical variant).
     - ``CNT_FRAMES`` = 80 (total-body) or 40 (clinical). Markers leave for
       frames 0 to N-1 in order. At least 20 beats close two frames, and the
       inner frames are low count.
     - Scans and frames, DR-2
   * - ``test_reset_mid_traffic``
     - Three rounds of a random frame group, enable and 2,000 random beats with
       gaps and backpressure. A reset of 1 to 5 cycles lands 300 to 2,500
       cycles into the traffic. A beat, a write and a read are presented in
       the first cycle after the reset cycle.
     - No listed output is high during reset or in the first cycle after it,
       including the first reset. The first ``s_axis``, AW, W and AR
       handshakes happen in the second cycle after ``i_rst_n`` rises. All
       registers match the model after the drain.
     - Reset
   * - ``test_short_frames_stall``
     - Frame length 1, all zones enabled, 120 tags with 3 events each, so
       frames are far shorter than the processing time.
     - ``CNT_STALL`` is above 0 and at most the number of cycles in which a
       closing beat waited. STALL is set. 119 markers leave, none lost.
     - Bank stall
   * - ``test_enable_toggle_midframe``
     - Frame length 4, zone 0 over the whole axis, MIN_COUNT 40. Two frames,
       then 60 prompts in an open frame and a disable. Tags while disabled.
       Re-enable with 8 events in the first frame. Then a disable and
       re-enable while markers of the previous scan are still to leave.
     - ``CNT_ABORT`` = 1 after the disable. The first marker of the new scan
       is frame 0 and low count, so the abandoned events did not leak into it.
     - Scans and frames, DR-6
   * - ``test_enable_with_marker_held``
     - Frame length 1, no zone enabled, sixteen gates with thresholds that put
       amplitude 0 in a chosen gate. Eight scans hold their first marker on
       ``m_axis`` (tready low) across a disable and an enable, taken into the
       output register before the enable in four and only after it, behind
       its closing tag, in the other four.
     - ``m_axis`` holds the marker (or its tag) when the enable takes effect.
       The scoreboard finds that marker, with its gate, in the enable window,
       and an event after it shows which of the two allowed gates it carried.
       All eight scans exercise the case.
     - Tagger, Ordering
   * - ``test_enable_with_words_behind_marker``
     - As above with the marker taken before the enable, and disabled words
       queued behind it, in three scans.
     - The marker is not in the enable window, so the events after it carry
       its gate with no choice. All three scans exercise the case.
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
     - Unmapped and unaligned unmapped addresses, aliases through address bits
       [1:0], writes to RO registers, reads of the windows, WSTRB 0x0, 0x1,
       0x3, 0x7, 0x8 and 0xE, the illegal field values and the legal values
       at the edges, ring entries at or above RINGS, the transaxial window in
       each variant, table and count writes while enabled, and shadow,
       coefficient and ``COMMIT`` writes while the frame commit is pending.
     - Each access gets the required response, and a refused access changes
       nothing (all registers read back against the model). Model shadows
       are accepted while the frame group is pending. ``COMMIT`` reads 1 until
       the stamped frame has passed. All seven SLVERR reasons occur.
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
     - Frame commits while disabled. Model commits with ORDER 8, BLOCK_LEN 32
       and TAP0 while disabled, then with only zone 0 enabled and the block
       enabled but not scanning. A frame commit with frame length 2 before the
       first tag.
     - Each commit completes and the next one is accepted. COMMIT_DONE is set.
       The scan uses the committed frame length (14 markers over 30 tags).
     - Frame group, Model group, DR-3, SR-1
   * - ``test_disable_after_capture``
     - A commit captured at a close, then a disable inside the captured
       frame. A new scan of 31 tags. Then a commit that is still waiting for a
       close when the block is disabled.
     - Both commits complete after the disable. The new scan gives frames 0 to
       9 with the new values everywhere, as the markers show.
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
       equal (``RING_COUNT`` excepted), header addresses equal to the register
       package for at least half of the names, and each all-ones write reads
       back the header mask.
     - Register map

The register map suites (``regmap_clinical``, ``regmap_total_body``) run on
``fw_ddg`` itself with the cocotbext-axi ``AxiLiteMaster`` and no model. Each
access must answer OKAY.

.. list-table:: ``dv/regmap/test_regmap.py``
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Checks
     - Covers
   * - ``test_header_against_package``
     - The register header and the register package agree by name on each
       offset, field position and width and constant. Each field mask is
       contiguous and starts at its shift. Each register word is aligned and
       taken once.
     - Register map, Register fields
   * - ``test_identity_and_reset``
     - ``ID`` matches, the ``CONFIG`` fields give the variant, LANES, ZONES and
       RINGS, ``RING_COUNT`` resets to RINGS, and over 100 registers read
       their header reset values.
     - Register map, Reset
   * - ``test_shadow_readback``
     - Each RW, frame-group and model-group register, written with all ones,
       all zeros and two random patterns made legal, reads back the value
       under its header mask.
     - Register map, Access

Frame path tests
----------------

The frame path tests run ``TwinFramePath``, which is the bit-exact frame path
with the floating-point twin run on the same frames. The ring table has module
gaps and the zones split the axis evenly. At the end of each test each frame
of the model must have been matched to a marker, a minimum frame count must be
reached, and ``CNT_FRAMES``, ``CNT_MARKERS``, ``CNT_LOW_ZONE`` and
``CNT_REJECT`` must match the model in full.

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
       the last zone alone at weight 1.0 with BASELINE 15, twelve frames each.
     - Each marker (amplitude, flags and gates) equals the model, which forms
       sums and centers of distribution without rounding. At least 55 frames.
     - Geometry and accumulation, Center of distribution
   * - ``test_filter_vs_sosfilt``
     - Four biquad designs, each in a scan of its own on one zone at weight 1.0
       (Butterworth low pass with 4 sections, Chebyshev with 3, random with 2,
       Butterworth band pass with 2), phantom scans of 48 frames.
     - The model's filter output y is within 4 LSB of ``scipy.signal.sosfilt``
       run on the same input with the quantized coefficients. Each marker
       amplitude A satisfies 16A - 4 <= y_sosfilt <= 16A + 19. Peak y exceeds
       200 and A does not saturate. At least 150 frames.
     - Biquad cascade
   * - ``test_below_threshold``
     - MIN_COUNT 20 with zone 1 empty for three frames and every fourth frame
       below threshold in all zones, then reject enabled, then MIN_COUNT 0.
     - The stimulus reaches at least 8 low-count frames, 10 held zones with
       nonzero d and 3 rejected frames. At least 49 frames.
     - Center of distribution, Hold, Gating
   * - ``test_delayed_outnumber_prompts``
     - Delayed events up to five more than prompts per zone. Zone 0 over the
       whole axis with prompts and delayed events at opposite ends, so the
       center of distribution saturates. Then MIN_COUNT = 2^31.
     - The stimulus reaches at least 10 negative net counts and 4 saturated
       results. Each frame with MIN_COUNT = 2^31 is low count (unsigned
       compare). At least 42 frames.
     - Geometry and accumulation, Center of distribution
   * - ``test_polarity_flip``
     - Two-section low pass, hysteresis 40, a 120-frame phantom scan. Three
       commits at random points flip the polarity of all zones, of a random
       subset, and of all zones.
     - All three flips reach a frame. At least 100 frames.
     - Polarity and combination, Frame group, SR-4 (this build)
   * - ``test_gate_agreement``
     - Phantom scan of 160 frames of 2 tags, 4 gates (clinical) or 6
       (total-body) with equal-count thresholds from the floating-point model,
       GATE_CTRL.DELAY set to the filter's group delay at the breathing rate,
       hysteresis 30, 5% gaps and 10% backpressure.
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
     - A 200-frame phantom scan with gaps and backpressure. Frame commits at
       intervals of 50 to 900 cycles, each changing a random subset of frame
       length, zones and their edges, axial window, MIN_COUNT, baseline,
       sections, polarity, gate count, reject, delay and mode, hysteresis,
       amplitude range, thresholds and weights, and in 30% of commits the
       coefficients.
     - Each marker and tag equals the model frame by frame. At least 8
       commits and 8 frames with a new configuration.
     - Frame group, DR-1
   * - ``test_marker_delay_stamp``
     - Two 70-frame phantom scans with GATE_CTRL.DELAY of 0 and 3.
     - Marker k carries the frame stamp (k - D) mod 2^16. Agreement with the
       phantom's true gate is printed for both delays.
     - Marker contents, DR-7
   * - ``test_coef_partial_update``
     - All 16 rate bins loaded with different sets and committed. During the
       scan, bin 7 and the padding word of bin 3 are rewritten and committed,
       then only section 1 of bin 0.
     - Each marker equals the model, which keeps the entries that were not
       rewritten, so bin 0 must survive each swap and copy. Exactly two bin 0
       sets are used.
     - Coefficient table, SR-2
   * - ``test_hysteresis``
     - Zone 0 alone with a frozen baseline, so A is 16 times the position
       offset. A staircase through seven thresholds with jitter inside a band
       of 200, then no band, then a band of 0xFFFF. Sixteen gates with A
       jittering across THRESHOLD[14], then a switch to eight gates. Rejects by
       low count and by range, alone and back to back, then flags without
       reject.
     - ``INLINE_GATE`` reads the last marker's inline gate after each scan.
       The model's inline gates equal the rule as written out in the test. The
       stimulus separates the rule from a restart after gate 15 and from a
       step from gate 0 at a scan start. At least 240 frames.
     - Inline gate, Gating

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
count is below max(MIN_COUNT, 1), and a solve is below its floor when the
denominator is less than the floor. A result that arrives while all slots of
its destination are full is an error. The low-zone and frame-taken pulses are
counted against the model. A drain that takes more than 20,000 cycles fails,
and each test has a simulation time limit.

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
     - Net counts at MIN_COUNT and one below, MIN_COUNT of 0, 1, 77, 2^31 and
       2^32 - 1.
     - Center of distribution
   * - ``test_epoch_swap``
     - Shadow changes while items of the old epoch are queued, and an abort
       item carrying a new epoch. MIN_COUNT and ZONE_ENABLE change on the first
       item of the new epoch and not before, with 15 swaps.
     - Frame group, DR-1
   * - ``test_low_zone_count``
     - 800 results over 16 zones. One low-zone pulse for each below-threshold
       result of an enabled zone.
     - Center of distribution
   * - ``test_reset_mid_traffic``
     - Reset with divisions in flight. All credits are restored, and no result
       from before the reset appears after it.
     - Reset
   * - ``test_reset_defaults``
     - Requests before any epoch swap use the reset values of the active copy,
       whatever the shadow holds.
     - Reset

Acceptance targets
------------------

The table maps the acceptance targets of the requirements to the tests of this
build.

.. list-table::
   :header-rows: 1
   :widths: 32 30 38

   * - Target
     - Tests
     - Extent in this build
   * - Every event word leaves once, in order, changed only in its gate field
     - Scoreboard in all top-level tests, ``test_passthrough_random``
     - Checked.
   * - Input ready low at most one beat per frame boundary while output ready
       is high
     - ``test_ready_rule``
     - Checked for frames of at least 4,096 cycles, as the specification
       states the rule.
   * - At least 99% of frames gated as the floating-point model, misses
       printed, true gate reported
     - ``test_gate_agreement``, ``test_marker_delay_stamp``
     - Checked with fixed-threshold gating and without prediction.
   * - Center-of-distribution sums equal the model
     - ``test_cod_sums_exact``, ``test_below_threshold``,
       ``test_delayed_outnumber_prompts``, ``fw_div`` tests
     - The sums reach the ports only through the marker amplitude, flags and
       counters, which match the model in full. Quotients are exact in the
       divider testbench.
   * - Filter output within 4 LSB of ``sosfilt``
     - ``test_filter_vs_sosfilt``
     - The model's y is checked to 4 LSB. The block's y is seen only as
       A = y / 16, which matches the model bit for bit.
   * - Marker within 4,096 cycles of its closing tag at order 8 with 16 zones
     - ``test_marker_latency``, ``test_ready_rule``
     - Measured at 16 zones and 4 sections without the QR-RLS model.
   * - Reconfiguration during a scan without loss
     - ``test_commit_random_midscan``, ``test_commit_pending``,
       ``test_polarity_flip``, ``test_coef_partial_update``
     - Frame group only. Model group changes are not built.
   * - Corner cases
     - ``test_below_threshold``, ``test_delayed_outnumber_prompts``,
       ``test_time_tag_wrap``, ``test_event_and_tag_same_beat``,
       ``test_polarity_flip``
     - All but the rank-deficient breath hold, which needs the QR-RLS model.
   * - Each reset alone, in mid-traffic, with an access in the first cycle
       after it
     - ``test_reset_mid_traffic`` (top level and divider)
     - Checked. The block has one clock domain and one reset.
   * - Breathing model, motion trace
     - None
     - Not built.

Cover points
------------

The top-level environment collects the cover points below with
cocotb-coverage. Hits are tallied while the test runs and are sampled into the
coverage database once at the end, to keep Python out of the per-cycle path.
The coverage component writes the database in the report phase of each test to
``build/sim/<suite>/coverage_<test>.yml``. The database is shared by the tests
of one suite run, and a bin's count is the number of tests so far that hit it,
so the file of a suite's last test holds the union for that suite. The
register map and divider suites collect no cover points.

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
   * - ``top.regs.slverr``
     - wstrb, unmapped, read only, enabled, pending, illegal value, write only
     - Reason of each SLVERR write or read response

Coverage is collected per test, but no coverage closure target is checked in
this build. Some tests assert that their stimulus reached the intended
condition, and these checks fail the test when missed.

.. list-table:: Stimulus conditions asserted by tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Condition
   * - ``test_slverr_cases``
     - All seven SLVERR reasons occur.
   * - ``test_two_closes_one_beat``
     - At least 20 beats close two frames (total-body).
   * - ``test_passthrough_random``
     - At least 100 reads during traffic, 50 markers and two inline gate
       values.
   * - ``test_read_write_same_cycle``
     - Read leads of -1 to 4 cycles against the write.
   * - ``test_irq``, ``test_counter_clear``
     - Beat offsets before, inside and after the four-cycle window of a
       clear.
   * - ``test_commit_pending``
     - Polls between the capture and the close, and a poll that reads 0.
   * - ``test_below_threshold``
     - 8 low-count frames, 10 held zones with nonzero d, 3 rejected frames.
   * - ``test_delayed_outnumber_prompts``
     - 10 negative net counts, 4 saturated results, frames with
       MIN_COUNT = 2^31.
   * - ``test_polarity_flip``, ``test_commit_random_midscan``
     - All three flips, and at least 8 commits, reach a frame.
   * - ``test_hysteresis``
     - Held frames, ups and downs through all eight gates, and restarts that
       differ from a hysteresis step.

Formal proofs
-------------

``make formal`` runs ``formal/run.sh``, which runs each SymbiYosys task under a
time limit (``FORMAL_TIMEOUT``, 120 s unless set) and prints PASS or FAIL for
each. A task that errors, ends UNKNOWN, leaves a cover unreached or runs past
the limit fails. Each unit is proved in a harness of its own in ``formal``. The
harness releases reset in the first cycle and then asserts it at will, holds
each offered request until it is taken, and states the properties as single
expressions over the ports and a few internal signals. Each proof has a cover
task that shows the cases its assertions speak of are reachable.

.. list-table::
   :header-rows: 1
   :widths: 14 24 40 22

   * - Unit
     - Tasks
     - Properties
     - Engine and depth
   * - ``fw_tag``
     - ``prove_clinical``, ``prove_total_body``
     - One tracked beat or marker, chosen by the solver, leaves once, after
       all earlier items, unchanged but for the gate field. Nothing leaves that
       did not enter. A pending marker goes ahead of the input beat. Each
       retagged event carries the inline gate of the last marker, or 0 after an
       enable. The output is held until taken, and nothing is offered in reset
       or in the cycle after.
     - abc pdr, unbounded. Cover at depth 12.
   * - ``fw_codacc``
     - ``ownership_clinical``, ``ownership_total_body``
     - At most one bank is on the drain side. The accumulate side never holds,
       adds to or restarts a bank that the drain side owns, and the drain side
       reads and clears only its own bank. Drained sums hold until cleared. At
       most one credit is out, and it returns only once its bank is clear.
     - k-induction with yices, depth 12 (clinical) and 7 (total-body). Cover at
       depth 24 and 40.
   * - ``fw_codacc``
     - ``credit_clinical``, ``credit_total_body``
     - A credit returns within ZONES x LANES + 5 ready cycles of its closing
       beat.
     - abc pdr, unbounded.
   * - ``fw_csr``
     - ``prove``
     - The frame and model group shadows hold while their commit is pending,
       and no coefficient write reaches the shadow bank. Pending clears only
       after every owner has taken the group, and then at once. Shadow,
       coefficient and commit writes to a pending group are refused and change
       neither pending bit.
     - k-induction with yices, depth 12, clinical variant. Cover at depth 16.

This plan records no formal run.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the mutant table. Each row gives the unit,
file and line, whether the line is control or data, the old and new text, the
suite that must catch the fault, and a waiver reason where one is granted.
``scripts/mutants.py draw`` adds rows for one unit. It splits the unit's
candidate lines into control and data lines by keyword, picks half of the
unit's share from each with ``shuf`` on a fixed random source, and takes the
first operator of a fixed list that applies to the line. Rows are only ever
appended.

``make mutants`` runs ``scripts/mutants.py run``. Each row is applied to a copy
of ``rtl`` in ``build/mutants``, and the named suite is run on that copy with
``dv/run_tests.py --rtl-root``. A failing suite kills the mutant. A surviving
mutant without a waiver, a copy that does not build and a line that no longer
matches all fail the run.

.. list-table:: Mutant rows in this build
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Rows
     - Catching suite
   * - ``fw_div``
     - 1 to 3
     - ``div``
   * - ``fw_ingress``
     - 4 to 6
     - ``top_stream_total_body``
   * - ``fw_tag``
     - 7, 8
     - ``top_stream_clinical``
   * - ``fw_csr``
     - 9 to 11
     - ``top_regs_clinical``
   * - ``fw_geom``
     - 12, 13
     - ``top_frame_total_body``
   * - ``fw_codacc``
     - 14 to 16
     - ``top_frame_total_body``
   * - ``fw_cond``
     - 17 to 19
     - ``top_frame_clinical``
   * - ``fw_gate``
     - 20, 21
     - ``top_frame_clinical``

The table holds 21 rows, 13 in control logic and 8 in data. The remaining
rows of the 30 are to be drawn for the units that are not built. No row is
waived. This plan records no mutant run.

Planned tests
-------------

The cases below concern units that are not in this build. The specification or
the design review already fixes the rule, and each row names the test that will
cover it.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Id
     - Rule
     - Planned test
   * - SR-3
     - Frame weights are stored at the full 48-bit count width, and histogram
       nodes and the total are 58 bits wide, so no node wraps.
     - ``fw_gate`` testbench ``test_histogram_wide_counts``. Frame items with
       net counts of 2^31 to 2^47 push the window total past 2^32 within a few
       frames, and the thresholds of both modes must equal the model's. Counts
       this large cannot pass the stream ports in simulation time.
   * - SR-4
     - A frame commit that changes ``POLARITY``, ``WEIGHT``, ``ZONE_ENABLE``,
       ``ZONE_LO`` or ``ZONE_HI`` clears the learning window and resets the
       contexts of the affected zones with their history at the stamped frame,
       even in mid-block.
     - ``test_learned_state_reset``. With a full learning window and running
       contexts, commits change polarity, then a weight, then one zone's edges
       in mid-block. Markers and records must equal the model from the stamped
       frame on, and unaffected contexts must continue.
   * - SR-5
     - Each coefficient set carries a padding delay P, so that every set has
       the total delay ``GATE_CTRL.DELAY`` and a rate-bin switch keeps the
       marker stamp exact.
     - ``test_rate_bin_switch``. A phantom whose breathing rate crosses a
       ``RATE_EDGE`` switches between two sets of different delay. Each
       marker stamp stays (k - D) mod 2^16 and each marker equals the model.
   * - DR-4
     - A separate issue pointer carries the full test. The head advances only
       over contiguous OKAY records, and an error stops issue, drains, rewinds
       and counts the dropped records.
     - ``test_trace_error_rewind``. The host memory model answers SLVERR on
       chosen bursts with four outstanding and the ring nearly full. Each
       published record must equal the model, and no unreleased slot may be
       written.
   * - DR-5
     - The trace writer always accepts a record and drops a whole record,
       counted, when its FIFO is full.
     - ``test_trace_stalled_master``. BVALID held low for several frames at
       full stream rate. The input ready rule and the 4,096-cycle marker
       latency must hold, and ``CNT_TRACE_OVF`` must count the dropped records.
   * - DR-8
     - In a multi-step prediction a u tap past the newest sample uses the
       newest u, held, and a y tap uses the earlier steps' predictions.
     - ``fw_pred`` unit test and top-level ``test_u_tap_horizon`` with taps
       {y lag 1, y lag 2, u lag 1} and H = 3, against the model.
   * - DR-9
     - A negate bit per tap (``TAP[i].NEGATE``) is used in update and
       prediction.
     - ``test_reference_plant`` in host-sample mode on the fourth-order plant
       and four-sinusoid input of the reference thesis on systolic QR-RLS
       identification with CORDIC, Chapter IV, Section A, theta = [-1.5, 0.75,
       -0.125, 1.3], sigma0 = 1, theta0 = 0, block lengths 5, 10 and 15,
       noiseless and with noise variance 0.5. Estimates within 1e-3 relative
       norm of ``numpy.linalg.lstsq`` on the augmented block system, and within
       1% of theta by block 20 without noise.
   * - DR-10
     - The reset after a block end uses sigma0 times the theta returned on the
       theta channel, and the scheduler bound includes that round trip.
     - ``fw_qrarr`` testbench ``test_block_end_theta`` and a top-level block
       end check, with a pivot below the floor so that theta is kept, and a
       SymbiYosys proof of the scheduler bound that includes the theta wait.
   * - DR-11
     - The tap unit prefetches prediction operands into per-tap banks while
       the array runs.
     - ``test_marker_latency_order8``. Order 8, 16 zones, H = 8, eight taps
       with lags of 8 to 32, frames that end blocks. Each marker within 4,096
       cycles.
   * - DR-12
     - The context RAM has six 1R1W banks, [R | b] and scratch apart for each
       pipeline.
     - ``test_marker_latency_order8`` at block ends, and the synthesis report
       showing the six banks.
   * - DR-13
     - A per-lane reciprocal square root pipeline in ``fw_geom`` gives the TOF
       shift.
     - ``test_tof_shift_exact`` (total-body). Random crystal pairs and TOF
       bins, with the transaxial and TOF-shifted results in the trace records
       bit-exact against the model.
   * - DR-14
     - The histogram is a Fenwick tree with fixed-step add, remove and
       descent.
     - ``test_histogram_thresholds``. Equal-count and quiescent modes, G from 2
       to 16, window partly and fully learned, thresholds and gates against the
       model.
   * - DR-15
     - A reset context starts from the initial data matrix sigma0 I of the
       reference thesis, Chapter II, Section E.
     - ``test_reference_plant`` repeated at a second sigma0 (0x0400, 4.0)
       against ``numpy.linalg.lstsq`` on the augmented system.

The requirements also name targets that wait for the same units. The
``fw_qrarr`` testbench will check agreement with ``numpy.linalg.lstsq`` on
random orders and block lengths within 1e-3 relative norm, and that each
rotation grows the squared norm of [R | b] by the new row's squared norm
within the specification's CORDIC error. A breath hold that leaves the
regressor rank-deficient must keep theta, set the pivot flag and count in
``CNT_PIVOT``. Order, block length and tap changes mid-scan must take effect at
the next block boundary and reset the context. Trace records must equal the
model, and an overflow must be counted without corrupting a record.

Not verified in this build
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - Formal proofs
     - The CORDIC scheduler bound is not proved, because ``fw_qrarr`` is not
       built. The shadow atomicity proof covers the clinical variant only. The
       harness properties run in SymbiYosys and are not compiled into the
       simulations. This plan records no formal run.
   * - Line and branch coverage
     - Verilator builds without ``--coverage``, so the RTL's line and branch
       coverage is not measured and no exclusion is listed.
   * - Cover point closure
     - Cover points are collected per test and no closure target is checked.
   * - Gate-level simulation
     - No synthesized netlist is simulated, and the start from X in Icarus is
       not run.
   * - Place and route
     - Not part of this plan.
   * - Units not built
     - QR-RLS model, prediction, histogram gating, rate estimate, padding
       delay, trace writer, transaxial center of distribution and TOF shift,
       host sample port. Their registers are checked for access, reset and
       read-back only.
   * - Internal frame values
     - Per-zone sums, centers of distribution and filter outputs are not
       visible at the ports until trace records exist. They are checked
       through the marker amplitude and the counters.
   * - Marker latency at order 8
     - Not measured, because the QR array is not built.
   * - ``CNT_STALL``
     - Bounded, not compared to a model value.
   * - Seeds
     - Each test runs on one fixed stimulus seed. A different run seed
       changes only the random initial state.
