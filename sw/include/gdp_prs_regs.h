/* Gerlach-DPRS parser register map */

#ifndef GDP_PRS_REGS_H
#define GDP_PRS_REGS_H

/* Masks are given in place, already shifted to the field position. A command
   acts only when its write sets PSTRB[0], so write commands as whole words.
   START_OFFSETS takes effect only with the next START write, whatever the
   strobes of that write. */

/* Sizes */
#define GDP_PRS_NUM_ENTRIES                        64u
#define GDP_PRS_NUM_STAGES                         5u
#define GDP_PRS_MAX_LOOKUPS                        10u
#define GDP_PRS_KEY_BITS                           41u
#define GDP_PRS_WINDOW_BYTES                       256u

/* ID, read-only */
#define GDP_PRS_ID_OFFSET                          0x000u
#define GDP_PRS_ID_RESET                           0x47500001u
#define GDP_PRS_ID_BLOCK_SHIFT                     16u
#define GDP_PRS_ID_BLOCK_MASK                      0xFFFF0000u
#define GDP_PRS_ID_MAJOR_SHIFT                     8u
#define GDP_PRS_ID_MAJOR_MASK                      0x0000FF00u
#define GDP_PRS_ID_MINOR_SHIFT                     0u
#define GDP_PRS_ID_MINOR_MASK                      0x000000FFu
#define GDP_PRS_ID_BLOCK_CODE                      0x4750u

/* CTRL, read-write */
#define GDP_PRS_CTRL_OFFSET                        0x004u
#define GDP_PRS_CTRL_RESET                         0x00000000u
#define GDP_PRS_CTRL_ENABLE_SHIFT                  0u
#define GDP_PRS_CTRL_ENABLE_MASK                   0x00000001u

/* STATUS, read-only */
#define GDP_PRS_STATUS_OFFSET                      0x008u
#define GDP_PRS_STATUS_RESET                       0x00000001u
#define GDP_PRS_STATUS_IDLE_SHIFT                  0u
#define GDP_PRS_STATUS_IDLE_MASK                   0x00000001u
#define GDP_PRS_STATUS_DRAIN_SHIFT                 1u
#define GDP_PRS_STATUS_DRAIN_MASK                  0x00000002u

/* START, read-write, a write also makes START_OFFSETS active */
#define GDP_PRS_START_OFFSET                       0x00Cu
#define GDP_PRS_START_RESET                        0x00000000u
#define GDP_PRS_START_STATE_SHIFT                  0u
#define GDP_PRS_START_STATE_MASK                   0x000000FFu
#define GDP_PRS_START_GEN_SHIFT                    8u
#define GDP_PRS_START_GEN_MASK                     0x00000100u

/* START_OFFSETS, read-write */
#define GDP_PRS_START_OFFSETS_OFFSET               0x010u
#define GDP_PRS_START_OFFSETS_RESET                0x00000000u
#define GDP_PRS_START_OFFSETS_OFF0_SHIFT           0u
#define GDP_PRS_START_OFFSETS_OFF0_MASK            0x0000003Fu
#define GDP_PRS_START_OFFSETS_OFF1_SHIFT           8u
#define GDP_PRS_START_OFFSETS_OFF1_MASK            0x00003F00u
#define GDP_PRS_START_OFFSETS_OFF2_SHIFT           16u
#define GDP_PRS_START_OFFSETS_OFF2_MASK            0x003F0000u
#define GDP_PRS_START_OFFSETS_OFF3_SHIFT           24u
#define GDP_PRS_START_OFFSETS_OFF3_MASK            0x3F000000u

/* PROGS, read-write */
#define GDP_PRS_PROGS_OFFSET                       0x014u
#define GDP_PRS_PROGS_RESET                        0x00000000u
#define GDP_PRS_PROGS_DEFAULT_SHIFT                0u
#define GDP_PRS_PROGS_DEFAULT_MASK                 0x0000000Fu
#define GDP_PRS_PROGS_ERROR_SHIFT                  8u
#define GDP_PRS_PROGS_ERROR_MASK                   0x00000F00u

/* ERR_STATUS, write one to clear */
#define GDP_PRS_ERR_STATUS_OFFSET                  0x018u
#define GDP_PRS_ERR_STATUS_RESET                   0x00000000u
#define GDP_PRS_ERR_STATUS_NO_MATCH_SHIFT          0u
#define GDP_PRS_ERR_STATUS_NO_MATCH_MASK           0x00000001u
#define GDP_PRS_ERR_STATUS_DEPTH_SHIFT             1u
#define GDP_PRS_ERR_STATUS_DEPTH_MASK              0x00000002u
#define GDP_PRS_ERR_STATUS_WINDOW_SHIFT            2u
#define GDP_PRS_ERR_STATUS_WINDOW_MASK             0x00000004u
#define GDP_PRS_ERR_STATUS_SHORT_SHIFT             3u
#define GDP_PRS_ERR_STATUS_SHORT_MASK              0x00000008u
#define GDP_PRS_ERR_STATUS_ODD_SHIFT               4u
#define GDP_PRS_ERR_STATUS_ODD_MASK                0x00000010u
#define GDP_PRS_ERR_STATUS_UPSTREAM_SHIFT          5u
#define GDP_PRS_ERR_STATUS_UPSTREAM_MASK           0x00000020u

/* Counters, read-only, 32 bits and wrapping */
#define GDP_PRS_PKT_IN_OFFSET                      0x020u
#define GDP_PRS_PKT_IN_RESET                       0x00000000u
#define GDP_PRS_PKT_IN_COUNT_SHIFT                 0u
#define GDP_PRS_PKT_IN_COUNT_MASK                  0xFFFFFFFFu

#define GDP_PRS_PHV_OUT_OFFSET                     0x024u
#define GDP_PRS_PHV_OUT_RESET                      0x00000000u
#define GDP_PRS_PHV_OUT_COUNT_SHIFT                0u
#define GDP_PRS_PHV_OUT_COUNT_MASK                 0xFFFFFFFFu

#define GDP_PRS_ERRORS_OFFSET                      0x028u
#define GDP_PRS_ERRORS_RESET                       0x00000000u
#define GDP_PRS_ERRORS_COUNT_SHIFT                 0u
#define GDP_PRS_ERRORS_COUNT_MASK                  0xFFFFFFFFu

/* CNT_CLEAR, write-only command */
#define GDP_PRS_CNT_CLEAR_OFFSET                   0x02Cu
#define GDP_PRS_CNT_CLEAR_PKT_IN_SHIFT             0u
#define GDP_PRS_CNT_CLEAR_PKT_IN_MASK              0x00000001u
#define GDP_PRS_CNT_CLEAR_PHV_OUT_SHIFT            1u
#define GDP_PRS_CNT_CLEAR_PHV_OUT_MASK             0x00000002u
#define GDP_PRS_CNT_CLEAR_ERRORS_SHIFT             2u
#define GDP_PRS_CNT_CLEAR_ERRORS_MASK              0x00000004u

/* COMMIT, write-only command */
#define GDP_PRS_COMMIT_OFFSET                      0x040u
#define GDP_PRS_COMMIT_ENTRY_SHIFT                 0u
#define GDP_PRS_COMMIT_ENTRY_MASK                  0x0000003Fu

/* READBACK, write-only command */
#define GDP_PRS_READBACK_OFFSET                    0x044u
#define GDP_PRS_READBACK_ENTRY_SHIFT               0u
#define GDP_PRS_READBACK_ENTRY_MASK                0x0000003Fu

/* STAGE_VALUE0, read-write, key bits 31:0 */
#define GDP_PRS_STAGE_VALUE0_OFFSET                0x080u
#define GDP_PRS_STAGE_VALUE0_RESET                 0x00000000u
#define GDP_PRS_STAGE_VALUE0_BYTES_SHIFT           0u
#define GDP_PRS_STAGE_VALUE0_BYTES_MASK            0xFFFFFFFFu

/* STAGE_VALUE1, read-write, key bits 40:32 */
#define GDP_PRS_STAGE_VALUE1_OFFSET                0x084u
#define GDP_PRS_STAGE_VALUE1_RESET                 0x00000000u
#define GDP_PRS_STAGE_VALUE1_STATE_SHIFT           0u
#define GDP_PRS_STAGE_VALUE1_STATE_MASK            0x000000FFu
#define GDP_PRS_STAGE_VALUE1_GEN_SHIFT             8u
#define GDP_PRS_STAGE_VALUE1_GEN_MASK              0x00000100u

/* STAGE_MASK0, read-write, key bits 31:0 */
#define GDP_PRS_STAGE_MASK0_OFFSET                 0x088u
#define GDP_PRS_STAGE_MASK0_RESET                  0x00000000u
#define GDP_PRS_STAGE_MASK0_BYTES_SHIFT            0u
#define GDP_PRS_STAGE_MASK0_BYTES_MASK             0xFFFFFFFFu

/* STAGE_MASK1, read-write, key bits 40:32 */
#define GDP_PRS_STAGE_MASK1_OFFSET                 0x08Cu
#define GDP_PRS_STAGE_MASK1_RESET                  0x00000000u
#define GDP_PRS_STAGE_MASK1_STATE_SHIFT            0u
#define GDP_PRS_STAGE_MASK1_STATE_MASK             0x000000FFu
#define GDP_PRS_STAGE_MASK1_GEN_SHIFT              8u
#define GDP_PRS_STAGE_MASK1_GEN_MASK               0x00000100u

/* STAGE_VALID, read-write */
#define GDP_PRS_STAGE_VALID_OFFSET                 0x090u
#define GDP_PRS_STAGE_VALID_RESET                  0x00000000u
#define GDP_PRS_STAGE_VALID_VALID_SHIFT            0u
#define GDP_PRS_STAGE_VALID_VALID_MASK             0x00000001u

/* STAGE_ACTION0, read-write */
#define GDP_PRS_STAGE_ACTION0_OFFSET               0x0A0u
#define GDP_PRS_STAGE_ACTION0_RESET                0x00000000u
#define GDP_PRS_STAGE_ACTION0_NEXT_STATE_SHIFT     0u
#define GDP_PRS_STAGE_ACTION0_NEXT_STATE_MASK      0x000000FFu
#define GDP_PRS_STAGE_ACTION0_NEXT_OFF0_SHIFT      8u
#define GDP_PRS_STAGE_ACTION0_NEXT_OFF0_MASK       0x00003F00u
#define GDP_PRS_STAGE_ACTION0_NEXT_OFF1_SHIFT      16u
#define GDP_PRS_STAGE_ACTION0_NEXT_OFF1_MASK       0x003F0000u
#define GDP_PRS_STAGE_ACTION0_NEXT_OFF2_SHIFT      24u
#define GDP_PRS_STAGE_ACTION0_NEXT_OFF2_MASK       0x3F000000u

/* STAGE_ACTION1, read-write */
#define GDP_PRS_STAGE_ACTION1_OFFSET               0x0A4u
#define GDP_PRS_STAGE_ACTION1_RESET                0x00000000u
#define GDP_PRS_STAGE_ACTION1_NEXT_OFF3_SHIFT      0u
#define GDP_PRS_STAGE_ACTION1_NEXT_OFF3_MASK       0x0000003Fu
#define GDP_PRS_STAGE_ACTION1_LEN_CONST_SHIFT      8u
#define GDP_PRS_STAGE_ACTION1_LEN_CONST_MASK       0x0000FF00u
#define GDP_PRS_STAGE_ACTION1_LEN_SEL_SHIFT        16u
#define GDP_PRS_STAGE_ACTION1_LEN_SEL_MASK         0x00030000u
#define GDP_PRS_STAGE_ACTION1_LEN_MODE_SHIFT       18u
#define GDP_PRS_STAGE_ACTION1_LEN_MODE_MASK        0x000C0000u
#define GDP_PRS_STAGE_ACTION1_DONE_SHIFT           24u
#define GDP_PRS_STAGE_ACTION1_DONE_MASK            0x01000000u

/* LEN_MODE values */
#define GDP_PRS_LEN_MODE_CONST                     0u
#define GDP_PRS_LEN_MODE_LO_NIBBLE                 1u
#define GDP_PRS_LEN_MODE_HI_NIBBLE                 2u
#define GDP_PRS_LEN_MODE_BYTE_X8                   3u

/* STAGE_ACTION2, read-write */
#define GDP_PRS_STAGE_ACTION2_OFFSET               0x0A8u
#define GDP_PRS_STAGE_ACTION2_RESET                0x00000000u
#define GDP_PRS_STAGE_ACTION2_INSTANCE_SHIFT       0u
#define GDP_PRS_STAGE_ACTION2_INSTANCE_MASK        0x0000001Fu
#define GDP_PRS_STAGE_ACTION2_INST_EN_SHIFT        7u
#define GDP_PRS_STAGE_ACTION2_INST_EN_MASK         0x00000080u
#define GDP_PRS_STAGE_ACTION2_EXT_BASE_SHIFT       8u
#define GDP_PRS_STAGE_ACTION2_EXT_BASE_MASK        0x0000FF00u
#define GDP_PRS_STAGE_ACTION2_EXT_EN_SHIFT         16u
#define GDP_PRS_STAGE_ACTION2_EXT_EN_MASK          0x00010000u
#define GDP_PRS_STAGE_ACTION2_PROG_SHIFT           20u
#define GDP_PRS_STAGE_ACTION2_PROG_MASK            0x00F00000u
#define GDP_PRS_STAGE_ACTION2_PROG_EN_SHIFT        24u
#define GDP_PRS_STAGE_ACTION2_PROG_EN_MASK         0x01000000u

/* STAGE_ACTION3, read-write */
#define GDP_PRS_STAGE_ACTION3_OFFSET               0x0ACu
#define GDP_PRS_STAGE_ACTION3_RESET                0x00000000u
#define GDP_PRS_STAGE_ACTION3_IP_MARK_SHIFT        0u
#define GDP_PRS_STAGE_ACTION3_IP_MARK_MASK         0x00000001u
#define GDP_PRS_STAGE_ACTION3_IP_V6_SHIFT          1u
#define GDP_PRS_STAGE_ACTION3_IP_V6_MASK           0x00000002u
#define GDP_PRS_STAGE_ACTION3_L4_MARK_SHIFT        8u
#define GDP_PRS_STAGE_ACTION3_L4_MARK_MASK         0x00000100u
#define GDP_PRS_STAGE_ACTION3_L4_UDP_LEN_SHIFT     9u
#define GDP_PRS_STAGE_ACTION3_L4_UDP_LEN_MASK      0x00000200u
#define GDP_PRS_STAGE_ACTION3_L4_CSUM_OFF_SHIFT    16u
#define GDP_PRS_STAGE_ACTION3_L4_CSUM_OFF_MASK     0x003F0000u
#define GDP_PRS_STAGE_ACTION3_L4_PROTO_SHIFT       24u
#define GDP_PRS_STAGE_ACTION3_L4_PROTO_MASK        0xFF000000u

#endif /* GDP_PRS_REGS_H */
