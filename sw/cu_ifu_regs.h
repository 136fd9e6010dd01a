/* Register addresses and fields of the Culiacan-IFU register port */
#ifndef CU_IFU_REGS_H
#define CU_IFU_REGS_H

/* satp shadow */
#define CU_SATP_ADDR 0x180u
#define CU_SATP_MODE_SHIFT 60u
#define CU_SATP_MODE_MASK 0xF000000000000000ull
#define CU_SATP_ASID_SHIFT 44u
#define CU_SATP_ASID_MASK 0x0FFFF00000000000ull
#define CU_SATP_PPN_SHIFT 0u
#define CU_SATP_PPN_MASK 0x00000FFFFFFFFFFFull
#define CU_SATP_MODE_BARE 0u
#define CU_SATP_MODE_SV39 8u
#define CU_SATP_MODE_SV48 9u

/* PMP shadows: pmpcfg0 and pmpcfg2 hold one byte per entry */
#define CU_PMPCFG0_ADDR 0x3A0u
#define CU_PMPCFG2_ADDR 0x3A2u
#define CU_PMPADDR_BASE_ADDR 0x3B0u
#define CU_PMPADDR_ADDR(n) (CU_PMPADDR_BASE_ADDR + (n))
#define CU_PMP_ENTRIES 16u
#define CU_PMP_CFG_SHIFT(n) (((n) % 8u) * 8u)
#define CU_PMP_CFG_R 0x01u
#define CU_PMP_CFG_W 0x02u
#define CU_PMP_CFG_X 0x04u
#define CU_PMP_CFG_A_SHIFT 3u
#define CU_PMP_CFG_A_MASK 0x18u
#define CU_PMP_CFG_A_OFF 0u
#define CU_PMP_CFG_A_TOR 1u
#define CU_PMP_CFG_A_NA4 2u
#define CU_PMP_CFG_A_NAPOT 3u
#define CU_PMP_CFG_L 0x80u
#define CU_PMPADDR_MASK 0x003FFFFFFFFFFFFFull
/* 64-byte grain: A = NA4 is stored as OFF, and pmpaddr reads bits 2:0 as ones
   while NAPOT and bits 3:0 as zeros while OFF or TOR */
#define CU_PMP_GRAIN_BYTES 64u

/* cuctrl, bits 63:2 read 0 and ignore writes */
#define CU_CTRL_ADDR 0x7C0u
#define CU_CTRL_UOP_CACHE_EN_SHIFT 0u
#define CU_CTRL_UOP_CACHE_EN_MASK 0x1ull
#define CU_CTRL_PREFETCH_EN_SHIFT 1u
#define CU_CTRL_PREFETCH_EN_MASK 0x2ull

/* Event counters, 64 bits each. A read returns the events counted before its
   handshake cycle, and cupathswitch counts one cycle after the delivery. A
   write answers with error, as it does at 0xFCE and 0xFCF, which read 0. */
#define CU_EVENT_BASE_ADDR 0xFC0u
#define CU_EVENT_COUNT 16u
#define CU_BLOCKS_ADDR 0xFC0u /* FTQ writes, dropped blocks included */
#define CU_OVERRIDES_ADDR 0xFC1u
#define CU_REDIRECTS_ADDR 0xFC2u
#define CU_ICMISS_ADDR 0xFC3u
#define CU_UOPS_ADDR 0xFC4u
#define CU_ITLBMISS_ADDR 0xFC5u /* one per translation missing either page */
#define CU_EARLY_ADDR 0xFC6u
#define CU_IDLE_ADDR 0xFC7u
#define CU_UCBLOCKS_ADDR 0xFC8u
#define CU_PATHSWITCH_ADDR 0xFC9u
#define CU_ICSTALL_ADDR 0xFCAu
#define CU_PFREQ_ADDR 0xFCBu
#define CU_PFDROP_ADDR 0xFCCu
#define CU_PMPDENY_ADDR 0xFCDu

#endif /* CU_IFU_REGS_H */
