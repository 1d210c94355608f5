+incdir+${HW_ROOT}/dv/ref
${HW_ROOT}/dv/ref/hw_ref_pkg.sv
