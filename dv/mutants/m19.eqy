# Every register forms one partition and the words strategy takes them all, because the sat
# strategy passes a register that the fault stops writing.
[gold]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {gold}/fw_cond_biquad.sv --top fw_cond_biquad -G ZONES=16
prep -top fw_cond_biquad
memory_map -rom-only
opt_clean

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {gate}/fw_cond_biquad.sv --top fw_cond_biquad -G ZONES=16
prep -top fw_cond_biquad
memory_map -rom-only
opt_clean

# one partition per register, not per bit
[collect *]
join *

[strategy words]
use sby
depth 2
engine smtbmc bitwuzla
