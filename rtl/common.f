+incdir+${HW_ROOT}/rtl/include
${HW_ROOT}/rtl/pkg/hw_pkg.sv
${HW_ROOT}/rtl/pkg/hw_reg_pkg.sv
${HW_ROOT}/rtl/common/hw_sync.sv
${HW_ROOT}/rtl/common/hw_rst_sync.sv
${HW_ROOT}/rtl/common/hw_clk_gate.sv
${HW_ROOT}/rtl/common/hw_ram_1p.sv
${HW_ROOT}/rtl/common/hw_fifo.sv
${HW_ROOT}/rtl/common/hw_rr_arb.sv
${HW_ROOT}/rtl/common/hw_credit_cnt.sv
${HW_ROOT}/rtl/common/hw_reg_answer.sv
${HW_ROOT}/rtl/common/hw_secded_enc.sv
${HW_ROOT}/rtl/common/hw_secded_dec.sv
