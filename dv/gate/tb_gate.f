${HW_ROOT}/dv/gate/tb_gate.sv
