+incdir+${HW_ROOT}/dv/tile
${HW_ROOT}/dv/tile/tb_lrc.sv
