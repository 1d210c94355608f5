+incdir+${HW_ROOT}/dv/pdma
${HW_ROOT}/dv/pdma/tb_pdma.sv
