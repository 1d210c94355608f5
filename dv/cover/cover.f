${HW_ROOT}/dv/cover/hw_access_cover.sv
${HW_ROOT}/dv/cover/hw_sched_cover.sv
${HW_ROOT}/dv/cover/hw_pdma_cover.sv
${HW_ROOT}/dv/cover/hw_alloc_cover.sv
${HW_ROOT}/dv/cover/hw_ni_cover.sv
${HW_ROOT}/dv/cover/hw_rtr_cover.sv
${HW_ROOT}/dv/cover/hw_scanhost_cover.sv
${HW_ROOT}/dv/cover/hw_mbist_cover.sv
${HW_ROOT}/dv/cover/hw_bira_cover.sv
${HW_ROOT}/dv/cover/hw_lrc_cover.sv
