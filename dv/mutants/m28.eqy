# The fault of row 28 changes only the learning flag, which m28.sby proves where fw_gate reads
# it. Here the flag is taken out of both designs, and every other output must stay equal. The sat
# strategy passes a changed done pulse, so every partition goes to sby.
[gold]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/common/fw_ram_1r1w.sv {gold}/fw_gate_hist.sv --top fw_gate_hist
prep -top fw_gate_hist
delete -port fw_gate_hist/o_learning
opt_clean

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/common/fw_ram_1r1w.sv {gate}/fw_gate_hist.sv --top fw_gate_hist
prep -top fw_gate_hist
delete -port fw_gate_hist/o_learning
opt_clean

[collect *]
join *

[strategy words]
use sby
depth 2
engine smtbmc bitwuzla
