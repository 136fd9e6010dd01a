// Culiacan-IFU sources, paths relative to the repository root
rtl/pkg/cu_pkg.sv
rtl/pkg/cu_insn_pkg.sv
rtl/hist/cu_tage_pkg.sv
rtl/icache/cu_icache_pkg.sv
rtl/pred/cu_pred_pkg.sv
rtl/uc/cu_uc_pkg.sv
rtl/uc/cu_uc_fill_pkg.sv
rtl/slow/cu_uopq_pkg.sv
rtl/mem/cu_ram_1p.sv
rtl/pred/cu_ubtb.sv
rtl/pred/cu_btb.sv
rtl/pred/cu_ind.sv
rtl/pred/cu_pred_update.sv
rtl/pred/cu_pred.sv
rtl/hist/cu_ghist.sv
rtl/hist/cu_bim.sv
rtl/hist/cu_tage_table.sv
rtl/hist/cu_tage.sv
rtl/hist/cu_ras.sv
rtl/ftq/cu_ftq.sv
rtl/ftq/cu_early_arb.sv
rtl/ftq/cu_recovery.sv
rtl/itlb/cu_pmp.sv
rtl/itlb/cu_itlb.sv
rtl/itlb/cu_csr.sv
rtl/icache/cu_icache_tags.sv
rtl/icache/cu_icache_mshr.sv
rtl/icache/cu_icache.sv
rtl/icache/cu_prefetch.sv
rtl/slow/cu_align.sv
rtl/slow/cu_pdcheck.sv
rtl/slow/cu_predecode.sv
rtl/decode/cu_rvc_expand.sv
rtl/decode/cu_decoder.sv
rtl/decode/cu_decode.sv
rtl/uc/cu_uc_fill_lru.sv
rtl/uc/cu_uc_fill_collect.sv
rtl/uc/cu_uc_fill_write.sv
rtl/uc/cu_uc_fill.sv
rtl/uc/cu_uc_lookup.sv
rtl/uc/cu_uc_read.sv
rtl/uc/cu_uc.sv
rtl/slow/cu_uopq_bank.sv
rtl/slow/cu_uopq.sv
rtl/cu_ifu.sv
