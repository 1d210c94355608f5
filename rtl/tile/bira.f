${HW_ROOT}/rtl/tile/hw_bira_pkg.sv
${HW_ROOT}/rtl/tile/hw_bira_list.sv
${HW_ROOT}/rtl/tile/hw_bira_search.sv
${HW_ROOT}/rtl/tile/hw_bira.sv
