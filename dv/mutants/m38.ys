# The fault changes the store's read address only in cycles without a read, and the flop store
# ignores the address then. The address wires are hidden from equiv_make, because they do differ,
# and every other wire, register and output must prove equal.
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_fifo.sv {gold}/fw_pred_solve.sv --top fw_pred_solve -G VARIANT=0
prep -top fw_pred_solve
memory_map
opt_clean
rename -hide w:rd_version w:u_store.i_rd_addr
rename fw_pred_solve gold
design -stash gold

read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_fifo.sv {gate}/fw_pred_solve.sv --top fw_pred_solve -G VARIANT=0
prep -top fw_pred_solve
memory_map
opt_clean
rename -hide w:rd_version w:u_store.i_rd_addr
rename fw_pred_solve gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
