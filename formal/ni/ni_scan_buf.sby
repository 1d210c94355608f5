# SCAN packet buffers of the hub-mode NI: read index inside the packet
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 25

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DHW_NO_ASSERT --top hw_ni_scan_buf_fv \
  hw_pkg.sv hw_ni_scan_buf.sv hw_ni_scan_buf_fv.sv
prep -top hw_ni_scan_buf_fv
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
rtl/ni/hw_ni_scan_buf.sv
formal/ni/hw_ni_scan_buf_fv.sv
