${HW_ROOT}/rtl/hub/hw_pdma_pkg.sv
${HW_ROOT}/rtl/hub/hw_pdma_regs.sv
${HW_ROOT}/rtl/hub/hw_pdma_ring.sv
${HW_ROOT}/rtl/hub/hw_pdma_read.sv
${HW_ROOT}/rtl/hub/hw_pdma_slots.sv
${HW_ROOT}/rtl/hub/hw_pdma_stage.sv
${HW_ROOT}/rtl/hub/hw_pdma_log.sv
${HW_ROOT}/rtl/hub/hw_pdma_write.sv
${HW_ROOT}/rtl/hub/hw_pdma.sv
