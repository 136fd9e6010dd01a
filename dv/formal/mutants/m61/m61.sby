# Equivalence of cu_uc_fill_write and its copy with mutant M61 by induction
# over one step, and reachability of the cases it covers. run.sh writes the
# mutated copy and gathers the files next to this one.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DCU_SYNTHESIS cu_pkg.sv cu_tage_pkg.sv cu_icache_pkg.sv cu_pred_pkg.sv cu_uc_pkg.sv cu_uc_fill_pkg.sv cu_uc_fill_write.sv cu_uc_fill_write_m61.sv cu_uc_fill_write_m61_formal.sv --top cu_uc_fill_write_m61_formal
prep -top cu_uc_fill_write_m61_formal

[files]
cu_pkg.sv
cu_tage_pkg.sv
cu_icache_pkg.sv
cu_pred_pkg.sv
cu_uc_pkg.sv
cu_uc_fill_pkg.sv
cu_assert.svh
cu_uc_fill_write.sv
cu_uc_fill_write_m61.sv
cu_uc_fill_write_m61_formal.sv
