# Two routers on one link: credits and no interleaving, bounded
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DHW_NO_ASSERT --top hw_rtr_pair \
  hw_pkg.sv hw_fifo.sv hw_rr_arb.sv hw_credit_cnt.sv \
  hw_rtr_route.sv hw_rtr_input.sv hw_rtr_vc_alloc.sv hw_rtr_output.sv hw_rtr.sv \
  hw_rtr_pair.sv
prep -top hw_rtr_pair
flatten
memory_map
opt -full
async2sync
opt_dff -sat
opt -full

[files]
rtl/include/hw_assert.svh
rtl/pkg/hw_pkg.sv
rtl/common/hw_fifo.sv
rtl/common/hw_rr_arb.sv
rtl/common/hw_credit_cnt.sv
rtl/rtr/hw_rtr_route.sv
rtl/rtr/hw_rtr_input.sv
rtl/rtr/hw_rtr_vc_alloc.sv
rtl/rtr/hw_rtr_output.sv
rtl/rtr/hw_rtr.sv
formal/rtr/hw_rtr_pair.sv
