/* Gerlach-DPRS match-action stage register map */

#ifndef GDP_MA_REGS_H
#define GDP_MA_REGS_H

/* Masks are given in place, already shifted to the field position. Write CTRL,
   ERR_STATUS and the command registers as whole words, because a write to them
   with partial strobes ends with PSLVERR. Bank registers read and write the
   shadow bank, and a write to them ends with PSLVERR while STATUS.DRAIN is set. */

/* Sizes */
#define GDP_MA_NUM_CONTAINERS                       96u
#define GDP_MA_NUM_KEY_WORDS                        4u
#define GDP_MA_NUM_WAYS                             2u
#define GDP_MA_NUM_ROWS                             256u
#define GDP_MA_NUM_ACTIONS                          16u
#define GDP_MA_NUM_BANKS                            2u
#define GDP_MA_NUM_OPS                              4u
#define GDP_MA_NUM_ARRAYS                           2u
#define GDP_MA_ARRAY_DEPTH                          512u
#define GDP_MA_CLEAR_CYCLES                         512u
#define GDP_MA_RA_WAIT_SLOTS                        32u

/* Hash generators without the top term, CRC over key byte 0 first, MSB first,
   zero initial value, no reflection and no final XOR */
#define GDP_MA_HASH_ROW_A_POLY                      0x07u
#define GDP_MA_HASH_ROW_B_POLY                      0x1Du
#define GDP_MA_HASH_ARRAY0_POLY                     0x011u
#define GDP_MA_HASH_ARRAY1_POLY                     0x111u
#define GDP_MA_HASH_ROW_BITS                        8u
#define GDP_MA_HASH_ARRAY_BITS                      9u

/* ID, read-only */
#define GDP_MA_ID_OFFSET                            0x000u
#define GDP_MA_ID_RESET                             0x474D0001u
#define GDP_MA_ID_BLOCK_SHIFT                       16u
#define GDP_MA_ID_BLOCK_MASK                        0xFFFF0000u
#define GDP_MA_ID_VERSION_SHIFT                     0u
#define GDP_MA_ID_VERSION_MASK                      0x0000FFFFu
#define GDP_MA_ID_BLOCK_CODE                        0x474Du

/* CTRL, read-write, SWAP and CLEAR read as zero */
#define GDP_MA_CTRL_OFFSET                          0x004u
#define GDP_MA_CTRL_RESET                           0x00000000u
#define GDP_MA_CTRL_ENABLE_SHIFT                    0u
#define GDP_MA_CTRL_ENABLE_MASK                     0x00000001u
#define GDP_MA_CTRL_SWAP_SHIFT                      1u
#define GDP_MA_CTRL_SWAP_MASK                       0x00000002u
#define GDP_MA_CTRL_CLEAR_SHIFT                     2u
#define GDP_MA_CTRL_CLEAR_MASK                      0x00000004u

/* STATUS, read-only */
#define GDP_MA_STATUS_OFFSET                        0x008u
#define GDP_MA_STATUS_RESET                         0x0000000Cu
#define GDP_MA_STATUS_BANK_SHIFT                    0u
#define GDP_MA_STATUS_BANK_MASK                     0x00000001u
#define GDP_MA_STATUS_DRAIN_SHIFT                   1u
#define GDP_MA_STATUS_DRAIN_MASK                    0x00000002u
#define GDP_MA_STATUS_CLEARING_SHIFT                2u
#define GDP_MA_STATUS_CLEARING_MASK                 0x00000004u
#define GDP_MA_STATUS_IDLE_SHIFT                    3u
#define GDP_MA_STATUS_IDLE_MASK                     0x00000008u
#define GDP_MA_STATUS_RA_BUSY_SHIFT                 4u
#define GDP_MA_STATUS_RA_BUSY_MASK                  0x00000010u

/* ERR_STATUS, write one to clear */
#define GDP_MA_ERR_STATUS_OFFSET                    0x00Cu
#define GDP_MA_ERR_STATUS_RESET                     0x00000000u
#define GDP_MA_ERR_STATUS_DUP_HIT_SHIFT             0u
#define GDP_MA_ERR_STATUS_DUP_HIT_MASK              0x00000001u
#define GDP_MA_ERR_STATUS_NO_ACTION_SHIFT           1u
#define GDP_MA_ERR_STATUS_NO_ACTION_MASK            0x00000002u
#define GDP_MA_ERR_STATUS_INPUT_ERROR_SHIFT         2u
#define GDP_MA_ERR_STATUS_INPUT_ERROR_MASK          0x00000004u

/* Counters, read-only, 32 bits and wrapping */
#define GDP_MA_CNT_IN_OFFSET                        0x010u
#define GDP_MA_CNT_IN_RESET                         0x00000000u
#define GDP_MA_CNT_HIT_OFFSET                       0x014u
#define GDP_MA_CNT_HIT_RESET                        0x00000000u
#define GDP_MA_CNT_MISS_OFFSET                      0x018u
#define GDP_MA_CNT_MISS_RESET                       0x00000000u
#define GDP_MA_CNT_BYPASS_OFFSET                    0x01Cu
#define GDP_MA_CNT_BYPASS_RESET                     0x00000000u

/* KEY_SEL, read-write, bank */
#define GDP_MA_KEY_SEL_OFFSET                       0x040u
#define GDP_MA_KEY_SEL_RESET                        0x00000000u
#define GDP_MA_KEY_SEL_WORD0_SHIFT                  0u
#define GDP_MA_KEY_SEL_WORD0_MASK                   0x0000007Fu
#define GDP_MA_KEY_SEL_WORD1_SHIFT                  8u
#define GDP_MA_KEY_SEL_WORD1_MASK                   0x00007F00u
#define GDP_MA_KEY_SEL_WORD2_SHIFT                  16u
#define GDP_MA_KEY_SEL_WORD2_MASK                   0x007F0000u
#define GDP_MA_KEY_SEL_WORD3_SHIFT                  24u
#define GDP_MA_KEY_SEL_WORD3_MASK                   0x7F000000u

/* GW_MASK, read-write, bank */
#define GDP_MA_GW_MASK_OFFSET                       0x044u
#define GDP_MA_GW_MASK_RESET                        0x00000000u

/* GW_VALUE, read-write, bank */
#define GDP_MA_GW_VALUE_OFFSET                      0x048u
#define GDP_MA_GW_VALUE_RESET                       0x00000000u

/* DEFAULT_ACTION, read-write, bank */
#define GDP_MA_DEFAULT_ACTION_OFFSET                0x04Cu
#define GDP_MA_DEFAULT_ACTION_RESET                 0x00000000u
#define GDP_MA_DEFAULT_ACTION_ACTION_SHIFT          0u
#define GDP_MA_DEFAULT_ACTION_ACTION_MASK           0x0000000Fu

/* DEFAULT_DATA, read-write, bank */
#define GDP_MA_DEFAULT_DATA_OFFSET                  0x050u
#define GDP_MA_DEFAULT_DATA_RESET                   0x00000000u

/* MATCH_MASKw and REG_MASKw, read-write, bank, mask of key word w */
#define GDP_MA_MATCH_MASK_OFFSET(w)                 (0x060u + 4u * (w))
#define GDP_MA_REG_MASK_OFFSET(w)                   (0x070u + 4u * (w))
#define GDP_MA_MASK_RESET                           0x00000000u

/* ACT_OPj, read-write, ALU operation j of the staged action word */
#define GDP_MA_ACT_OP_OFFSET(j)                     (0x100u + 8u * (j))
#define GDP_MA_ACT_OP_RESET                         0x00000000u
#define GDP_MA_ACT_OP_OP_SHIFT                      0u
#define GDP_MA_ACT_OP_OP_MASK                       0x00000007u
#define GDP_MA_ACT_OP_BYTE_EN_SHIFT                 4u
#define GDP_MA_ACT_OP_BYTE_EN_MASK                  0x000000F0u
#define GDP_MA_ACT_OP_DEST_SHIFT                    8u
#define GDP_MA_ACT_OP_DEST_MASK                     0x00007F00u
#define GDP_MA_ACT_OP_SRC_A_SHIFT                   16u
#define GDP_MA_ACT_OP_SRC_A_MASK                    0x007F0000u
#define GDP_MA_ACT_OP_SRC_B_SHIFT                   24u
#define GDP_MA_ACT_OP_SRC_B_MASK                    0x03000000u

/* ACT_CONSTj, read-write, CONST of operation j */
#define GDP_MA_ACT_CONST_OFFSET(j)                  (0x104u + 8u * (j))
#define GDP_MA_ACT_CONST_RESET                      0x00000000u

/* ACT_META, read-write */
#define GDP_MA_ACT_META_OFFSET                      0x120u
#define GDP_MA_ACT_META_RESET                       0x00000000u
#define GDP_MA_ACT_META_PROG_EN_SHIFT               0u
#define GDP_MA_ACT_META_PROG_EN_MASK                0x00000001u
#define GDP_MA_ACT_META_PROG_SHIFT                  4u
#define GDP_MA_ACT_META_PROG_MASK                   0x000000F0u
#define GDP_MA_ACT_META_VALID_SHIFT                 31u
#define GDP_MA_ACT_META_VALID_MASK                  0x80000000u

/* ACT_SET, read-write, BITMAP_SET */
#define GDP_MA_ACT_SET_OFFSET                       0x124u
#define GDP_MA_ACT_SET_RESET                        0x00000000u

/* ACT_CLEAR, read-write, BITMAP_CLEAR */
#define GDP_MA_ACT_CLEAR_OFFSET                     0x128u
#define GDP_MA_ACT_CLEAR_RESET                      0x00000000u

/* ACT_SALUi_CTRL, read-write, stateful instruction i */
#define GDP_MA_ACT_SALU_CTRL_OFFSET(i)              (0x140u + 16u * (i))
#define GDP_MA_ACT_SALU_CTRL_RESET                  0x00000000u
#define GDP_MA_ACT_SALU_CTRL_ENABLE_SHIFT           0u
#define GDP_MA_ACT_SALU_CTRL_ENABLE_MASK            0x00000001u
#define GDP_MA_ACT_SALU_CTRL_INDEX_SRC_SHIFT        1u
#define GDP_MA_ACT_SALU_CTRL_INDEX_SRC_MASK         0x00000002u
#define GDP_MA_ACT_SALU_CTRL_COND_SHIFT             4u
#define GDP_MA_ACT_SALU_CTRL_COND_MASK              0x00000070u
#define GDP_MA_ACT_SALU_CTRL_OPND_SRC_SHIFT         8u
#define GDP_MA_ACT_SALU_CTRL_OPND_SRC_MASK          0x00000300u
#define GDP_MA_ACT_SALU_CTRL_OPND_CONT_SHIFT        16u
#define GDP_MA_ACT_SALU_CTRL_OPND_CONT_MASK         0x007F0000u
#define GDP_MA_ACT_SALU_CTRL_OUT_SEL_SHIFT          24u
#define GDP_MA_ACT_SALU_CTRL_OUT_SEL_MASK           0x07000000u

/* ACT_SALUi_UPDATE, read-write, update kinds of stateful instruction i */
#define GDP_MA_ACT_SALU_UPDATE_OFFSET(i)            (0x144u + 16u * (i))
#define GDP_MA_ACT_SALU_UPDATE_RESET                0x00000000u
#define GDP_MA_ACT_SALU_UPDATE_LO_TRUE_SHIFT        0u
#define GDP_MA_ACT_SALU_UPDATE_LO_TRUE_MASK         0x0000000Fu
#define GDP_MA_ACT_SALU_UPDATE_LO_FALSE_SHIFT       4u
#define GDP_MA_ACT_SALU_UPDATE_LO_FALSE_MASK        0x000000F0u
#define GDP_MA_ACT_SALU_UPDATE_HI_TRUE_SHIFT        8u
#define GDP_MA_ACT_SALU_UPDATE_HI_TRUE_MASK         0x00000F00u
#define GDP_MA_ACT_SALU_UPDATE_HI_FALSE_SHIFT       12u
#define GDP_MA_ACT_SALU_UPDATE_HI_FALSE_MASK        0x0000F000u

/* ACT_SALUi_CONST, read-write, CONST of stateful instruction i */
#define GDP_MA_ACT_SALU_CONST_OFFSET(i)             (0x148u + 16u * (i))
#define GDP_MA_ACT_SALU_CONST_RESET                 0x00000000u

/* ACT_CMD, write-only command */
#define GDP_MA_ACT_CMD_OFFSET                       0x160u
#define GDP_MA_ACT_CMD_ACTION_SHIFT                 0u
#define GDP_MA_ACT_CMD_ACTION_MASK                  0x0000000Fu
#define GDP_MA_ACT_CMD_READBACK_SHIFT               16u
#define GDP_MA_ACT_CMD_READBACK_MASK                0x00010000u

/* ROW_KEYw, read-write, key word w of the staged row */
#define GDP_MA_ROW_KEY_OFFSET(w)                    (0x200u + 4u * (w))
#define GDP_MA_ROW_KEY_RESET                        0x00000000u

/* ROW_ACTION, read-write */
#define GDP_MA_ROW_ACTION_OFFSET                    0x210u
#define GDP_MA_ROW_ACTION_RESET                     0x00000000u
#define GDP_MA_ROW_ACTION_ACTION_SHIFT              0u
#define GDP_MA_ROW_ACTION_ACTION_MASK               0x0000000Fu
#define GDP_MA_ROW_ACTION_VALID0_SHIFT              8u
#define GDP_MA_ROW_ACTION_VALID0_MASK               0x00000100u
#define GDP_MA_ROW_ACTION_VALID1_SHIFT              9u
#define GDP_MA_ROW_ACTION_VALID1_MASK               0x00000200u

/* ROW_DATA, read-write */
#define GDP_MA_ROW_DATA_OFFSET                      0x214u
#define GDP_MA_ROW_DATA_RESET                       0x00000000u

/* ROW_CMD, write-only command */
#define GDP_MA_ROW_CMD_OFFSET                       0x218u
#define GDP_MA_ROW_CMD_ROW_SHIFT                    0u
#define GDP_MA_ROW_CMD_ROW_MASK                     0x000000FFu
#define GDP_MA_ROW_CMD_WAY_SHIFT                    8u
#define GDP_MA_ROW_CMD_WAY_MASK                     0x00000100u
#define GDP_MA_ROW_CMD_READBACK_SHIFT               16u
#define GDP_MA_ROW_CMD_READBACK_MASK                0x00010000u

/* RA_ADDR, read-write, locked while STATUS.RA_BUSY is set */
#define GDP_MA_RA_ADDR_OFFSET                       0x300u
#define GDP_MA_RA_ADDR_RESET                        0x00000000u
#define GDP_MA_RA_ADDR_INDEX_SHIFT                  0u
#define GDP_MA_RA_ADDR_INDEX_MASK                   0x000001FFu
#define GDP_MA_RA_ADDR_ARRAY_SHIFT                  16u
#define GDP_MA_RA_ADDR_ARRAY_MASK                   0x00010000u

/* RA_WDATA_LO, read-write, locked while STATUS.RA_BUSY is set */
#define GDP_MA_RA_WDATA_LO_OFFSET                   0x304u
#define GDP_MA_RA_WDATA_LO_RESET                    0x00000000u

/* RA_WDATA_HI, read-write, locked while STATUS.RA_BUSY is set */
#define GDP_MA_RA_WDATA_HI_OFFSET                   0x308u
#define GDP_MA_RA_WDATA_HI_RESET                    0x00000000u

/* RA_RDATA_LO, read-only */
#define GDP_MA_RA_RDATA_LO_OFFSET                   0x30Cu
#define GDP_MA_RA_RDATA_LO_RESET                    0x00000000u

/* RA_RDATA_HI, read-only */
#define GDP_MA_RA_RDATA_HI_OFFSET                   0x310u
#define GDP_MA_RA_RDATA_HI_RESET                    0x00000000u

/* RA_CMD, write-only command */
#define GDP_MA_RA_CMD_OFFSET                        0x314u
#define GDP_MA_RA_CMD_WRITE_SHIFT                   0u
#define GDP_MA_RA_CMD_WRITE_MASK                    0x00000001u

/* ACT_OP OP values, 6 and 7 write nothing */
#define GDP_MA_OP_SET                               0u
#define GDP_MA_OP_ADD                               1u
#define GDP_MA_OP_SUB                               2u
#define GDP_MA_OP_AND                               3u
#define GDP_MA_OP_OR                                4u
#define GDP_MA_OP_XOR                               5u
#define GDP_MA_OP_NONE                              6u

/* ACT_OP SRC_B values */
#define GDP_MA_SRC_B_CONST                          0u
#define GDP_MA_SRC_B_DATA                           1u
#define GDP_MA_SRC_B_SALU0                          2u
#define GDP_MA_SRC_B_SALU1                          3u

/* ACT_SALU_CTRL INDEX_SRC values */
#define GDP_MA_INDEX_SRC_HASH                       0u
#define GDP_MA_INDEX_SRC_DATA                       1u

/* ACT_SALU_CTRL COND values, 5 to 7 never hold */
#define GDP_MA_COND_ALWAYS                          0u
#define GDP_MA_COND_EQ                              1u
#define GDP_MA_COND_NE                              2u
#define GDP_MA_COND_LT                              3u
#define GDP_MA_COND_GE                              4u
#define GDP_MA_COND_NEVER                           5u

/* ACT_SALU_CTRL OPND_SRC values, 3 is CONST too */
#define GDP_MA_OPND_SRC_CONT                        0u
#define GDP_MA_OPND_SRC_DATA                        1u
#define GDP_MA_OPND_SRC_CONST                       2u

/* ACT_SALU_CTRL OUT_SEL values, 5 to 7 give zero */
#define GDP_MA_OUT_SEL_OLD_LO                       0u
#define GDP_MA_OUT_SEL_OLD_HI                       1u
#define GDP_MA_OUT_SEL_NEW_LO                       2u
#define GDP_MA_OUT_SEL_NEW_HI                       3u
#define GDP_MA_OUT_SEL_COND                         4u
#define GDP_MA_OUT_SEL_ZERO                         5u

/* ACT_SALU_UPDATE kinds, 10 to 15 keep the half */
#define GDP_MA_UPD_KEEP                             0u
#define GDP_MA_UPD_SET                              1u
#define GDP_MA_UPD_ADD                              2u
#define GDP_MA_UPD_SUB                              3u
#define GDP_MA_UPD_INC                              4u
#define GDP_MA_UPD_MAX                              5u
#define GDP_MA_UPD_MIN                              6u
#define GDP_MA_UPD_OR                               7u
#define GDP_MA_UPD_CLEAR                            8u
#define GDP_MA_UPD_CARRY                            9u

#endif /* GDP_MA_REGS_H */
