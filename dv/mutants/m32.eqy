# memory_map turns the seed table into logic, so the sat strategy takes its partition.
[gold]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/fw_geom_mul.sv {rtl}/fw_geom_rsqrt_seed.sv {rtl}/fw_geom_rsqrt.sv {gold}/fw_geom_shift.sv --top fw_geom_shift
prep -top fw_geom_shift
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/fw_geom_mul.sv {rtl}/fw_geom_rsqrt_seed.sv {rtl}/fw_geom_rsqrt.sv {gate}/fw_geom_shift.sv --top fw_geom_shift
prep -top fw_geom_shift
memory_map
opt_clean

# one partition per register, not per bit
[collect *]
join *

[strategy simple]
use sat
depth 5
