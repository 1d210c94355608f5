${HW_ROOT}/rtl/tile/hw_lrc_pkg.sv
${HW_ROOT}/rtl/tile/hw_lrc_table.sv
${HW_ROOT}/rtl/tile/hw_lrc_mailbox.sv
${HW_ROOT}/rtl/tile/hw_lrc_chain.sv
${HW_ROOT}/rtl/tile/hw_lrc_regs.sv
${HW_ROOT}/rtl/tile/hw_lrc.sv
