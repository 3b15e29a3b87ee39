# The fault clears or sets the valid bits of one zone past the end of the state array, which
# elaboration drops, so the two netlists must prove equal cell by cell. ZONES = 4 is the
# clinical size.
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_booth_csa.sv {gold}/fw_cond_biquad.sv --top fw_cond_biquad -G ZONES=4
prep -top fw_cond_biquad
memory_map
opt_clean
rename fw_cond_biquad gold
design -stash gold

read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_booth_csa.sv {gate}/fw_cond_biquad.sv --top fw_cond_biquad -G ZONES=4
prep -top fw_cond_biquad
memory_map
opt_clean
rename fw_cond_biquad gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
