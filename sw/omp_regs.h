#ifndef OMP_REGS_H
#define OMP_REGS_H

/* REGISTER OFFSETS */
#define OMP_REG_ID                  0x000u
#define OMP_REG_BUILD_LANES_K       0x004u
#define OMP_REG_BUILD_M_N           0x008u
#define OMP_REG_CTRL                0x00Cu
#define OMP_REG_STATUS              0x010u
#define OMP_REG_SQ_BASE_LO          0x020u
#define OMP_REG_SQ_BASE_HI          0x024u
#define OMP_REG_SQ_TAIL             0x028u
#define OMP_REG_SQ_HEAD             0x02Cu
#define OMP_REG_CQ_BASE_LO          0x030u
#define OMP_REG_CQ_BASE_HI          0x034u
#define OMP_REG_CQ_TAIL             0x038u
#define OMP_REG_CQ_HEAD             0x03Cu
#define OMP_REG_IRQ_STATUS          0x040u
#define OMP_REG_IRQ_ENABLE          0x044u
#define OMP_REG_WATCHDOG_LIMIT      0x048u
#define OMP_REG_ABORT               0x04Cu
#define OMP_REG_PIVOT_THRESHOLD     0x050u
#define OMP_REG_REJECT_LIMIT        0x054u
#define OMP_REG_STALL_RATIO         0x058u
#define OMP_REG_CQ_SEQUENCE         0x05Cu
#define OMP_REG_LOAD_SRC_LO         0x060u
#define OMP_REG_LOAD_SRC_HI         0x064u
#define OMP_REG_LOAD_SHAPE          0x068u
#define OMP_REG_LOAD_DICT_ID        0x06Cu
#define OMP_REG_LOAD_CRC            0x070u
#define OMP_REG_LOAD_CTRL           0x074u
#define OMP_REG_LOAD_STATUS         0x078u
#define OMP_REG_SLOT0_STATE         0x080u
#define OMP_REG_SLOT0_SHAPE         0x084u
#define OMP_REG_SLOT0_DICT_ID       0x088u
#define OMP_REG_SLOT1_STATE         0x090u
#define OMP_REG_SLOT1_SHAPE         0x094u
#define OMP_REG_SLOT1_DICT_ID       0x098u
#define OMP_REG_SLOT_STRIDE         0x010u
#define OMP_REG_ERRLOG_STATUS       0x0A0u
#define OMP_REG_ERRLOG_ENTRY0       0x0A4u
#define OMP_REG_ERRLOG_ENTRY1       0x0A8u
#define OMP_REG_ERRLOG_ENTRY2       0x0ACu
#define OMP_REG_ERRLOG_POP          0x0B0u
#define OMP_REG_CNT_JOBS            0x0C0u
#define OMP_REG_CNT_JOB_ERRORS      0x0C4u
#define OMP_REG_CNT_ECC_CORRECTED   0x0C8u
#define OMP_REG_CNT_ECC_FATAL       0x0CCu
#define OMP_REG_CNT_AXI_ERRORS      0x0D0u
#define OMP_REG_CNT_WATCHDOG        0x0D4u
#define OMP_REG_CNT_ABORTS          0x0D8u
#define OMP_REG_CNT_ABORTS_IGNORED  0x0DCu
#define OMP_REG_CNT_PIVOT_REJECTS   0x0E0u
#define OMP_REG_CNT_LOAD_FAILS      0x0E4u
#define OMP_REG_CNT_COMPLETION_ERR  0x0E8u
#define OMP_REG_SCRUB_INTERVAL      0x100u

/* RESET VALUES */
#define OMP_ID_VALUE                0x4F4D5031u
#define OMP_WATCHDOG_LIMIT_RESET    0x000F4240u
#define OMP_PIVOT_THRESHOLD_RESET   0x3A800000u
#define OMP_REJECT_LIMIT_RESET      4u
#define OMP_CQ_SEQUENCE_RESET       1u

/* FIELDS */
#define OMP_BUILD_LANES_SHIFT       0u
#define OMP_BUILD_LANES_MASK        0x0000FFFFu
#define OMP_BUILD_K_MAX_SHIFT       16u
#define OMP_BUILD_K_MAX_MASK        0xFFFF0000u
#define OMP_BUILD_M_MAX_SHIFT       0u
#define OMP_BUILD_M_MAX_MASK        0x0000FFFFu
#define OMP_BUILD_N_MAX_SHIFT       16u
#define OMP_BUILD_N_MAX_MASK        0xFFFF0000u

#define OMP_CTRL_ENABLE             0x00000001u

#define OMP_STATUS_BUSY             0x00000001u
#define OMP_STATUS_LOAD_BUSY        0x00000002u

#define OMP_BASE_HI_MASK            0x0000FFFFu
#define OMP_SQ_BASE_ALIGN           64u
#define OMP_CQ_BASE_ALIGN           16u
#define OMP_RING_PTR_MASK           0x000001FFu
#define OMP_RING_INDEX_MASK         0x000000FFu
#define OMP_RING_LAP_BIT            0x00000100u
#define OMP_RING_ENTRIES            256u

#define OMP_IRQ_COMPLETION          0x00000001u
#define OMP_IRQ_ERROR               0x00000002u
#define OMP_IRQ_LOAD_DONE           0x00000004u

#define OMP_ABORT_INDEX_MASK        0x000000FFu
#define OMP_REJECT_LIMIT_MASK       0x000000FFu

#define OMP_LOAD_SRC_ALIGN          16u
#define OMP_LOAD_SHAPE_M_SHIFT      0u
#define OMP_LOAD_SHAPE_M_MASK       0x0000FFFFu
#define OMP_LOAD_SHAPE_N_SHIFT      16u
#define OMP_LOAD_SHAPE_N_MASK       0xFFFF0000u
#define OMP_LOAD_CTRL_START         0x00000001u
#define OMP_LOAD_CTRL_ABORT         0x00000002u
#define OMP_LOAD_CTRL_SLOT_SHIFT    8u
#define OMP_LOAD_CTRL_SLOT          0x00000100u
#define OMP_LOAD_STATUS_CODE_MASK   0x0000000Fu
#define OMP_LOAD_STATUS_SLOT_SHIFT  8u
#define OMP_LOAD_STATUS_SLOT        0x00000100u

#define OMP_SLOT_STATE_MASK         0x00000003u
#define OMP_SLOT_SHAPE_M_SHIFT      0u
#define OMP_SLOT_SHAPE_M_MASK       0x0000FFFFu
#define OMP_SLOT_SHAPE_N_SHIFT      16u
#define OMP_SLOT_SHAPE_N_MASK       0xFFFF0000u

#define OMP_ERRLOG_HELD_MASK        0x0000001Fu
#define OMP_ERRLOG_LOST_SHIFT       16u
#define OMP_ERRLOG_LOST_MASK        0xFFFF0000u
#define OMP_ERRLOG_DEPTH            16u
#define OMP_ERRLOG_CODE_MASK        0x000000FFu
#define OMP_ERRLOG_RING_SHIFT       8u
#define OMP_ERRLOG_RING_MASK        0x0000FF00u
#define OMP_ERRLOG_KIND_DICT        0x00010000u
#define OMP_ERRLOG_SOURCE_SHIFT     24u
#define OMP_ERRLOG_SOURCE_MASK      0x1F000000u
#define OMP_ERRLOG_DETAIL_SLOT      0x00000001u
#define OMP_ERRLOG_DETAIL_BANK_SHIFT 1u
#define OMP_ERRLOG_DETAIL_BANK_MASK 0x000001FEu
#define OMP_ERRLOG_DETAIL_ADDR_SHIFT 16u
#define OMP_ERRLOG_DETAIL_ADDR_MASK 0xFFFF0000u

/* JOB STATUS CODES */
#define OMP_STATUS_OK                 0x00u
#define OMP_STATUS_DESC_INVALID       0x01u
#define OMP_STATUS_DICT_NOT_READY     0x02u
#define OMP_STATUS_DICT_MISMATCH      0x03u
#define OMP_STATUS_DESC_READ_ERR      0x04u
#define OMP_STATUS_PILOT_READ_ERR     0x05u
#define OMP_STATUS_RESULT_WRITE_ERR   0x06u
#define OMP_STATUS_ECC_UNCORRECTABLE  0x07u
#define OMP_STATUS_WATCHDOG           0x08u
#define OMP_STATUS_ABORTED            0x09u

/* ERROR LOG SOURCES */
#define OMP_ERRSRC_DESC_CHECK         0x01u
#define OMP_ERRSRC_DESC_READ          0x02u
#define OMP_ERRSRC_PILOT_READ         0x03u
#define OMP_ERRSRC_RESULT_WRITE       0x04u
#define OMP_ERRSRC_COMPLETION_WRITE   0x05u
#define OMP_ERRSRC_DICT_ECC           0x06u
#define OMP_ERRSRC_QSTORE_ECC         0x07u
#define OMP_ERRSRC_PILOT_ECC          0x08u
#define OMP_ERRSRC_RSTORE_ECC         0x09u
#define OMP_ERRSRC_LOADBUF_ECC        0x0Au
#define OMP_ERRSRC_LOAD_CRC           0x0Bu
#define OMP_ERRSRC_LOAD_READ          0x0Cu
#define OMP_ERRSRC_LOAD_ABORT         0x0Du
#define OMP_ERRSRC_LOAD_SHAPE         0x0Eu
#define OMP_ERRSRC_SCRUBBER           0x0Fu
#define OMP_ERRSRC_WATCHDOG           0x10u
#define OMP_ERRSRC_ABORT              0x11u

/* STOP REASONS */
#define OMP_STOP_NONE                 0u
#define OMP_STOP_K_REACHED            1u
#define OMP_STOP_ENERGY               2u
#define OMP_STOP_STALLED              3u
#define OMP_STOP_PIVOT_LIMIT          4u

/* LOAD STATUS CODES */
#define OMP_LOAD_IDLE                 0u
#define OMP_LOAD_BUSY                 1u
#define OMP_LOAD_OK                   2u
#define OMP_LOAD_CRC_ERROR            3u
#define OMP_LOAD_READ_ERROR           4u
#define OMP_LOAD_ABORTED              5u
#define OMP_LOAD_BAD_SHAPE            6u

/* SLOT STATES */
#define OMP_SLOT_EMPTY                0u
#define OMP_SLOT_LOADING              1u
#define OMP_SLOT_VALID                2u
#define OMP_SLOT_FAILED               3u

/* SUBMISSION DESCRIPTOR, 64 bytes, byte offsets of 32-bit words */
#define OMP_DESC_BYTES                64u
#define OMP_DESC_TAG                  0x00u
#define OMP_DESC_SHAPE                0x04u
#define OMP_DESC_SHAPE_M_SHIFT        0u
#define OMP_DESC_SHAPE_M_MASK         0x0000FFFFu
#define OMP_DESC_SHAPE_N_SHIFT        16u
#define OMP_DESC_SHAPE_N_MASK         0xFFFF0000u
#define OMP_DESC_CONTROL              0x08u
#define OMP_DESC_CONTROL_K_MASK       0x000000FFu
#define OMP_DESC_CONTROL_SLOT         0x00000100u
#define OMP_DESC_CONTROL_RESERVED     0xFFFFFE00u
#define OMP_DESC_DICT_ID              0x0Cu
#define OMP_DESC_PILOT_ADDR           0x10u  /* 64 bits, 16-byte aligned */
#define OMP_DESC_RESULT_ADDR          0x18u  /* 64 bits, 16-byte aligned */
#define OMP_DESC_THRESHOLD            0x20u  /* binary32 */
#define OMP_DESC_ADDR_ALIGN           16u
#define OMP_PILOTS_PER_BEAT           4u

/* COMPLETION ENTRY, 16 bytes, byte offsets of 32-bit words */
#define OMP_CPL_BYTES                 16u
#define OMP_CPL_TAG                   0x00u
#define OMP_CPL_SEQUENCE              0x04u
#define OMP_CPL_STATUS_WORD           0x08u
#define OMP_CPL_STATUS_SHIFT          8u
#define OMP_CPL_STATUS_MASK           0x0000FF00u
#define OMP_CPL_STOP_SHIFT            16u
#define OMP_CPL_STOP_MASK             0x000F0000u
#define OMP_CPL_PHASE                 0x80000000u
#define OMP_CPL_COUNT_WORD            0x0Cu
#define OMP_CPL_RING_INDEX_SHIFT      0u
#define OMP_CPL_RING_INDEX_MASK       0x000000FFu
#define OMP_CPL_SUPPORT_SHIFT         8u
#define OMP_CPL_SUPPORT_MASK          0x0000FF00u
#define OMP_CPL_ITERATIONS_SHIFT      16u
#define OMP_CPL_ITERATIONS_MASK       0x00FF0000u
#define OMP_CPL_REJECTS_SHIFT         24u
#define OMP_CPL_REJECTS_MASK          0xFF000000u

/* RESULT BUFFER, header beat then one 16-byte beat per support entry */
#define OMP_RES_BEAT_BYTES            16u
#define OMP_RES_HDR_TAG               0x00u
#define OMP_RES_HDR_STATUS_WORD       0x04u
#define OMP_RES_HDR_STATUS_SHIFT      0u
#define OMP_RES_HDR_STATUS_MASK       0x000000FFu
#define OMP_RES_HDR_STOP_SHIFT        8u
#define OMP_RES_HDR_STOP_MASK         0x00000F00u
#define OMP_RES_HDR_SUPPORT_SHIFT     16u
#define OMP_RES_HDR_SUPPORT_MASK      0x00FF0000u
#define OMP_RES_HDR_ITERATIONS_SHIFT  24u
#define OMP_RES_HDR_ITERATIONS_MASK   0xFF000000u
#define OMP_RES_HDR_ENERGY            0x08u  /* binary32 */
#define OMP_RES_HDR_REJECTS_WORD      0x0Cu
#define OMP_RES_HDR_REJECTS_MASK      0x000000FFu
#define OMP_RES_ATOM                  0x00u
#define OMP_RES_COEF_RE               0x04u  /* binary32 */
#define OMP_RES_COEF_IM               0x08u  /* binary32 */
#define OMP_RES_ENTRY(k)              (OMP_RES_BEAT_BYTES * (1u + (unsigned)(k)))

#endif
