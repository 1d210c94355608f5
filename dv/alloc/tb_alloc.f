+incdir+${HW_ROOT}/dv/alloc
${HW_ROOT}/dv/alloc/tb_alloc.sv
