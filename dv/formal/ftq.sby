# Fetch target queue at three entries, which like 48 is not a power of two
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 540

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DCU_SYNTHESIS -DCU_FTQ_DEPTH=3 cu_pkg.sv cu_ftq.sv cu_ftq_props.sv cu_ftq_formal.sv --top cu_ftq_formal
prep -top cu_ftq_formal
# cut the block records down to the bits the properties read, as for the micro-op queue
flatten
memory_map -formal
opt -fast
simplemap
opt_clean
rename -hide w:dut.entries_q* w:dut.meta_q*

[files]
../../rtl/pkg/cu_pkg.sv
../../rtl/ftq/cu_ftq.sv
../../rtl/include/cu_assert.svh
../unit/ftq/cu_ftq_props.sv
cu_ftq_formal.sv
