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
  process, so a marker has at most one frame ahead of it from an earlier beat.
- One shared pipelined divider for centers of distribution and the model's solve ratios.
- Conditioning per zone on one shared datapath with its state in register files: hold, baseline
  removal, up to four biquads with the coefficient set chosen by the breathing-rate bin, a per-set
  padding delay, polarity and the weighted combination into one amplitude.
- QR-RLS breathing model per zone (`fw_qrarr`): one vectoring and two rotation CORDIC pipelines
  of 24 iterations with constant gain compensation, six context RAM banks, order 1 to 8, blocks of
  4 to 1,024 samples, optional forgetting, covariance resetting to [sigma0 I | sigma0 theta],
  up to eight regressor taps (y or u, lag 1 to 32, negate), the solve by a second triangular pass
  and theta by the divider, with a pivot floor for rank-deficient blocks. A scheduler whose pair
  slot wait is bounded by a queue, with its bound proved at two and three contexts. Host-sample
  mode and read-back of theta, R and b through the register window.
- Multi-step prediction up to 8 frames ahead on four multiply-accumulate lanes, from operand banks
  in register files that are double-buffered by frame, with a theta version kept for each frame
  still to be predicted. Residual rejection of irregular breathing and a breathing-rate estimate
  from upward zero crossings.
- Gating by fixed thresholds, by equal-count thresholds (2 to 16 gates) or by one quiescent gate
  from a 256-bin histogram over a learning window of up to 1,024 frames, kept as a Fenwick tree
  with fixed-depth descents. Hysteresis, a reject gate, and the inline gate from the predicted
  amplitude.
- One gate marker per frame, inserted as a beat of its own.
- Motion trace: one record per frame as one AXI4 burst into a host ring buffer, up to four bursts
  outstanding, head advanced over contiguous OKAY responses, error rewind and whole-record
  overflow drops.
- AXI4-Lite registers with shadow and active configuration, commits applied to the same frame in
  every unit and to each model context at its block boundary, counters and a level interrupt.

## Using it

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors, reasoned waivers in the Makefile and `rtl/lint.vlt`) on both variants |
| `make test` | every cocotb suite on Verilator (`python3 dv/run_tests.py`), both variants, fixed seeds, and the stream, trace, gating and counter suites again at stimulus seeds 2 and 3 |
| `make test-seeds` | the stream, trace, gating and counter suites alone, at `SEED` and at stimulus seeds 2 and 3 |
| `make coverage` | after `make test`, merges its line and branch coverage and cover points and checks them against the targets |
| `make elab` | Yosys with the slang front end on both variants: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make synth` | OpenROAD flow synthesis on ASAP7 and OpenSTA at the slow corner, both variants |
| `make pnr` | OpenROAD flow layout on ASAP7 of every piece listed under Layout, each checked by `scripts/pnr_report.py` (`make pnr-<piece>` runs one) |
| `make gls` | the synthesized netlists in Icarus Verilog, both variants: a start from X through reset and one top-level stream test |

The test command is `make test`. It needs Python 3.11 with the packages in
`dv/requirements.txt` and Verilator 5.052. Lint and elaboration also need slang and Yosys with
`read_slang`. The proofs need SymbiYosys, the mutants eqy and SymbiYosys, and synthesis the
OpenROAD flow in `$FLOW_HOME` with its ASAP7 platform. `.ci/run` installs the Python packages and
runs lint, elab, formal, the mutant run, test and coverage. The seed table of the reciprocal
square root is generated by `scripts/gen_rsqrt_seed.py`, and the file says so.

`make gls` is a release check and is not run by `.ci/run`. It needs Icarus Verilog 13, the
netlists that `make synth` writes under `build/syn`, and the ASAP7 cell models in `$FLOW_HOME`.
`make gls-clinical NETLIST=<path>` runs one variant on another netlist. The test plan describes
both steps and the outputs that the start from X checks.

## Coverage

Every test build carries Verilator's line coverage, so `make test` leaves a `coverage.dat` and the
cover point files in each suite's folder (`python3 dv/run_tests.py --no-coverage` builds without
it). Measured on `top_regs_clinical`, the coverage build took 7% more wall time and 17% more CPU
time than a plain build, almost all of it in compilation, and simulated at the same speed.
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

Figures on an 8-core machine, from the current sources unless the text below the table says otherwise. Targets are the specification's.

| result | clinical | total-body | target | measured by |
| --- | --- | --- | --- | --- |
| tests passed (all suites, both variants, the stream, trace, gating and counter suites at stimulus seeds 1, 2 and 3) | 337 of 355, 18 known failures (`test_frames_in_flight_hold`, `test_frames_in_flight_paired_tags` and `test_latency_short_frames`, each in both variants at three seeds) | | all | `make test` (58 minutes with 8 jobs on a machine loaded by two layouts; the suites without the extra seeds took about 10 minutes on an idle one) |
| stream, trace, gating and counter tests at stimulus seeds 1, 2 and 3, alone | run in `make test` above | | all | `make test-seeds` |
| line coverage of the RTL, both variants and all suites merged | 99.8% (3,794 of 3,803 lines) | | at least 90% | `make coverage` |
| branch coverage of the RTL, merged the same way | 99.4% (1,073 of 1,079 arms) | | at least 90% | `make coverage` |
| cover point bins hit, all suites merged | 406 of 406, and 1 bin excluded (`top.stream.frame_limit_hold`) | | all | `make coverage` |
| gate per frame equal to the floating-point model, phantom scan of 160 frames, fixed thresholds | 100% | 100% | at least 99% | `make test` (`test_gate_agreement`) |
| the same with prediction and equal-count histogram gating | 100% | 100% | at least 99% | `make test` (`test_gated_full_rate`) |
| retrospective gate equal to the phantom's true gate, prediction and histogram gating (reported, not required) | 39.7% | 44.8% | none | `make test` (`test_gated_full_rate`) |
| largest marker latency, order 8, H = 8, eight taps with lags up to 32, block ends | 1,980 cycles (4 zones) | 2,687 cycles (16 zones) | 4,096 cycles | `make test` (`test_latency_order8`) |
| array frame update, order 8, H = 8, eight taps with lags up to 32, every context | | 540 cycles (16 contexts) | 600 cycles | `make test` (`qrarr_total_body::test_frame_all_contexts`) |
| array block end, the same configuration | | 2,106 cycles (16 contexts) | 2,200 cycles | `make test` (`qrarr_total_body::test_frame_all_contexts`) |
| model filter output against `scipy.signal.sosfilt`, worst | 0.499 LSB | 0.499 LSB | 4 LSB | `make test` (`test_filter_vs_sosfilt`) |
| reference plant, every block's estimate against `numpy.linalg.lstsq` on the augmented block system, worst relative norm | 2.1e-6 (noiseless), 5.6e-6 (noise variance 0.5) | same tests | 1e-3 | `make test` (`test_plant_noiseless`, `test_plant_noise`) |
| reference plant, noiseless, distance from theta at block 20, block lengths 5, 10, 15 | 5.4e-5, 2.6e-5, 4.2e-6 | same tests | 1% | `make test` (`test_plant_noiseless`) |
| random orders and block lengths against `lstsq`, worst relative norm | 3.3e-6 | same test | 1e-3 | `make test` (`test_random_orders`) |
| squared-norm growth of [R \| b] per row against the stated CORDIC bound, worst share of the bound | 0.20 | same tests | at most 1 | `make test` (`dv/top/test_model.py`) |
| formal proofs and cover checks | 17 of 17 tasks | | all | `make formal` |
| mutants killed, proved equivalent or waived | 30 of 30 (25 killed, 4 proved, 1 waived) | | all 30 | `make mutants` |
| cells after synthesis | 490,300 (23 macros) | 1,003,018 (72 macros) | | `make synth` (`synth-clinical`, `synth-total_body`) |
| worst setup slack at the slow corner, 450 MHz, before placement | +28.3 ps (TNS 0) | +39.3 ps (TNS 0) | 0 ps or more | `make synth` |
| worst hold slack at the fast corner, ideal clocks, before placement | -1.9 ps (145 endpoints) | -1.5 ps (4 endpoints) | 0 ps or more after layout | `make synth` |
| synthesized netlist started from X in Icarus, 11 control outputs known through a reset of one cycle and 200 cycles after | passes | passes | all known | `make gls` |
| synthesized netlist in Icarus, `test_event_and_tag_same_beat` | passes, 3,731 cycles in 9 minutes | not run | passes | `make gls` (`gls-clinical`) |

The host-sample tests use 2^12 sample LSB per plant unit, so sigma0 = 1 is `SIGMA0` = 0x100000. The
model tests run in both variants and print the same figures to the precision shown. The clinical
synthesis and gate-level figures come from commit ded51b7, before the two-lane operand fetch and the
input hold at 8 frames in process. The total-body ones come from commit 8e71536, before the single
CORDIC module, the faster array scheduler, the frame-order model commit, the conditioning split and
the reset fix of the QR array. On that commit the clinical variant gave 489,000 cells and +99.5 ps.
Every hold violation is a flop that drives a register-file macro pin directly (48 ps clock to output
against a 50 ps hold time). They are left to the hold repair of the layout flow after clock tree
synthesis, which has not been run. No memory over 4,096 bits is inferred outside `fw_ram_1r1w`, and
the macro counts match the RAM plan of the architecture description.

## Layout

`make pnr` takes each piece in the first table below through the OpenROAD flow on ASAP7, from
`syn/config.mk` and `syn/constraint.sdc`, with the unit in `DESIGN_NAME` and its parameters in
`VERILOG_TOP_PARAMS`. After the flow, `syn/pnr_sta.tcl` times the routed design with its
extracted parasitics and `scripts/pnr_report.py` checks it. A piece passes when every net is
routed, the detailed router reports no DRC violation, the worst setup slack at the slow corner
(WC) and the worst hold slack at the fast corner (BC) are not negative, all at 450 MHz. The
script fails on a missing report, a missing line or a line it cannot parse. `make pnr-<piece>`
runs one piece, `PNR_BUILD` names the folder of the runs (default `build/pnr`), `PNR_CORES` the
threads of each run, and `RTL_DIR` another source tree.

Both variants are past 40,000 cells, so the block is laid out unit by unit. A unit whose logic
differs between the variants is laid out in its total-body variant. A unit past about 40,000
cells is laid out as submodules, each at its full size, because no unit has a parameter that
shrinks only its repetition (zones, contexts, lanes or CORDIC iterations all follow `VARIANT` or
package constants).

A unit alone is timed against the one 2,222 ps clock. A port whose neighbour registers its side
gets 200 ps for that flop and the wire. A port that the neighbour drives or reads through logic
of its own (a ready through a register slice, a FIFO head, a counter add, the register-file read
ahead of the CORDIC scale multiplier) gets the share of the period that this logic leaves, so a
path split between two units adds up to the period. Each share was measured on the neighbour's
synthesized netlist (`ports.rpt` of `make -C syn synth-unit`) or, where noted in the
constraints, read from its RTL. The block's own ports keep their full-block figures. The reset
is cut until placement, because its net is buffered only then, and is timed like any other
input from the clock tree step on. From that step on, every port delay counts from the clock at
one flop of the piece (`syn/after_place.tcl`), because the neighbours' flops sit on the same
clock tree, so the insertion delay cancels as it does in the full block.

| piece | module and parameters | size laid out and why |
| --- | --- | --- |
| `cordic_vec` | `fw_qr_cordic`, VECTORING 1, META_W 19, SLOTS 2, RETIRE_LEAD 2 | full size. The vectoring pipeline of `fw_qrarr`, laid out alone because the array with its three pipelines is past 100,000 cells. META_W is the width of `meta_t` in `fw_qr_ctx` at 16 contexts. |
| `cordic_rot` | `fw_qr_cordic`, VECTORING 0, META_W 19, SLOTS 2, RETIRE_LEAD 2 | full size. The two rotation pipelines are identical, so one is laid out. It differs from the vectoring pipeline in its direction path, which reaches every stage's add or subtract select from `i_dir` through a slot mux, and in its second gain compensation. |
| `qr_sched` | `fw_qr_sched`, CONTEXTS 16, PAIR_SLOTS 4, ORDER_MAX 8, RET_LATENCY 32 | full size, the scheduler of `fw_qrarr` |
| `qr_taps` | `fw_qr_taps`, CONTEXTS 16 | full size, the regressor history and operand fetch of `fw_qrarr` |
| `geom_table` | `fw_geom_table`, ENTRY_W 16, ENTRIES 1024, READS 4 | full size, the ring coordinate table of `fw_geom` with its eight register-file macros |
| `div` | `fw_div`, VARIANT 1 | whole unit |
| `tag` | `fw_tag`, VARIANT 1 | whole unit |
| `csr` | `fw_csr`, VARIANT 1 | whole unit |
| `ingress` | `fw_ingress`, VARIANT 1 | whole unit |
| `trace` | `fw_trace`, VARIANT 1 | whole unit |
| `gate` | `fw_gate` | whole unit, which has no variant |

Results of the runs that completed, from `make pnr-<piece> PNR_BUILD=<folder>`. Cells after
layout leave out tap, filler and decap cells, and utilization is that of the standard cells and
macros in the core.

| piece | cells after synthesis | cells after layout | macros | core area (um2) | utilization | WC setup WNS (ps) | BC hold WNS (ps) | router DRC violations | unrouted nets | measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tag` | 1,446 | 1,536 | 0 | 542 | 42.3% | 480.9 | 41.1 | 0 | 0 | `make pnr-tag` |

Cells and register-file macros of each unit after synthesis, each unit synthesized alone from
the same config and constraints. The clinical build of `fw_gate` is the total-body build, because
the unit has no variant. The units measured on commit ded51b7 have no logic change up to commit
4b2da3b, only comments and an elaboration check. The clinical units add up to 551,440 cells against
490,300 for the whole clinical block, because a unit synthesized alone keeps logic that only
constants or unread outputs at its ports would remove.

| unit | clinical cells | total-body cells | macros (clinical, total-body) | measured by |
| --- | --- | --- | --- | --- |
| `fw_ingress` | 2,413 | 4,191 | 0, 0 | `make -C syn synth-unit UNIT=fw_ingress VARIANT=0/1` on 4b2da3b |
| `fw_geom` | 32,287 | 103,606 | 0, 24 | `make -C syn synth-unit UNIT=fw_geom VARIANT=0/1` on ded51b7 |
| `fw_codacc` | 14,831 | 139,353 | 0, 0 | `make -C syn synth-unit UNIT=fw_codacc VARIANT=0/1` on ded51b7 |
| `fw_div` | 28,021 | 26,746 | 0, 0 | `make -C syn synth-unit UNIT=fw_div VARIANT=0/1` on ded51b7 |
| `fw_cond` | 64,580 | 126,738 | 6, 6 | `make -C syn synth-unit UNIT=fw_cond VARIANT=0/1` on ded51b7 |
| `fw_qrarr` | 187,916 | 198,480 | 4, 22 | `make -C syn synth-unit UNIT=fw_qrarr VARIANT=0/1` on 4b2da3b |
| `fw_pred` | 130,610 | 343,625 | 0, 0 | `make -C syn synth-unit UNIT=fw_pred VARIANT=0/1` on 4b2da3b |
| `fw_gate` | 33,341 | 33,341 | 10, 10 | `make -C syn synth-unit UNIT=fw_gate` on ded51b7 |
| `fw_tag` | 759 | 1,446 | 0, 0 | `make -C syn synth-unit UNIT=fw_tag VARIANT=0/1` on ded51b7 |
| `fw_trace` | 31,888 | 38,301 | 2, 10 | `make -C syn synth-unit UNIT=fw_trace VARIANT=0/1` on ded51b7 |
| `fw_csr` | 24,794 | 24,873 | 0, 0 | `make -C syn synth-unit UNIT=fw_csr VARIANT=0/1` on ded51b7 |

The architecture description gives the reasons for the units that are large for their work
(Area).

## Known issues

Each line gives the issue and its reason. Failing tests stay in their suites and are listed with
their failing case in `dv/known_failures.txt`, so `make test` reports them as known.

- Mutants: row 13 of the mutant table is waived by the reasoning given in the table and has no
  proof. The eqy proofs of rows 27 and 32 leave some partitions to the SAT strategy, which passed a
  changed register of `fw_gate_hist` when the proof of row 28 was checked. Each of the two still
  fails on a real fault at its own line.
- The full mutant run took 616 s with 8 jobs in the last `.ci/run`, and the whole `.ci/run` (lint,
  elab, formal, mutants, test at three stimulus seeds and coverage) took about 80 minutes, on an
  8-core machine that two layouts were loading. Neither has been timed on an idle machine, so the
  half hour that CI aims at is not shown.
- The scheduler bound of the specification, including the theta wait of a block end, is proved by
  k-induction only at two contexts of order 1 and 2 (depth 10) and at three contexts of order 1 to 3
  (depth 13), with model window reads and model commits at any cycle. The proofs replace the CORDIC
  pipelines by a 2-cycle return delay and assume that each solve pair is taken two cycles after its
  place, so that no place waits for a pair slot there, and that theta is offered within T_theta (229
  and 330 cycles at those sizes). At the unit's own sizes the bound, the pair slot wait W and
  T_theta are checked only by concurrent assertions in simulation, which count every cycle. W counts
  one solve of every other context ahead of a waiting place, which does not hold for a host-sample
  context that completes another block while the place waits. W and T_theta at 16 contexts (5,642
  and 13,235 cycles) are loose, so the assertions would catch a starved place or a late theta only
  long after the marker deadline of 4,096 cycles.
- Marker latency with frames shorter than the frame path: at order 8 with H = 8 and every zone, the
  frame path takes a frame in about 1,600 cycles in the total-body variant (81 frames in about
  132,500 cycles of that test's scan). One-tag frames close far faster than that, so their markers
  queue behind the frame path, and `test_latency_short_frames` measures markers up to 6,327 cycles
  (clinical) and 8,428 cycles (total-body) after their closing tags against the specification's
  4,096, with `m_axis.tready` high throughout. Nothing is lost, and the input waits as the input
  hold rule states. The longer frames of `test_latency_order8` meet the limit. The test is listed in
  `dv/known_failures.txt`.
- The scheduler proof at three contexts without window reads fails k-induction at depth 13 on a
  place that has waited 117 cycles for a pair slot, because the round-robin pick passes over a place
  whenever no slot is free. The state is believed unreachable but has not been shown so. The proofs
  in `make formal` avoid it with four pair slots and a consumer that takes each pair two cycles
  after its place, so the slot wait is checked only by the simulation assertions.
- The array testbench leaves the fetch skip input of `fw_qrarr` unconnected, so the unit tests
  compare prediction operands at H = 8 only. Other horizons are compared at the top level
  (`test_u_taps_past_newest` at H = 3) and by the gating tests.
- The operand banks of `fw_pred` are flops (343,625 cells for the unit in the total-body variant),
  and `fw_codacc` and `fw_cond` are large for their work per cycle. The architecture description
  gives the reasons (Area). No datapath has been shared across the frame-rate work to reduce them.
- The specification does not say whether a model commit written in the cycle of a closing tag counts
  the closing frame as open. The model counts it as open, as the frame commit rule does.
- SR-3 (histogram sums above 2^32) is tested only at the ports of `fw_gate`, because windows of that
  weight cannot be reached in a top-level simulation.
- The host memory model of the trace tests uses the `SparseMemory` store of cocotbext-axi with its
  own AXI4 write slave, because the package's `AxiSlave` needs ID signals that `m_axi` does not have
  and can only answer SLVERR.
- `o_s_axis_tready` comes from flops, `i_rst_n` and `i_m_axis_tready` through the register slices. A
  closing beat with no free bank, or at the limit of frames in process, is taken into the ingress
  output register and the input waits behind it. These paths are constrained in
  `syn/constraint.sdc`.
- The total-body variant was synthesized on the sources of commit 8e71536, where setup is met. The
  later RTL changes listed under the table above have been synthesized only in the clinical variant,
  because total-body synthesis takes more than two hours here.
- `make pnr` has run only in part. Of the pieces in the Layout section only `tag` has completed and
  passes. `cordic_vec` and `div` had reached detailed routing with no setup or hold violation left
  after clock tree synthesis and global routing (44 ps and 616 ps of setup slack at WC on estimated
  parasitics), and have no routed result yet. The other pieces have not been laid out for lack of
  machine time, so hold at the register-file pins after the flow's hold repair (48 ps clock to
  output against a 50 ps hold time before the clock tree) is not yet checked on a routed piece.
  `qr_taps` and `geom_table` are the small pieces with macros that check it.
- `fw_geom` (103,606 cells in total-body), `fw_cond` (126,738, and 64,580 in the clinical variant),
  `fw_codacc` (139,353), `fw_pred` (343,625) and `fw_qrarr` outside its CORDIC pipelines, scheduler
  and tap unit are past 40,000 cells and have no layout piece. None of them has a parameter that
  shrinks only its repetition: zones, contexts and lanes follow `VARIANT` through `fw_pkg`, and the
  CORDIC iteration count is a package constant. A reduced layout needs a zone or context count
  parameter in `fw_codacc`, `fw_cond`, `fw_geom` and `fw_qr_ctx`, a lane count in `fw_geom` and an
  iteration count in `fw_qr_cordic`. Submodules that could be pieces as they are: `fw_cond_zone` at
  ZONES 4 (89,158 cells at 16 zones), `fw_pred_step` at a reduced ZONES, `fw_geom_shift` (43,315
  cells, one lane's TOF shift) and the transaxial table of `fw_geom`. Their port budgets have not
  been derived, so they are not in the piece list.
- The port budgets of `syn/constraint.sdc` come from unit netlists before placement, with a rounding
  margin for the wire. A path split between two units is timed only as two halves, one in each
  unit's layout, and no layout times the whole of it.
- The total-body netlist in `make gls` is that of commit 8e71536, and the top-level test has not
  been run on it (it would take about an hour in Icarus). On that commit the clinical netlist,
  started from X with a reset of one cycle, left `o_m_axis_tvalid` unknown, because `fw_qrarr`
  copied its model group from `fw_csr` in reset while `fw_csr` was still unknown on that edge. The
  array now copies the group in the first cycle after reset, and the final clinical netlist passes.
- Coverage counts lines and branches only. Toggle and expression coverage are not measured.
- The stream, trace, gating, counter and reconfiguration tests derive their stimulus from `SEED`,
  and `make test` runs the first four suites at seeds 2 and 3 as well. Every other test runs one
  fixed stimulus seed, and `SEED` changes only its random initial state.
- Ingress holds the input at 8 frames in process, which bounds the trace writer's close queue and
  record staging by construction. The bound is checked by assertions and by the ingress unit test,
  not by a proof. No top-level test reaches the limit: in `test_frames_in_flight_hold` and
  `test_frames_in_flight_paired_tags` (one-tag frames, order 8, H = 8, 30% output backpressure) the
  closing beats wait for a bank credit first, and at most 5 frames (clinical) and 3 or 4 frames
  (total-body) were in process at a closing beat. Both tests fail on that stimulus condition and are
  listed as known failures, and the cover bin `top.stream.frame_limit_hold` is excluded. The limit
  itself is checked at every accepted beat of both tests.
