${HW_ROOT}/rtl/hub/hw_access_pkg.sv
${HW_ROOT}/rtl/hub/hw_access_tap.sv
${HW_ROOT}/rtl/hub/hw_access_cdc_tck.sv
${HW_ROOT}/rtl/hub/hw_access_cdc_clk.sv
${HW_ROOT}/rtl/hub/hw_access_apb.sv
${HW_ROOT}/rtl/hub/hw_access_regs.sv
${HW_ROOT}/rtl/hub/hw_access.sv
