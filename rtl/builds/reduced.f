// default build at reduced entry and row counts, for layout and netlist checks
-GUOP_CACHE_EN=1
-GPREFETCH_EN=1
-GINDIRECT_EN=1
+define+CU_FTQ_DEPTH=8
+define+CU_TAGE_ROWS=256
+define+CU_UBTB_ENTRIES=8
+define+CU_BTB_ENTRIES=256
+define+CU_ICACHE_SETS=32
+define+CU_MSHRS=4
+define+CU_ITLB_ENTRIES=16
+define+CU_UC_ROWS=8
+define+CU_RAS_ENTRIES=2
+define+CU_RAS_SPEC_ENTRIES=2
+define+CU_PF_QUEUE_DEPTH=4
+define+CU_PF_RECENT_LINES=2
+define+CU_UPD_ENTRIES=2
+define+CU_FILL_RECORDS=4
+define+CU_FILL_QUEUE_DEPTH=2
