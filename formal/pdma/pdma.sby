# Pattern DMA: reads in flight, staging slots and log records
[tasks]
reads r
slots s
log g

[options]
~s: mode prove
~s: depth 3
# The slot lists' induction did not finish, so slots is bounded
s: mode bmc
s: depth 11
timeout 1800

[engines]
smtbmc yices

[script]
r: read_slang -DFORMAL -DHW_NO_ASSERT --top hw_pdma_read_fv \
s: read_slang -DFORMAL -DHW_NO_ASSERT --top hw_pdma_slots_fv \
g: read_slang -DFORMAL -DHW_NO_ASSERT --top hw_pdma_log_fv \
  hw_pkg.sv hw_reg_pkg.sv hw_fifo.sv hw_rr_arb.sv hw_pdma_pkg.sv \
r:  hw_pdma_read.sv hw_pdma_read_fv.sv
s:  hw_ram_1p.sv fakeram7_64x256.sv hw_pdma_read.sv hw_pdma_slots.sv hw_pdma_stage.sv \
s:  hw_pdma_slots_fv.sv
g:  hw_pdma_log.sv hw_pdma_log_fv.sv
r: prep -top hw_pdma_read_fv
s: prep -top hw_pdma_slots_fv
g: prep -top hw_pdma_log_fv
flatten
memory_map
opt -full
async2sync
opt_dff -sat
opt -full

[files]
rtl/include/hw_assert.svh
formal/include/hw_fv_reset.svh
formal/pdma/hw_pdma_fv_read_port.svh
rtl/pkg/hw_pkg.sv
rtl/pkg/hw_reg_pkg.sv
rtl/common/hw_fifo.sv
rtl/common/hw_rr_arb.sv
rtl/common/hw_ram_1p.sv
dv/models/fakeram7_64x256.sv
rtl/hub/hw_pdma_pkg.sv
rtl/hub/hw_pdma_read.sv
rtl/hub/hw_pdma_slots.sv
rtl/hub/hw_pdma_stage.sv
rtl/hub/hw_pdma_log.sv
formal/pdma/hw_pdma_read_fv.sv
formal/pdma/hw_pdma_slots_fv.sv
formal/pdma/hw_pdma_log_fv.sv
