${HW_ROOT}/dv/tile/tb_ni.sv
