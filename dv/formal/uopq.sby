# Micro-op queue at 32 entries with a window of four FTQ entries. 32 is the
# smallest depth at which the fast-path lane select of cu_uopq elaborates.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 4
cover: mode cover
cover: depth 10
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DCU_SYNTHESIS -DCU_UOPQ_DEPTH=32 -DCU_FTQ_DEPTH=4 cu_pkg.sv cu_uopq.sv cu_uopq_props.sv cu_uopq_formal.sv --top cu_uopq_formal
prep -top cu_uopq_formal
# Cut the micro-op payload down to the bits the properties read before the
# AIG is built, or the unused fields of 32 entries dominate the run time. The
# array words are hidden because the witness of a mapped memory cannot be read
# back into a trace.
flatten
memory_map -formal
opt -fast
simplemap
opt_clean
rename -hide w:dut.mem_q* w:dut.tail_after_q*

[files]
../../rtl/pkg/cu_pkg.sv
../../rtl/slow/cu_uopq.sv
../../rtl/include/cu_assert.svh
../unit/uopq/cu_uopq_props.sv
cu_uopq_formal.sv
