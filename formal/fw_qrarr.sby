# QR scheduler bound, including the theta wait of a block end
# fw_qr_sched is taken whole. Two contexts of order 1 and 2 (three of order 1 to 3 in prove_three),
# block lengths 1 to 4, two pair slots.
# The harness stands in for the rest of fw_qrarr:
# - The CORDIC pipelines are a return delay of 2 cycles. The scheduler sees a pipeline only as the
#   return of a job's last operation a fixed latency after its issue, which it receives here in
#   the same way. The latency enters the job bound once per job, and the unit's own latency of 34
#   cycles is checked only in simulation.
# - The pair FIFO is popped 2 cycles after each place, as by a consumer that never holds a pair.
#   A slower consumer would hold place jobs on their credit, so this is an assumption of the proof.
# - Theta is offered at any cycle of the wait, and at the latest in cycle THETA_WAIT of
#   o_wait_theta (221, or 300 with three contexts), which is the 200-cycle budget of the parameter
#   divisions and theta return plus one held reset of every other context. The offer is an
#   assumption on the harness inputs only, so a scheduler that fails to take it still breaks the
#   bound.
# - Samples and full resets reach idle contexts at any time. Model window reads never hold the
#   issue, and the order and block length stay fixed after reset, so a model commit is not covered.
# prove tasks: k-induction of depth 10 (13 in prove_three) with smtbmc yices. The harness
# invariants tie each context's record to its single job token and its cycle counts to the jobs
# done.
# cover task: depth 30 at order 1 only, which keeps it short, a theta return after a wait, a job
# held behind the other context and the last reset row of a block end.
[tasks]
prove
prove_three
cover

[options]
prove: mode prove
prove: depth 10
prove_three: mode prove
prove_three: depth 13
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
prove_three: read_slang -DSYNTHESIS -GCONTEXTS=3 -GORDER_MAX=3 fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
cover: read_slang -DSYNTHESIS -GORDER_MAX=1 fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
prep -top fw_qrarr_harness
memory_map
opt -fast

[files]
../rtl/pkg/fw_pkg.sv
../rtl/fw_qr_sched.sv
fw_qrarr_harness.sv
