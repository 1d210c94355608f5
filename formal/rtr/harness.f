-f ${HW_ROOT}/rtl/common.f
-f ${HW_ROOT}/rtl/rtr/rtr.f
${HW_ROOT}/formal/rtr/hw_rtr_pair.sv
${HW_ROOT}/formal/rtr/hw_rtr_single.sv
${HW_ROOT}/formal/rtr/tb_rtr_harness.sv
