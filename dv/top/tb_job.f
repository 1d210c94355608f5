--timescale 1ns/1ps
+incdir+${HW_ROOT}/dv/top
${HW_ROOT}/dv/top/tb_job.sv
