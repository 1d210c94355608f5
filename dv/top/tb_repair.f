--timescale 1ns/1ps
+incdir+${HW_ROOT}/dv/top
${HW_ROOT}/dv/top/tb_repair_latency.sv
${HW_ROOT}/dv/top/tb_repair.sv
