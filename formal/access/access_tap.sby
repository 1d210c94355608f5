# Fabric request through a TAP reset that meets any TCK edge, bounded at 40 cycles
[tasks]
bmc
cover
scan_bmc scan
scan_cover scan

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 28
scan_bmc: mode bmc
scan_bmc: depth 80
scan_cover: mode cover
scan_cover: depth 56
scan: multiclock on

[engines]
~scan_bmc: smtbmc yices
scan_bmc: abc bmc3

[script]
~scan: read_slang -DFORMAL -DHW_NO_ASSERT --top hw_access_tap_fv \
scan: read_slang -DFORMAL -DFORMAL_MULTICLOCK -DHW_NO_ASSERT -G TestMode=1 --top hw_access_tap_fv \
  hw_pkg.sv hw_access_pkg.sv hw_rst_sync.sv hw_sync_fv.sv hw_access_ack_fv.sv hw_access_tck_check_fv.sv \
  hw_access_tap.sv hw_access_cdc_tck.sv hw_access_tap_fv.sv
prep -top hw_access_tap_fv
scan: formalff -clk2ff w:f_step_tck_q %ci1 t:$dff %i
flatten
setundef -undriven -anyseq
~scan: async2sync
opt -full

[files]
rtl/include/hw_assert.svh
rtl/pkg/hw_pkg.sv
rtl/hub/hw_access_pkg.sv
rtl/common/hw_rst_sync.sv
formal/access/hw_sync_fv.sv
formal/access/hw_access_ack_fv.sv
formal/access/hw_access_tck_check_fv.sv
rtl/hub/hw_access_tap.sv
rtl/hub/hw_access_cdc_tck.sv
formal/access/hw_access_tap_fv.sv
