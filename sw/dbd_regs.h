#ifndef DBD_REGS_H
#define DBD_REGS_H

/* APB regions, selected by address bits 19:16 */
#define DBD_REGION_REGS       0x00000u
#define DBD_REGION_MF_CAL     0x10000u
#define DBD_REGION_BTP_PLAN   0x20000u
#define DBD_REGION_DET_UW     0x30000u
#define DBD_REGION_HDR_MODCOD 0x40000u
#define DBD_REGION_LDPC       0x50000u

/* Global registers */
#define DBD_ID                0x000u
#define DBD_ID_VALUE          0x44424D01u
#define DBD_CTRL              0x004u
#define DBD_CTRL_AXI_STOP     (1u << 0)
#define DBD_STATUS            0x008u
#define DBD_STATUS_AXI_IDLE   (1u << 0)
#define DBD_DET_ETA           0x00Cu
#define DBD_DET_ETA_MASK      0xFFFFu
#define DBD_HDR_DMAX          0x010u
#define DBD_HDR_DMAX_MASK     0x7u
#define DBD_MF_OVF            0x014u
#define DBD_IRQ               0x018u

/* Carrier registers, carrier c at 0x100 + 0x20 c */
#define DBD_CAR(c)            (0x100u + 0x20u * (unsigned)(c))
#define DBD_CAR_CTRL(c)       (DBD_CAR(c) + 0x00u)
#define DBD_CAR_CTRL_EN       (1u << 0)
#define DBD_CAR_CTRL_DECIM_SHIFT   1
#define DBD_CAR_CTRL_DECIM_MASK    (0x7u << 1)
#define DBD_CAR_CTRL_ROLLOFF_SHIFT 4
#define DBD_CAR_CTRL_ROLLOFF_MASK  (0x3u << 4)
#define DBD_CAR_CTRL_UWSEL_SHIFT   6
#define DBD_CAR_CTRL_UWSEL_MASK    (0x3u << 6)
#define DBD_CAR_CTRL_L0_SHIFT      8
#define DBD_CAR_CTRL_L0_MASK       (0x7Fu << 8)
#define DBD_CAR_CTRL_WIN_SHIFT     16
#define DBD_CAR_CTRL_WIN_MASK      (0x1Fu << 16)
#define DBD_CAR_CTRL_LOOP_SHIFT    24
#define DBD_CAR_CTRL_LOOP_MASK     (0xFFu << 24)
#define DBD_CAR_NCO(c)        (DBD_CAR(c) + 0x04u)
#define DBD_CAR_MFSTEP(c)     (DBD_CAR(c) + 0x08u)
#define DBD_CAR_CPS(c)        (DBD_CAR(c) + 0x0Cu)
#define DBD_CAR_CPS_MASK      0xFFFFFFu
#define DBD_CAR_DUEOFS(c)     (DBD_CAR(c) + 0x10u)
#define DBD_CAR_DUEOFS_MASK   0xFFFFFFu
#define DBD_CAR_REGION(c)     (DBD_CAR(c) + 0x14u)
#define DBD_CAR_REGION_BASE_MASK   0x7FFu
#define DBD_CAR_REGION_SIZE_SHIFT  16
#define DBD_CAR_REGION_SIZE_MASK   (0xFFFu << 16)
#define DBD_CAR_OVF_COUNT(c)  (DBD_CAR(c) + 0x18u)
#define DBD_CAR_FDELAY(c)     (DBD_CAR(c) + 0x1Cu)
#define DBD_CAR_FDELAY_MASK   0xFFu

/* VNO registers, VNO v at 0x400 + 0x40 v */
#define DBD_VNO(v)            (0x400u + 0x40u * (unsigned)(v))
#define DBD_VNO_CTRL(v)       (DBD_VNO(v) + 0x00u)
#define DBD_VNO_CTRL_EN       (1u << 0)
#define DBD_VNO_CTRL_RESTART  (1u << 1)
#define DBD_VNO_STATUS(v)     (DBD_VNO(v) + 0x04u)
#define DBD_VNO_STATUS_RECORD    (1u << 0)
#define DBD_VNO_STATUS_BUS_ERROR (1u << 1)
#define DBD_VNO_STATUS_DROP      (1u << 2)
#define DBD_VNO_STATUS_HALTED    (1u << 8)
#define DBD_VNO_STATUS_DRAINED   (1u << 9)
#define DBD_VNO_IRQ_MASK(v)   (DBD_VNO(v) + 0x08u)
#define DBD_VNO_QUOTA(v)      (DBD_VNO(v) + 0x0Cu)
#define DBD_VNO_QUOTA_MASK    0x7Fu
#define DBD_VNO_QUANTUM(v)    (DBD_VNO(v) + 0x10u)
#define DBD_VNO_QUANTUM_MASK  0xFFFFFu
#define DBD_VNO_ICAP(v)       (DBD_VNO(v) + 0x14u)
#define DBD_VNO_ICAP_MASK     0x3Fu
#define DBD_RING_BASE(v)      (DBD_VNO(v) + 0x18u)
#define DBD_RING_BASE_MASK    0xFFFFFFC0u
#define DBD_RING_CFG(v)       (DBD_VNO(v) + 0x1Cu)
#define DBD_RING_CFG_LOG2_MASK     0xFu
#define DBD_RING_CFG_STRIDE_SHIFT  8
#define DBD_RING_CFG_STRIDE_MASK   (0xFFu << 8)
#define DBD_RING_PROD(v)      (DBD_VNO(v) + 0x20u)
#define DBD_RING_CONS(v)      (DBD_VNO(v) + 0x24u)
#define DBD_RING_INDEX_MASK   0xFFFFu
#define DBD_VNO_PAGES(v)      (DBD_VNO(v) + 0x28u)

/* Statistics, counter k of VNO v at 0x800 + 0x40 v + 4 k */
#define DBD_STAT(v, k)        (0x800u + 0x40u * (unsigned)(v) + 4u * (unsigned)(k))
#define DBD_STAT_WINDOW        0
#define DBD_STAT_DETECT        1
#define DBD_STAT_NO_DETECT     2
#define DBD_STAT_PLAN_CONFLICT 3
#define DBD_STAT_CAR_DISABLED  4
#define DBD_STAT_OVERRUN       5
#define DBD_STAT_HDR_ERROR     6
#define DBD_STAT_HDR_MISMATCH  7
#define DBD_STAT_QUOTA         8
#define DBD_STAT_FLUSHED       9
#define DBD_STAT_BUS_ERROR     10
#define DBD_STAT_RECORD        11
#define DBD_STAT_CRC_FAIL      12
#define DBD_STAT_DEC_CLOCKS    13
#define DBD_STAT_DEC_ITERS     14
#define DBD_STAT_OUT_OF_ORDER  15

/* mf calendar: entry e at DBD_REGION_MF_CAL + 4 e */
#define DBD_CAL_ENTRIES       64u
#define DBD_CAL_ENTRY(e)      (4u * (unsigned)(e))
#define DBD_CAL_ENTRY_CAR_MASK     0x7u
#define DBD_CAL_ENTRY_EN           (1u << 3)

/* Burst time plan: entry e and the plan registers of VNO v in DBD_REGION_BTP_PLAN */
#define DBD_PLAN_ENTRIES      2048u
#define DBD_PLAN_LO(e)        (8u * (unsigned)(e))
#define DBD_PLAN_HI(e)        (8u * (unsigned)(e) + 4u)
#define DBD_PLAN_VNO(v)       (0x4000u + 0x20u * (unsigned)(v))
#define DBD_PLAN_BASE(v)      (DBD_PLAN_VNO(v) + 0x00u)
#define DBD_PLAN_BASE_MASK    0x7FFu
#define DBD_PLAN_CAP(v)       (DBD_PLAN_VNO(v) + 0x04u)
#define DBD_PLAN_CAP_MASK     0x7FFu
#define DBD_PLAN_CAP_MAX      1024u
#define DBD_PLAN_CTRL(v)      (DBD_PLAN_VNO(v) + 0x08u)
#define DBD_PLAN_CTRL_SWAP    (1u << 0)
#define DBD_PLAN_STATUS(v)    (DBD_PLAN_VNO(v) + 0x0Cu)
#define DBD_PLAN_STATUS_ACTIVE     (1u << 0)
#define DBD_PLAN_STATUS_SCAN_BANK  (1u << 1)
#define DBD_PLAN_STATUS_SCANNING   (1u << 2)
#define DBD_PLAN_COUNT0(v)    (DBD_PLAN_VNO(v) + 0x10u)
#define DBD_PLAN_COUNT1(v)    (DBD_PLAN_VNO(v) + 0x14u)
#define DBD_PLAN_COUNT_MASK   0x7FFu

/* Plan entry, 64 bits. Write PLAN_LO(e) and then PLAN_HI(e), because the PLAN_HI write stores the
   entry with whatever low word was written last. */
#define DBD_PLAN_ENTRY_START_MASK    0xFFFFFFull
#define DBD_PLAN_ENTRY_LEN_SHIFT     24
#define DBD_PLAN_ENTRY_LEN_MASK      (0xFFFFull << 24)
#define DBD_PLAN_ENTRY_MCMASK_SHIFT  40
#define DBD_PLAN_ENTRY_MCMASK_MASK   (0xFFull << 40)
#define DBD_PLAN_ENTRY_CAR_SHIFT     48
#define DBD_PLAN_ENTRY_CAR_MASK      (0x7ull << 48)

/* UW table: word w of entry u in DBD_REGION_DET_UW, 2 bits per QPSK symbol */
#define DBD_UW_ENTRIES        4u
#define DBD_UW_WORDS          6u
#define DBD_UW(u, w)          (0x20u * (unsigned)(u) + 4u * (unsigned)(w))
#define DBD_UW_SYMBOL(u, k)   DBD_UW(u, (unsigned)(k) / 16u)
#define DBD_UW_SYMBOL_SHIFT(k)     (2u * ((unsigned)(k) % 16u))
#define DBD_UW_SYMBOL_MASK         0x3u

/* MODCOD table: entry e at DBD_REGION_HDR_MODCOD + 4 e */
#define DBD_MODCOD_ENTRIES    8u
#define DBD_MODCOD(e)         (4u * (unsigned)(e))
#define DBD_MODCOD_MOD_MASK        0x3u
#define DBD_MODCOD_MOD_QPSK        0u
#define DBD_MODCOD_MOD_8PSK        1u
#define DBD_MODCOD_MOD_16APSK      2u
#define DBD_MODCOD_CODE_SHIFT      2
#define DBD_MODCOD_CODE_MASK       (0xFu << 2)
#define DBD_MODCOD_RING_SHIFT      6
#define DBD_MODCOD_RING_MASK       (0xFFu << 6)
#define DBD_MODCOD_LONG            (1u << 14)
#define DBD_MODCOD_VALID           (1u << 16)

/* LDPC region: matrix RAM entry a at DBD_REGION_LDPC + 4 a */
#define DBD_LDPC_MTX_DEPTH          4096u
#define DBD_LDPC_MTX(a)             (4u * (unsigned)(a))
#define DBD_LDPC_MTX_SHIFT_MASK     0x3Fu
#define DBD_LDPC_MTX_OFFSET_SHIFT   6     /* min-sum offset of the layer minus 1, read from its last entry */
#define DBD_LDPC_MTX_OFFSET_MASK    (0x3u << 6)
#define DBD_LDPC_MTX_COL_SHIFT      8
#define DBD_LDPC_MTX_COL_MASK       (0x7Fu << 8)
#define DBD_LDPC_MTX_EOL            (1u << 15)

/* Code directory: entry e in DBD_REGION_LDPC. Write DIR_SHAPE last, because hdr admits bursts on
   the entry as soon as LAYERS is not zero. */
#define DBD_DIR_ENTRIES       16u
#define DBD_DIR(e)            (0x4000u + 0x10u * (unsigned)(e))
#define DBD_DIR_BASE(e)       (DBD_DIR(e) + 0x0u)
#define DBD_DIR_BASE_MASK     0xFFFu
#define DBD_DIR_SHAPE(e)      (DBD_DIR(e) + 0x4u)
#define DBD_DIR_SHAPE_LAYERS_MASK  0x7Fu
#define DBD_DIR_SHAPE_COLS_SHIFT   8
#define DBD_DIR_SHAPE_COLS_MASK    (0x7Fu << 8)
#define DBD_DIR_SHAPE_KCOLS_SHIFT  16
#define DBD_DIR_SHAPE_KCOLS_MASK   (0x7Fu << 16)
#define DBD_DIR_EDGES(e)      (DBD_DIR(e) + 0x8u)
#define DBD_DIR_EDGES_MASK    0x1FFFu
#define DBD_DIR_USE(e)        (DBD_DIR(e) + 0xCu)
#define DBD_DIR_USE_MASK      0xFFu

/* Region 0 registers read 0 after reset, except ID, STATUS and VNO_STATUS. AXI_IDLE and
   DRAINED report idle state, so they read 1. */
#define DBD_RESET_VALUE       0x00000000u
#define DBD_STATUS_RESET      DBD_STATUS_AXI_IDLE
#define DBD_VNO_STATUS_RESET  DBD_VNO_STATUS_DRAINED

#endif
