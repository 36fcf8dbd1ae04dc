#ifndef BGN_REGS_H
#define BGN_REGS_H

/* REGISTER OFFSETS */
#define BGN_REG_ID                 0x0000u
#define BGN_REG_CTRL               0x0004u
#define BGN_REG_HDD_ITER           0x0008u
#define BGN_REG_EMS_ITER           0x000Cu
#define BGN_REG_CYCLE_LIMIT        0x0010u
#define BGN_REG_ERASED_THR         0x0014u
#define BGN_REG_ABORT              0x0018u
#define BGN_REG_STATUS             0x001Cu
#define BGN_REG_IRQ_STATUS         0x0020u
#define BGN_REG_IRQ_ENABLE         0x0024u
#define BGN_REG_VERSION            0x0028u
#define BGN_REG_STAT(i)            (0x0100u + 4u * (i))
#define BGN_REG_CODE(c)            (0x1000u + 0x400u * (c))
#define BGN_REG_CODE_CTRL(c)       (BGN_REG_CODE(c) + 0x000u)
#define BGN_REG_CODE_GEOM(c)       (BGN_REG_CODE(c) + 0x004u)
#define BGN_REG_CODE_ENTRY(c, i, j) (BGN_REG_CODE(c) + 0x100u + 0x100u * (i) + 4u * (j))
#define BGN_REG_LLR(d, k)          (0x4000u + 0x40u * (d) + 4u * (k))

/* RESET VALUES */
#define BGN_ID_VALUE               0x42474E31u
#define BGN_VERSION_VALUE          0x00010000u /* release 1.0 */
#define BGN_CTRL_RESET             0x00000002u
#define BGN_HDD_ITER_RESET         16u
#define BGN_EMS_ITER_RESET         8u
#define BGN_CYCLE_LIMIT_RESET      0u
#define BGN_ERASED_THR_RESET       64u
#define BGN_IRQ_ENABLE_RESET       0x00000001u
#define BGN_LLR_RESET_ZERO         12   /* entries 0 to 3 and 8 */
#define BGN_LLR_RESET_ONE          (-12) /* entries 4 to 7 and 9 */

/* VERSION */
#define BGN_VERSION_MAJOR_SHIFT    16
#define BGN_VERSION_MAJOR_MASK     (0xFFFFu << 16)
#define BGN_VERSION_MINOR_SHIFT    0
#define BGN_VERSION_MINOR_MASK     (0xFFFFu << 0)

/* CTRL */
#define BGN_CTRL_ESD               (1u << 0)
#define BGN_CTRL_FALLBACK          (1u << 1)

/* HDD_ITER, EMS_ITER */
#define BGN_ITER_MASK              0x1Fu
#define BGN_ITER_MIN               1u
#define BGN_ITER_MAX               16u

/* ERASED_THR, ABORT */
#define BGN_ERASED_THR_MASK        0xFFFFu
#define BGN_ABORT_TAG_MASK         0x1Fu

/* STATUS */
#define BGN_STATUS_ACTIVE_TAGS_SHIFT 0
#define BGN_STATUS_ACTIVE_TAGS_MASK  (0x3Fu << 0)
#define BGN_STATUS_FREE_PAGES_SHIFT  8
#define BGN_STATUS_FREE_PAGES_MASK   (0xFu << 8)
#define BGN_STATUS_STOPPED           (1u << 16)

/* IRQ_STATUS, IRQ_ENABLE */
#define BGN_IRQ_CPL                (1u << 0)
#define BGN_IRQ_DUP                (1u << 1)
#define BGN_IRQ_ABORT              (1u << 2)
#define BGN_IRQ_LOAD               (1u << 3)
#define BGN_IRQ_W1C_MASK           0xEu

/* STATISTICS COUNTER INDICES */
#define BGN_STAT_CPL(status)       (status)
#define BGN_STAT_FAST_ITER         16
#define BGN_STAT_SOFT_ITER         17
#define BGN_STAT_SOFT_CYCLES       18
#define BGN_STAT_FLIP01            19
#define BGN_STAT_FLIP10            20
#define BGN_STAT_DUP_TAG           21
#define BGN_STAT_ABORT_IGN         22
#define BGN_STAT_MAX               0xFFFFFFFFu

/* CODE_CTRL */
#define BGN_CODE_CTRL_VALID        (1u << 0)
#define BGN_CODE_CTRL_LOAD_ERROR   (1u << 1)
#define BGN_CODE_CTRL_REASON_SHIFT 16
#define BGN_CODE_CTRL_REASON_MASK  (0xFFu << 16)

/* Load error reasons */
#define BGN_LOAD_OK                0u
#define BGN_LOAD_Z                 1u
#define BGN_LOAD_NB                2u
#define BGN_LOAD_PARITY_FORM       3u
#define BGN_LOAD_SHIFT             4u
#define BGN_LOAD_COEF              5u
#define BGN_LOAD_DATA_COLUMN       6u
#define BGN_LOAD_LAYER_WEIGHT      7u
#define BGN_LOAD_START_GROUP       8u
#define BGN_LOAD_NOT_INVERTIBLE    9u

/* CODE_GEOM */
#define BGN_CODE_GEOM_Z_SHIFT      0
#define BGN_CODE_GEOM_Z_MASK       (0xFFu << 0)
#define BGN_CODE_GEOM_NB_SHIFT     8
#define BGN_CODE_GEOM_NB_MASK      (0x3Fu << 8)
#define BGN_CODE_GEOM_START0_SHIFT 16
#define BGN_CODE_GEOM_START0_MASK  (0xFu << 16)
#define BGN_CODE_GEOM_START1_SHIFT 20
#define BGN_CODE_GEOM_START1_MASK  (0xFu << 20)

/* Code entry */
#define BGN_ENTRY_COEF_SHIFT       0
#define BGN_ENTRY_COEF_MASK        (0x3Fu << 0)
#define BGN_ENTRY_SHIFT_SHIFT      6
#define BGN_ENTRY_SHIFT_MASK       (0xFFu << 6)
#define BGN_ENTRY_NONZERO          (1u << 14)

/* LLR entries */
#define BGN_LLR_ENTRIES            10
#define BGN_LLR_HARD0              8
#define BGN_LLR_HARD1              9
#define BGN_LLR_MASK               0x3Fu

/* Limits */
#define BGN_CODES                  8
#define BGN_DIES                   16
#define BGN_NB_MAX                 36
#define BGN_Z_MIN                  32
#define BGN_Z_MAX                  192
#define BGN_READ_PAGES             8
#define BGN_PAGES_HARD_JOB         1   /* read pages a hard header waits for */
#define BGN_PAGES_SOFT_JOB         3   /* hard, soft A and soft B planes */

/* Command header opcodes */
#define BGN_OP_DECODE_HARD         1u
#define BGN_OP_DECODE_SOFT         2u
#define BGN_OP_ENCODE              3u
#define BGN_OP_ABORT               4u

/* COMPLETION WORD */
#define BGN_CPL_TAG(w)             ((unsigned)((w) >> 0) & 0x1Fu)
#define BGN_CPL_STATUS(w)          ((unsigned)((w) >> 8) & 0xFu)
#define BGN_CPL_PATH(w)            ((unsigned)((w) >> 12) & 0x3u)
#define BGN_CPL_CRC(w)             ((unsigned)((w) >> 14) & 0x1u)
#define BGN_CPL_ITER(w)            ((unsigned)((w) >> 16) & 0x1Fu)
#define BGN_CPL_FLIP01(w)          ((unsigned)((w) >> 24) & 0xFFFFu)
#define BGN_CPL_FLIP10(w)          ((unsigned)((w) >> 40) & 0xFFFFu)

/* Status codes */
#define BGN_ST_OK_FAST             0u
#define BGN_ST_OK_SOFT             1u
#define BGN_ST_OK_ENCODE           2u
#define BGN_ST_ERASED              3u
#define BGN_ST_REREAD              4u
#define BGN_ST_UNCORRECTABLE       5u
#define BGN_ST_ABORTED             6u
#define BGN_ST_TIMEOUT             7u
#define BGN_ST_DMA_ERROR           8u
#define BGN_ST_CODE_ERROR          9u
#define BGN_ST_LENGTH_ERROR        10u
#define BGN_ST_OPCODE_ERROR        11u

/* Completion paths */
#define BGN_PATH_PARSER            0u
#define BGN_PATH_FAST              1u
#define BGN_PATH_SOFT              2u
#define BGN_PATH_ENCODE            3u

#endif
