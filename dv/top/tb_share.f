--timescale 1ns/1ps
+incdir+${HW_ROOT}/dv/top
${HW_ROOT}/dv/top/tb_share_monitor.sv
${HW_ROOT}/dv/top/tb_share.sv
