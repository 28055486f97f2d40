/* Meander-HDLC register map and host-memory formats, as in doc/registers.rst.
 * Offsets are byte addresses on the Wishbone slave; masks are in place (already
 * shifted); every access is a whole 32-bit word. */
#ifndef MDH_REGS_H
#define MDH_REGS_H

#define MDH_FIELD_GET(v, f) (((v) & f##_MASK) >> f##_SHIFT)
#define MDH_FIELD_SET(f, x) (((x) << f##_SHIFT) & f##_MASK)

/* ---- Address map ---- */
#define MDH_GLOBAL_BASE          0x00000u
#define MDH_RX_MAP_BASE          0x10000u /* shadow (RW); active copy after it (RO) */
#define MDH_TX_MAP_BASE          0x14000u
#define MDH_CHAN_CFG_BASE        0x40000u
#define MDH_CHAN_CFG_STRIDE      32u
#define MDH_DMA_STAT_BASE        0x50000u
#define MDH_DMA_STAT_STRIDE      16u

/* Map entry of highway h, slot s (nslots = S from CAPS); the active copy starts
 * 4*H*S bytes after the shadow (0x2000 in line-card, 0x100 in minimal). */
#define MDH_MAP_ENTRY_OFFSET(h, s, nslots) (4u * ((h) * (nslots) + (s)))
#define MDH_MAP_ACTIVE_OFFSET(nhwy, nslots) (4u * (nhwy) * (nslots))
#define MDH_CHAN_CFG(c)          (MDH_CHAN_CFG_BASE + MDH_CHAN_CFG_STRIDE * (c))
#define MDH_DMA_STAT(c)          (MDH_DMA_STAT_BASE + MDH_DMA_STAT_STRIDE * (c))

/* ---- Global registers ---- */
#define MDH_ID                   0x000u /* RO */
#define MDH_ID_VALUE             0x4D444843u /* "MDHC" */

#define MDH_VERSION              0x004u /* RO */
#define MDH_VERSION_MINOR_SHIFT  0
#define MDH_VERSION_MINOR_MASK   0x0000FFFFu
#define MDH_VERSION_MAJOR_SHIFT  16
#define MDH_VERSION_MAJOR_MASK   0xFFFF0000u
#define MDH_VERSION_VALUE        0x00000100u /* this release */

#define MDH_CAPS                 0x008u /* RO */
#define MDH_CAPS_HWY_SHIFT       0      /* H */
#define MDH_CAPS_HWY_MASK        0x000000FFu
#define MDH_CAPS_SLOTS4_SHIFT    8      /* S/4 */
#define MDH_CAPS_SLOTS4_MASK     0x0000FF00u
#define MDH_CAPS_CHAN_SHIFT      16     /* C */
#define MDH_CAPS_CHAN_MASK       0xFFFF0000u

#define MDH_CTRL                 0x00Cu /* RW */
#define MDH_CTRL_ENABLE_SHIFT    0
#define MDH_CTRL_ENABLE_MASK     0x00000001u
#define MDH_CTRL_EQ_EN_SHIFT     1      /* event writes on (reset 0) */
#define MDH_CTRL_EQ_EN_MASK      0x00000002u

#define MDH_STATUS               0x010u /* RO */
#define MDH_STATUS_INIT_BUSY_SHIFT 0
#define MDH_STATUS_INIT_BUSY_MASK  0x00000001u
#define MDH_STATUS_CMD_FULL_SHIFT  1
#define MDH_STATUS_CMD_FULL_MASK   0x00000002u
#define MDH_STATUS_EQ_BUSY_SHIFT   2 /* an event write is outstanding */
#define MDH_STATUS_EQ_BUSY_MASK    0x00000004u

#define MDH_CMD                  0x014u /* WO */
#define MDH_CMD_OP_SHIFT         0
#define MDH_CMD_OP_MASK          0x00000007u
#define MDH_CMD_DIR_SHIFT        8
#define MDH_CMD_DIR_MASK         0x00000100u
#define MDH_CMD_CHAN_SHIFT       16
#define MDH_CMD_CHAN_MASK        0x03FF0000u
#define MDH_CMD_OP_START         1u
#define MDH_CMD_OP_STOP          2u
#define MDH_CMD_OP_ABORT         3u
#define MDH_CMD_OP_RESET         4u
#define MDH_CMD_OP_KICK          5u
#define MDH_DIR_RX               0u
#define MDH_DIR_TX               1u
#define MDH_CMD_WORD(op, dir, chan) \
  (MDH_FIELD_SET(MDH_CMD_OP, (op)) | MDH_FIELD_SET(MDH_CMD_DIR, (dir)) | \
   MDH_FIELD_SET(MDH_CMD_CHAN, (chan)))

#define MDH_MAP_SWAP             0x018u /* WO */
#define MDH_MAP_SWAP_RX_SHIFT    0      /* one bit per highway */
#define MDH_MAP_SWAP_RX_MASK     0x0000FFFFu
#define MDH_MAP_SWAP_TX_SHIFT    16
#define MDH_MAP_SWAP_TX_MASK     0xFFFF0000u

#define MDH_MAP_BUSY             0x01Cu /* RO */
#define MDH_MAP_BUSY_RX_SHIFT    0
#define MDH_MAP_BUSY_RX_MASK     0x0000FFFFu
#define MDH_MAP_BUSY_TX_SHIFT    16
#define MDH_MAP_BUSY_TX_MASK     0xFFFF0000u

#define MDH_HWY_STATUS           0x020u /* RO */
#define MDH_HWY_STATUS_ALIGNED_SHIFT 0
#define MDH_HWY_STATUS_ALIGNED_MASK  0x0000FFFFu
#define MDH_HWY_STATUS_CLK_OK_SHIFT  16
#define MDH_HWY_STATUS_CLK_OK_MASK   0xFFFF0000u

#define MDH_HWY_ERR              0x024u /* W1C */
#define MDH_HWY_ERR_FP_ERR_SHIFT  0
#define MDH_HWY_ERR_FP_ERR_MASK   0x0000FFFFu
#define MDH_HWY_ERR_TXF_UFL_SHIFT 16
#define MDH_HWY_ERR_TXF_UFL_MASK  0xFFFF0000u

#define MDH_MAP_WR_ERR           0x028u /* RO */
#define MDH_MAP_WR_ERR_COUNT_SHIFT 0
#define MDH_MAP_WR_ERR_COUNT_MASK  0x0000FFFFu

#define MDH_EQ_BASE              0x030u /* RW; ERR while EQ_EN or EQ_BUSY */
#define MDH_EQ_BASE_ADDR_SHIFT   2
#define MDH_EQ_BASE_ADDR_MASK    0xFFFFFFFCu

#define MDH_EQ_SIZE              0x034u /* RW; ERR while EQ_EN or EQ_BUSY */
#define MDH_EQ_SIZE_LOG2_SHIFT   0
#define MDH_EQ_SIZE_LOG2_MASK    0x0000000Fu
#define MDH_EQ_SIZE_LOG2_MIN     4u
#define MDH_EQ_SIZE_LOG2_MAX     15u

#define MDH_EQ_PROD              0x038u /* RO */
#define MDH_EQ_CONS              0x03Cu /* RW */
#define MDH_EQ_LOST              0x040u /* RO */
#define MDH_EQ_COUNT_SHIFT       0      /* EQ_PROD, EQ_CONS, EQ_LOST */
#define MDH_EQ_COUNT_MASK        0x0000FFFFu

#define MDH_IRQ_STATUS           0x044u /* W1C (EV is a level) */
#define MDH_IRQ_ENABLE           0x048u /* RW, same bits */
#define MDH_IRQ_EV_SHIFT         0
#define MDH_IRQ_EV_MASK          0x00000001u
#define MDH_IRQ_OVERFLOW_SHIFT   1
#define MDH_IRQ_OVERFLOW_MASK    0x00000002u
#define MDH_IRQ_BUS_ERR_SHIFT    2
#define MDH_IRQ_BUS_ERR_MASK     0x00000004u
#define MDH_IRQ_LOA_SHIFT        3
#define MDH_IRQ_LOA_MASK         0x00000008u

#define MDH_COAL_COUNT           0x04Cu /* RW, 0 acts as 1 */
#define MDH_COAL_COUNT_SHIFT     0
#define MDH_COAL_COUNT_MASK      0x0000FFFFu
#define MDH_COAL_TIME            0x050u /* RW, microseconds, 0 = count only */
#define MDH_COAL_TIME_SHIFT      0
#define MDH_COAL_TIME_MASK       0x0000FFFFu

#define MDH_BUS_TIMEOUT          0x054u /* RW, clocks, 0 = never; reset 64 */
#define MDH_BUS_TIMEOUT_SHIFT    0
#define MDH_BUS_TIMEOUT_MASK     0x0000FFFFu

/* ---- Map entry ---- */
#define MDH_MAP_CHAN_SHIFT       0
#define MDH_MAP_CHAN_MASK        0x000003FFu
#define MDH_MAP_MASK_SHIFT       16 /* bit i = line bit i of the slot */
#define MDH_MAP_MASK_MASK        0x00FF0000u
#define MDH_MAP_EN_SHIFT         31
#define MDH_MAP_EN_MASK          0x80000000u
#define MDH_MAP_MASK_NX64        0xFFu
#define MDH_MAP_MASK_NX56        0x7Fu

/* ---- Channel configuration (MDH_CHAN_CFG(c) + offset) ---- */
#define MDH_RX_CFG               0x00u
#define MDH_RX_POOL              0x04u
#define MDH_RX_RING              0x08u
#define MDH_RX_RING_SZ           0x0Cu
#define MDH_TX_CFG               0x10u
#define MDH_TX_POOL              0x14u
#define MDH_TX_RING              0x18u
#define MDH_TX_RING_SZ           0x1Cu

#define MDH_CFG_FCS32_SHIFT      0 /* RX_CFG, TX_CFG */
#define MDH_CFG_FCS32_MASK       0x00000001u
#define MDH_CFG_FRAME_EV_SHIFT   1 /* RX_CFG, TX_CFG */
#define MDH_CFG_FRAME_EV_MASK    0x00000002u
#define MDH_RX_CFG_MAX_LEN_SHIFT 16 /* octets including FCS, 0 = 16,383 */
#define MDH_RX_CFG_MAX_LEN_MASK  0x3FFF0000u
#define MDH_TX_CFG_IDLE_ONES_SHIFT 2
#define MDH_TX_CFG_IDLE_ONES_MASK  0x00000004u
#define MDH_TX_CFG_MIN_FLAGS_SHIFT 4 /* 0 acts as 1 */
#define MDH_TX_CFG_MIN_FLAGS_MASK  0x000000F0u

#define MDH_POOL_BASE_SHIFT      0 /* RX_POOL, TX_POOL: 16-byte unit */
#define MDH_POOL_BASE_MASK       0x000003FFu
#define MDH_POOL_UNITS_SHIFT     10 /* 0..1,024, 0 = no region */
#define MDH_POOL_UNITS_MASK      0x001FFC00u
#define MDH_POOL_THRESH_SHIFT    22 /* words 1..16, 0 = min(16, UNITS) */
#define MDH_POOL_THRESH_MASK     0x07C00000u

#define MDH_RING_ADDR_SHIFT      3 /* RX_RING, TX_RING: 8-byte aligned */
#define MDH_RING_ADDR_MASK       0xFFFFFFF8u
#define MDH_RING_SZ_LOG2_SHIFT   0 /* RX_RING_SZ, TX_RING_SZ: 1..12 */
#define MDH_RING_SZ_LOG2_MASK    0x0000000Fu

/* ---- Channel DMA status (MDH_DMA_STAT(c) + offset, RO) ---- */
#define MDH_RX_DSTAT             0x0u
#define MDH_TX_DSTAT             0x4u
#define MDH_TX_TAIL              0x8u
#define MDH_DSTAT_HEAD_SHIFT     0
#define MDH_DSTAT_HEAD_MASK      0x00000FFFu
#define MDH_DSTAT_PARKED_SHIFT   16
#define MDH_DSTAT_PARKED_MASK    0x00010000u
#define MDH_DSTAT_BUS_ERR_SHIFT  17
#define MDH_DSTAT_BUS_ERR_MASK   0x00020000u
#define MDH_TX_TAIL_INDEX_SHIFT  0
#define MDH_TX_TAIL_INDEX_MASK   0x00000FFFu

/* ---- Descriptors (8 bytes: word 0 at +0, word 1 at +4) ---- */
#define MDH_DESC_BYTES           8u
#define MDH_DESC_ADDR_SHIFT      2 /* word 0: buffer or frame address */
#define MDH_DESC_ADDR_MASK       0xFFFFFFFCu
#define MDH_DESC_OWN_SHIFT       31 /* word 1: 1 = owned by the hardware */
#define MDH_DESC_OWN_MASK        0x80000000u
#define MDH_RX_DESC_SIZE_SHIFT   0 /* word 1 (host): buffer bytes, multiple of 4 */
#define MDH_RX_DESC_SIZE_MASK    0x00003FFFu
#define MDH_TX_DESC_LENGTH_SHIFT 0 /* word 1: frame octets without FCS, 1..16,383 */
#define MDH_TX_DESC_LENGTH_MASK  0x00003FFFu

/* Receive status (word 1 as written back by the hardware). */
#define MDH_RX_ST_LENGTH_SHIFT   0 /* octets written, FCS included */
#define MDH_RX_ST_LENGTH_MASK    0x00003FFFu
#define MDH_RX_ST_FCS_ERR_SHIFT  16
#define MDH_RX_ST_FCS_ERR_MASK   0x00010000u
#define MDH_RX_ST_ABORT_SHIFT    17
#define MDH_RX_ST_ABORT_MASK     0x00020000u
#define MDH_RX_ST_NON_OCTET_SHIFT 18
#define MDH_RX_ST_NON_OCTET_MASK  0x00040000u
#define MDH_RX_ST_LEN_VIOL_SHIFT 19
#define MDH_RX_ST_LEN_VIOL_MASK  0x00080000u
#define MDH_RX_ST_OVERRUN_SHIFT  20
#define MDH_RX_ST_OVERRUN_MASK   0x00100000u
#define MDH_RX_ST_ERR_SHIFT      30 /* OR of bits [20:16] */
#define MDH_RX_ST_ERR_MASK       0x40000000u
#define MDH_RX_ST_OWN_SHIFT      31 /* 0 */
#define MDH_RX_ST_OWN_MASK       0x80000000u

/* ---- Event entry (4 bytes) ---- */
#define MDH_EV_BYTES             4u
#define MDH_EV_INFO_SHIFT        0
#define MDH_EV_INFO_MASK         0x0000FFFFu
#define MDH_EV_CHAN_SHIFT        16 /* channel, or highway for highway events */
#define MDH_EV_CHAN_MASK         0x03FF0000u
#define MDH_EV_DIR_SHIFT         26
#define MDH_EV_DIR_MASK          0x04000000u
#define MDH_EV_TYPE_SHIFT        27
#define MDH_EV_TYPE_MASK         0x78000000u
#define MDH_EV_PHASE_SHIFT       31 /* NOT bit EQ_SIZE of the entry's index */
#define MDH_EV_PHASE_MASK        0x80000000u

#define MDH_EV_FRAME_DONE        1u
#define MDH_EV_RING_EMPTY        2u
#define MDH_EV_UNDERRUN          3u
#define MDH_EV_LOST              4u
#define MDH_EV_BUS_ERR           5u
#define MDH_EV_CMD_DONE          6u
#define MDH_EV_MAP_SWAPPED       7u
#define MDH_EV_LOA               8u
#define MDH_EV_CLK_LOSS          9u
#define MDH_EV_TXF_UFL           10u
#define MDH_EV_OVERFLOW          11u

/* INFO per type. */
#define MDH_EV_FD_INDEX_SHIFT    0 /* FRAME_DONE: ring index written */
#define MDH_EV_FD_INDEX_MASK     0x00000FFFu
#define MDH_EV_FD_RX_ERR_SHIFT   15 /* FRAME_DONE: receive status ERR */
#define MDH_EV_FD_RX_ERR_MASK    0x00008000u
#define MDH_EV_UR_SENT_SHIFT     0 /* UNDERRUN: frames sent or aborted before it, mod 256 */
#define MDH_EV_UR_SENT_MASK      0x000000FFu
#define MDH_EV_BE_KIND_SHIFT     0 /* BUS_ERR: 0 data, 1 descriptor read, 2 status */
#define MDH_EV_BE_KIND_MASK      0x00000003u
#define MDH_EV_BE_DATA           0u
#define MDH_EV_BE_DESC_READ      1u
#define MDH_EV_BE_STATUS_WRITE   2u
#define MDH_EV_CD_OP_SHIFT       0 /* CMD_DONE: the command's OP */
#define MDH_EV_CD_OP_MASK        0x00000007u
#define MDH_EV_CD_RESULT_SHIFT   4 /* CMD_DONE: RESULT */
#define MDH_EV_CD_RESULT_MASK    0x00000030u
#define MDH_EV_CD_DONE           0u /* done */
#define MDH_EV_CD_ENDED          1u /* ended by a later abort or reset */
#define MDH_EV_CD_REFUSED        2u /* a command was already held */
#define MDH_EV_STATE_SHIFT       0 /* LOA, CLK_LOSS: 1 declared, 0 recovered */
#define MDH_EV_STATE_MASK        0x00000001u
#define MDH_EV_OVF_COUNT_SHIFT   0 /* OVERFLOW: events not written */
#define MDH_EV_OVF_COUNT_MASK    0x0000FFFFu

#endif /* MDH_REGS_H */
