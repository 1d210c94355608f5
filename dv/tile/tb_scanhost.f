${HW_ROOT}/dv/tile/tb_scanhost.sv
