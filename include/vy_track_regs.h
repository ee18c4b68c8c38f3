/* Register map of the read-reference tracker: byte offsets on the AXI4-Lite slave, fields and reset values. */
#ifndef VY_TRACK_REGS_H
#define VY_TRACK_REGS_H

/* Registers */
#define VY_TRK_REG_ID              0x000u
#define VY_TRK_REG_CTRL            0x004u
#define VY_TRK_REG_STATUS          0x008u
#define VY_TRK_REG_IRQ_STATUS      0x00Cu
#define VY_TRK_REG_IRQ_ENABLE      0x010u
#define VY_TRK_REG_GAIN            0x014u
#define VY_TRK_REG_ALPHA           0x018u
#define VY_TRK_REG_ERR_HIGH        0x01Cu
#define VY_TRK_REG_ERR_LOW         0x020u
#define VY_TRK_REG_OFS_LIMIT       0x024u
#define VY_TRK_REG_DEF_OFS         0x028u
#define VY_TRK_REG_OFS_STEP0       0x02Cu
#define VY_TRK_REG_OFS_STEP1       0x030u
#define VY_TRK_REG_OFS_STEP2_LO    0x034u
#define VY_TRK_REG_OFS_STEP2_HI    0x038u
#define VY_TRK_REG_TBL_BLOCK       0x040u
#define VY_TRK_REG_TBL_CMD         0x044u
#define VY_TRK_REG_ALARM_HEAD      0x060u
#define VY_TRK_REG_ALARM_POP       0x064u
#define VY_TRK_REG_ALARM_LEVEL     0x068u
#define VY_TRK_REG_CNT_READS       0x080u
#define VY_TRK_REG_CNT_DROPS       0x084u
#define VY_TRK_REG_CNT_RESULTS     0x088u
#define VY_TRK_REG_CNT_EVENTS      0x08Cu
#define VY_TRK_REG_CNT_LOOKUPS     0x090u
#define VY_TRK_REG_CNT_ALARMS      0x094u
#define VY_TRK_REG_CNT_ALARM_OVF   0x098u
#define VY_TRK_REG_CNT_BAD         0x09Cu

/* Table window, p = page type 0 to 3 */
#define VY_TRK_PAGE_TYPES          4u
#define VY_TRK_REG_TBL_W(p)        (0x050u + 4u * (p))

/* ID */
#define VY_TRK_ID_VALUE            0x56540100u
#define VY_TRK_ID_MINOR_SHIFT      0u
#define VY_TRK_ID_MINOR_MASK       0x000000FFu
#define VY_TRK_ID_MAJOR_SHIFT      8u
#define VY_TRK_ID_MAJOR_MASK       0x0000FF00u
#define VY_TRK_ID_PRODUCT_SHIFT    16u
#define VY_TRK_ID_PRODUCT_MASK     0xFFFF0000u

/* CTRL, SWEEP starts a sweep when written as 1 and reads 0 */
#define VY_TRK_CTRL_ENABLE         0x00000001u
#define VY_TRK_CTRL_QLC            0x00000002u
#define VY_TRK_CTRL_SWEEP          0x00000100u

/* STATUS */
#define VY_TRK_STATUS_BUSY         0x00000001u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define VY_TRK_IRQ_INPUT_ERR       0x00000001u
#define VY_TRK_IRQ_ALARM           0x00000002u
#define VY_TRK_IRQ_ALARM_OVF       0x00000004u
#define VY_TRK_IRQ_SWEEP_DONE      0x00000008u
#define VY_TRK_IRQ_MASK            0x0000000Fu

/* GAIN in eighths, ALPHA as a shift of 0 to 4 (larger writes store 4) */
#define VY_TRK_GAIN_MASK           0x0000000Fu
#define VY_TRK_ALPHA_MASK          0x00000007u
#define VY_TRK_ALPHA_MAX           4u

/* ERR_HIGH and ERR_LOW, in whole corrected symbols */
#define VY_TRK_ERR_MASK            0x00000FFFu

/* OFS_LIMIT, both signed */
#define VY_TRK_OFS_MIN_SHIFT       0u
#define VY_TRK_OFS_MIN_MASK        0x000000FFu
#define VY_TRK_OFS_MAX_SHIFT       8u
#define VY_TRK_OFS_MAX_MASK        0x0000FF00u

/* DEF_OFS (k = page type) and OFS_STEP* (k = strobe within the register), signed bytes */
#define VY_TRK_OFS_SHIFT(k)        (8u * (k))
#define VY_TRK_OFS_MASK(k)         (0xFFu << (8u * (k)))

/* TBL_BLOCK and TBL_CMD */
#define VY_TRK_TBL_BLOCK_MASK      0x0000FFFFu
#define VY_TRK_TBL_CMD_READ        1u
#define VY_TRK_TBL_CMD_WRITE       2u

/* TBL_W(p), one field of the table word */
#define VY_TRK_TBL_OFS_SHIFT       0u
#define VY_TRK_TBL_OFS_MASK        0x000000FFu
#define VY_TRK_TBL_LEVEL_SHIFT     8u
#define VY_TRK_TBL_LEVEL_MASK      0x00FFFF00u
#define VY_TRK_TBL_CONF_SHIFT      24u
#define VY_TRK_TBL_CONF_MASK       0x03000000u
#define VY_TRK_TBL_ARMED           0x04000000u
#define VY_TRK_TBL_PENDING         0x08000000u

/* ALARM_HEAD and ALARM_LEVEL */
#define VY_TRK_HEAD_BLOCK_SHIFT    0u
#define VY_TRK_HEAD_BLOCK_MASK     0x0000FFFFu
#define VY_TRK_HEAD_PTYPE_SHIFT    16u
#define VY_TRK_HEAD_PTYPE_MASK     0x00030000u
#define VY_TRK_HEAD_CAUSE_SHIFT    20u
#define VY_TRK_HEAD_CAUSE_MASK     0x00300000u
#define VY_TRK_HEAD_VALID          0x80000000u
#define VY_TRK_ALARM_LEVEL_MASK    0x000000FFu

/* Alarm causes in ALARM_HEAD */
#define VY_TRK_CAUSE_LIMIT         1u
#define VY_TRK_CAUSE_TRACK         2u
#define VY_TRK_CAUSE_FAIL          3u

/* AXI4-Lite responses */
#define VY_TRK_RESP_OKAY           0u
#define VY_TRK_RESP_SLVERR         2u
#define VY_TRK_RESP_DECERR         3u

/* Reset values, registers not listed reset to 0 */
#define VY_TRK_CTRL_RESET          0x00000000u
#define VY_TRK_GAIN_RESET          0x00000004u
#define VY_TRK_ALPHA_RESET         0x00000002u
#define VY_TRK_ERR_HIGH_RESET      0x00000040u
#define VY_TRK_ERR_LOW_RESET       0x00000020u
#define VY_TRK_OFS_LIMIT_RESET     0x000040C0u
#define VY_TRK_DEF_OFS_RESET       0x00000000u
#define VY_TRK_OFS_STEP0_RESET     0x00000000u
#define VY_TRK_OFS_STEP1_RESET     0x000C00F4u
#define VY_TRK_OFS_STEP2_LO_RESET  0x00F8F0E8u
#define VY_TRK_OFS_STEP2_HI_RESET  0x00181008u

#endif
