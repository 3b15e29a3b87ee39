# tagger order proof: one symbolic tracked item (beat or marker), up to two in flight
# size: clinical (1 lane, 64-bit beat) and total-body (2 lanes, 128-bit beat)
# prove tasks: mode prove, abc pdr (unbounded)
# cover tasks: mode cover, depth 12, every case the assertions speak of is reachable
[tasks]
prove_clinical: prove clinical
prove_total_body: prove total_body
cover_clinical: cover clinical
cover_total_body: cover total_body

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
clinical: read_slang -DSYNTHESIS -GVARIANT=0 fw_pkg.sv fw_reg_slice.sv fw_tag.sv fw_tag_harness.sv --top fw_tag_harness
total_body: read_slang -DSYNTHESIS -GVARIANT=1 fw_pkg.sv fw_reg_slice.sv fw_tag.sv fw_tag_harness.sv --top fw_tag_harness
prep -top fw_tag_harness

[files]
../rtl/pkg/fw_pkg.sv
../rtl/common/fw_reg_slice.sv
../rtl/fw_tag.sv
fw_tag_harness.sv
