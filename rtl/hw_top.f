-f ${HW_ROOT}/rtl/common.f
-f ${HW_ROOT}/rtl/rtr/rtr.f
-f ${HW_ROOT}/rtl/ni/ni.f
-f ${HW_ROOT}/rtl/tile/scanhost.f
-f ${HW_ROOT}/rtl/tile/mbist.f
-f ${HW_ROOT}/rtl/tile/bira.f
-f ${HW_ROOT}/rtl/tile/lrc.f
-f ${HW_ROOT}/rtl/hub/access.f
-f ${HW_ROOT}/rtl/hub/sched.f
-f ${HW_ROOT}/rtl/hub/pdma.f
-f ${HW_ROOT}/rtl/hub/alloc.f
${HW_ROOT}/rtl/top/hw_tile.sv
${HW_ROOT}/rtl/top/hw_hub.sv
${HW_ROOT}/rtl/top/hw_top.sv
