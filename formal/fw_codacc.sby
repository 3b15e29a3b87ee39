# frame double buffer: exclusive bank ownership, credits, drained sums held
# size: clinical (VARIANT 0: 1 lane, 4 zones) and total-body (VARIANT 1: 2 lanes, 16 zones,
# two closes in one beat give a zero frame); two banks of 48-bit carry-split sums, drain queue
# of 4; one watched bank and zone chosen freely by the solver, whose count, z and x sums must
# hold while drained (y shares the x logic and is checked only for clearing, to keep the
# total-body proof near a minute)
# ownership tasks: prove, k-induction depth 12 (clinical) and 7 (total-body) with smtbmc yices,
# every assertion but the credit bound
# credit tasks: prove, abc pdr (unbounded), control assertions and the credit bound of
# ZONES * LANES + 5 ready cycles; the sums are left out, the ownership tasks prove them
# cover tasks: mode cover, depth 24 (clinical) and 40 (total-body)
[tasks]
ownership_clinical: ownership clinical
credit_clinical: credit clinical
cover_clinical: cover clinical
ownership_total_body: ownership total_body
credit_total_body: credit total_body
cover_total_body: cover total_body

[options]
ownership: mode prove
ownership_clinical: depth 12
ownership_total_body: depth 7
credit: mode prove
cover: mode cover
cover_clinical: depth 24
cover_total_body: depth 40

[engines]
ownership: smtbmc yices
credit: abc pdr
cover: smtbmc yices

[script]
clinical: read_slang -DSYNTHESIS -GVARIANT=0 fw_pkg.sv fw_codacc.sv fw_codacc_harness.sv --top fw_codacc_harness
total_body: read_slang -DSYNTHESIS -GVARIANT=1 fw_pkg.sv fw_codacc.sv fw_codacc_harness.sv --top fw_codacc_harness
prep -top fw_codacc_harness
ownership: chformal -assert -remove fw_codacc_harness/credit_returns
credit: chformal -assert -remove fw_codacc_harness/drained_* fw_codacc_harness/credit_bank_cleared fw_codacc_harness/free_bank_clear
opt_clean

[files]
../rtl/pkg/fw_pkg.sv
../rtl/fw_codacc.sv
fw_codacc_harness.sv
