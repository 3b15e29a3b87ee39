# shadow update atomicity of the frame group and the model group in the register block
# size: clinical (VARIANT 0) and total-body (VARIANT 1), the whole register block with a free
# AXI4-Lite master, owners and model
# prove tasks: mode prove, k-induction depth 12 (smtbmc yices)
# cover tasks: mode cover, depth 16
[tasks]
prove_clinical: prove clinical
prove_total_body: prove total_body
cover_clinical: cover clinical
cover_total_body: cover total_body

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
clinical: read_slang -DSYNTHESIS -GVARIANT=0 fw_pkg.sv fw_reg_pkg.sv fw_csr_pkg.sv fw_trace_pkg.sv fw_csr_axil.sv fw_csr_decode.sv fw_csr_counters.sv fw_csr_host.sv fw_csr.sv fw_csr_harness.sv --top fw_csr_harness
total_body: read_slang -DSYNTHESIS -GVARIANT=1 fw_pkg.sv fw_reg_pkg.sv fw_csr_pkg.sv fw_trace_pkg.sv fw_csr_axil.sv fw_csr_decode.sv fw_csr_counters.sv fw_csr_host.sv fw_csr.sv fw_csr_harness.sv --top fw_csr_harness
prep -top fw_csr_harness

[files]
../rtl/pkg/fw_pkg.sv
../rtl/pkg/fw_reg_pkg.sv
../rtl/pkg/fw_csr_pkg.sv
../rtl/pkg/fw_trace_pkg.sv
../rtl/fw_csr_axil.sv
../rtl/fw_csr_decode.sv
../rtl/fw_csr_counters.sv
../rtl/fw_csr_host.sv
../rtl/fw_csr.sv
fw_csr_harness.sv
