+incdir+${HW_ROOT}/dv/alloc
${HW_ROOT}/dv/alloc/tb_alloc_answers.sv
${HW_ROOT}/dv/alloc/tb_alloc.sv
