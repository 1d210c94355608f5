${HW_ROOT}/rtl/hub/hw_sched_pkg.sv
${HW_ROOT}/rtl/hub/hw_sched_host.sv
${HW_ROOT}/rtl/hub/hw_sched_fence.sv
${HW_ROOT}/rtl/hub/hw_sched_cluster.sv
${HW_ROOT}/rtl/hub/hw_sched_age.sv
${HW_ROOT}/rtl/hub/hw_sched_job.sv
${HW_ROOT}/rtl/hub/hw_sched_jq.sv
${HW_ROOT}/rtl/hub/hw_sched_drr.sv
${HW_ROOT}/rtl/hub/hw_sched_pace.sv
${HW_ROOT}/rtl/hub/hw_sched_stream.sv
${HW_ROOT}/rtl/hub/hw_sched_sink.sv
${HW_ROOT}/rtl/hub/hw_sched_cq.sv
${HW_ROOT}/rtl/hub/hw_sched_regs.sv
${HW_ROOT}/rtl/hub/hw_sched.sv
