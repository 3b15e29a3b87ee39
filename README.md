# Fireweed-DDG

Fireweed-DDG is a data-driven respiratory gating block for PET list-mode, written in
SystemVerilog for a coincidence ASIC. It passes the 64-bit list-mode stream through unchanged
except for the 4-bit gate field of each event, measures the center of distribution of every zone
per frame of time tags, conditions it into a respiratory signal, fits a fixed-point QR-RLS
breathing model per zone with CORDIC rotations, predicts the amplitude, gates it, inserts one gate
marker word per frame and writes a motion trace record per frame to a ring buffer in host memory.
One source builds the clinical variant (one word per beat, 4 zones, axial center of distribution)
and the total-body variant (two words per beat, 16 zones, axial and transaxial center of
distribution with TOF-shifted positions). The block runs on one 450 MHz clock.

```
            +------------+  beats   +--------+
 s_axis --->| fw_ingress |--------->| fw_tag |---> m_axis
            +------------+          +--------+
              |  ^ bank credit          ^ marker
              v  |                      |
            +---------+   +-----------+   +--------+   +---------+   +---------+   +---------+
            | fw_geom |-->| fw_codacc |-->| fw_div |-->| fw_cond |-->| fw_pred |-->| fw_gate |
            +---------+   +-----------+   +--------+   +---------+   +---------+   +---------+
                                             ^  |         |  ^ rate   ^  | theta      |
                                 solve ratios|  |   zone  v  |        |  v            v
                                             +--+------ +-----------+-+              +----------+
                                                        | fw_qrarr  |                | fw_trace |---> m_axi
                                                        +-----------+                +----------+
 s_axil ---> fw_csr (registers, shadow and active configuration, counters, host samples,
                     model read-back, interrupt)
```

The specification is in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`,
the design review in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`. Software
uses `include/fw_ddg_regs.h`, which also holds the trace record layout.

## Features

- Pass-through of every word in order on AXI4-Stream, one or two 64-bit words per beat, with the
  gate field of each well-formed event written and every other word unchanged. Partial-keep
  lanes are dropped and counted. Reserved words and out-of-range events are forwarded and counted.
- Time-tag continuity check, 48-bit extended time and frames of 1 to 65,535 time tags, with an
  event and a closing tag in one beat in either order and two closing tags in one beat.
- Axial center of distribution from a host-loaded ring table, and in the total-body variant
  transaxial centers from a transaxial table with the LOR position shifted along the LOR by the
  TOF offset (reciprocal square root pipeline with a constant seed table and Newton steps). The
  coordinate tables are packed several entries to a 64-bit word.
- Per-zone 48-bit sums in two frame banks with exclusive ownership and bank credits, one
  carry-split adder per zone sum shared by whichever bank is open. Input ready comes from flops
  and the output-ready pass-through only, and the input is held while more than one frame is in
  process and, after a beat that closes two frames, until no frame is in process, so a marker has
  at most one frame ahead of it from an earlier beat and that frame never shares its beat with
  another.
- One shared pipelined divider for centers of distribution and the model's solve ratios.
- Conditioning per zone on one shared datapath with its state in register files: hold, baseline
  removal, up to four biquads with the coefficient set chosen by the breathing-rate bin, a per-set
  padding delay, polarity and the weighted combination into one amplitude.
- Automatic polarity in the total-body variant: per zone, leaky means, variances and covariance of
  the baseline-removed axial signal and the transaxial signal on one shared 24 x 24 Booth
  multiplier, a correlation test against rho^2 with a variance floor and one common shift, flips
  after HOLD wrong frames in a lock phase at the scan start (during which the learning window takes
  no frame), and after it a sticky disagreement bit, a counter and an interrupt. A commit can
  re-arm the lock. Each frame's polarity vector travels with it to the prediction, the status
  registers and the trace record.
- QR-RLS breathing model per zone (`fw_qrarr`): one vectoring and two rotation CORDIC pipelines
  of 24 iterations with constant gain compensation, six context RAM banks, order 1 to 8, blocks of
  4 to 1,024 samples, optional forgetting, covariance resetting to [sigma0 I | sigma0 theta],
  up to eight regressor taps (y or u, lag 1 to 32, negate), the solve by a second triangular pass
  and theta by the divider, with a pivot floor for rank-deficient blocks. A scheduler whose pair
  slot wait is bounded by a queue, with its bound proved at two and three contexts. Zone samples
  of a busy context wait in a park of two per context, so the block ends of the frames in process
  overlap in the array. Host-sample mode and read-back of theta, R and b through the register
  window.
- Multi-step prediction up to 8 frames ahead on one datapath of four products per cycle, from
  operand banks in register files that are double-buffered by frame, with a theta version kept
  for each frame still to be predicted. Residual rejection of irregular breathing and a breathing-rate estimate
  from upward zero crossings.
- Gating by fixed thresholds, by equal-count thresholds (2 to 16 gates) or by one quiescent gate
  from a 256-bin histogram over a learning window of up to 1,024 frames, kept as a Fenwick tree
  with fixed-depth descents. Hysteresis, a reject gate, and the inline gate from the predicted
  amplitude.
- One gate marker per frame, inserted as a beat of its own after the beat of its closing tag, also
  while the output is stalled.
- Motion trace: one record per frame as one AXI4 burst into a host ring buffer, up to four bursts
  outstanding, head advanced over contiguous OKAY responses, error rewind and whole-record
  overflow drops.
- AXI4-Lite registers with shadow and active configuration, commits applied to the same frame in
  every unit and to each model context at its block boundary, counters and a level interrupt.

## Using it

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors, reasoned waivers in the Makefile and `rtl/lint.vlt`) on both variants |
| `make test` | the known failure rules of the test runner (`dv/test_known_failures.py`), then every cocotb suite on Verilator (`python3 dv/run_tests.py`), both variants, fixed seeds, and the stream, trace, gating and counter suites again at stimulus seeds 2 and 3 |
| `make test-runner` | the self-test of the test runner's known failure rules (`dv/test_known_failures.py`), which `make test` runs first |
| `make test-seeds` | the stream, trace, gating and counter suites alone, at `SEED` and at stimulus seeds 2 and 3 |
| `make coverage` | after `make test`, merges its line and branch coverage and cover points and checks them against the targets |
| `make elab` | Yosys with the slang front end on both variants: no latch, loop, undriven or multiply driven net. Then every size parameter of a unit out of its range, which must fail elaboration with its bound check's message (`scripts/elab_bounds.sh`) |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make synth` | OpenROAD flow synthesis on ASAP7 and OpenSTA at the slow corner, both variants |
| `make pnr` | OpenROAD flow layout on ASAP7 of every piece listed under Layout, each checked by `scripts/pnr_report.py` (`make pnr-<piece>` runs one) |
| `make gls` | the synthesized netlists in Icarus Verilog, both variants: a start from X through reset and one top-level stream test |

The test command is `make test`. It needs Python 3.11 with the packages in
`dv/requirements.txt` and Verilator 5.052. Lint and elaboration also need slang and Yosys with
`read_slang`. The proofs need SymbiYosys, the mutants eqy and SymbiYosys, and synthesis the
OpenROAD flow in `$FLOW_HOME` with its ASAP7 platform. `.ci/run` installs the Python packages and
ccache, runs lint and elab, then the proofs and the mutant run beside `make test` (a quarter of
the cores for the mutant rows and the rest for the suites, each stage with its own log in
`build/logs`), then coverage. It fails when any stage fails and ends with the test summary.
Verilator builds go through ccache, and the suites compile the per-cycle code of their models at
`-O2` (`python3 dv/run_tests.py --quick-build` keeps Verilator's `-Os`, which the mutant rows use
because their runs are short). A test can be tried at another stimulus seed with the
environment variable `STIMULUS_SEED`, which replaces the seed of every top-level test in the run,
for example `STIMULUS_SEED=205 python3 dv/run_tests.py top_host_load_total_body::test_host_ready_one_push`.
The seed table of the reciprocal
square root is generated by `scripts/gen_rsqrt_seed.py`, and the file says so.

`make gls` is a release check and is not run by `.ci/run`. It needs Icarus Verilog 13, the
netlists that `make synth` writes under `build/syn`, and the ASAP7 cell models in `$FLOW_HOME`.
`make gls-clinical NETLIST=<path>` runs one variant on another netlist. The test plan describes
both steps and the outputs that the start from X checks.

## Coverage

Every test build carries Verilator's line coverage, so `make test` leaves a `coverage.dat` and the
cover point files in each suite's folder (`python3 dv/run_tests.py --no-coverage` builds without
it). Measured on `top_regs_clinical`, the coverage build took 7% more wall time and 17% more CPU
time than a plain build, almost all of it in compilation, and simulated at the same speed. The
figure was added in a1977f0, and the commit that it was measured on is not recorded.
`make coverage` then merges the data with `verilator_coverage` and fails below 90% of lines or
90% of branches, on a missing, stale or unreadable data file, on a suite that did not run, and on
any cover point bin that no test hit. It counts only the files under `rtl/`, summed over
instances, both variants and all suites, and every file of `rtl/fw_ddg.f` must hold points unless
the exclusion file says why it holds none.

| measure | counted as | covered when |
| --- | --- | --- |
| branch | each `if` arm (with the implicit `else`), `case` item or default and `?:` side that Verilator reports as a branch point | taken at least once |
| line | each source line inside the statements of a line or branch point, so the lines of an arm count as lines | at least one point holding it was taken |

Exclusions are listed with their reasons in `dv/coverage_exclusions.yml`. They cover the
assertion blocks inside `` `ifndef SYNTHESIS ``, the `if` and `case` arms that leave a function by
`return` (which Verilator 5.052 never counts), functions that run only at elaboration and two
unreachable default arms. The figures per file, per unit and in total are printed and
written to `build/sim/coverage/report.txt`, and the uncovered lines and arms to `holes.txt`
beside it.

## Measured results

Figures on an 8-core machine, from the current sources unless the text below the table says
otherwise. Targets are the specification's, except those of the prediction and array rows, which
are lines of the latency budget in the architecture description.

| result | clinical | total-body | target | measured by |
| --- | --- | --- | --- | --- |
| tests passed (all suites, both variants, the stream, trace, gating and counter suites at stimulus seeds 1, 2 and 3) | 644 of 645, 1 known failure (`cond_polarity::test_polarity_latency_every_rate`) | | all | `make test` in `.ci/run` on 1a6ed12 (1,137 s with 6 jobs beside the proofs and the mutant rows) |
| line coverage of the RTL, both variants and all suites merged | 99.2% (4,571 of 4,609 lines) | | at least 90% | `make coverage` in `.ci/run` on 1a6ed12 |
| branch coverage of the RTL, merged the same way | 99.5% (1,369 of 1,376 arms) | | at least 90% | `make coverage` in `.ci/run` on 1a6ed12 |
| cover point bins hit, all suites merged | 418 of 418, none excluded | | all | `make coverage` in `.ci/run` on 1a6ed12 |
| gate per frame equal to the floating-point model, phantom scan of 160 frames, fixed thresholds | 100% | 100% | at least 99% | `make test` (`test_gate_agreement`) |
| the same with prediction and equal-count histogram gating | 100% | 100% | at least 99% | `make test` (`test_gated_full_rate`) |
| retrospective gate equal to the phantom's true gate, prediction and histogram gating (reported, not required) | 39.7% | 44.8% | none | `make test` (`test_gated_full_rate`) |
| largest marker latency, order 8, H = 8, eight taps with lags up to 32, block ends, frames longer than 4,096 cycles | 1,984 cycles (4 zones) | 2,792 cycles (16 zones) | 4,096 cycles | `make test` (`test_latency_order8`) |
| largest marker latency, one-tag frames with every tag doubled, the same model, seeds 1 to 3 | 2,210, 2,199 and 2,215 cycles | 2,678, 2,719 and 2,716 cycles | 4,096 cycles | `make test` (`test_latency_short_frames`) |
| largest marker latency, a beat with two closing tags whose second frame ends a block in every context, then at once another such beat, seeds 1 to 3 | 2,209 cycles (tags sent as consecutive beats) | 3,052 cycles | 4,096 cycles | `make test` (`test_drain_after_block_end`) |
| markers of a beat with two closing tags right behind a block end of every context (block end, first, second) | 1,907, 2,035 and 430 cycles (two-tag beats sent as consecutive beats) | 2,914, 3,182 and 3,708 cycles | 4,096 cycles | `make test` (`test_two_closes_after_block_end`) |
| largest marker latency, block ends of different contexts in a one-tag frame and in both frames of the two-tag beat behind it, random events at seeds 1 to 3 and a directed case | 2,185, 2,184 and 2,199 cycles, directed 2,161 (one tag per beat) | 3,383, 3,383 and 3,412 cycles, directed 3,352 | 4,096 cycles | `make test` (`test_latency_staggered_block_ends`, `test_latency_staggered_block_ends_directed`) |
| cycles with `s_axis.tready` low per inserted marker, frames over 4,096 cycles, order 8, block ends | 6 cycles for 8 markers | 6 cycles for 8 markers | at most 1 | `make test` (`test_ready_rule_order8`) |
| largest marker latency, 100 one-tag frames, zones 0 and 1 on the frame path, every other context host-sample and pushed back to back in turn: four pushes, one push, one sample and four samples per context | 2,248, 2,242, 2,228 and 2,245 cycles (2 host-sample contexts) | 2,208, 2,207, 2,362 and 2,197 cycles (14 host-sample contexts) | 4,096 cycles | `make test` (`test_latency_host_four_pushes`, `test_latency_host_one_push`, `test_latency_host_one_sample`, `test_latency_host_four_samples`) |
| cycles with `s_axis.tready` low per inserted marker under that host load, 15 frames of 4,300 beats, one and four pushes per context | 13 cycles for 15 markers in each, markers within 1,886 cycles | 13 cycles for 15 markers in each, markers within 2,155 cycles | at most 1 | `make test` (`test_host_ready_one_push`, `test_host_ready_four_pushes`) |
| automatic polarity, phantom scan of 200 frames with six zones started at the wrong polarity: zones locked to their true polarity, and gate per frame equal to the floating-point model | | 6 of 6 flipped in frame 19 of a 60-frame lock phase, none after it, 100% | every zone locked, at least 99% | `make test` (`test_lock_phantom`) |
| largest marker latency with automatic polarity in every zone: order 8 with block ends, one-tag frames with every tag doubled, two closes behind a block end of every context | | 2,782, 2,678 and 3,708 cycles | 4,096 cycles | `make test` (`test_latency_order8_auto`, `test_latency_short_frames_auto`, `test_two_closes_after_block_end_auto`) |
| conditioning cycles added by automatic polarity, 16 zones, four biquad sections (fewer sections under Known issues) | | 8 cycles | at most 20 | `make test` (`cond_polarity::test_polarity_latency`) |
| prediction of one frame, 16 contexts, H = 8, eight taps | | 261 cycles | 310 cycles | `make test` (`pred_step::test_fetch_overlaps_prediction`) |
| array frame update, order 8, H = 8, eight taps with lags up to 32, every context | | 392 cycles (16 contexts) | 600 cycles | `make test` (`qrarr_total_body::test_frame_all_contexts`) |
| array block end, the same configuration | | 2,108 cycles (16 contexts) | 2,200 cycles | `make test` (`qrarr_total_body::test_frame_all_contexts`) |
| filter output of the block (trace record C of a one-zone scan) against `scipy.signal.sosfilt`, worst over four designs | 0.494 LSB | 0.499 LSB | 4 LSB | `make test` (`test_filter_vs_sosfilt`) |
| reference plant, every block's estimate against `numpy.linalg.lstsq` on the augmented block system, worst relative norm | 2.1e-6 (noiseless), 5.6e-6 (noise variance 0.5) | same tests | 1e-3 | `make test` (`test_plant_noiseless`, `test_plant_noise`) |
| reference plant, noiseless, distance from theta at block 20, block lengths 5, 10, 15 | 5.4e-5, 2.6e-5, 4.2e-6 | same tests | 1% | `make test` (`test_plant_noiseless`) |
| random orders and block lengths against `lstsq`, worst relative norm | 3.3e-6 | same test | 1e-3 | `make test` (`test_random_orders`) |
| squared-norm growth of [R \| b] per row against the stated CORDIC bound, worst share of the bound | 0.20 | same tests | at most 1 | `make test` (`dv/top/test_model.py`) |
| formal proofs and cover checks | 19 of 19 tasks | | all | `make formal` in `.ci/run` on 1a6ed12 |
| mutants killed, proved equivalent or waived | 55 of 55 (43 killed, 10 proved, 2 waived), 26 rows in control logic and 29 in data, 712 s with 2 jobs beside the suites | | every row killed or proved equivalent, at most two waived with a reason, half in control logic | `make mutants` in `.ci/run` on 1a6ed12 |

The host-sample tests use 2^12 sample LSB per plant unit, so sigma0 = 1 is `SIGMA0` = 0x100000. The
model tests run in both variants and print the same figures to the precision shown, and the
figures above were read from the logs of the `.ci/run` on 1a6ed12. The prediction test
prints its figure, while
`pred_step::test_chained_steps_any_context_count` asserts the budget of 310 cycles and
`pred_step::test_run_length` the 261 cycles of the fixed schedule. The array update figure
counts from the parked item of the last zone of a frame. The six host load tests also pass at total-body stimulus seeds 201 to 205 and
clinical seeds 201 to 203 (`STIMULUS_SEED`), with every marker within 2,421 cycles and 13 low
cycles of `s_axis.tready` for 15 markers in the ready tests. The architecture
description gives the derivation (Frame limit).

Full-block synthesis before placement (`make -C syn synth-<variant>`): the clinical variant on
550a464, whose synthesized RTL is that of the current sources, beside a layout and the `.ci/run`,
and the total-body variant on f4bcbff, before the changes after release 1.0 (After release 1.0),
which it has not been run with since. The clinical worst path on 550a464 is the weight sum of
`fw_cond` (+152.1 ps), a unit that did not change. On 7f80393 (RTL of c686c22) the clinical worst
paths lay in the CORDIC pipelines of `fw_qr_ctx`, from the register-file read into the scale
multiplier (+212.2 ps, 423,381 cells), and on f4bcbff the worst slack was 104.0 ps, on a read of
the histogram register file of `fw_gate`, 424,885 cells. The cause of these moves in unchanged
units was not looked into.

| variant | commit | cells | register-file macros | area (um2) | WC setup WNS (ps) | BC hold WNS (ps) | hold endpoints below 0 |
| --- | --- | --- | --- | --- | --- | --- | --- |
| clinical | 550a464 | 423,495 | 31 | 67,185.4 | 152.1 | -1.9 | 144 |
| total-body | f4bcbff | 584,837 | 96 | 106,506.2 | 170.0 | -2.3 | 196 |

The hold violations before placement are flops that drive register-file macro pins directly. On
the laid-out pieces with macros (Layout), the flow's hold repair closes them (on `gate`,
`geom_table`, `pred` and `qr_taps` with a 30 ps margin). The netlists of f4bcbff pass the start
from X with a one-cycle reset and `test_event_and_tag_same_beat` (`make gls-clinical`, 3,779
cycles, 411 s of Icarus run time for the test, and `make gls-total_body`, 7,847 cycles, 1,043 s).
The clinical netlists of 7f80393 and 550a464 have not been run at gate level.

## Layout

`make pnr` takes each piece in the first table below through the OpenROAD flow on ASAP7, from
`syn/config.mk` and `syn/constraint.sdc`, with the unit in `DESIGN_NAME` and its parameters in
`VERILOG_TOP_PARAMS`. After the flow, `syn/pnr_sta.tcl` times the routed design with its extracted
parasitics and `scripts/pnr_report.py` checks it. A piece passes when every net is routed, the
detailed router reports no DRC violation, and neither the setup nor the hold slack is negative at
the slow corner (WC) or at the fast corner (BC), all at 450 MHz. The four worst slacks are written
to `pnr_summary.txt` in the reports folder of the run, with their start and end points, and their
paths to `pnr_setup_wc.rpt`, `pnr_hold_wc.rpt`, `pnr_setup_bc.rpt` and `pnr_hold_bc.rpt` beside it.
The script fails on a missing report, a missing line or a line it cannot parse. `make pnr-<piece>`
runs one piece, `PNR_BUILD` names the folder of the runs (default `build/pnr`), `PNR_CORES` the
threads of each run, and `RTL_DIR` another source tree. A piece with hard blocks lays them out
first, and `PNR_BLOCKS_READY=1` takes the blocks already in `PNR_BUILD` as they are (it fails
when one has no abstract), so that a piece can be laid out around blocks whose sources did not
change without the flow running them again for the newer files of a fresh checkout. A piece may set its own core utilization in
`syn/Makefile` (`ingress` uses 20%, because its 2,235 ports do not fit on the die edge at the
default 40%, the two CORDIC pipelines and `qr_taps4` 22%, because as hard blocks they route on M2
to M5 only, and at 40% the detailed router of `cordic_rot` did not finish its first iteration in
three hours even on M2 to M7, and `qr_ctx` 45% with a 12 um halo round its blocks, because at 60%
with the default halo its global route ended with 7,988 overflows at the block edges). A piece may
also set the margin that the flow's hold repair keeps.
`gate` keeps 30 ps, because its register-file write-data pins, driven straight from flops, missed
hold by 0.3 ps after routing with the default and by 3.0 ps with 10 ps, and `geom_table` keeps 30
ps, because a register-file write-address pin driven straight from a flop missed hold at BC by 1.9
ps with the default. `pred` and `qr_taps` keep 30 ps too, because a register-file read-address pin
driven straight from a flop missed hold at BC by 4.9 ps and 0.5 ps with the default, and so does
`qr_taps4`, whose history write-data pins missed hold at BC by 14.2 ps. `qr_ctx` keeps 50 ps,
because with the default it missed hold after routing by 23.0 ps at BC at the reset pin of a
CORDIC block, while a 30 ps margin met every hold check after the clock tree with 3,446 buffers.

The two corners read the libraries that `syn/config.mk` gives them. WC reads the platform's RVT
standard cells at SS (0.63 V, 100 C) and BC those at FF (0.77 V, 0 C), and a hard block is read at
each corner with the timing library that the flow wrote at that corner from the block's own layout.
The register-file macro (`fakeregfile_128x64`) has one timing library in the platform, at a typical
corner (`tt_1.0_25.0`), and both WC and BC read it. Its pins are therefore timed with the typical
setup, hold and clock-to-output figures in both corners, while the flops and the clock tree around
it follow the corner. Hold at these pins is often the closest check of a piece, so the summary also
gives the worst hold slack at the macro input pins at each corner, and the results below give it
beside the worst hold slack of the piece.

Both variants are past 40,000 cells, so the block is laid out unit by unit. A unit whose logic
differs between the variants is laid out in its total-body variant, except the `qr_ctx` and
`qrarr` pieces, which take the clinical context count of 4. A unit past about 40,000
cells is laid out as submodules or at a reduced size. A reduced size shrinks repetition only
(zones, lanes, contexts, identical pipeline stages) and keeps every datapath at its full width,
so every distinct path between two flops of the full design is laid out in some piece. The size
parameters are `ZONES` of `fw_codacc`, `fw_geom` and `fw_cond`, `LANES` and `NEWTON_STEPS` of
`fw_geom`, `CONTEXTS` of `fw_qr_ctx` and `CORDIC_ITERATIONS` of `fw_qr_ctx` and `fw_qrarr`. Each
defaults to the size of the block and stops elaboration outside its range, which the
architecture description gives (Reduced sizes). `make -C syn synth-unit` takes them in `PARAMS`
(for example `PARAMS="ZONES 4"`).

A unit alone is timed against the one 2,222 ps clock. A port whose neighbour registers its side
gets 200 ps for that flop and the wire. A port that the neighbour drives or reads through logic
of its own (a ready through a register slice, a FIFO head, a counter add, the register-file read
ahead of the CORDIC scale multiplier) gets the share of the period that this logic leaves, so a
path split between two units adds up to the period. Each share was measured on the neighbour's
synthesized netlist (`ports.rpt` of `make -C syn synth-unit`) or, where noted in the
constraints, read from its RTL. Where the neighbour has been routed and takes more there, the
share covers the routed figure too (`port` lines of `make -C syn retime-<piece>`). The
shares on the ports between `fw_qrarr` and `fw_pred`, `fw_csr`, `fw_qr_taps` and `fw_qr_sched`
come from the total-body netlists of `make -C syn synth-unit` (6a385ea), and the zone ready of
`fw_cond` still from the clinical netlist of the array. Where both ends of a port have logic, the two
budgets are set from the two figures. The frame group of `fw_csr`, for example, leaves its flops
after 138 ps and keeps the 200 ps default in `fw_geom`, so the output budget in `fw_csr` is
1,300 ps, enough for the 1,243 ps of the TOF width multiply that it sets in `fw_geom`. Where a path
leaves a unit and comes back into it through a neighbour (the frame of `fw_pred` through
`fw_gate` and its theta return through `fw_qrarr`), the output and input budgets of that unit are set together, so that the whole loop
adds up to the period. The block's own ports keep their full-block figures. The reset
is cut until placement, because its net is buffered only then, and is timed like any other
input from the clock tree step on. From that step on, every port delay counts from the clock at
one flop of the piece (`syn/after_place.tcl`), because the neighbours' flops sit on the same
clock tree, so the insertion delay cancels as it does in the full block.

A routed piece can be checked against changed budgets without a new layout. `make -C syn
retime-<piece>` reads the routed database and extracted parasitics of `make pnr-<piece>` from
`PNR_BUILD`, replaces its port delays with those of `syn/constraint.sdc` as `syn/after_place.tcl`
reads it (`syn/retime.tcl`), and writes the worst setup and hold slack at WC and at BC and the
worst WC setup path of every port to `retime.txt` in the reports folder of the run. It fails on
a missing slack line or a negative slack. A port with no timed path gets no line.

| piece | module and parameters | size laid out and why |
| --- | --- | --- |
| `cordic_vec` | `fw_qr_cordic`, VECTORING 1, META_W 17, SLOTS 2, RETIRE_LEAD 2, as cell `fw_qr_cordic_vec` | full size. The vectoring pipeline of `fw_qrarr`, laid out alone because the array with its three pipelines is past 100,000 cells, and the hard block of `qr_ctx`. META_W is the width of `meta_t` in `fw_qr_ctx` at 4 contexts (19 at 16). The meta word only rides along the pipeline, so its paths are the same at either width. |
| `cordic_rot` | `fw_qr_cordic`, VECTORING 0, META_W 17, SLOTS 2, RETIRE_LEAD 2, as cell `fw_qr_cordic_rot` | full size, and the hard block of the two rotation pipelines of `qr_ctx`. The two rotation pipelines are identical, so one is laid out. It differs from the vectoring pipeline in its direction path, which records the decisions of the vectoring pipeline and reaches every stage's add or subtract select from that record through a slot mux, and in its second gain compensation. |
| `qr_sched` | `fw_qr_sched`, CONTEXTS 16, PAIR_SLOTS 4, ORDER_MAX 8, RET_LATENCY 32 | full size, the scheduler of `fw_qrarr` |
| `qr_taps` | `fw_qr_taps`, CONTEXTS 16 | full size, the regressor history and operand fetch of `fw_qrarr` |
| `qr_ctx` | `fw_qr_ctx`, VARIANT 0, CONTEXTS 4, with `cordic_vec` and `cordic_rot` as hard blocks (one vectoring and two rotation instances) | 4 of 16 contexts at 45% utilization, because the blocks take most of its area. Its own logic at 16 contexts is 94,112 cells, and the contexts are repeated state around the same paths. Not laid out (Known issues) |
| `qrarr` | `fw_qrarr`, VARIANT 0, with `qr_ctx`, `qr_sched4` and `qr_taps4` as hard blocks | the own logic of the array at 4 contexts (about 12,900 cells at 16 contexts beside the three blocks). Not laid out, since it holds `qr_ctx` and `qr_taps4` as blocks |
| `qr_sched4`, `qr_taps4` | `fw_qr_sched` and `fw_qr_taps` at CONTEXTS 4 (the scheduler with PAIR_SLOTS 4, ORDER_MAX 8, RET_LATENCY 32), `qr_taps4` at 22% | the hard blocks of `qrarr` at its context count. The full-size units are the `qr_sched` and `qr_taps` pieces |
| `geom_table` | `fw_geom_table`, ENTRY_W 16, ENTRIES 1024, READS 4 | full size, the ring coordinate table of `fw_geom` with its eight register-file macros |
| `codacc` | `fw_codacc`, VARIANT 1, ZONES 4 | 4 of 16 zones (26,892 cells after synthesis against 86,721). Every zone sum has the same adder and the drain mux is the only path that grows with the zone count. The lanes from `fw_geom` and the bank credit to `fw_ingress` meet flops or a short path on the other side and keep 200 ps, and the request port to `fw_div` has the shares measured on that unit's netlist. |
| `div` | `fw_div`, VARIANT 1 | whole unit |
| `tag` | `fw_tag`, VARIANT 1 | whole unit |
| `csr` | `fw_csr`, VARIANT 1 | whole unit |
| `ingress` | `fw_ingress`, VARIANT 1 | whole unit |
| `trace` | `fw_trace`, VARIANT 1 | whole unit |
| `gate` | `fw_gate` | whole unit, which has no variant |
| `geom` | `fw_geom`, VARIANT 1, LANES 1, NEWTON_STEPS 1 | one lane of two and one Newton step of two in its reciprocal square root (43,277 cells after synthesis against 103,606). The lanes are identical, and so are the Newton steps. It holds the TOF shift of its lane, the ring and transaxial tables at two reads each, and the zone compares and select at 16 zones. It is laid out with its own budgets, set on 3e7afae. |
| `cond` | `fw_cond`, VARIANT 1 | whole unit at 55,342 cells after synthesis with automatic polarity (45,593 before it), past the 40,000 cells of a piece, because no allowed reduction makes it smaller. A reduced zone count moves its register files into flops and makes it larger (85,304 cells at 8 zones before the Booth products), and most of the unit is its own configuration copies, FIFOs and the polarity statistics, which no submodule piece would hold. It was laid out with its current budgets. |
| `pred` | `fw_pred`, VARIANT 1 | whole unit at 45,841 cells after synthesis, past the 40,000 cells of a piece. Every context goes through one product datapath, so a smaller context count would shrink only its register files, not its logic. Its worst WC setup path with the budgets of its layout starts at `i_theta_ready`, on the theta return loop through `fw_qrarr`. |

Every module of the total-body block is covered as follows. A module that a piece holds at a
reduced size keeps all of its distinct paths there.

| module | piece |
| --- | --- |
| `fw_ingress` | `ingress` |
| `fw_geom`, `fw_geom_shift`, `fw_geom_rsqrt`, `fw_geom_rsqrt_seed`, `fw_geom_mul` | `geom` |
| `fw_geom_table` | `geom_table` (ring table at four reads), and `geom` (both tables at two reads) |
| `fw_codacc` | `codacc` |
| `fw_div` | `div` |
| `fw_cond`, `fw_cond_zone`, `fw_cond_coef`, `fw_cond_biquad`, `fw_cond_weight`, `fw_cond_polarity` | `cond` |
| `fw_qr_cordic`, `fw_qr_scale`, `fw_qr_comp` | `cordic_vec`, `cordic_rot` |
| `fw_qr_sched` | `qr_sched` |
| `fw_qr_taps` | `qr_taps` |
| `fw_gate`, `fw_gate_hist` | `gate` |
| `fw_tag` | `tag` |
| `fw_trace`, `fw_trace_rec`, `fw_trace_axi` | `trace` |
| `fw_csr`, `fw_csr_axil`, `fw_csr_decode`, `fw_csr_counters`, `fw_csr_host` | `csr` |
| `fw_fifo`, `fw_reg_slice`, `fw_ram_1r1w`, `fw_ram_1r1w_macro` | the pieces of the units that use them |
| own logic of `fw_qr_ctx` (row buffer, operand plans and stages, bank addressing, write back, solve pairs) | `qr_ctx`, not laid out (Known issues) |
| own logic of `fw_qrarr` (feeder, configuration, theta hold, model window, pair FIFO) | `qrarr`, not laid out (Known issues) |
| `fw_pred`, `fw_pred_solve`, `fw_pred_rate`, `fw_pred_step`, `fw_booth_csa` | `pred` (`fw_booth_csa` also in `cond`) |
| own logic of `fw_ddg` (one register of the open frame's zone enables, the register slice of the zone samples, the model read mux) | none |

A hard block is the abstract view (LEF and a timing library per corner) that the flow writes from
the routed layout of its own piece, and `make pnr-<piece>` builds the blocks of a piece first.
A block routes only up to the layer of its power pins, so that nothing of it lies above them and
the piece holding it reaches them with stripes one layer up. `cordic_vec`, `cordic_rot` and
`qr_sched4` take the platform's grid for a block (pins on M5) and route up to M5. `qr_taps4`
holds a register file, which that grid leaves unconnected, so it takes the grid of
`syn/pdn_holder.tcl` up to M5. That script joins every macro from the layer above its own power
pins, read from its abstract, and stops on a pin layer that its grid cannot reach. `qr_ctx` takes
it up to M6, which are its pins as a block of `qrarr` and the layer that joins its CORDIC blocks,
and routes up to M6, and `qrarr` takes it up to M7. The
two CORDIC pipelines are one module with different parameters, so synthesis renames the top of
each block piece to its cell name and gives each instance in `fw_qr_ctx` the cell whose parameters
it has (`syn/hard_blocks.tcl`). The constraints time the ports of each block like those of any
other piece. The `qr_ctx` and `qrarr` pieces were set up this way after release 1.0 and have not
yet completed a layout (Known issues). Before the hard blocks, `fw_qr_ctx` had no piece because its own logic
cannot be laid out without its three pipelines, and with them it stays past twice the limit at the smallest size tried: 85,468 cells at 4 contexts with
pipelines of 2 iterations, against 158,036 at 24 iterations. Each iteration removed saves about
3,270 cells over the three pipelines, but the scale and compensation multipliers of the pipelines
and the context logic stay. With its pipelines as black boxes, its own logic at 16 contexts is
94,112 cells (the 18 macros and three black boxes among them), read from the synthesis report of
`make -C syn synth-unit UNIT=fw_qr_ctx VARIANT=1 PARAMS="CONTEXTS 16" SYNTH_BLACKBOXES=fw_qr_cordic`
on 5db173b, whose timing step fails because the black boxes have no cell view. A piece of it
therefore needs both the pipelines as hard blocks made from the `cordic_vec` and `cordic_rot`
layouts and a reduced context count. `fw_qrarr` contains `fw_qr_ctx`, so its own logic has no piece
either, although with `fw_qr_ctx`, `fw_qr_sched` and `fw_qr_taps` as black boxes it is only 12,881
cells (the three black boxes among them, no macro) in the same kind of run (`make -C syn synth-unit
UNIT=fw_qrarr VARIANT=1 SYNTH_BLACKBOXES="fw_qr_ctx fw_qr_sched fw_qr_taps"` on 5db173b), and could
be laid out with those three as hard blocks. The logic of `fw_ddg` itself is one small register, the register slice of
the zone samples and a multiplexer between the units.

Results of the runs that completed, from `make pnr-<piece> PNR_BUILD=<folder>` on the commit
named. Cells after layout leave out tap, filler and decap cells, and utilization is that of the
standard cells and macros in the core.

| piece | cells after synthesis | cells after layout | macros | core area (um2) | utilization | WC setup WNS (ps) | WC hold WNS (ps) | BC setup WNS (ps) | BC hold WNS (ps) | router DRC violations | unrouted nets | measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tag` | 1,413 | 1,536 | 0 | 527.9 | 43.0% | 506.5 | 59.1 | 625.6 | 39.3 | 0 | 0 | `make pnr-tag` on 6c64a6b, with the close count of the tagger |
| `geom_table` | 2,548 | 3,512 | 8 | 6,439.1 | 41.5% | 1,292.1 | 31.9 (138.7 at the macro pins) | 1,614.4 | 24.5 (24.7 at the macro pins) | 0 | 0 | `make pnr-geom_table` on 9c080a3 with the 30 ps hold margin of `syn/Makefile`. With the default margin on aeb2d2e it missed BC hold by 1.9 ps at a register-file write-address pin (3,218 cells after layout, WC setup 1,289.5 ps, WC hold 15.8 ps, 78.8 ps at the macro pins, BC setup 1,614.2 ps) |
| `qr_sched` | 6,302 | 6,443 | 0 | 1,831.4 | 41.6% | 248.3 | 87.5 | 451.8 | 43.2 | 0 | 0 | `make pnr-qr_sched` on 4314b2b, with the budgets of 6a385ea (no change to `fw_qr_sched` since 4027d11). Its layout on aeb2d2e with the budgets before 6a385ea gave WC setup 612.5 ps and BC setup 1,133.5 ps, and 209.6 ps and 436.2 ps when timed with the new budgets by `make -C syn retime-qr_sched` |
| `ingress` | 4,229 | 4,688 | 0 | 3,379.2 | 21.7% | 534.1 | 25.3 | 662.1 | 18.6 | 0 | 0 | `make pnr-ingress` on 6c64a6b, with the close flags of the beats to the tagger |
| `div` | 26,746 | 27,609 | 0 | 11,495.5 | 42.2% | 460.2 | 27.6 | 793.3 | 19.1 | 0 | 0 | `make pnr-div` on 8a87650 (no change to `fw_div` or its budgets since). The worst setup path at both corners is the reset into `o_cod_res_valid` |
| `cond` | 55,342 | 54,868 | 16 | 30,168.6 | 40.7% | 470.6 | 46.0 (115.6 at the macro pins) | 675.7 | 16.3 (23.3 at the macro pins) | 0 | 0 | `make pnr-cond` on e5a3beb with the layout scripts of aeb2d2e (no change to `fw_cond` or its constraints since), with automatic polarity. Before it, with the old two-check report on 5db173b: 45,593 and 45,013 cells, 14 macros, WC setup 646.7 ps, BC hold 8.3 ps |
| `csr` | 26,045 | 27,804 | 0 | 8,899.6 | 43.0% | 193.6 | 43.6 | 254.6 | 27.4 | 0 | 0 | `make pnr-csr` on 8a87650 (no change to `fw_csr` or its budgets since), with the automatic polarity registers and the host take budget of df5e9bd. The worst path of all four checks is `i_host_push_taken` into the host push valid |
| `qr_taps` | 5,317 | 5,880 | 8 | 7,293.3 | 41.1% | 226.1 | 45.4 (115.5 at the macro pins) | 354.8 | 26.2 (26.2 at the macro pins) | 0 | 0 | `make pnr-qr_taps` on 81a65ae, with the registered fetch pick, the port budgets of its own section of `syn/constraint.sdc` and the 30 ps hold margin of `syn/Makefile` (only a comment of `fw_qr_taps` changed since, and none of its budgets). The first attempt, on c64f103 with the default margin and the budgets of that commit, missed WC setup by 3.1 ps (`i_clear_ctx` to `fill_r`, 205.8 ps with the budgets of 8a87650) and BC hold by 0.5 ps at a read-address pin of a history register file |
| `pred` | 45,841 | 46,614 | 12 | 23,066.0 | 40.9% | 20.6 | 51.7 (103.3 at the macro pins) | 113.6 | 22.7 (22.7 at the macro pins) | 0 | 0 | `make pnr-pred` with the 30 ps hold margin of 8058e2a on the sources of 3a45c2a (no change to `fw_pred` or `fw_pred_solve` since), timed with the budgets of 8a87650 by `make -C syn retime-pred`. The worst WC setup path is the flop of `o_half_busy` to its port, whose budget moved to the flop side. With the budgets of its layout: WC setup 62.4 ps (`i_theta_ready`), BC setup 253.6 ps. The first attempt with the default margin missed BC hold by 4.9 ps at a read-address pin of an operand register file (45,913 cells after layout, WC setup 59.3 ps, WC hold 50.4 ps, BC setup 252.7 ps) |
| `codacc` | 26,892 | 24,473 | 0 | 8,392.6 | 39.2% | 680.0 | 11.2 | 1,249.4 | 11.7 | 0 | 0 | `make pnr-codacc` on 8a87650 (no change to `fw_codacc` or its budgets since 5db173b, whose layout gave the same WC setup and BC hold) |
| `trace` | 35,054 | 34,171 | 10 | 18,924.1 | 40.8% | 701.0 | 32.7 (90.5 at the macro pins) | 891.9 | 14.4 (14.4 at the macro pins) | 0 | 0 | `make pnr-trace` on 8a87650 (no change to `fw_trace` or its budgets since), with the polarity bits of the record |
| `cordic_vec` | 36,078 | 35,026 | 0 | 22,560.3 | 22.2% | 202.3 | 8.8 | 1,053.7 | 11.8 | 0 | 0 | `make pnr-cordic_vec` on aa5a9fb (RTL of 541897a), sending its direction decisions from its stage registers, as the hard block with the grid for a block and routing up to M5. Its detailed route took 17 minutes on 7 threads and 15.2 GB. The worst WC setup path is `i_value` into the scale multiplier. Its WC timing library gives at most 873 ps from the clock to a decision output at a 5.76 fF load. `make pnr-cordic_vec` on 4314b2b, as the block of its piece, gave the same figures |
| `cordic_rot` | 42,722 | 41,506 | 0 | 26,445.6 | 22.2% | 218.8 | 6.6 | 1,052.5 | 9.5 | 0 | 0 | `make pnr-cordic_rot` on 541897a, with the direction records in the rotation pipeline, as the hard block with the grid for a block and routing up to M5. Its detailed route took 23 minutes on 6 threads and 17.4 GB. The worst WC setup path is `i_value` into the scale multiplier. `make pnr-cordic_rot` on 4314b2b, as the block of its piece, gave the same figures |
| `qr_sched4` | 1,878 | 1,967 | 0 | 748.1 | 31.9% | 260.3 | 79.3 | 457.6 | 43.9 | 0 | 0 | `make pnr-qr_sched4` on e37f7f4 (no change to `fw_qr_sched` since 4027d11, nor to its budgets since 8a87650), as the hard block with the grid for a block and routing up to M5. `make pnr-qr_sched4` on 4314b2b, as the block of its piece, gave the same figures |
| `qr_taps4` | 35,472 | 33,556 | 1 | 23,893.4 | 22.3% | 281.1 | 20.9 (20.9 at the macro pins) | 353.9 | 5.7 (5.7 at the macro pins) | 0 | 0 | `make pnr-qr_taps4` on f54671c (no change to `fw_qr_taps` or its budgets since), as the hard block with the grid of `syn/pdn_holder.tcl` up to M5, routing up to M5 and the 30 ps hold margin of `syn/Makefile`. Its detailed route took 41 minutes on 6 threads and 13.5 GB. The attempt before, with the default margin on the sources of e215f53, missed hold by 0.6 ps at WC and 14.2 ps at BC at the write-data pins of its history register file (33,446 cells after layout, WC setup 279.2 ps, BC setup 360.0 ps). `make pnr-qr_taps4` on 4314b2b, as the block of its piece, gave the same figures |
| `geom` | 43,277 | 43,355 | 12 | 23,893.4 | 40.9% | 481.7 | 14.5 (122.4 at the macro pins) | 1,258.2 | 14.4 (18.8 at the macro pins) | 0 | 0 | `make pnr-geom` on 8a87650 (no change to `fw_geom` or its budgets since), with its budgets as set on 3e7afae |
| `gate` | 34,289 | 33,889 | 10 | 18,334.5 | 40.7% | 453.6 | 58.2 (151.5 at the macro pins) | 944.4 | 32.4 (43.9 at the macro pins) | 0 | 0 | `make pnr-gate` on e5a3beb (no change to `fw_gate` since), with the lock flag of automatic polarity and the 30 ps hold margin of `syn/Makefile` |

Cells and register-file macros of each unit after synthesis, each unit synthesized alone from
the same config and constraints, on the commit named. The clinical build of `fw_gate` is the
total-body build, because the unit has no variant. A unit synthesized alone keeps logic that
only constants or unread outputs at its ports would remove.

| unit | clinical cells | total-body cells | macros (clinical, total-body) | measured by |
| --- | --- | --- | --- | --- |
| `fw_ingress` | 2,397 | 4,206 | 0, 0 | `make -C syn synth-unit UNIT=fw_ingress VARIANT=0/1` on cb6244b |
| `fw_geom` | 32,287 | 103,606 | 0, 24 | `make -C syn synth-unit UNIT=fw_geom VARIANT=0/1` on ded51b7 (since then the unit gained the `ZONES`, `LANES` and `NEWTON_STEPS` parameters, at their defaults, and their bound checks) |
| `fw_codacc` | 14,899 | 86,721 | 0, 0 | `make -C syn synth-unit UNIT=fw_codacc VARIANT=0/1` on 768d708 (since then the unit gained the `ZONES` parameter, at its default, and its bound check) |
| `fw_div` | 28,021 | 26,746 | 0, 0 | `make -C syn synth-unit UNIT=fw_div VARIANT=0/1` on ded51b7 |
| `fw_cond` | 55,788 | 55,342 | 6, 16 | `make -C syn synth-unit UNIT=fw_cond VARIANT=0` on 9e89e08 and `VARIANT=1` on a4b3541, with automatic polarity. Before it, 55,824 and 45,593 (14 macros) on d1345a6 by the same target. The clinical build holds none of the polarity logic |
| `fw_qrarr` | 191,902 | 216,084 | 5, 26 | `make -C syn synth-unit UNIT=fw_qrarr VARIANT=0/1`, clinical on 541897a (WC setup WNS +226.9 ps), total-body on e215f53, before the last changes of `fw_qrarr` and `fw_qr_cordic` (+216.7 ps) |
| `fw_pred` | 38,517 | 45,841 | 8, 12 | `make -C syn synth-unit UNIT=fw_pred VARIANT=0` on 5db173b (before the frame-sample input register), and `make -C syn synth-unit UNIT=fw_pred VARIANT=1` on 6a385ea, the same count as the synthesis step of `make pnr-pred` on 3a45c2a |
| `fw_gate` | 33,341 | 33,341 | 10, 10 | `make -C syn synth-unit UNIT=fw_gate` on ded51b7 |
| `fw_tag` | 759 | 1,446 | 0, 0 | `make -C syn synth-unit UNIT=fw_tag VARIANT=0/1` on ded51b7 |
| `fw_trace` | 28,007 | 35,054 | 2, 10 | `make -C syn synth-unit UNIT=fw_trace VARIANT=0` on cb6244b, and the synthesis step of `make pnr-trace` on 8a87650 for the total-body variant, with the polarity bits of the record (32,131 on cb6244b) |
| `fw_csr` | 24,794 | 26,045 | 0, 0 | `make -C syn synth-unit UNIT=fw_csr VARIANT=0` on ded51b7, and `VARIANT=1` on 6a385ea with the automatic polarity registers |

Reduced sizes and submodules in the total-body variant, from `make -C syn synth-unit` with `PARAMS`:
`fw_codacc` at 4 zones 26,892 cells, `fw_geom` at one lane 52,334 cells (12 macros), `fw_geom_shift`
(one lane's TOF shift) 43,315, `fw_geom_table` 2,570 (8 macros), `fw_qr_ctx` at 4 contexts 158,036
(4 macros, its three CORDIC pipelines included), and `fw_cond` at 8 zones 85,304 before the Booth
products, larger than at 16 zones because its RAMs then fall under the macro threshold. On the
current sources, `fw_geom` at one lane and one Newton step has 43,277 cells (12 macros, WC setup WNS
737.8 ps, BC hold WNS -16.6 ps at 50 endpoints, all at register-file macro pins) from `make -C syn
synth-unit UNIT=fw_geom VARIANT=1 PARAMS="LANES 1 NEWTON_STEPS 1"` on 5db173b, and `fw_qr_ctx` at 4
contexts with pipelines of 2 iterations has 85,468 cells (4 macros, WC setup WNS 481.5 ps, BC hold
WNS -2.2 ps at 8 endpoints, all at register-file macro pins) from `make -C syn synth-unit
UNIT=fw_qr_ctx VARIANT=1 PARAMS="CONTEXTS 4 CORDIC_ITERATIONS 2"` on 5db173b.
The architecture description gives the reasons for the units that are large for their work (Area).

## Release 1.0

Release 1.0 is the block as described under Features, built from one source for both variants.
Every feature of the specification is in the RTL, wired into `fw_ddg` and checked at the top level
by the test files below, against the reference model. No known fault corrupts or loses data or
hangs the block. What is missed or not yet done is in the known issues below, each with its reason.

| feature | top-level tests |
| --- | --- |
| words passed in order, gate field of well-formed events written, partial-keep lanes dropped and counted, reserved words and out-of-range events forwarded and counted | `dv/top/test_stream.py` |
| time-tag extension to 48 bits, gaps counted, frames of 1 to 65,535 tags, an event and a closing tag or two closing tags in one beat | `dv/top/test_stream.py`, `dv/top/test_regs.py`, `dv/top/test_trace.py` |
| axial center of distribution from the ring table, transaxial centers and the TOF shift in the total-body variant | `dv/top/test_frame.py`, `dv/top/test_geometry.py` |
| per-zone 48-bit sums in two frame banks, prompts added and delayed events subtracted, minimum count | `dv/top/test_frame.py`, `dv/top/test_trace.py` |
| conditioning: baseline, up to four biquads chosen by the rate bin, padding delay, polarity, weighted combination | `dv/top/test_frame.py`, `dv/top/test_gating.py` |
| QR-RLS model per zone, order 1 to 8, blocks of 4 to 1,024, forgetting, covariance resetting, regressor taps, pivot floor, host samples and read-back | `dv/top/test_model.py`, `dv/top/test_model_blocks.py` (blocks of 1,024 in `dv/unit/qrarr`) |
| prediction up to 8 frames ahead, residual rejection, breathing rate | `dv/top/test_gating.py` |
| fixed, equal-count and quiescent gating, histogram over a learning window of up to 1,024 frames, hysteresis, reject gate, inline gate | `dv/top/test_gating.py`, `dv/top/test_frame.py` (windows of 1,024 in `dv/unit/gate`) |
| one gate marker per frame, input ready and the input hold | `dv/top/test_stream.py`, `dv/top/test_gating.py`, `dv/top/test_trace.py` |
| motion trace records in a host ring buffer, overflow drops, error rewind | `dv/top/test_trace.py` |
| registers, shadow and active configuration, commits, counters, interrupt, reconfiguration during a scan, reset | `dv/top/test_regs.py`, `dv/top/test_counters.py`, `dv/top/test_reconfig.py` |

Sign-off runs. `.ci/run` runs the first six, `make synth`, `make pnr` and `make gls` run outside it.

| check | result | commit | run |
| --- | --- | --- | --- |
| lint | pass, Verilator `-Wall` and slang on both variants | 17c2585 | `make lint` |
| elab | pass on both variants, and 30 of 30 out-of-range size parameters refused | 17c2585 | `make elab` |
| test | 469 of 472 passed, 3 known failures, none failed | 17c2585 | `make test` |
| coverage | 99.1% of lines, 99.5% of branches, 407 of 407 cover point bins | 17c2585 | `make coverage` |
| formal | 19 of 19 proof and cover tasks | 17c2585 | `make formal` |
| mutants | 40 of 40 rows (30 killed, 8 proved equivalent, 2 waived) | 17c2585 | `make mutants` |
| synth | both variants, no negative WC setup slack, BC hold short by at most 2.3 ps at register-file pins before placement | f4bcbff | `make synth` |
| pnr | 15 of 15 pieces passed the two-check rule of release 1.0 (every net routed, no DRC violation, no negative WC setup or BC hold slack, with the budgets of then), whose WC hold and BC setup slacks were not read. Since then every one of them has been laid out again and passes the four checks of Layout, and `pred`, `qr_sched` and `qr_sched4` also with the budgets of 6a385ea. `qr_taps4` passes them as a block. `qr_ctx` and `qrarr` have not completed a layout, so the own logic of `fw_qr_ctx` and `fw_qrarr` has no piece, and `make pnr` stops at `qr_ctx` (Known issues) | per piece, under Layout | `make pnr-<piece>` |
| gls | both variants pass the start from X and `test_event_and_tag_same_beat` | f4bcbff | `make gls` |

The first six are the `.ci/run` on 17c2585, on an 8-core machine loaded by one layout, in 40 minutes.
The commits after 17c2585 change the layout constraints and scripts, the documents and one log
line of `test_model_blocks.py` (the suites `top_model_clinical` and `top_model_total_body` were run
again on it and pass). The commits from f4bcbff to d1345a6 change no RTL.

## After release 1.0

The changes below came after release 1.0. They are checked by the runs of the Measured results
table, in the `.ci/run` on 1a6ed12 and the suites named there. The commits after it change
documents only. Release 1.1 is not yet marked,
because the units that these changes touched have not all been laid out again and the full block
has been neither synthesized in its total-body variant nor run at gate level since (Known issues).

| change | what it is | tests |
| --- | --- | --- |
| drain rule of the input hold | after a beat that closes two frames, `s_axis.tready` stays low until no frame is in process, so every marker of one-tag frames now leaves within 4,096 cycles (Fireweed-DDG interface, Input hold) | `dv/top/test_drain.py`, `dv/top/test_trace.py`, `dv/unit/ingress` |
| automatic polarity | total-body variant, as under Features (Fireweed-DDG interface, Automatic polarity) | `dv/top/test_polarity.py`, `dv/top/test_polarity_auto.py`, `dv/unit/cond/test_cond_polarity.py`, `dv/regmap` |
| layout | every routed piece laid out again with the four checks, some with a 30 ps hold margin, the `qr_ctx` and `qrarr` pieces defined but not laid out, and `PNR_BLOCKS_READY` to take hard blocks as they are (Layout) | `make pnr-<piece>`, `make -C syn retime-<piece>` |
| marker after its closing beat | ingress flags every lane whose tag closes a frame, and the tagger sends a marker only once as many closes as markers have passed it, so a marker never leaves ahead of the beat of its closing tag when `m_axis` is stalled (Fireweed-DDG interface, Tagger) | `dv/top/test_stream.py` (`test_marker_after_stalled_close`, `test_marker_after_held_close_cases`), `dv/unit/ingress`, the `fw_tag` proofs of `make formal` |
| overlap of block ends across frames | zone samples of a busy context are parked, two per context in four frame slots, each context records its theta version for a frame when it is done with that frame, and `fw_pred` takes the next frame sample into an input register. The solves of contexts that end their blocks in different frames then overlap in the array, so every marker leaves within 4,096 cycles with block ends in any frames. The next operand fetch is picked a cycle ahead (oldest open frame slot, then the lowest marked context in it) and checked again at its start. The prediction arithmetic is unchanged (architecture description, Frame limit and Frame slots). Timing of the array under Known issues | `dv/top/test_drain.py` (`test_latency_staggered_block_ends`, `test_latency_staggered_block_ends_directed`), `dv/unit/qrarr` (`test_staggered_block_ends`, `test_full_take_at_fetch_start`) |
| leaving host-sample mode | a context whose `HOST_SAMPLE` bit a model commit clears drops the frame-path items that reached it before its next host sample and runs those after it on the frame path once it has taken the group, and a context that is no longer host-sample gives no fresh flag for a frame of which it has no record (Fireweed-DDG interface, Samples and Model group) | `dv/unit/qrarr` (`test_host_sample_off_old_frame`, `test_host_sample_off_item_before_push`, `test_fresh_flag_full_reset`) |
| hand-over under host load | the model frame of the oldest frame slot waits only for the host-sample rows and solves of host samples that count for it, which were all taken before its last zone item, so a host that keeps host-sample contexts in block ends does not hold markers back. A context whose full reset or full theta take falls in the cycle of the offer, or after its latest host sample that counts for the frame, is handed over with a fresh flag of 0 (Fireweed-DDG interface, Input hold, Samples and Prediction, architecture description, Frame limit and Frame slots) | `dv/top/test_host_load.py`, `dv/top/test_host_ready.py`, `dv/unit/qrarr` (`test_host_block_end_later_slot`, `test_host_block_end_head_slot`, `test_host_row_ends_at_handover`, `test_host_block_ends_every_context`, `test_host_load_handover_latency`, `test_full_take_in_offer_cycle`, `test_idle_full_take_in_offer_cycle`, `test_full_take_before_handover`, `test_full_reset_before_offer_then_push`, `test_discarded_push_after_full_take`, `test_host_sample_of_abort`, and the fresh flags of host-sample contexts at every hand-over) |
| direction records | each rotation pipeline keeps its own copy of the direction records, written from the decisions that the vectoring pipeline sends straight from its stage registers, so the decisions cross the boundary of the CORDIC hard blocks from flop to flop. Every record is written in the same cycle as before (architecture description, Pipelines) | the `qrarr` and `top_model` suites, and a one-off equivalence run of `fw_qr_ctx` at a small size before and after the change (design review CR-52) |
| clinical u | the clinical variant takes `HOST_U` as u whatever `EXT_SOURCE` holds. A change of `EXT_SOURCE` still resets the context in both variants | `dv/top/test_model.py` (`test_host_input_ext_source`), `dv/unit/qrarr` (`test_ext_source_every_context`) |
| operand fetch of every step | every sample fetches the operands of all eight prediction steps, so a `GATE_CTRL.DELAY` raised by a frame commit after the sample was taken still finds them. `fw_pred` drops the steps past the frame's horizon | `dv/top/test_model.py` (`test_host_sample_before_delay_commit`), `dv/unit/qrarr` (`test_fetch_every_step`) |
| specification | points that the interface specification left open or said twice: `TOF_CTRL` in the clinical variant, counter and status timing, lag-0 taps in the update, a model commit in the cycle of a close, an address in the cycle of an error response, the first cycle after reset, the reset of the interconnect behind `m_axi`, the clinical model window, frame-path counters under backpressure. The design did not change | none (documents) |
| layout checks at both corners | `make pnr` reads and checks setup and hold at the slow and the fast corner, and the register-file macros are timed with their typical-corner library in both (Layout) | `make pnr-<piece>` |
| CI | the proofs and the mutant run beside the suites, compiler cache and `-O2` models (Using it). The whole `.ci/run` on 1a6ed12 took 1,178 s with an empty HOME on this 8-core machine with nothing else running (`make test` 1,137 s) | `.ci/run` |

## Known issues

Each line gives the issue and its reason. Failing tests stay in their suites and are listed with
their failing case in `dv/known_failures.txt`, so `make test` reports them as known.

- Automatic polarity adds 9,749 cells to the total-body `fw_cond` (45,593 on d1345a6 to 55,342 on
  a4b3541, `make -C syn synth-unit UNIT=fw_cond VARIANT=1`) against the 8,000 allowed, after two
  attempts (12,683 cells added, then 9,523 with the rho^2 edge built serially, the means on the
  shared adder and narrower multiplexers). The review fixes added 226 more. The shared 24 x 24
  multiplier, the rho^2 edge, the common shift and the adders take most of it, and every shared
  unit is busy in every cycle of its five-cycle issue grid.
- Automatic polarity adds 8 cycles to the conditioning of a frame at 16 zones with four biquad
  sections, but 26, 44, 63 and 64 cycles with three, two, one and no sections, against 20, because
  the unit takes a zone every five cycles and the shorter filter no longer hides it. The frame is
  then still conditioned within 102 cycles, less than with four sections. The test
  `cond_polarity::test_polarity_latency_every_rate` fails and is listed in `dv/known_failures.txt`.
  Taking a zone every two cycles would need two more sets of Booth rows, which the cell count
  above does not allow.
- Of the units changed after release 1.0, `fw_cond`, `fw_gate`, `fw_tag`, `fw_ingress`,
  `fw_qr_taps`, `fw_qr_cordic`, `fw_csr`, `fw_trace` and `fw_pred` with `fw_pred_solve` have been
  laid out again and pass the four checks of Layout. `fw_qr_ctx` and `fw_qrarr` have no layout of
  their current sources, and the full block has been synthesized since only in its clinical
  variant, on 550a464, before the last changes of `fw_qrarr` and `fw_qr_cordic`, and not run at
  gate level (Measured results, sign-off table). A change of `POL_CTRL.AUTO` resets the model
  contexts of the zone like a change of `POLARITY`, although the model fits the zone signal before
  polarity.
- `fw_pred` is 45,841 cells in the total-body variant (the synthesis step of `make pnr-pred` on
  3a45c2a, 43,455 on f4bcbff before the frame-sample input register of the overlap of block ends)
  against its budget of 40,000 (38,517 clinical), after two attempts (four multiply-accumulate lanes, 62,589
  cells, then the four taps of one step on one shared Booth tree). `fw_pred_step` alone is 23,931
  cells with about 1,500 flops, so most of it is the tree of four exact 32 x 25 products.
- `fw_cond` is 45,593 cells in the total-body variant against its budget of 40,000 (55,824 in
  the clinical variant, which the budget does not name and which is larger because its two RAMs
  fall under the macro threshold at 4 zones and stay in flops), after two
  attempts (state in register files, 55,259 cells, then the biquad and weight products as Booth
  rows in carry-save trees, now in the shared `fw_booth_csa`). The rest is mostly the unit's
  per-zone configuration copies and its two 8-entry FIFOs in flops, which were not trimmed.
- The overlap of block ends across frames (architecture description, Frame slots) rests on
  arguments that no proof covers. Four theta versions per context in `fw_pred_solve` suffice
  because a frame-path context ends at most one block in three consecutive frames (`BLOCK_LEN` is
  at least 4), and an assertion checks every version write, but an abort's snapshot together with
  several idle model commits taken while the oldest frame's theta is held was not worked through.
  The frames behind a frame share the array with it and slow its block end by about 200 cycles.
  While an offered frame holds back the full theta take of a host-sample context, the theta return
  of every other context waits as well (one theta register), which no test measures.
  `test_host_sample_off_old_frame` reaches its case (CR-44) only in the total-body variant.
- A context that leaves host-sample mode at a model commit drops its parked frame-path items that
  arrived before the host sample taken after the commit, and runs those that arrived after it on
  the frame path once it has taken the group (design review CR-46 to CR-48). The unit tests
  `test_host_sample_off_old_frame` and `test_host_sample_off_item_before_push` drive both orders,
  but no test parks an item in the cycle of that host sample, and none takes a host sample that
  does not end the block while such items wait. The unit bench does not check the fresh bit of
  such a context in the frame in which it leaves host-sample mode, because its model takes the
  flags when the frame's last item arrives, before the block-ending sample. A host sample taken in
  the cycle of a commit counts as before the commit in the RTL and after it in the unit bench
  model; whether a test can reach that cycle was not checked.
- The array's own logic meets 450 MHz only in unit synthesis, before placement: `make -C syn
  synth-unit UNIT=fw_qrarr VARIANT=0` on 541897a gives 191,902 cells (5 macros), WC setup WNS
  +226.9 ps (a flop to `o_pair`) and BC hold WNS -1.3 ps at 48 register-file pins, which the hold
  repair of a layout would have to close. The total-body unit on e215f53, before the last changes
  of `fw_qrarr` and `fw_qr_cordic`, gave 216,084 cells (26 macros), +216.7 ps and -1.5 ps at 4
  pins. The budgets of its ports to `fw_pred`, `fw_csr`, `fw_qr_taps` and `fw_qr_sched` were split
  from the netlists of the units on both sides (`syn/constraint.sdc`). Without a layout of `qrarr`
  (below), the placed and routed slack of these paths is not known. The fetch start waits in
  every cycle in which a full theta take of the picked context may be taken, also while a pinned
  frame holds that take back, and no test measures what that costs.
- The unit bench of the QR array models the fresh flag that a host-sample context gives at the
  hand-over (architecture description, Frame slots) and checks it at every hand-over, except for a
  context whose `HOST_SAMPLE` bit changes between the first item of the frame and the take of
  that commit, for aborts and for contexts that have left host-sample mode, which only the tests
  that name them check.
- `test_latency_host_one_sample` (at 3,971 cycles or less at the eight seeds tried), every
  clinical host load test and `qrarr_clinical::test_host_block_ends_every_context` also pass with
  a hand-over that waits for every host-sample solve in flight (RTL of 7fce338), because one
  sample per visit or two host-sample contexts do not keep the array busy enough. The other
  total-body host load tests fail with it.
- The proofs of `fw_tag` assume that the tagger never owes more than 1 + LANES closes, which the
  frame limit of `fw_ingress` gives and which simulation checks (`owed_bounded` of `fw_tag`,
  `frames_bounded` of `fw_ingress`) but no proof of the two units together.
- The row buffer of the QR contexts stays in flops (5,760 bits in the total-body variant), because
  all three pipelines read it in the same cycle and it has four write sources. The architecture
  description gives the reasons (Storage).
- `make pnr` does not pass. It stops at `qr_ctx`, the first piece it takes. With the default hold
  repair, on 4314b2b, that piece missed hold after routing by 23.0 ps at BC (`i_rst_n` to the
  reset pin of a CORDIC block) and by 2.7 ps at WC (a plan register to `i_slot` of a CORDIC
  block), with WC setup 60.8 ps, BC setup 535.8 ps, 47,276 cells and 7 macros after layout at
  45.4% utilization, no DRC violation and no unrouted net. It now keeps a 50 ps hold margin
  (Layout). Its layout with that margin (`make pnr-qr_ctx` on 72415da) met every hold check within
  the margin after the clock tree with 4,262 hold buffers, but its detailed router still had 9,050
  violations at 60% of its first iteration after 20 minutes, in 22.4 GB of the machine's 24 GB,
  and had not finished when these results were written, so whether the margin closes hold after
  routing is not known. `qrarr` needs `qr_ctx` as a hard block and has not been started. The own
  logic of `fw_qr_ctx` and `fw_qrarr`, with the hand-over under host load and the direction
  records, therefore has no layout and is timed only in synthesis. `pred` meets its current
  budgets only as retimed on its layout of 3a45c2a (`make -C syn retime-pred`), and no new layout
  with them was run. Every other piece was last laid out on the commit given under Layout, and its
  sources, budgets and flow settings have not changed since (read with `git diff`). Of these,
  `cordic_vec`, `cordic_rot`, `qr_sched4` and `qr_taps4` were laid out again on 4314b2b and gave
  the same figures, and the rest were not run again.
  In the clinical variant of the `qrarr` piece, the external-source path of u is not built (only
  the total-body variant has it), so that path would need a total-body piece of its own.
  The hold of `gate`, `geom_table`, `pred`, `qr_taps` and `qr_taps4` at register-file pins driven
  straight from flops closed only with a 30 ps margin in the flow's hold repair. The detailed
  router of the flow needs about 10 GB for 25,000 cells and 13.5 to 17.4 GB for 33,000 to 46,000
  cells (`qr_taps4` 13.5 GB, `geom` 16.4 GB, `pred` 17.0 GB, `cordic_rot` 17.4 GB), and `qr_ctx`
  used 22.4 GB within its first iteration, so on this 24 GB machine one large piece routes at a
  time.
- The scheduler bound is proved by k-induction at two contexts (order 1 and 2, depth 6) and three
  contexts (order 1 to 3, depth 8), with the unit's four pair slots, a consumer that takes the head
  pair within 40 cycles, and model window reads and commits at any cycle. The CORDIC pipelines are
  replaced by a 2-cycle return delay. At 16 contexts W is 2,912 cycles, below the marker deadline,
  but T_theta (13,235) and the whole bound B (45,111) are not, because one theta register serves
  every context's block reset in turn. The marker deadline rests on the latency tests, not on B.
  The cover properties of `fw_qr_sched` (`wait_two_deep`, `wait_head_wraps`,
  `grant_head_with_push`) are collected only by the formal task `cover_queue`, which reaches them
  at two contexts of order 1 and 2 with one pair slot, the last at step 31. It was not run with
  the unit's four slots, where a place can first wait only at the fifth place. Simulation does
  not count them, because the builds count line coverage only. At the unit's own sizes
  `test_pair_stall_waits` (total-body variant) checks the same three conditions on taps of the
  scheduler. In the clinical variant places queue only with the slowest pair consumer
  (`qrarr_clinical::test_pair_slow_consumer`, two places deep).
- `test_pair_stall_waits` does not check the array's 2,200-cycle block end: with the pair consumer
  stalled for up to 39 cycles at a time, contexts 12 to 15 took 2,219 to 2,261 cycles.
- Mutant table: rows 13 and 34 are waived with the reasoning in the table and have no proof. The
  eqy proof of row 32 leaves some partitions to the SAT strategy, which passed a changed register
  of `fw_gate_hist` when the proof of row 28 was checked. Verilator masks the index of a write
  past the end of an array instead of dropping the write, so on row 35 (a loop bound one past the
  end of the operand array of `fw_pred_step`) it overwrites operand 0 and the row's test fails.
  The fault does not change the design, which `dv/mutants/m35.ys` proves, so the row counts as
  proved. `scripts/mutants.py` runs the proofs of a row whether its test passes or fails.
- A host-sample context takes its samples at the host's pace and predicts yhat_z = 0 in every frame
  of which it has taken no host sample (Fireweed-DDG interface, Samples and Prediction), so a host
  that pushes more slowly than the frames close gets a prediction of 0 for its zone in the frames
  between its samples, and with `PRED_EN` the inline gate of those frames follows it. With a
  nonzero `RESID_LIMIT` the frame after such a frame is then likely flagged irregular. No register
  shows when a frame's marker has left, so a host cannot place its push outside the window in which
  it may count for either of two frames (design review CR-29 and CR-30). A `COMMIT.FRAME` written
  while the block is disabled sends its abort down the frame path like a disable, and no test
  pushes a host sample ahead of it (CR-28).
- The requirement that input ready stays high except for one beat per frame boundary is met for
  frames of at least 4,096 cycles. Shorter frames hold the input behind their closing beats, so
  that a marker has at most one frame ahead of it, and after a beat that closes two frames the
  input waits until no frame is in process (Fireweed-DDG interface, Input hold). Nothing is lost,
  and `CNT_STALL` counts the cycles.
- The ring and transaxial coordinate tables are written only while the block is disabled, and a
  write while enabled is refused with SLVERR. The requirement that tables change mid-stream is met
  by the filter coefficient table, whose shadow bank the next frame commit makes active. The coordinate
  memory holds one table of axial positions by ring and one of transaxial positions by crystal
  within a ring, shared by every ring, so a scanner whose rings are not alike cannot be described.
- Design review entries without a test of their own: CR-14 (a full reset at a block end under an
  operand fetch, checked by reading), CR-25 (a theta load in the cycle of the first solve result, checked by
  an assertion in every prediction and top-level test, although no test drives it), CR-26 (the
  clinical step datapath, run only by the top-level clinical tests) and CR-30 (the host-sample item
  above).
- The ring model of the trace tests judges every record drop, but `test_trace_records` never
  brings the ring near full, so the full boundary is run only by `test_trace_overflow` and
  `test_trace_error_rewind`. The geometry tests do not pass errors of the ring model on to the
  testbench, and a clear of `CTRL.TRACE_ENABLE` while records wait is not modelled.
- `test_marker_delay_stamp` asserts that the stamp at the filter's phase delay (3 frames) agrees
  with the phantom's true gate better than the stamp at 0. A replay of its scans through the model
  alone, at stamps of 0 to 7 frames (not part of the testbench), gave the best agreement at 4
  frames (the group delay), and a delay applied twice would still pass in the clinical variant.
- A host read of theta through the model window answers in 2 or more cycles (1 before the theta
  versions).
- The "at the limit" minimums of the input hold tests assume that a frame's marker cannot leave
  within the few beats of the next frame. The specification gives no lower bound on processing
  time.
- SR-3 (histogram sums above 2^32) is tested only at the ports of `fw_gate`, because windows of that
  weight cannot be reached in a top-level simulation.
- The host memory model of the trace tests uses the `SparseMemory` store of cocotbext-axi with its
  own AXI4 write slave, because the package's `AxiSlave` needs ID signals that `m_axi` does not have
  and can only answer SLVERR.
- The port budgets of `syn/constraint.sdc` come from unit netlists before placement, with a rounding
  margin for the wire, and from the routed layout of the neighbour where that takes more. A path
  split between two units is timed only as two halves, one in each unit's layout, and no layout
  times the whole of it. The budgets last changed from 8277a2e to 6a385ea: the busy halves, theta return, pair
  and host take ports of `fw_qrarr` were split anew from the total-body netlists of `fw_pred` and
  `fw_csr` and of the array, `fw_qr_taps` got a section of its own, and the `fw_qr_sched` budgets
  followed. Of the routed pieces whose budgets changed then, `pred`, `qr_sched` and `qr_sched4`
  were timed again on their routed databases (`make -C syn retime-<piece>`) and pass the four
  checks, and `qr_taps` and `csr` were laid out again (Layout). The budgets of every other piece are
  those of its layout. The `fw_qr_taps` budgets are the arrival times in the flattened array netlist
  less the unit's own share, since that netlist keeps no net at the unit's boundary, so they are
  estimates. One split does not add up: `fw_div` keeps 1,572 ps for `o_solve_ready` (an output
  budget of 650 ps), while `fw_pred` takes the same signal at 500 ps (467 ps in the netlist of
  `fw_div`), so the layout of `div` checks a looser bound than the one `pred` relies on. The routed
  `div` reaches `o_solve_ready` after about 446 ps (slack 1,126.3 ps against its 650 ps output
  budget, `port` line of `make -C syn retime-div` on the layout of 8a87650), within the 500 ps.
- Some RTL is written more than once where one package function or module could serve: the
  saturation to `SAMPLE_W` (`sat_diff` and `sat_output` of `fw_cond_zone`, `sat_sample` of
  `fw_pred_step`, `sat_combined` of `fw_pkg`), the bit counts of `fw_gate`, `fw_pred_rate` and
  `fw_ingress`, the sum stage of the axial and transaxial branches of `fw_geom`, the masked shadow
  bank write of `fw_csr` for its three banks, the constant multiply with rounding and saturation
  of `fw_qr_comp` and `fw_qr_scale`, and the valid-held-until-ready assertion of each interface.
  They were left as they are because the layouts and the gate-level runs were made on these
  sources. Some testbench and script code repeats too, for example the scan setup at the start of several
  top-level tests, the opening steps of the conditioning tests and the summary lines of
  `syn/pnr_sta.tcl` and `syn/retime.tcl`.
- Coverage counts lines and branches only. Toggle and expression coverage are not measured.
- The stream, trace, gating, counter and reconfiguration tests derive their stimulus from `SEED`,
  and `make test` runs the first four suites at seeds 2 and 3 as well. Every other test runs one
  fixed stimulus seed, and `SEED` changes only its random initial state.
- The `.ci/run` on 1a6ed12 (lint, elab, 19 formal tasks, 55 mutant rows, test at three stimulus
  seeds and coverage) passed in 1,178 s (19.6 minutes) with an empty HOME on this 8-core machine
  with nothing else running. Its `make test` took 1,137 s with 6 jobs, past the ten minutes that
  lint, test and elab should take together. Most of it is the Python side of the testbench in the
  long top-level tests.
