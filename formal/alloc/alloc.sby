# Allocator between abstract caches and fuse macro: ownership, quota, answers
[tasks]
prove
induct
induct8
reach
cover

[options]
prove: mode prove
prove: depth 3
induct: mode prove
induct: depth 4
induct8: mode prove
induct8: depth 4
reach: mode cover
reach: depth 44
cover: mode cover
cover: depth 52

[engines]
prove: smtbmc bitwuzla
induct: smtbmc yices
induct8: smtbmc yices
reach: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DHW_NO_ASSERT -DALLOC_FV_OWNERSHIP -DALLOC_FV_ANSWERS -DALLOC_FV_LEMMAS -DALLOC_FV_ANSWER_LEMMAS -DALLOC_FV_OWNERSHIP_LEMMAS --top hw_alloc_fv \
induct: read_slang -DFORMAL -DHW_NO_ASSERT -DALLOC_FV_QUOTA -DALLOC_FV_LEMMAS --top hw_alloc_fv \
induct8: read_slang -DFORMAL -DHW_NO_ASSERT -DALLOC_FV_QUOTA -DALLOC_FV_LEMMAS -G FuseRecords=8 --top hw_alloc_fv \
reach: read_slang -DFORMAL -DHW_NO_ASSERT -DALLOC_FV_ANSWERS -DALLOC_FV_ANSWER_COVERS --top hw_alloc_fv \
cover: read_slang -DFORMAL -DHW_NO_ASSERT -G FuseRecords=2 --top hw_alloc_fv \
  hw_pkg.sv hw_reg_pkg.sv hw_fifo.sv hw_secded_enc.sv hw_secded_dec.sv hw_reg_answer.sv \
  hw_alloc_pkg.sv hw_alloc_find.sv hw_alloc_store.sv hw_alloc_fuse_port.sv hw_alloc_fuse.sv \
  hw_alloc_dist.sv hw_alloc_pipe.sv hw_alloc_settings.sv hw_alloc_regs.sv hw_alloc.sv \
  hw_alloc_fv.sv
prep -top hw_alloc_fv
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
rtl/pkg/hw_reg_pkg.sv
rtl/common/hw_fifo.sv
rtl/common/hw_secded_enc.sv
rtl/common/hw_secded_dec.sv
rtl/common/hw_reg_answer.sv
rtl/hub/hw_alloc_pkg.sv
rtl/hub/hw_alloc_find.sv
rtl/hub/hw_alloc_store.sv
rtl/hub/hw_alloc_fuse_port.sv
rtl/hub/hw_alloc_fuse.sv
rtl/hub/hw_alloc_dist.sv
rtl/hub/hw_alloc_pipe.sv
rtl/hub/hw_alloc_settings.sv
rtl/hub/hw_alloc_regs.sv
rtl/hub/hw_alloc.sv
formal/alloc/hw_alloc_fv.sv
