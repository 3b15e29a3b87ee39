# The fault reads and writes one zone past the end of the sum arrays, which elaboration drops, so
# the two netlists must prove equal cell by cell. VARIANT = 0 is the clinical size.
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {gold}/fw_codacc.sv --top fw_codacc -G VARIANT=0
prep -top fw_codacc
memory_map
opt_clean
rename fw_codacc gold
design -stash gold

read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {gate}/fw_codacc.sv --top fw_codacc -G VARIANT=0
prep -top fw_codacc
memory_map
opt_clean
rename fw_codacc gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
