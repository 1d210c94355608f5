--timescale 1ns/1ps
${HW_ROOT}/dv/gate/tb_gate.sv
