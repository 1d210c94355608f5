+incdir+${HW_ROOT}/rtl/include
+incdir+${HW_ROOT}/dv/rtr
${HW_ROOT}/dv/rtr/hw_fifo_lemmas.sv
${HW_ROOT}/dv/rtr/hw_rtr_input_lemmas.sv
${HW_ROOT}/dv/rtr/hw_rtr_lemmas.sv
${HW_ROOT}/dv/rtr/hw_rtr_link_check.sv
${HW_ROOT}/dv/rtr/hw_rtr_tb_pkg.sv
${HW_ROOT}/dv/rtr/hw_rtr_link_monitor.sv
${HW_ROOT}/dv/rtr/hw_rtr_source.sv
${HW_ROOT}/dv/rtr/hw_rtr_sink.sv
${HW_ROOT}/dv/rtr/tb_mesh.sv
