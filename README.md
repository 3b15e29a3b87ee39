# Fireweed-DDG

Fireweed-DDG is a data-driven respiratory gating block for PET list-mode, written in
SystemVerilog for a coincidence ASIC. It passes the 64-bit list-mode stream through unchanged
except for the 4-bit gate field of each event, measures the axial center of distribution of
every zone per frame of time tags, conditions it into a respiratory signal, gates the signal
and inserts one gate marker word per frame. One source builds the clinical variant (one word
per beat, 4 zones) and the total-body variant (two words per beat, 16 zones). The block runs on
one 450 MHz clock.

```
            +------------+  beats   +--------+
 s_axis --->| fw_ingress |--------->| fw_tag |---> m_axis
            +------------+          +--------+
                 | events, frame close   ^ gate marker
                 v                       |
            +---------+   +-----------+   +--------+   +---------+   +---------+
            | fw_geom |-->| fw_codacc |-->| fw_div |-->| fw_cond |-->| fw_gate |
            +---------+   +-----------+   +--------+   +---------+   +---------+
                 bank credit back to ingress

 s_axil ---> fw_csr (registers, shadow and active configuration, counters, interrupt)
 m_axi  <--- fw_trace (one record per frame into a host ring buffer)
```

The specification is in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`
and the design review in `doc/design_review.rst`. Software uses `include/fw_ddg_regs.h`.

## Features in this build

- Pass-through of every word in order on AXI4-Stream, one or two 64-bit words per beat, with the
  gate field of each well-formed event written and every other word unchanged. Partial-keep lanes
  are dropped and counted. Reserved words and events with out-of-range crystal indices are
  forwarded unchanged and counted.
- Time-tag continuity check and 48-bit extended time, frames of 1 to 65,535 time tags, an event
  and a closing tag in one beat in either order, two closing tags in one beat.
- Per-zone axial center of distribution from a host-loaded ring coordinate table, with an axial
  window, up to 4 or 16 zones and prompt-minus-delayed weighting, in two frame banks with
  exclusive ownership and bank credits back to the input.
- One shared pipelined divider with a count threshold, ready for a second requester.
- Conditioning per zone: hold below threshold, baseline removal, up to four biquads from a
  ping-pong coefficient table, polarity and weighted combination into one amplitude.
- Fixed-threshold gating with 2 to 16 gates, hysteresis, a reject gate and a marker stamp delay.
- One gate marker per frame, inserted as a beat of its own. Input ready stays high whenever
  output ready is high, except for the marker beat and for a closing beat that waits for a free
  frame bank, which only frames shorter than 4,096 cycles can meet. Nothing is lost.
- AXI4-Lite registers with shadow and active configuration, commits applied to the same frame in
  every unit, every refusal answered with SLVERR, counters, per-gate event and dwell counts and
  a level interrupt. The C header `include/fw_ddg_regs.h` is checked against the RTL.
- Motion trace: one record per frame as one AXI4 INCR burst into a host ring buffer, up to four
  bursts outstanding, the head moved only over contiguous OKAY responses, a rewind of the issue
  pointer after an error response, and whole-record overflow so the frame path never waits on
  host memory. The record layout is in the C header.

## Not yet built

The QR-RLS breathing model (`fw_qrarr`), the prediction unit (`fw_pred`), histogram gating
(equal-count and quiescent modes), the total-body transaxial center of distribution with
TOF-shifted positions, the breathing-rate estimate (the rate bin is 0) and the per-bin padding
delay are specified in `doc/interface.rst` but not built. Their registers exist and hold their
values.

## Using it

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors, reasoned waivers in the Makefile and `rtl/lint.vlt`) on both variants |
| `make test` | every cocotb suite on Verilator (`python3 dv/run_tests.py`), both variants, fixed seeds |
| `make elab` | Yosys with the slang front end on both variants: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs in `formal/`: the tagger loses, duplicates and reorders nothing, the frame banks have exclusive ownership, shadow updates are atomic |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make synth` | OpenROAD flow synthesis on ASAP7 and OpenSTA at the slow corner, both variants |

The test command is `make test`. It needs Python 3.11 with the packages in
`dv/requirements.txt` and Verilator 5.052. Lint and elaboration also need slang and Yosys with
`read_slang`. The proofs need SymbiYosys, the mutants eqy, and synthesis the OpenROAD flow in
`$FLOW_HOME` with its ASAP7 platform. `.ci/run` installs the Python packages and runs lint, elab,
formal, mutants and test.

## Measured results

Figures from the current sources on an 8-core machine. Targets are the specification's.

| result | clinical | total-body | target | measured by |
| --- | --- | --- | --- | --- |
| tests passed (all suites, both variants) | 77 of 77 | | all | `make test` (about 110 s) |
| gate per frame equal to the floating-point model, phantom scan of 160 frames | 100% | 100% | at least 99% | `make test` (`test_gate_agreement`) |
| retrospective gate equal to the phantom's true gate (reported, not required) | 57.7% | 50.6% | none | `make test` (`test_gate_agreement`) |
| largest marker latency, all zones, 4 biquad sections | 149 cycles | 193 cycles | 4,096 cycles | `make test` (`test_marker_latency`) |
| model filter output against `scipy.signal.sosfilt`, worst | 0.503 LSB | 0.503 LSB | 4 LSB | `make test` (`test_filter_vs_sosfilt`) |
| input ready low while output ready high, per marker | at most 1 cycle | at most 1 cycle | at most 1 cycle | `make test` (`test_ready_rule`) |
| formal proofs (tagger order, bank ownership, shadow atomicity) | 12 of 12 tasks | | all | `make formal` |
| mutants killed, proved equivalent or waived | 21 of 21 rows | | all | `make mutants` |
| cells after synthesis | 137,994 (6 macros) | 208,693 (38 macros) | | `make synth` |
| worst setup slack at the slow corner, 450 MHz, before placement | +251.8 ps | +359.7 ps | 0 ps or more | `make synth` |

The latency figures come from this build, which has no QR array or prediction, so they are not the
specification's case of order 8 with 16 zones.

## Known issues

Features not yet built are listed above. The known issues in this build are listed below.

- `COMMIT.MODEL` completes in the cycle after it takes effect, because no unit owns the model
  group yet.
- `o_s_axis_tready` has combinational paths from `i_s_axis_tdata`, `i_s_axis_tkeep` and
  `i_m_axis_tready`. A closing beat waits for a bank credit, and ready passes through the full
  register slices. These paths are constrained in `syn/constraint.sdc` and meet timing before
  placement.
- In the total-body variant each ring coordinate copy (1024 x 16) takes eight 128 x 64 register
  file tiles and uses 16 of their 64 bits. No width folding is done yet.
- Synthesis is timed before placement only. `make pnr` and the gate-level simulation of a routed
  netlist have not been run. Both variants are past 40,000 cells, so layout must go unit by unit
  or at reduced sizes.
- The formal properties are proved by SymbiYosys but are not also compiled as concurrent SVA into
  the Verilator runs. The `fw_csr` proof covers the clinical variant only, and the total-body
  ownership induction of `fw_codacc` has depth 7.
- Line and branch coverage is not measured, and no `make coverage` target exists. Cover points
  are written per test with no closure target.
- The mutant table holds 21 of the 30 rows. The share of the units not yet built will be drawn
  when they land. Rows 13 and 21 are waived as equivalent by argument, and row 19 is proved
  equivalent by eqy.
- `CNT_LOW_ZONE` and `CNT_REJECT` are checked only after the stream drains, and `CNT_STALL` has a
  lower bound only in `test_short_frames_stall`.
- `test_regmap_header` in the register suite accepts a header in which only half of the names
  match the register package. The stricter check is `test_header_against_package` in the regmap
  suite.
- The center of distribution is checked to one LSB for two zones only, and the 48-bit sums are
  never seen directly until the trace records exist.
- Every test runs a single fixed stimulus seed. `SEED` changes only the random initial state.
