[gold]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {gold}/fw_cond_biquad.sv --top fw_cond_biquad -G ZONES=16
prep -top fw_cond_biquad

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {gate}/fw_cond_biquad.sv --top fw_cond_biquad -G ZONES=16
prep -top fw_cond_biquad

[strategy simple]
use sat
depth 10
