# Scheduler between free hosts, clusters and DMA: queues, budget, fencing, slots, answer room
[tasks]
answers
answers_bmc
serve
budget
fence
slot
room

[options]
answers_bmc: mode bmc
answers_bmc: depth 10
answers: mode prove
serve: mode prove
budget: mode prove
fence: mode prove
slot: mode prove
room: mode prove
answers: depth 2
serve: depth 2
budget: depth 3
fence: depth 3
room: depth 2
timeout 1800

[engines]
smtbmc yices

[script]
answers: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_CUT -DSCHED_FV_QUEUES -DSCHED_FV_EVENTS -DSCHED_FV_RESERVE -DSCHED_FV_REPORTS -DSCHED_FV_AGE --top hw_sched_fv \
answers_bmc: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_QUEUES -DSCHED_FV_EVENTS -DSCHED_FV_RESERVE -DSCHED_FV_REPORTS -DSCHED_FV_AGE --top hw_sched_fv \
serve: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_SERVE --top hw_sched_fv \
budget: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_BUDGET -DSCHED_FV_AGE --top hw_sched_fv \
fence: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_FENCE --top hw_sched_fv \
slot: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_SLOT --top hw_sched_fv \
room: read_slang -DFORMAL -DHW_NO_ASSERT -DSCHED_FV_ROOM --top hw_sched_fv \
  hw_pkg.sv hw_reg_pkg.sv hw_fifo.sv hw_reg_answer.sv \
  hw_sched_pkg.sv hw_sched_host.sv hw_sched_fence.sv hw_sched_cluster.sv hw_sched_age.sv \
  hw_sched_job.sv hw_sched_jq.sv hw_sched_drr.sv hw_sched_pace.sv hw_sched_stream.sv \
  hw_sched_sink.sv hw_sched_cq.sv hw_sched_regs.sv hw_sched.sv \
  hw_sched_fv_sum.sv hw_sched_fv.sv
prep -top hw_sched_fv
answers: cutpoint w:u_sched.serve w:u_sched.serve_idle w:u_sched.serve_class w:u_sched.serve_index w:u_sched.sent w:u_sched.sent_host
flatten
memory_map
opt -full
async2sync
opt_dff -sat
opt -full

[files]
rtl/include/hw_assert.svh
formal/include/hw_fv_reset.svh
rtl/pkg/hw_pkg.sv
rtl/pkg/hw_reg_pkg.sv
rtl/common/hw_fifo.sv
rtl/common/hw_reg_answer.sv
rtl/hub/hw_sched_pkg.sv
rtl/hub/hw_sched_host.sv
rtl/hub/hw_sched_fence.sv
rtl/hub/hw_sched_cluster.sv
rtl/hub/hw_sched_age.sv
rtl/hub/hw_sched_job.sv
rtl/hub/hw_sched_jq.sv
rtl/hub/hw_sched_drr.sv
rtl/hub/hw_sched_pace.sv
rtl/hub/hw_sched_stream.sv
rtl/hub/hw_sched_sink.sv
rtl/hub/hw_sched_cq.sv
rtl/hub/hw_sched_regs.sv
rtl/hub/hw_sched.sv
formal/sched/hw_sched_fv_sum.sv
formal/sched/hw_sched_fv.sv
