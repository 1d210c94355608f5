${HW_ROOT}/dv/bfm/hw_jtag_host.sv
${HW_ROOT}/dv/bfm/hw_apb_host.sv
${HW_ROOT}/dv/bfm/hw_axi_mem.sv
