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

/* LDPC region: matrix RAM entry a at DBD_REGION_LDPC + 4 a */
#define DBD_LDPC_MTX(a)             (4u * (unsigned)(a))
#define DBD_LDPC_MTX_SHIFT_MASK     0x3Fu
#define DBD_LDPC_MTX_OFFSET_SHIFT   6     /* min-sum offset of the layer minus 1, read from its last entry */
#define DBD_LDPC_MTX_OFFSET_MASK    (0x3u << 6)
#define DBD_LDPC_MTX_COL_SHIFT      8
#define DBD_LDPC_MTX_COL_MASK       (0x7Fu << 8)
#define DBD_LDPC_MTX_EOL            (1u << 15)

/* Region 0 registers read 0 after reset, except ID, STATUS and VNO_STATUS. AXI_IDLE and
   DRAINED report idle state, so they read 1. */
#define DBD_RESET_VALUE       0x00000000u
#define DBD_STATUS_RESET      DBD_STATUS_AXI_IDLE
#define DBD_VNO_STATUS_RESET  DBD_VNO_STATUS_DRAINED

#endif
