#ifndef JSL_REGS_H
#define JSL_REGS_H

#include <assert.h>
#include <stddef.h>
#include <stdint.h>

/* REGISTER ADDRESSES */
#define JSL_ID              0x0000u
#define JSL_VERSION         0x0004u
#define JSL_CTRL            0x0008u
#define JSL_STATUS          0x000Cu
#define JSL_UDP_DPORT       0x0010u
#define JSL_MAC_LO          0x0014u
#define JSL_MAC_HI          0x0018u
#define JSL_IP4             0x001Cu
#define JSL_IP6(n)          (0x0020u + 4u * (n))
#define JSL_IP_TTL          0x0030u
#define JSL_STEER_BIT       0x0034u
#define JSL_ACK_COUNT       0x0038u
#define JSL_ACK_DELAY       0x003Cu
#define JSL_US_CYCLES       0x0040u
#define JSL_RX_RESERVE      0x0044u
#define JSL_STRIKE_LIMIT    0x0048u
#define JSL_PROBE_US        0x004Cu
#define JSL_IRQ_STATUS      0x0050u
#define JSL_IRQ_ENABLE      0x0054u
#define JSL_QP_ERR          0x0058u
#define JSL_CQE_ERR         0x005Cu
#define JSL_CMD_ARG(n)      (0x0100u + 4u * (n))
#define JSL_CMD_ARGS        32u
#define JSL_CMD             0x0180u
#define JSL_CMD_STATUS      0x0184u
#define JSL_SQ_DB           0x0200u
#define JSL_RQ_DB           0x0204u
#define JSL_CQ_DB           0x0208u
#define JSL_QP_QUERY        0x0210u
#define JSL_QP_INFO         0x0214u
#define JSL_CNT_CLEAR       0x03FCu
#define JSL_CNT(id)         (0x0400u + 4u * (id))
#define JSL_CNT_IDS         64u

/* FIXED VALUES AND RESETS */
#define JSL_ID_VALUE              0x4A534C31u
#define JSL_VERSION_VALUE         0x00010000u
#define JSL_UDP_DPORT_RESET       4791u
#define JSL_IP_TTL_RESET          64u
#define JSL_STEER_BIT_RESET       12u
#define JSL_ACK_COUNT_RESET       8u
#define JSL_ACK_DELAY_RESET       768u
#define JSL_US_CYCLES_RESET       384u
#define JSL_RX_RESERVE_RESET      128u
#define JSL_STRIKE_LIMIT_RESET    4u
#define JSL_PROBE_US_RESET        100u

/* FIELDS */
#define JSL_FIELD(v, shift, mask) (((uint32_t)(v) & (mask)) << (shift))
#define JSL_GET(r, shift, mask)   (((uint32_t)(r) >> (shift)) & (mask))

#define JSL_CTRL_ENABLE           0x1u
#define JSL_STATUS_INIT_DONE      0x1u
#define JSL_UDP_DPORT_MASK        0xFFFFu
#define JSL_MAC_HI_MASK           0xFFFFu
#define JSL_IP_TTL_MASK           0xFFu
#define JSL_STEER_BIT_MASK        0x3Fu
#define JSL_ACK_COUNT_MASK        0xFFu
#define JSL_ACK_DELAY_MASK        0xFFFFu
#define JSL_US_CYCLES_MASK        0x3FFu
#define JSL_RX_RESERVE_MASK       0x3FFu
#define JSL_STRIKE_LIMIT_MASK     0xFu
#define JSL_PROBE_US_MASK         0xFFFFu

#define JSL_IRQ_CQ                0x1u
#define JSL_IRQ_QP_ERR            0x2u
#define JSL_IRQ_CQE_ERR           0x4u

#define JSL_QP_ERR_QPN_SHIFT      0u
#define JSL_QP_ERR_QPN_MASK       0xFFFu
#define JSL_QP_ERR_STATUS_SHIFT   16u
#define JSL_QP_ERR_STATUS_MASK    0xFFu
#define JSL_QP_ERR_VALID          0x80000000u

#define JSL_CQE_ERR_CQ_SHIFT      0u
#define JSL_CQE_ERR_CQ_MASK       0xFFu
#define JSL_CQE_ERR_SLOT_SHIFT    8u
#define JSL_CQE_ERR_SLOT_MASK     0xFFFFu
#define JSL_CQE_ERR_VALID         0x80000000u

#define JSL_CMD_OP_SHIFT          0u
#define JSL_CMD_OP_MASK           0xFu
#define JSL_CMD_INDEX_SHIFT       16u
#define JSL_CMD_INDEX_MASK        0x3FFFu
#define JSL_CMD_WORD(op, index) \
    (JSL_FIELD(op, JSL_CMD_OP_SHIFT, JSL_CMD_OP_MASK) | \
     JSL_FIELD(index, JSL_CMD_INDEX_SHIFT, JSL_CMD_INDEX_MASK))

#define JSL_CMD_STATUS_BUSY       0x1u
#define JSL_CMD_STATUS_RESULT_SHIFT 4u
#define JSL_CMD_STATUS_RESULT_MASK  0xFu
#define JSL_CMD_STATUS_GEN_SHIFT  8u
#define JSL_CMD_STATUS_GEN_MASK   0xFFu

#define JSL_DB_INDEX_SHIFT        0u
#define JSL_DB_INDEX_MASK         0xFFFFu
#define JSL_DB_QPN_SHIFT          16u
#define JSL_DB_QPN_MASK           0xFFFu
#define JSL_DB_CQ_SHIFT           16u
#define JSL_DB_CQ_MASK            0xFFu
#define JSL_DB_CQ_ARM             0x80000000u
#define JSL_QP_DB_WORD(qpn, index) \
    (JSL_FIELD(qpn, JSL_DB_QPN_SHIFT, JSL_DB_QPN_MASK) | \
     JSL_FIELD(index, JSL_DB_INDEX_SHIFT, JSL_DB_INDEX_MASK))
#define JSL_CQ_DB_WORD(cq, ci, arm) \
    (JSL_FIELD(cq, JSL_DB_CQ_SHIFT, JSL_DB_CQ_MASK) | \
     JSL_FIELD(ci, JSL_DB_INDEX_SHIFT, JSL_DB_INDEX_MASK) | ((arm) ? JSL_DB_CQ_ARM : 0u))

#define JSL_QP_QUERY_MASK         0xFFFu
#define JSL_QP_INFO_STATE_SHIFT   0u
#define JSL_QP_INFO_STATE_MASK    0x7u
#define JSL_QP_INFO_GEN_SHIFT     8u
#define JSL_QP_INFO_GEN_MASK      0xFFu

#define JSL_CNT_CLEAR_ALL         0x1u

/* QP COMMAND ARGUMENTS */
#define JSL_QA0_STATE_SHIFT       0u
#define JSL_QA0_STATE_MASK        0x7u
#define JSL_QA0_MAX_RD_SHIFT      4u
#define JSL_QA0_MAX_RD_MASK       0x7u
#define JSL_QA0_MTU_LOG2_SHIFT    8u
#define JSL_QA0_MTU_LOG2_MASK     0xFu
#define JSL_QA0_SQ_LOG2_SHIFT     12u
#define JSL_QA0_SQ_LOG2_MASK      0xFu
#define JSL_QA0_RQ_LOG2_SHIFT     16u
#define JSL_QA0_RQ_LOG2_MASK      0xFu
#define JSL_QA0_RQ_SLOT_LOG2_SHIFT 20u
#define JSL_QA0_RQ_SLOT_LOG2_MASK 0x1Fu
#define JSL_QA1_PEER_SHIFT        0u
#define JSL_QA1_PEER_MASK         0x3FFu
#define JSL_QA1_SEND_CQ_SHIFT     16u
#define JSL_QA1_SEND_CQ_MASK      0xFFu
#define JSL_QA2_RQPN_SHIFT        0u
#define JSL_QA2_RQPN_MASK         0xFFFFFFu
#define JSL_QA2_RGEN_SHIFT        24u
#define JSL_QA2_RGEN_MASK         0xFFu
#define JSL_QA3_PD_SHIFT          0u
#define JSL_QA3_PD_MASK           0xFFFFu
#define JSL_QA3_REORDER_US_SHIFT  16u
#define JSL_QA3_REORDER_US_MASK   0xFFu
#define JSL_QA3_RECV_CQ_SHIFT     24u
#define JSL_QA3_RECV_CQ_MASK      0xFFu
#define JSL_QA4_TIMEOUT_US_MASK   0x3FFu
#define JSL_QA6_SEND_PSN_MASK     0xFFFFFFu
#define JSL_QA7_RECV_PSN_MASK     0xFFFFFFu
#define JSL_QA_PATH_MASK          5u
#define JSL_QA_SQ_BASE_LO         8u
#define JSL_QA_SQ_BASE_HI         9u
#define JSL_QA_RQ_BASE_LO         10u
#define JSL_QA_RQ_BASE_HI         11u
#define JSL_QA_RQ_LKEY            12u

/* MR, PEER AND CQ COMMAND ARGUMENTS */
#define JSL_MA0_VALID             0x1u
#define JSL_MA0_RIGHTS_SHIFT      4u
#define JSL_MA0_RIGHTS_MASK       0x7u
#define JSL_MA1_TAG_MASK          0x3FFFFu
#define JSL_MA2_PD_MASK           0xFFFFu
#define JSL_MA6_LEN_HI_MASK       0xFFFFu
#define JSL_RIGHT_LOCAL_WRITE     0x1u
#define JSL_RIGHT_REMOTE_WRITE    0x2u
#define JSL_RIGHT_REMOTE_READ     0x4u
#define JSL_KEY(tag, mr)          ((((uint32_t)(tag) & 0x3FFFFu) << 14) | ((uint32_t)(mr) & 0x3FFFu))

#define JSL_PA0_VALID             0x1u
#define JSL_PA0_VLAN_EN           0x2u
#define JSL_PA0_IPV6              0x4u
#define JSL_PA2_MAC_HI_MASK       0xFFFFu
#define JSL_PA3_VLAN_TCI_MASK     0xFFFFu

#define JSL_CA0_VALID             0x1u
#define JSL_CA0_IRQ_EN            0x2u
#define JSL_CA0_LOG2_SHIFT        8u
#define JSL_CA0_LOG2_MASK         0x1Fu

/* SIZES */
#define JSL_QPS                   4096u
#define JSL_MRS                   16384u
#define JSL_PEERS                 1024u
#define JSL_CQS                   256u
#define JSL_PSN_WINDOW            256u
#define JSL_MSG_WINDOW            8u
#define JSL_RETRY_LIMIT           7u

/* ENCODINGS */
enum jsl_cmd_op {
    JSL_CMD_NOP = 0,
    JSL_CMD_QP_CREATE = 1,
    JSL_CMD_QP_MODIFY = 2,
    JSL_CMD_QP_DESTROY = 3,
    JSL_CMD_QP_ATTR = 4,
    JSL_CMD_QP_ERROR = 5,
    JSL_CMD_MR_WRITE = 6,
    JSL_CMD_PEER_WRITE = 7,
    JSL_CMD_CQ_WRITE = 8
};

enum jsl_cmd_result {
    JSL_RESULT_OK = 0,
    JSL_RESULT_STATE = 1,
    JSL_RESULT_BUSY = 2,
    JSL_RESULT_INDEX = 3
};

enum jsl_qp_state {
    JSL_QPS_NONE = 0,
    JSL_QPS_RESET = 1,
    JSL_QPS_RTR = 2,
    JSL_QPS_RTS = 3,
    JSL_QPS_ERROR = 4
};

enum jsl_opcode {
    JSL_OP_WRITE = 0,
    JSL_OP_WRITE_IMM = 1,
    JSL_OP_SEND = 2,
    JSL_OP_READ_REQ = 3,
    JSL_OP_READ_RESP = 4,
    JSL_OP_ACK = 5,
    JSL_OP_PROBE = 6,
    JSL_OP_PROBE_REPLY = 7,
    JSL_OP_ACK_REQ = 8
};

enum jsl_nack {
    JSL_NACK_NONE = 0,
    JSL_NACK_GAP = 1,
    JSL_NACK_RESOURCE = 2,
    JSL_NACK_RNR = 3,
    JSL_NACK_PROT = 4,
    JSL_NACK_INVALID = 5,
    JSL_NACK_REMOTE = 6
};

enum jsl_status {
    JSL_ST_OK = 0,
    JSL_ST_FLUSH = 1,
    JSL_ST_RETRY = 2,
    JSL_ST_REMOTE_PROT = 3,
    JSL_ST_REMOTE_INV = 4,
    JSL_ST_REMOTE_ERR = 5,
    JSL_ST_LOCAL_HOST = 6,
    JSL_ST_LOCAL_PROT = 7
};

/* counter ids: drop causes, then the extra counters */
enum jsl_cnt_id {
    JSL_DROP_MAC_ERR = 1,
    JSL_DROP_RUNT = 2,
    JSL_DROP_ETHERTYPE = 3,
    JSL_DROP_VLAN = 4,
    JSL_DROP_DST_ADDR = 5,
    JSL_DROP_IP4_CSUM = 6,
    JSL_DROP_IP_HDR = 7,
    JSL_DROP_IP_LEN = 8,
    JSL_DROP_UDP_LEN = 9,
    JSL_DROP_UDP_PORT = 10,
    JSL_DROP_TH_HDR = 11,
    JSL_DROP_CRC = 12,
    JSL_DROP_NO_BUF = 13,
    JSL_DROP_QPN_RANGE = 14,
    JSL_DROP_QP_STATE = 15,
    JSL_DROP_GEN = 16,
    JSL_DROP_SRC = 17,
    JSL_DROP_PSN_WINDOW = 18,
    JSL_DROP_DUPLICATE = 19,
    JSL_DROP_BMP_POOL = 20,
    JSL_DROP_MSG_WINDOW = 21,
    JSL_DROP_MSG_LEN = 22,
    JSL_DROP_PAY_MTU = 23,
    JSL_DROP_KEY = 24,
    JSL_DROP_PD = 25,
    JSL_DROP_ACCESS = 26,
    JSL_DROP_BOUNDS = 27,
    JSL_DROP_RQ_EMPTY = 28,
    JSL_DROP_RQ_OVERRUN = 29,
    JSL_DROP_READ_TAG = 30,
    JSL_DROP_READ_LEN = 31,
    JSL_DROP_READ_JOBS = 32,
    JSL_DROP_ACK_WINDOW = 33,
    JSL_DROP_OPCODE_ROLE = 34,
    JSL_DROP_MSG_RANGE = 35,
    JSL_DROP_DISABLED = 36,
    JSL_DROP_ACK_FULL = 37,
    JSL_CNT_RETX_NACK = 48,
    JSL_CNT_RETX_TIMEOUT = 49,
    JSL_CNT_TIMEOUTS = 50,
    JSL_CNT_ACK_REQ = 51,
    JSL_CNT_RX_PKTS = 52,
    JSL_CNT_TX_PKTS = 53,
    JSL_CNT_QP_ERRORS = 54,
    JSL_CNT_CQ_FULL = 55,
    JSL_CNT_CQE_ERRORS = 56,
    JSL_CNT_CHUNK_WAITS = 57,
    JSL_CNT_RATE_DROP = 58
};

/* HOST MEMORY FORMATS, little-endian */
#define JSL_WQE_BYTES             64u
#define JSL_CQE_BYTES             32u
#define JSL_CQE_FLAG_PHASE        0x01u
#define JSL_CQE_FLAG_IMM          0x02u
#define JSL_CQE_FLAG_RECV         0x04u

struct jsl_wqe {
    uint8_t opcode;
    uint8_t flags;
    uint16_t reserved0;
    uint32_t length;
    uint64_t wr_id;
    uint64_t local_va;
    uint32_t lkey;
    uint32_t imm;
    uint64_t remote_va;
    uint32_t rkey;
    uint8_t reserved1[20];
};

struct jsl_cqe {
    uint64_t wr_id;
    uint32_t byte_len;
    uint32_t imm;
    uint32_t qpn;
    uint32_t msn;
    uint32_t recv_idx;
    uint8_t opcode;
    uint8_t status;
    uint8_t flags;
    uint8_t gen;
};

static_assert(sizeof(struct jsl_wqe) == JSL_WQE_BYTES, "WQE is 64 bytes");
static_assert(sizeof(struct jsl_cqe) == JSL_CQE_BYTES, "CQE is 32 bytes");
static_assert(offsetof(struct jsl_wqe, remote_va) == 32u, "WQE remote_va at byte 32");
static_assert(offsetof(struct jsl_wqe, rkey) == 40u, "WQE rkey at byte 40");
static_assert(offsetof(struct jsl_cqe, recv_idx) == 24u, "CQE recv_idx at byte 24");
static_assert(offsetof(struct jsl_cqe, gen) == 31u, "CQE gen at byte 31");

#endif
