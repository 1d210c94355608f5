${HW_ROOT}/dv/tile/tb_mbist.sv
