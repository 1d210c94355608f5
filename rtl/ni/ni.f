${HW_ROOT}/rtl/ni/hw_ni_pkg.sv
${HW_ROOT}/rtl/ni/hw_ni_inbound.sv
${HW_ROOT}/rtl/ni/hw_ni_scan_buf.sv
${HW_ROOT}/rtl/ni/hw_ni_outbound.sv
${HW_ROOT}/rtl/ni/hw_ni_sink.sv
${HW_ROOT}/rtl/ni/hw_ni_dispatch.sv
${HW_ROOT}/rtl/ni/hw_ni_regs.sv
${HW_ROOT}/rtl/ni/hw_ni_msg.sv
${HW_ROOT}/rtl/ni/hw_ni.sv
