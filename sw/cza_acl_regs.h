#ifndef CZA_ACL_REGS_H
#define CZA_ACL_REGS_H

#include <stdint.h>

/* register offsets */
#define CZA_REG_ID            0x000u
#define CZA_REG_VERSION       0x004u
#define CZA_REG_CONFIG0       0x008u
#define CZA_REG_CONFIG1       0x00cu
#define CZA_REG_STATE         0x010u
#define CZA_REG_STICKY        0x014u
#define CZA_REG_CMD_HEADER    0x020u
#define CZA_REG_CMD_DATA      0x024u
#define CZA_REG_CMD_FREE      0x028u
#define CZA_REG_RSP_HEAD      0x030u
#define CZA_REG_RSP_RESULT    0x034u
#define CZA_REG_RSP_LEVEL     0x038u
#define CZA_REG_TABLE_USED    0x040u
#define CZA_REG_CAM_USED      0x044u
#define CZA_REG_TOUCHED_USED  0x048u

/* status counters, 32 bits, wrapping */
#define CZA_REG_KEYS          0x080u
#define CZA_REG_RESULTS       0x084u
#define CZA_REG_HITS          0x088u
#define CZA_REG_CAM_HITS      0x08cu
#define CZA_REG_PROBES        0x090u
#define CZA_REG_FALSE_PROBES  0x094u
#define CZA_REG_EXTRA_READS   0x098u
#define CZA_REG_COMMANDS      0x09cu
#define CZA_REG_ERRORS        0x0a0u

#define CZA_ID_VALUE          0x435a4143u
#define CZA_VERSION_VALUE     0x00010000u

/* version fields */
#define CZA_VERSION_MAJOR(v)       (((v) >> 16) & 0xffffu)
#define CZA_VERSION_MINOR(v)       ((v) & 0xffffu)

/* config fields */
#define CZA_CONFIG0_TUPLES(v)      ((v) & 0xffu)
#define CZA_CONFIG0_BANKS(v)       (((v) >> 8) & 0xffu)
#define CZA_CONFIG0_CAM(v)         (((v) >> 16) & 0xffu)
#define CZA_CONFIG0_RELOCATION(v)  (((v) >> 24) & 0xffu)
#define CZA_CONFIG1_ROWS(v)        ((v) & 0xffffu)
#define CZA_CONFIG1_BLOOM_WORDS(v) (((v) >> 16) & 0xffu)
#define CZA_CONFIG1_QUEUE_DEPTH(v) (((v) >> 24) & 0xffu)

/* state and sticky bits */
#define CZA_STATE_INIT_BUSY        (1u << 0)
#define CZA_STATE_GENERATION       (1u << 1)
#define CZA_STATE_COMMIT_PENDING   (1u << 2)
#define CZA_STATE_PROCESSOR_BUSY   (1u << 3)
#define CZA_STATE_INIT_PROGRESS(v) (((v) >> 16) & 0xffffu)
#define CZA_STICKY_OVERFLOW        (1u << 0)
#define CZA_STICKY_FRAMING         (1u << 1)

/* command header */
#define CZA_HEADER(opcode, length, tag) \
  ((uint32_t)(opcode) | ((uint32_t)(length) << 8) | ((uint32_t)(tag) << 16))

#define CZA_OP_ADD             0x01u
#define CZA_OP_ADD_TERNARY     0x02u
#define CZA_OP_DELETE          0x03u
#define CZA_OP_DELETE_TERNARY  0x04u
#define CZA_OP_SET_TUPLE       0x05u
#define CZA_OP_SET_DEFAULT     0x06u
#define CZA_OP_COMMIT          0x07u
#define CZA_OP_STATUS          0x08u

#define CZA_LEN_ADD            12u
#define CZA_LEN_ADD_TERNARY    22u
#define CZA_LEN_DELETE         12u
#define CZA_LEN_DELETE_TERNARY 2u
#define CZA_LEN_SET_TUPLE      2u
#define CZA_LEN_SET_DEFAULT    1u
#define CZA_LEN_COMMIT         0u
#define CZA_LEN_STATUS         0u
#define CZA_KEY_WORDS          10u

/* payload fields */
#define CZA_ADD_WORD0(tuple, action, priority) \
  (((uint32_t)(tuple) & 0x1fu) | (((uint32_t)(action) & 0x3u) << 8) | ((uint32_t)(priority) << 16))
#define CZA_TUPLE_WORD0(tuple, protocol_match) \
  (((uint32_t)(tuple) & 0x1fu) | ((uint32_t)((protocol_match) != 0) << 8))
#define CZA_TUPLE_WORD1(src_len, dst_len, src_port_len, dst_port_len) \
  (((uint32_t)(src_len) & 0xffu) | (((uint32_t)(dst_len) & 0xffu) << 8) | \
   (((uint32_t)(src_port_len) & 0x1fu) << 16) | (((uint32_t)(dst_port_len) & 0x1fu) << 24))
#define CZA_DEFAULT_WORD0(set_id, action) \
  (((uint32_t)(set_id) & 0xfffu) | (((uint32_t)(action) & 0x3u) << 16))

/* actions */
#define CZA_ACTION_ALLOW 0u
#define CZA_ACTION_DENY  1u
#define CZA_ACTION_LOG   2u

/* responses */
#define CZA_RSP_VALID(v)  (((v) >> 31) & 0x1u)
#define CZA_RSP_STATUS(v) (((v) >> 16) & 0xffu)
#define CZA_RSP_TAG(v)    ((v) & 0xffffu)

#define CZA_STATUS_OK               0x00u
#define CZA_STATUS_BAD_OPCODE       0x01u
#define CZA_STATUS_BAD_LENGTH       0x02u
#define CZA_STATUS_BAD_ARGUMENT     0x03u
#define CZA_STATUS_FULL             0x04u
#define CZA_STATUS_TRANSACTION_FULL 0x05u
#define CZA_STATUS_NOT_FOUND        0x06u
#define CZA_STATUS_TUPLE_BUSY       0x07u
#define CZA_STATUS_ABORTED          0x08u

/* add and delete result */
#define CZA_LOC_IN_CAM(v)    (((v) >> 31) & 0x1u)
#define CZA_LOC_BANK(v)      (((v) >> 10) & 0xfu)
#define CZA_LOC_ROW(v)       (((v) >> 1) & 0x1ffu)
#define CZA_LOC_SLOT(v)      ((v) & 0x1u)
#define CZA_LOC_CAM_INDEX(v) ((v) & 0x3fu)

#endif
