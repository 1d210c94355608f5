-f ${HW_ROOT}/rtl/common.f
-f ${HW_ROOT}/rtl/rtr/rtr.f
-f ${HW_ROOT}/rtl/ni/ni.f
${HW_ROOT}/dv/rtr/hw_fifo_lemmas.sv
${HW_ROOT}/dv/rtr/hw_rtr_input_lemmas.sv
${HW_ROOT}/dv/rtr/hw_rtr_lemmas.sv
${HW_ROOT}/dv/rtr/hw_rtr_link_check.sv
${HW_ROOT}/formal/rtr/hw_rtr_fv_source.sv
${HW_ROOT}/formal/rtr/hw_rtr_fv_sink.sv
${HW_ROOT}/formal/rtr/hw_rtr_single.sv
${HW_ROOT}/formal/rtr/hw_rtr_pair.sv
${HW_ROOT}/formal/rtr/hw_rtr_ni.sv
${HW_ROOT}/formal/rtr/tb_rtr_harness.sv
