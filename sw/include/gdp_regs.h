/* Gerlach-DPRS register map */

#ifndef GDP_REGS_H
#define GDP_REGS_H

/* Masks are given in place, already shifted to the field position. A command
   acts only when its write sets PSTRB[0], so write commands as whole words. */

/* Sizes */
#define GDP_NUM_PROGS                      16u
#define GDP_NUM_BANKS                      2u
#define GDP_NUM_SLOTS                      32u
#define GDP_SLOT_LEN_MAX                   64u
#define GDP_PHV_BYTES                      224u

/* ID, read-only */
#define GDP_ID_OFFSET                      0x000u
#define GDP_ID_RESET                       0x47440100u
#define GDP_ID_MINOR_SHIFT                 0u
#define GDP_ID_MINOR_MASK                  0x000000FFu
#define GDP_ID_MAJOR_SHIFT                 8u
#define GDP_ID_MAJOR_MASK                  0x0000FF00u
#define GDP_ID_BLOCK_SHIFT                 16u
#define GDP_ID_BLOCK_MASK                  0xFFFF0000u

/* CTRL, read-write */
#define GDP_CTRL_OFFSET                    0x004u
#define GDP_CTRL_RESET                     0x00000000u
#define GDP_CTRL_ENABLE_SHIFT              0u
#define GDP_CTRL_ENABLE_MASK               0x00000001u

/* STATUS, read-only */
#define GDP_STATUS_OFFSET                  0x008u
#define GDP_STATUS_RESET                   0x00000002u
#define GDP_STATUS_ACTIVE_BANK_SHIFT       0u
#define GDP_STATUS_ACTIVE_BANK_MASK        0x00000001u
#define GDP_STATUS_IDLE_SHIFT              1u
#define GDP_STATUS_IDLE_MASK               0x00000002u

/* SWAP, write-only command */
#define GDP_SWAP_OFFSET                    0x00Cu
#define GDP_SWAP_FLIP_SHIFT                0u
#define GDP_SWAP_FLIP_MASK                 0x00000001u

/* MAX_LEN, read-write */
#define GDP_MAX_LEN_OFFSET                 0x010u
#define GDP_MAX_LEN_RESET                  0x00002480u
#define GDP_MAX_LEN_MIN                    64u
#define GDP_MAX_LEN_BYTES_SHIFT            0u
#define GDP_MAX_LEN_BYTES_MASK             0x00003FFFu

/* ERR_STATUS, write one to clear */
#define GDP_ERR_STATUS_OFFSET              0x014u
#define GDP_ERR_STATUS_RESET               0x00000000u
#define GDP_ERR_STATUS_HDR_OVER_SHIFT      0u
#define GDP_ERR_STATUS_HDR_OVER_MASK       0x00000001u
#define GDP_ERR_STATUS_RUNT_SHIFT          1u
#define GDP_ERR_STATUS_RUNT_MASK           0x00000002u
#define GDP_ERR_STATUS_UDP_ZERO_SHIFT      2u
#define GDP_ERR_STATUS_UDP_ZERO_MASK       0x00000004u
#define GDP_ERR_STATUS_LEN_WRAP_SHIFT      3u
#define GDP_ERR_STATUS_LEN_WRAP_MASK       0x00000008u
#define GDP_ERR_STATUS_IN_ERR_SHIFT        4u
#define GDP_ERR_STATUS_IN_ERR_MASK         0x00000010u
#define GDP_ERR_STATUS_TKEEP_SHIFT         5u
#define GDP_ERR_STATUS_TKEEP_MASK          0x00000020u
#define GDP_ERR_STATUS_TRUNC_SHIFT         6u
#define GDP_ERR_STATUS_TRUNC_MASK          0x00000040u
#define GDP_ERR_STATUS_NO_PROG_SHIFT       7u
#define GDP_ERR_STATUS_NO_PROG_MASK        0x00000080u

/* PROG_VALID, read-only */
#define GDP_PROG_VALID_OFFSET              0x018u
#define GDP_PROG_VALID_RESET               0x00000000u
#define GDP_PROG_VALID_BANK0_SHIFT         0u
#define GDP_PROG_VALID_BANK0_MASK          0x0000FFFFu
#define GDP_PROG_VALID_BANK1_SHIFT         16u
#define GDP_PROG_VALID_BANK1_MASK          0xFFFF0000u

/* Counters, read-only */
#define GDP_PKT_IN_OFFSET                  0x020u
#define GDP_PKT_IN_RESET                   0x00000000u
#define GDP_PKT_IN_COUNT_SHIFT             0u
#define GDP_PKT_IN_COUNT_MASK              0xFFFFFFFFu

#define GDP_PKT_OUT_OFFSET                 0x024u
#define GDP_PKT_OUT_RESET                  0x00000000u
#define GDP_PKT_OUT_COUNT_SHIFT            0u
#define GDP_PKT_OUT_COUNT_MASK             0xFFFFFFFFu

#define GDP_ERRORS_OFFSET                  0x028u
#define GDP_ERRORS_RESET                   0x00000000u
#define GDP_ERRORS_COUNT_SHIFT             0u
#define GDP_ERRORS_COUNT_MASK              0xFFFFFFFFu

#define GDP_TRUNCS_OFFSET                  0x02Cu
#define GDP_TRUNCS_RESET                   0x00000000u
#define GDP_TRUNCS_COUNT_SHIFT             0u
#define GDP_TRUNCS_COUNT_MASK              0xFFFFFFFFu

#define GDP_DROPS_OFFSET                   0x030u
#define GDP_DROPS_RESET                    0x00000000u
#define GDP_DROPS_COUNT_SHIFT              0u
#define GDP_DROPS_COUNT_MASK               0xFFFFFFFFu

/* CNT_CLEAR, write-only command */
#define GDP_CNT_CLEAR_OFFSET               0x034u
#define GDP_CNT_CLEAR_PKT_IN_SHIFT         0u
#define GDP_CNT_CLEAR_PKT_IN_MASK          0x00000001u
#define GDP_CNT_CLEAR_PKT_OUT_SHIFT        1u
#define GDP_CNT_CLEAR_PKT_OUT_MASK         0x00000002u
#define GDP_CNT_CLEAR_ERRORS_SHIFT         2u
#define GDP_CNT_CLEAR_ERRORS_MASK          0x00000004u
#define GDP_CNT_CLEAR_TRUNCS_SHIFT         3u
#define GDP_CNT_CLEAR_TRUNCS_MASK          0x00000008u
#define GDP_CNT_CLEAR_DROPS_SHIFT          4u
#define GDP_CNT_CLEAR_DROPS_MASK           0x00000010u

/* COMMIT, write-only command */
#define GDP_COMMIT_OFFSET                  0x040u
#define GDP_COMMIT_PROG_SHIFT              0u
#define GDP_COMMIT_PROG_MASK               0x0000000Fu

/* READBACK, write-only command */
#define GDP_READBACK_OFFSET                0x044u
#define GDP_READBACK_PROG_SHIFT            0u
#define GDP_READBACK_PROG_MASK             0x0000000Fu

/* STAGE_SLOT[s], read-write, at GDP_STAGE_SLOT_OFFSET + s * GDP_STAGE_SLOT_STRIDE */
#define GDP_STAGE_SLOT_OFFSET              0x100u
#define GDP_STAGE_SLOT_STRIDE              4u
#define GDP_STAGE_SLOT_COUNT               32u
#define GDP_STAGE_SLOT_RESET               0x00000000u
#define GDP_STAGE_SLOT_BASE_SHIFT          0u
#define GDP_STAGE_SLOT_BASE_MASK           0x000000FFu
#define GDP_STAGE_SLOT_LEN_SHIFT           8u
#define GDP_STAGE_SLOT_LEN_MASK            0x00007F00u
#define GDP_STAGE_SLOT_INDEX_SHIFT         16u
#define GDP_STAGE_SLOT_INDEX_MASK          0x001F0000u
#define GDP_STAGE_SLOT_PUSH_SHIFT          24u
#define GDP_STAGE_SLOT_PUSH_MASK           0x01000000u
#define GDP_STAGE_SLOT_POP_SHIFT           25u
#define GDP_STAGE_SLOT_POP_MASK            0x02000000u

/* STAGE_POLICY, read-write */
#define GDP_STAGE_POLICY_OFFSET            0x180u
#define GDP_STAGE_POLICY_RESET             0x00000000u
#define GDP_STAGE_POLICY_IP4A_SLOT_SHIFT   0u
#define GDP_STAGE_POLICY_IP4A_SLOT_MASK    0x0000001Fu
#define GDP_STAGE_POLICY_IP4A_CSUM_SHIFT   5u
#define GDP_STAGE_POLICY_IP4A_CSUM_MASK    0x00000020u
#define GDP_STAGE_POLICY_IP4A_LEN_SHIFT    6u
#define GDP_STAGE_POLICY_IP4A_LEN_MASK     0x00000040u
#define GDP_STAGE_POLICY_IP4B_SLOT_SHIFT   8u
#define GDP_STAGE_POLICY_IP4B_SLOT_MASK    0x00001F00u
#define GDP_STAGE_POLICY_IP4B_CSUM_SHIFT   13u
#define GDP_STAGE_POLICY_IP4B_CSUM_MASK    0x00002000u
#define GDP_STAGE_POLICY_IP4B_LEN_SHIFT    14u
#define GDP_STAGE_POLICY_IP4B_LEN_MASK     0x00004000u
#define GDP_STAGE_POLICY_UDP_SLOT_SHIFT    16u
#define GDP_STAGE_POLICY_UDP_SLOT_MASK     0x001F0000u
#define GDP_STAGE_POLICY_UDP_CSUM_SHIFT    21u
#define GDP_STAGE_POLICY_UDP_CSUM_MASK     0x00200000u
#define GDP_STAGE_POLICY_UDP_LEN_SHIFT     22u
#define GDP_STAGE_POLICY_UDP_LEN_MASK      0x00400000u
#define GDP_STAGE_POLICY_PH_SLOT_SHIFT     24u
#define GDP_STAGE_POLICY_PH_SLOT_MASK      0x1F000000u
#define GDP_STAGE_POLICY_PH_IPV6_SHIFT     29u
#define GDP_STAGE_POLICY_PH_IPV6_MASK      0x20000000u
#define GDP_STAGE_POLICY_TUNNEL_SHIFT      30u
#define GDP_STAGE_POLICY_TUNNEL_MASK       0x40000000u

#endif /* GDP_REGS_H */
