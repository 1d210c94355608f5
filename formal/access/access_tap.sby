# Fabric request through a TAP reset that meets any TCK edge, bounded at 40 cycles
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 28

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DHW_NO_ASSERT --top hw_access_tap_fv \
  hw_pkg.sv hw_access_pkg.sv hw_rst_sync.sv hw_sync_fv.sv hw_access_ack_fv.sv \
  hw_access_tap.sv hw_access_cdc_tck.sv hw_access_tap_fv.sv
prep -top hw_access_tap_fv
flatten
setundef -undriven -anyseq
async2sync
opt -full

[files]
rtl/include/hw_assert.svh
rtl/pkg/hw_pkg.sv
rtl/hub/hw_access_pkg.sv
rtl/common/hw_rst_sync.sv
formal/access/hw_sync_fv.sv
formal/access/hw_access_ack_fv.sv
rtl/hub/hw_access_tap.sv
rtl/hub/hw_access_cdc_tck.sv
formal/access/hw_access_tap_fv.sv
