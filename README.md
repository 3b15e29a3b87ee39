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
 m_axi  <--- reserved for the motion trace (held idle in this build)
```

The specification is in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`
and the design review in `doc/design_review.rst`. Software uses `include/fw_ddg_regs.h`.

## Features in this build

FEATURES

## Not yet built

NOTBUILT

## Using it

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors, reasoned waivers in the Makefile and `rtl/lint.vlt`) on both variants |
| `make test` | every cocotb suite on Verilator (`python3 dv/run_tests.py`), both variants, fixed seeds |
| `make elab` | Yosys with the slang front end on both variants: no latch, loop, undriven or multiply driven net |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make synth` | OpenROAD flow synthesis on ASAP7 and OpenSTA at the slow corner, both variants |

The test command is `make test`. The tests need Python 3.11 with the packages in
`dv/requirements.txt`, Verilator 5.052, slang and Yosys with `read_slang`.

## Measured results

RESULTS

## Known issues

KNOWN
