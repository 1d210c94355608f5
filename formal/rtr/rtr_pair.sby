# Two routers joined by one link: credits and no interleaving
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DHW_NO_ASSERT --top hw_rtr_pair \
  hw_pkg.sv hw_fifo.sv hw_rr_arb.sv hw_credit_cnt.sv \
  hw_rtr_route.sv hw_rtr_input.sv hw_rtr_output.sv hw_rtr.sv \
  hw_fifo_lemmas.sv hw_rtr_input_lemmas.sv hw_rtr_lemmas.sv \
  hw_rtr_fv_source.sv hw_rtr_fv_sink.sv hw_rtr_link_check.sv hw_rtr_pair.sv
prep -top hw_rtr_pair
flatten
memory_map
opt -full
async2sync
opt_dff -sat
opt -full

[files]
rtl/include/hw_assert.svh
formal/include/hw_fv_reset.svh
rtl/pkg/hw_pkg.sv
rtl/common/hw_fifo.sv
rtl/common/hw_rr_arb.sv
rtl/common/hw_credit_cnt.sv
rtl/rtr/hw_rtr_route.sv
rtl/rtr/hw_rtr_input.sv
rtl/rtr/hw_rtr_output.sv
rtl/rtr/hw_rtr.sv
dv/rtr/hw_fifo_lemmas.sv
dv/rtr/hw_rtr_input_lemmas.sv
dv/rtr/hw_rtr_lemmas.sv
formal/rtr/hw_rtr_fv_source.sv
formal/rtr/hw_rtr_fv_sink.sv
dv/rtr/hw_rtr_link_check.sv
formal/rtr/hw_rtr_pair.sv
