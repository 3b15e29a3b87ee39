# The flag of row 28 differs at the ports of fw_gate_hist while a request is in flight, so it is
# proved in fw_gate. The miter runs the unchanged fw_gate and feeds a renamed faulty histogram the
# same requests that the reference histogram receives. fw_gate reads the flag only in the cycle it
# passes a finished frame on, and the miter asserts the flag equal there. The harness invariants
# tie the two sequencers together and the flag to the window count while the result is held.
# m28.eqy proves every other output of the histogram equal.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fw_pkg.sv fw_reg_pkg.sv fw_ram_1r1w.sv fw_gate_hist.sv fw_gate.sv fw_gate_hist_mutant.sv m28_miter.sv --top fw_gate_hist_miter
prep -top fw_gate_hist_miter

[files]
{rtl}/pkg/fw_pkg.sv
{rtl}/pkg/fw_reg_pkg.sv
{rtl}/common/fw_ram_1r1w.sv
{rtl}/fw_gate_hist.sv
{rtl}/fw_gate.sv
{mutant}
{mutants}/m28_miter.sv
