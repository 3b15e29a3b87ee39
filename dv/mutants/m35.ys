# The extra pass with m = MULTS reads past the end of the quad and live vectors and writes one
# operand past the end of the operand array, which elaboration drops, so the two netlists must prove
# equal cell by cell. Verilator masks the index of that write to operand 0, so the row's test fails
# in simulation. ZONES = 4 is the clinical size.
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_booth_csa.sv {gold}/fw_pred_step.sv --top fw_pred_step -G ZONES=4
prep -top fw_pred_step
memory_map
opt_clean
rename fw_pred_step gold
design -stash gold

read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_booth_csa.sv {gate}/fw_pred_step.sv --top fw_pred_step -G ZONES=4
prep -top fw_pred_step
memory_map
opt_clean
rename fw_pred_step gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
