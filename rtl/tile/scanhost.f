${HW_ROOT}/rtl/tile/hw_scanhost_pkg.sv
${HW_ROOT}/rtl/tile/hw_scanhost_issue.sv
${HW_ROOT}/rtl/tile/hw_scanhost_cmp.sv
${HW_ROOT}/rtl/tile/hw_scanhost.sv
