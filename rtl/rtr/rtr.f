${HW_ROOT}/rtl/rtr/hw_rtr_route.sv
${HW_ROOT}/rtl/rtr/hw_rtr_input.sv
${HW_ROOT}/rtl/rtr/hw_rtr_output.sv
${HW_ROOT}/rtl/rtr/hw_rtr.sv
