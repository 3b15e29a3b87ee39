# QR scheduler bound: every job of every context leaves the pipelines within qr_job_bound
# cycles of becoming ready, so a sequence of K jobs finishes within qr_bound
# size: two contexts, order 1 to 2, block length 1 to 4, pipelines replaced by a 2-cycle delay
# bmc task: mode bmc, depth 32 (abc bmc3), every job of both contexts from reset
# cover task: mode cover, depth 60, a solve reaches its theta return (step 17)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 60

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
prep -top fw_qrarr_harness
memory_map
opt -fast

[files]
../rtl/pkg/fw_pkg.sv
../rtl/fw_qr_sched.sv
fw_qrarr_harness.sv
