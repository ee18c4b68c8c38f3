/* Veery-NBLDPC register map: byte offsets on the AXI4-Lite slave, fields and reset values. */
#ifndef VY_REGS_H
#define VY_REGS_H

/* Registers */
#define VY_REG_ID              0x000u
#define VY_REG_CTRL            0x004u
#define VY_REG_STATUS          0x008u
#define VY_REG_IRQ_STATUS      0x00Cu
#define VY_REG_IRQ_ENABLE      0x010u
#define VY_REG_GAMMA           0x014u
#define VY_REG_ITER_MAX        0x018u
#define VY_REG_READ_TIMEOUT    0x01Cu
#define VY_REG_WAIT_LIMIT      0x020u
#define VY_REG_ABORT           0x024u
#define VY_REG_OFS_STEP1       0x028u
#define VY_REG_OFS_STEP2_LO    0x02Cu
#define VY_REG_OFS_STEP2_HI    0x030u
#define VY_REG_LLR_STEP0       0x040u
#define VY_REG_LLR_STEP1       0x044u
#define VY_REG_LLR_STEP2_LO    0x048u
#define VY_REG_LLR_STEP2_HI    0x04Cu
#define VY_REG_CNT_PAGE_DROP   0x060u
#define VY_REG_CNT_RSP_DROP    0x064u
#define VY_REG_CNT_RSP_LATE    0x068u
#define VY_REG_CNT_DECODE      0x06Cu
#define VY_REG_CNT_PROTO_ERR   0x070u
#define VY_REG_CNT_TIMEOUT     0x074u

/* Profile registers, p < VY_NUM_PROFILES, r < VY_MAX_ROWS, e < VY_MAX_DEG */
#define VY_NUM_PROFILES        4u
#define VY_MAX_ROWS            8u
#define VY_MAX_DEG             18u
#define VY_REG_PROF_ROWS(p)    (0x100u + 0x20u * (p))
#define VY_REG_PROF_COMMIT(p)  (0x104u + 0x20u * (p))
#define VY_REG_PROF_STATUS(p)  (0x108u + 0x20u * (p))
#define VY_REG_PROF_TIMING(p)  (0x10Cu + 0x20u * (p))
#define VY_REG_PROF_ENTRY(p, r, e) (0x1000u + 0x400u * (p) + 0x80u * (r) + 4u * (e))
#define VY_REG_PROF_DEG(p, r)  (0x107Cu + 0x400u * (p) + 0x80u * (r))

/* ID */
#define VY_ID_VALUE            0x56590100u

/* CTRL */
#define VY_CTRL_ENABLE_SHIFT   0u
#define VY_CTRL_ENABLE_MASK    0x00000001u
#define VY_CTRL_EPOCH_SHIFT    8u
#define VY_CTRL_EPOCH_MASK     0x00000F00u

/* STATUS */
#define VY_STATUS_BUSY_SHIFT   0u
#define VY_STATUS_BUSY_MASK    0x00000001u
#define VY_STATUS_LIVE_SHIFT   8u
#define VY_STATUS_LIVE_MASK    0x00003F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define VY_IRQ_PACKET          0x00000001u
#define VY_IRQ_PROTO_ERR       0x00000002u
#define VY_IRQ_COMMIT_DONE     0x00000004u
#define VY_IRQ_COMMIT_ERR      0x00000008u
#define VY_IRQ_MASK            0x0000000Fu

/* GAMMA */
#define VY_GAMMA_CH_SHIFT      0u
#define VY_GAMMA_CH_MASK       0x0000003Fu
#define VY_GAMMA_C2V_SHIFT     8u
#define VY_GAMMA_C2V_MASK      0x00003F00u

/* ITER_MAX, s = read step 0 to 2 */
#define VY_ITER_MAX_SHIFT(s)   (8u * (s))
#define VY_ITER_MAX_MASK(s)    (0x3Fu << (8u * (s)))

/* ABORT */
#define VY_ABORT_TAG_SHIFT     0u
#define VY_ABORT_TAG_MASK      0x0000001Fu
#define VY_ABORT_ALL           0x00000100u

/* OFS_STEP1, OFS_STEP2_LO and OFS_STEP2_HI, k = byte lane */
#define VY_OFS_SHIFT(k)        (8u * (k))
#define VY_OFS_MASK(k)         (0xFFu << (8u * (k)))

/* LLR_STEP*, k = region within the register, values are 6-bit two's complement */
#define VY_LLR_SHIFT(k)        (8u * (k))
#define VY_LLR_MASK(k)         (0x3Fu << (8u * (k)))

/* PROF_ROWS, PROF_COMMIT, PROF_STATUS and PROF_TIMING */
#define VY_PROF_ROWS_MASK      0x0000000Fu
#define VY_PROF_COMMIT_GO      0x00000001u
#define VY_PROF_STATUS_VALID   0x00000001u
#define VY_PROF_STATUS_BUSY    0x00000002u
#define VY_PROF_STATUS_ERR_SHIFT  4u
#define VY_PROF_STATUS_ERR_MASK   0x000000F0u
#define VY_PROF_STATUS_LIVE_SHIFT 8u
#define VY_PROF_STATUS_LIVE_MASK  0x00003F00u
#define VY_PROF_TIMING_ITER_SHIFT  0u
#define VY_PROF_TIMING_ITER_MASK   0x0000FFFFu
#define VY_PROF_TIMING_FIXED_SHIFT 16u
#define VY_PROF_TIMING_FIXED_MASK  0xFFFF0000u

/* PROF_ENTRY and PROF_DEG */
#define VY_PROF_ENTRY_COL_SHIFT    0u
#define VY_PROF_ENTRY_COL_MASK     0x0000003Fu
#define VY_PROF_ENTRY_SHIFT_SHIFT  6u
#define VY_PROF_ENTRY_SHIFT_MASK   0x00000FC0u
#define VY_PROF_ENTRY_COEF_SHIFT   12u
#define VY_PROF_ENTRY_COEF_MASK    0x0000F000u
#define VY_PROF_DEG_MASK           0x0000001Fu

/* Commit error codes in PROF_STATUS */
#define VY_COMMIT_OK               0u
#define VY_COMMIT_BAD_ROWS         1u
#define VY_COMMIT_BAD_DEGREE       2u
#define VY_COMMIT_BAD_COLUMN       3u
#define VY_COMMIT_COLUMN_TWICE     4u
#define VY_COMMIT_COLUMN_UNUSED    5u
#define VY_COMMIT_ZERO_COEF        6u

/* AXI4-Lite responses */
#define VY_RESP_OKAY               0u
#define VY_RESP_SLVERR             2u
#define VY_RESP_DECERR             3u

/* Reset values, registers not listed reset to 0 */
#define VY_CTRL_RESET              0x00000000u
#define VY_GAMMA_RESET             0x00000808u
#define VY_ITER_MAX_RESET          0x000A0A0Au
#define VY_LLR_STEP0_RESET         0x00003010u
#define VY_LLR_STEP1_RESET         0x28380818u
#define VY_LLR_STEP2_LO_RESET      0x040C141Cu
#define VY_LLR_STEP2_HI_RESET      0x242C343Cu

#endif
