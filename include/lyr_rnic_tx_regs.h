/* =============================================================================
 * lyr_rnic_tx_regs.h : register map and host memory layouts
 * =============================================================================
 */

#ifndef LYR_RNIC_TX_REGS_H
#define LYR_RNIC_TX_REGS_H

/* Offsets are APB byte addresses. A field's MASK is in register position, so
 * a field reads as (value & MASK) >> SHIFT. */

/* =============================================================================
 * Global registers
 * =============================================================================
 */

#define LYR_REG_ID                       0x0000u
#define LYR_REG_VERSION                  0x0004u
#define LYR_REG_CTRL                     0x0008u
#define LYR_REG_STATUS                   0x000Cu
#define LYR_REG_SRC_MAC_LO               0x0010u
#define LYR_REG_SRC_MAC_HI               0x0014u
#define LYR_REG_IP_TTL                   0x0018u
#define LYR_REG_TICK_PRESCALE            0x001Cu
#define LYR_REG_CREDIT_FREE              0x0020u
#define LYR_REG_RSP_FREE                 0x0024u
#define LYR_REG_INT_STATUS               0x0028u
#define LYR_REG_INT_ENABLE               0x002Cu
#define LYR_REG_DOORBELL                 0x0030u
#define LYR_REG_ACKREQ_INTERVAL          0x0034u
#define LYR_REG_QP_CMD                   0x0040u
#define LYR_REG_QP_CMD_STATUS            0x0044u

#define LYR_REG_MAP_END                  0x1400u

/* ID */
#define LYR_ID_VALUE                     0x4C595254u

/* VERSION */
#define LYR_VERSION_VALUE                0x00010000u
#define LYR_VERSION_MINOR_SHIFT          0
#define LYR_VERSION_MINOR_MASK           0x0000FFFFu
#define LYR_VERSION_MAJOR_SHIFT          16
#define LYR_VERSION_MAJOR_MASK           0xFFFF0000u

/* CTRL */
#define LYR_CTRL_RESET                   0x00000000u
#define LYR_CTRL_ENABLE_SHIFT            0
#define LYR_CTRL_ENABLE_MASK             0x00000001u

/* STATUS */
#define LYR_STATUS_RESET                 0x00000000u
#define LYR_STATUS_CQ_STALL_SHIFT        0
#define LYR_STATUS_CQ_STALL_MASK         0x00000001u
#define LYR_STATUS_QP_CMD_BUSY_SHIFT     1
#define LYR_STATUS_QP_CMD_BUSY_MASK      0x00000002u
#define LYR_STATUS_DB_FULL_SHIFT         2
#define LYR_STATUS_DB_FULL_MASK          0x00000004u

/* SRC_MAC_LO, SRC_MAC_HI: MAC[47:40] is the first byte on the wire */
#define LYR_SRC_MAC_LO_RESET             0x00000000u
#define LYR_SRC_MAC_LO_MAC_SHIFT         0
#define LYR_SRC_MAC_LO_MAC_MASK          0xFFFFFFFFu
#define LYR_SRC_MAC_HI_RESET             0x00000000u
#define LYR_SRC_MAC_HI_MAC_SHIFT         0
#define LYR_SRC_MAC_HI_MAC_MASK          0x0000FFFFu

/* IP_TTL */
#define LYR_IP_TTL_RESET                 0x00000040u
#define LYR_IP_TTL_TTL_SHIFT             0
#define LYR_IP_TTL_TTL_MASK              0x000000FFu

/* TICK_PRESCALE */
#define LYR_TICK_PRESCALE_RESET          0x0000024Du
#define LYR_TICK_PRESCALE_CYCLES_SHIFT   0
#define LYR_TICK_PRESCALE_CYCLES_MASK    0x0000FFFFu

/* CREDIT_FREE */
#define LYR_CREDIT_FREE_RESET            0x00001000u
#define LYR_CREDIT_FREE_COUNT_SHIFT      0
#define LYR_CREDIT_FREE_COUNT_MASK       0x00001FFFu

/* RSP_FREE */
#define LYR_RSP_FREE_RESET               0x00000040u
#define LYR_RSP_FREE_COUNT_SHIFT         0
#define LYR_RSP_FREE_COUNT_MASK          0x0000007Fu

/* INT_STATUS (write one to clear) and INT_ENABLE share these bits */
#define LYR_INT_STATUS_RESET             0x00000000u
#define LYR_INT_ENABLE_RESET             0x00000000u
#define LYR_INT_CQ_STALL_SHIFT           0
#define LYR_INT_CQ_STALL_MASK            0x00000001u
#define LYR_INT_REC_DROP_SHIFT           1
#define LYR_INT_REC_DROP_MASK            0x00000002u
#define LYR_INT_ACK_DROP_SHIFT           2
#define LYR_INT_ACK_DROP_MASK            0x00000004u
#define LYR_INT_NAK_SHIFT                3
#define LYR_INT_NAK_MASK                 0x00000008u
#define LYR_INT_TIMEOUT_SHIFT            4
#define LYR_INT_TIMEOUT_MASK             0x00000010u
#define LYR_INT_QP_ERROR_SHIFT           5
#define LYR_INT_QP_ERROR_MASK            0x00000020u
#define LYR_INT_CMD_DONE_SHIFT           6
#define LYR_INT_CMD_DONE_MASK            0x00000040u

/* DOORBELL */
#define LYR_DOORBELL_PI_SHIFT            0
#define LYR_DOORBELL_PI_MASK             0x0000FFFFu
#define LYR_DOORBELL_QP_SHIFT            16
#define LYR_DOORBELL_QP_MASK             0x03FF0000u

/* ACKREQ_INTERVAL: 0 keeps the PSN[1:0] == 3 rule, 13 to 15 are stored as 12 */
#define LYR_ACKREQ_INTERVAL_RESET        0x00000000u
#define LYR_ACKREQ_INTERVAL_LOG2_SHIFT   0
#define LYR_ACKREQ_INTERVAL_LOG2_MASK    0x0000000Fu
#define LYR_ACKREQ_INTERVAL_LOG2_MAX     12u

/* =============================================================================
 * QP commands
 * =============================================================================
 */

#define LYR_QP_CMD_QP_SHIFT              0
#define LYR_QP_CMD_QP_MASK               0x000003FFu
#define LYR_QP_CMD_CMD_SHIFT             16
#define LYR_QP_CMD_CMD_MASK              0x000F0000u
#define LYR_QP_CMD_STATE_SHIFT           24
#define LYR_QP_CMD_STATE_MASK            0x07000000u

#define LYR_QP_CMD_WRITE                 1u
#define LYR_QP_CMD_READ                  2u
#define LYR_QP_CMD_MODIFY                3u

#define LYR_QP_CMD_STATUS_RESET          0x00000000u
#define LYR_QP_CMD_STATUS_BUSY_SHIFT     0
#define LYR_QP_CMD_STATUS_BUSY_MASK      0x00000001u

/* QP_DATA0..15 hold the 512-bit context image, QP_DATAk = bits [32k+31:32k] */
#define LYR_QP_DATA_WORDS                16u
#define LYR_REG_QP_DATA(k)               (0x0080u + 4u * (unsigned)(k))
#define LYR_QP_DATA_RESET                0x00000000u

/* =============================================================================
 * Error log, one entry per completion status 1 to 6
 * =============================================================================
 */

#define LYR_REG_ERR_QP(status)           (0x00C0u + 8u * (unsigned)(status))
#define LYR_REG_ERR_PSN(status)          (0x00C4u + 8u * (unsigned)(status))
#define LYR_ERR_FIRST                    1u
#define LYR_ERR_LAST                     6u

#define LYR_ERR_QP_RESET                 0x00000000u
#define LYR_ERR_QP_QP_SHIFT              0
#define LYR_ERR_QP_QP_MASK               0x000003FFu
#define LYR_ERR_QP_OVERRUN_SHIFT         30
#define LYR_ERR_QP_OVERRUN_MASK          0x40000000u
#define LYR_ERR_QP_VALID_SHIFT           31
#define LYR_ERR_QP_VALID_MASK            0x80000000u

#define LYR_ERR_PSN_RESET                0x00000000u
#define LYR_ERR_PSN_PSN_SHIFT            0
#define LYR_ERR_PSN_PSN_MASK             0x00FFFFFFu

/* =============================================================================
 * Counters, 32 bits and wrapping, all reset to 0
 * =============================================================================
 */

#define LYR_REG_CNT_FRAMES               0x0100u
#define LYR_REG_CNT_QPC_ACCESS           0x0104u
#define LYR_REG_CNT_REC_DROP             0x0108u
#define LYR_REG_CNT_ACK_DROP_WINDOW      0x010Cu
#define LYR_REG_CNT_ACK_DROP_STATE       0x0110u
#define LYR_REG_CNT_CMPL                 0x0114u
#define LYR_REG_CNT_RETX                 0x0118u
#define LYR_REG_CNT_TIMEOUT              0x011Cu
#define LYR_REG_CNT_RNR_WAIT             0x0120u
#define LYR_REG_CNT_NAK_SEQ              0x0124u
#define LYR_REG_CNT_NAK_RNR              0x0128u
#define LYR_REG_CNT_NAK_REMOTE_ACCESS    0x012Cu
#define LYR_REG_CNT_NAK_INVALID_REQ      0x0130u
#define LYR_REG_CNT_NAK_REMOTE_OP        0x0134u

/* A read of CNT_BYTES_LO captures the high word that CNT_BYTES_HI returns */
#define LYR_REG_CNT_BYTES_LO             0x0138u
#define LYR_REG_CNT_BYTES_HI             0x013Cu

#define LYR_CNT_RESET                    0x00000000u

/* =============================================================================
 * Completion queues
 * =============================================================================
 */

#define LYR_NUM_CQ                       32u
#define LYR_REG_CQ_BASE_LO(n)            (0x1000u + 32u * (unsigned)(n))
#define LYR_REG_CQ_BASE_HI(n)            (0x1004u + 32u * (unsigned)(n))
#define LYR_REG_CQ_LOG_SIZE(n)           (0x1008u + 32u * (unsigned)(n))
#define LYR_REG_CQ_CI(n)                 (0x100Cu + 32u * (unsigned)(n))
#define LYR_REG_CQ_PI(n)                 (0x1010u + 32u * (unsigned)(n))

#define LYR_CQ_BASE_LO_RESET             0x00000000u
#define LYR_CQ_BASE_LO_ADDR_SHIFT        5
#define LYR_CQ_BASE_LO_ADDR_MASK         0xFFFFFFE0u
#define LYR_CQ_BASE_HI_RESET             0x00000000u
#define LYR_CQ_BASE_HI_ADDR_SHIFT        0
#define LYR_CQ_BASE_HI_ADDR_MASK         0xFFFFFFFFu

/* a LOG_SIZE write also sets PI and CI to 0 and the phase to 1 */
#define LYR_CQ_LOG_SIZE_RESET            0x00000004u
#define LYR_CQ_LOG_SIZE_SIZE_SHIFT       0
#define LYR_CQ_LOG_SIZE_SIZE_MASK        0x0000001Fu
#define LYR_CQ_LOG_SIZE_MIN              4u
#define LYR_CQ_LOG_SIZE_MAX              15u

#define LYR_CQ_CI_RESET                  0x00000000u
#define LYR_CQ_CI_CI_SHIFT               0
#define LYR_CQ_CI_CI_MASK                0x0000FFFFu

#define LYR_CQ_PI_RESET                  0x00010000u
#define LYR_CQ_PI_PI_SHIFT               0
#define LYR_CQ_PI_PI_MASK                0x0000FFFFu
#define LYR_CQ_PI_PHASE_SHIFT            16
#define LYR_CQ_PI_PHASE_MASK             0x00010000u

/* =============================================================================
 * Send queue WQE, little-endian, byte offsets in the first slot
 * =============================================================================
 */

#define LYR_WQE_SLOT_BYTES               64u
#define LYR_WQE_SLOTS_MAX                4u
#define LYR_WQE_SGE_MAX                  14u
#define LYR_WQE_INLINE_MAX               224u

#define LYR_WQE_OPCODE_OFS               0u
#define LYR_WQE_OPCODE_SIZE              1u
#define LYR_WQE_FLAGS_OFS                1u
#define LYR_WQE_FLAGS_SIZE               1u
#define LYR_WQE_SLOT_COUNT_OFS           2u
#define LYR_WQE_SLOT_COUNT_SIZE          1u
#define LYR_WQE_SGE_COUNT_OFS            3u
#define LYR_WQE_SGE_COUNT_SIZE           1u
#define LYR_WQE_LENGTH_OFS               4u
#define LYR_WQE_LENGTH_SIZE              4u
#define LYR_WQE_WR_ID_OFS                8u
#define LYR_WQE_WR_ID_SIZE               8u
#define LYR_WQE_REMOTE_ADDR_OFS          16u
#define LYR_WQE_REMOTE_ADDR_SIZE         8u
#define LYR_WQE_RKEY_OFS                 24u
#define LYR_WQE_RKEY_SIZE                4u
#define LYR_WQE_DATA_OFS                 32u
#define LYR_WQE_SGE_OFS(k)               (32u + 16u * (unsigned)(k))

#define LYR_WQE_OP_SEND                  0u
#define LYR_WQE_OP_WRITE                 1u
#define LYR_WQE_OP_READ                  2u

#define LYR_WQE_FLAG_INLINE              0x01u
#define LYR_WQE_FLAG_SOLICITED           0x02u

/* scatter-gather element, byte offsets from its start */
#define LYR_SGE_BYTES                    16u
#define LYR_SGE_ADDR_OFS                 0u
#define LYR_SGE_ADDR_SIZE                8u
#define LYR_SGE_LENGTH_OFS               8u
#define LYR_SGE_LENGTH_SIZE              4u
#define LYR_SGE_LKEY_OFS                 12u
#define LYR_SGE_LKEY_SIZE                4u

/* =============================================================================
 * Completion queue entry, little-endian
 * =============================================================================
 */

#define LYR_CQE_BYTES                    32u
#define LYR_CQE_WQE_IDX_OFS              0u
#define LYR_CQE_WQE_IDX_SIZE             2u
#define LYR_CQE_QPN_OFS                  2u
#define LYR_CQE_QPN_SIZE                 2u
#define LYR_CQE_OPCODE_OFS               4u
#define LYR_CQE_OPCODE_SIZE              1u
#define LYR_CQE_STATUS_OFS               5u
#define LYR_CQE_STATUS_SIZE              1u
#define LYR_CQE_SYNDROME_OFS             6u
#define LYR_CQE_SYNDROME_SIZE            1u
#define LYR_CQE_PHASE_OFS                31u
#define LYR_CQE_PHASE_MASK               0x80u

#define LYR_CST_SUCCESS                  0u
#define LYR_CST_LOCAL_ACCESS_ERROR       1u
#define LYR_CST_REMOTE_ACCESS_ERROR      2u
#define LYR_CST_REMOTE_INVALID_REQ       3u
#define LYR_CST_REMOTE_OP_ERROR          4u
#define LYR_CST_RETRY_EXCEEDED           5u
#define LYR_CST_RNR_RETRY_EXCEEDED       6u
#define LYR_CST_FLUSHED                  7u

/* =============================================================================
 * Records on the record input, one 256-bit transfer, byte k at bits [8k+7:8k]
 * =============================================================================
 */

#define LYR_REC_BYTES                    32u
#define LYR_REC_RTYPE_OFS                0u
#define LYR_REC_RTYPE_SIZE               1u
#define LYR_REC_SYNDROME_OFS             1u
#define LYR_REC_SYNDROME_SIZE            1u
#define LYR_REC_QPN_OFS                  2u
#define LYR_REC_QPN_SIZE                 2u
#define LYR_REC_PSN_OFS                  4u
#define LYR_REC_PSN_SIZE                 3u
#define LYR_REC_MSN_OFS                  8u
#define LYR_REC_MSN_SIZE                 3u
#define LYR_REC_BTH_OPCODE_OFS           12u
#define LYR_REC_BTH_OPCODE_SIZE          1u
#define LYR_REC_ADDR_OFS                 16u
#define LYR_REC_ADDR_SIZE                8u
#define LYR_REC_LENGTH_OFS               24u
#define LYR_REC_LENGTH_SIZE              4u
#define LYR_REC_LKEY_OFS                 28u
#define LYR_REC_LKEY_SIZE                4u

#define LYR_REC_ACK                      1u
#define LYR_REC_READ_RSP                 2u
#define LYR_REC_BUILD_ACK                3u
#define LYR_REC_BUILD_RD                 4u

/* =============================================================================
 * QP context image, bit positions in the 512-bit word
 * =============================================================================
 */

#define LYR_QPC_BITS                     512u

#define LYR_QPC_STATE_LSB                0u
#define LYR_QPC_STATE_WIDTH              3u
#define LYR_QPC_PMTU_LSB                 3u
#define LYR_QPC_PMTU_WIDTH               3u
#define LYR_QPC_DEST_QPN_LSB             6u
#define LYR_QPC_DEST_QPN_WIDTH           24u
#define LYR_QPC_PKEY_LSB                 30u
#define LYR_QPC_PKEY_WIDTH               16u
#define LYR_QPC_DST_MAC_LSB              46u
#define LYR_QPC_DST_MAC_WIDTH            48u
#define LYR_QPC_SRC_IP_LSB               94u
#define LYR_QPC_SRC_IP_WIDTH             32u
#define LYR_QPC_DST_IP_LSB               126u
#define LYR_QPC_DST_IP_WIDTH             32u
#define LYR_QPC_UDP_SPORT_LSB            158u
#define LYR_QPC_UDP_SPORT_WIDTH          16u
#define LYR_QPC_TOS_LSB                  174u
#define LYR_QPC_TOS_WIDTH                8u
#define LYR_QPC_WEIGHT_LSB               182u
#define LYR_QPC_WEIGHT_WIDTH             4u
#define LYR_QPC_CQN_LSB                  186u
#define LYR_QPC_CQN_WIDTH                5u
#define LYR_QPC_RING_BASE_LSB            191u
#define LYR_QPC_RING_BASE_WIDTH          56u
#define LYR_QPC_RING_LOG_SIZE_LSB        247u
#define LYR_QPC_RING_LOG_SIZE_WIDTH      4u
#define LYR_QPC_TIMEOUT_LSB              251u
#define LYR_QPC_TIMEOUT_WIDTH            5u
#define LYR_QPC_RETRY_CNT_LSB            256u
#define LYR_QPC_RETRY_CNT_WIDTH          3u
#define LYR_QPC_RNR_RETRY_LSB            259u
#define LYR_QPC_RNR_RETRY_WIDTH          3u
#define LYR_QPC_MAX_RD_LSB               262u
#define LYR_QPC_MAX_RD_WIDTH             5u
#define LYR_QPC_IP_CSUM_PART_LSB         267u
#define LYR_QPC_IP_CSUM_PART_WIDTH       16u
#define LYR_QPC_HORIZON_LSB              379u
#define LYR_QPC_HORIZON_WIDTH            24u
#define LYR_QPC_REPLAY_LSB               403u
#define LYR_QPC_REPLAY_WIDTH             1u
#define LYR_QPC_SGE_OFS_LSB              404u
#define LYR_QPC_SGE_OFS_WIDTH            32u
#define LYR_QPC_SGE_IDX_LSB              436u
#define LYR_QPC_SGE_IDX_WIDTH            4u
#define LYR_QPC_MSG_OFS_LSB              440u
#define LYR_QPC_MSG_OFS_WIDTH            32u
#define LYR_QPC_WQE_IDX_LSB              472u
#define LYR_QPC_WQE_IDX_WIDTH            16u
#define LYR_QPC_PSN_LSB                  488u
#define LYR_QPC_PSN_WIDTH                24u

#define LYR_QPS_RESET                    0u
#define LYR_QPS_INIT                     1u
#define LYR_QPS_RTR                      2u
#define LYR_QPS_RTS                      3u
#define LYR_QPS_ERROR                    6u

#define LYR_PMTU_256                     1u
#define LYR_PMTU_512                     2u
#define LYR_PMTU_1024                    3u
#define LYR_PMTU_2048                    4u
#define LYR_PMTU_4096                    5u

#endif /* LYR_RNIC_TX_REGS_H */
