${HW_ROOT}/rtl/tile/hw_mbist_pkg.sv
${HW_ROOT}/rtl/tile/hw_mbist_seq.sv
${HW_ROOT}/rtl/tile/hw_mbist_cmp.sv
${HW_ROOT}/rtl/tile/hw_mbist.sv
