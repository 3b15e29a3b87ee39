# The extra pass with c = ZONES reads one context past the end of ctx_host, host_slot_r and
# solving, which elaboration reads as 0, so host_quiet and the two netlists must prove equal cell
# by cell. The tap unit, the scheduler, the context banks and the pair FIFO are black boxes, as
# the fault is in the feeder. They are deleted and their outputs become inputs of both designs,
# which may take any value, because the output of a black box reads as undefined in the gold
# design and would prove anything. VARIANT = 0 is the clinical size.
read_slang -DSYNTHESIS --blackboxed-module fw_qr_taps --blackboxed-module fw_qr_sched --blackboxed-module fw_qr_ctx --blackboxed-module fw_fifo {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_fifo.sv {rtl}/fw_qr_scale.sv {rtl}/fw_qr_comp.sv {rtl}/fw_qr_cordic.sv {rtl}/fw_qr_sched.sv {rtl}/fw_qr_taps.sv {rtl}/fw_qr_ctx.sv {gold}/fw_qrarr.sv --top fw_qrarr -G VARIANT=0
prep -top fw_qrarr
delete t:fw_qr_taps t:fw_qr_sched t:fw_qr_ctx t:fw_fifo
setundef -undriven -expose
memory_map
opt_clean
rename fw_qrarr gold
design -stash gold

read_slang -DSYNTHESIS --blackboxed-module fw_qr_taps --blackboxed-module fw_qr_sched --blackboxed-module fw_qr_ctx --blackboxed-module fw_fifo {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {rtl}/common/fw_ram_1r1w.sv {rtl}/common/fw_fifo.sv {rtl}/fw_qr_scale.sv {rtl}/fw_qr_comp.sv {rtl}/fw_qr_cordic.sv {rtl}/fw_qr_sched.sv {rtl}/fw_qr_taps.sv {rtl}/fw_qr_ctx.sv {gate}/fw_qrarr.sv --top fw_qrarr -G VARIANT=0
prep -top fw_qrarr
delete t:fw_qr_taps t:fw_qr_sched t:fw_qr_ctx t:fw_fifo
setundef -undriven -expose
memory_map
opt_clean
rename fw_qrarr gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
