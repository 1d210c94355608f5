${HW_ROOT}/rtl/hub/hw_alloc_pkg.sv
${HW_ROOT}/rtl/hub/hw_alloc_find.sv
${HW_ROOT}/rtl/hub/hw_alloc_store.sv
${HW_ROOT}/rtl/hub/hw_alloc_fuse_port.sv
${HW_ROOT}/rtl/hub/hw_alloc_fuse.sv
${HW_ROOT}/rtl/hub/hw_alloc_dist.sv
${HW_ROOT}/rtl/hub/hw_alloc_pipe.sv
${HW_ROOT}/rtl/hub/hw_alloc_settings.sv
${HW_ROOT}/rtl/hub/hw_alloc_regs.sv
${HW_ROOT}/rtl/hub/hw_alloc.sv
