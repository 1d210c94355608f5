${HW_ROOT}/dv/models/hw_scan_chain_model.sv
${HW_ROOT}/dv/models/hw_sram_pkg.sv
${HW_ROOT}/dv/models/hw_cluster_model.sv
${HW_ROOT}/dv/models/hw_fuse_model.sv
${HW_ROOT}/dv/models/hw_repair_chain_model.sv
${HW_ROOT}/dv/models/hw_power_switch.sv
