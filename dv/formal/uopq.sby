# Micro-op queue with a window of four FTQ entries, at 32 entries, where blocks
# of 17 micro-ops fit, and at 8 entries, where the head wraps within the bound.
[tasks]
bmc
cover
bmc8
cover8

[options]
bmc: mode bmc
bmc: depth 4
bmc8: mode bmc
bmc8: depth 5
cover: mode cover
cover: depth 10
cover8: mode cover
cover8: depth 8
timeout 540

[engines]
bmc: abc bmc3
bmc8: abc bmc3
cover: smtbmc yices
cover8: smtbmc yices

[script]
bmc: read_slang -DFORMAL -DCU_SYNTHESIS -DCU_UOPQ_DEPTH=32 -DCU_FTQ_DEPTH=4 cu_pkg.sv cu_uopq_pkg.sv cu_uopq_bank.sv cu_uopq.sv cu_uopq_props.sv cu_uopq_formal.sv --top cu_uopq_formal
cover: read_slang -DFORMAL -DCU_SYNTHESIS -DCU_UOPQ_DEPTH=32 -DCU_FTQ_DEPTH=4 cu_pkg.sv cu_uopq_pkg.sv cu_uopq_bank.sv cu_uopq.sv cu_uopq_props.sv cu_uopq_formal.sv --top cu_uopq_formal
bmc8: read_slang -DFORMAL -DCU_SYNTHESIS -DCU_UOPQ_DEPTH=8 -DCU_FTQ_DEPTH=4 cu_pkg.sv cu_uopq_pkg.sv cu_uopq_bank.sv cu_uopq.sv cu_uopq_props.sv cu_uopq_formal.sv --top cu_uopq_formal
cover8: read_slang -DFORMAL -DCU_SYNTHESIS -DCU_UOPQ_DEPTH=8 -DCU_FTQ_DEPTH=4 cu_pkg.sv cu_uopq_pkg.sv cu_uopq_bank.sv cu_uopq.sv cu_uopq_props.sv cu_uopq_formal.sv --top cu_uopq_formal
prep -top cu_uopq_formal
# Cut the micro-op payload down to the bits the properties read before the
# AIG is built, or the unused fields of every entry dominate the run time. The
# array words are hidden because the witness of a mapped memory cannot be read
# back into a trace.
flatten
memory_map -formal
opt -fast
simplemap
opt_clean
rename -hide w:dut.g_bank*.mem_q* w:dut.tail_after_q*

[files]
../../rtl/pkg/cu_pkg.sv
../../rtl/slow/cu_uopq_pkg.sv
../../rtl/slow/cu_uopq_bank.sv
../../rtl/slow/cu_uopq.sv
../../rtl/include/cu_assert.svh
../unit/uopq/cu_uopq_props.sv
cu_uopq_formal.sv
