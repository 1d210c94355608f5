--timescale 1ns/1ps
+incdir+${HW_ROOT}/dv/top
${HW_ROOT}/dv/top/hw_harness_pkg.sv
${HW_ROOT}/dv/top/hw_rtr_probe.sv
${HW_ROOT}/dv/top/hw_tile_probe.sv
${HW_ROOT}/dv/top/hw_sched_probe.sv
${HW_ROOT}/dv/top/hw_pdma_probe.sv
${HW_ROOT}/dv/top/hw_top_harness.sv
${HW_ROOT}/dv/top/tb_repair_latency.sv
${HW_ROOT}/dv/top/tb_share_monitor.sv
${HW_ROOT}/dv/top/tb_top.sv
