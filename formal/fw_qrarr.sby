# QR scheduler bound, including the theta wait of a block end
# fw_qr_sched is taken whole. Two contexts of order 1 and 2 (three of order 1 to 3 in prove_three),
# block lengths 1 to 4, the four pair slots of the design.
# The harness stands in for the rest of fw_qrarr:
# - The CORDIC pipelines are a return delay of 2 cycles. The scheduler sees a pipeline only as the
#   return of a job's last operation a fixed latency after its issue, which it receives here in
#   the same way. The latency enters the job bound once per job, and the unit's own latency of 32
#   cycles is checked only in simulation.
# - Each solve pair enters a model of the 4-entry pair FIFO 2 cycles after its place, as in
#   fw_qr_ctx. The consumer takes the head at any cycle, at the latest in cycle T_take (40) of its
#   wait at the head, which is how long fw_pred can hold it while its one divider request waits
#   for a solve credit. The take is an assumption on a harness input only.
# - Theta is offered at any cycle of the wait, and at the latest in cycle THETA_WAIT of
#   o_wait_theta (229, or 330 with three contexts), which is the 200-cycle budget of the
#   parameter divisions and theta return plus one held reset of every other context. The offer
#   is an assumption on the harness inputs only, so a scheduler that fails to take it still
#   breaks the bound.
# - Samples and full resets reach idle contexts at any time. A model window read can arrive in
#   any cycle in which none is pending, and holds the issue as in fw_qrarr until no job runs. A
#   model commit can change the order and block length of a context in any cycle in which the
#   context starts a full reset or takes theta, which is where fw_qrarr applies it.
# prove tasks: k-induction of depth 6 (8 in prove_three) with smtbmc yices. The harness
# invariants tie each context's record to its single job token and its cycle counts to the jobs
# done, tie each pair on its way to the FIFO to the job after its place, and bound the wait of a
# job with a slot by the round-robin picks ahead of it. For the slot wait they keep the slot count
# (free, granted, in flight and in the FIFO) at four, tie the wait queue to the places without a
# slot, bound the cycles since the last grant by the cycles without a free slot, and bound those by
# the age of every slot holder and of the FIFO head. A place that is not the last of its solve and
# a reset row that is not the last of its reset end at their issue, because the next job of the
# context is ready from then on. The job bound counts every cycle.
# cover task: depth 30, a theta return after a wait, a job held behind the other context, the last
# reset row of a block end, a load made ready by the issue of its place, a picked job held by a
# window read and a block end that takes a new order.
# cover_wait task: depth 30, a waiting place granted a freed slot, with one pair slot, because with
# four the first wait comes only after five places, deeper than a cover run reaches in minutes.
# cover_queue task: depth 34, the cover properties of fw_qr_sched itself (a wait queue two deep, a
# grant at the last queue entry and a grant in the cycle of a push), with one pair slot as in
# cover_wait, and the covers of the cover task. FORMAL brings them in past the SYNTHESIS guard
# of the unit's assertions. The last is reached at step 31. The task runs on bitwuzla, because
# yices takes minutes a step from step 26 on.
[tasks]
prove
prove_three
cover
cover_wait
cover_queue

[options]
prove: mode prove
prove: depth 6
prove_three: mode prove
prove_three: depth 8
cover: mode cover
cover: depth 30
cover_wait: mode cover
cover_wait: depth 30
cover_queue: mode cover
cover_queue: depth 34

[engines]
~cover_queue: smtbmc yices
cover_queue: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
prove_three: read_slang -DSYNTHESIS -GCONTEXTS=3 -GORDER_MAX=3 fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
cover: read_slang -DSYNTHESIS fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
cover_wait: read_slang -DSYNTHESIS -GCOVER_WAIT=1 -GPAIR_SLOTS=1 fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
cover_queue: read_slang -DSYNTHESIS -DFORMAL -GPAIR_SLOTS=1 fw_pkg.sv fw_qr_sched.sv fw_qrarr_harness.sv --top fw_qrarr_harness
prep -top fw_qrarr_harness
memory_map
opt -fast

[files]
../rtl/pkg/fw_pkg.sv
../rtl/fw_qr_sched.sv
fw_qrarr_harness.sv
