#ifndef CZA_CT_REGS_H
#define CZA_CT_REGS_H

#include <stdint.h>

/* register offsets */
#define CZA_CT_REG_ID              0x000u
#define CZA_CT_REG_VERSION         0x004u
#define CZA_CT_REG_CONFIG0         0x008u
#define CZA_CT_REG_CONFIG1         0x00cu
#define CZA_CT_REG_CONTROL         0x010u
#define CZA_CT_REG_STATE           0x014u
#define CZA_CT_REG_STICKY          0x018u
#define CZA_CT_REG_CMD_HEADER      0x020u
#define CZA_CT_REG_CMD_DATA        0x024u
#define CZA_CT_REG_CMD_FREE        0x028u
#define CZA_CT_REG_RSP_DATA        0x030u
#define CZA_CT_REG_RSP_LEVEL       0x034u
#define CZA_CT_REG_TICK_PERIOD     0x040u
#define CZA_CT_REG_TICK            0x044u
#define CZA_CT_REG_OCCUPANCY       0x048u
#define CZA_CT_REG_FIFO_LEVELS     0x04cu
#define CZA_CT_REG_TIMEOUT(n)      (0x080u + 4u * (uint32_t)(n))
#define CZA_CT_REG_MATRIX(n)       (0x800u + 4u * (uint32_t)(n))

/* counters, 32 bits, wrapping */
#define CZA_CT_REG_PACKETS         0x100u
#define CZA_CT_REG_HITS            0x104u
#define CZA_CT_REG_CREATED         0x108u
#define CZA_CT_REG_TABLE_FULL      0x10cu
#define CZA_CT_REG_INVALID         0x110u
#define CZA_CT_REG_MISSES          0x114u
#define CZA_CT_REG_EXPIRED         0x118u
#define CZA_CT_REG_EVENTS          0x11cu
#define CZA_CT_REG_CREATE_DROPS    0x120u
#define CZA_CT_REG_EXPIRE_DROPS    0x124u
#define CZA_CT_REG_COMMANDS        0x128u
#define CZA_CT_REG_COMMAND_ERRORS  0x12cu

#define CZA_CT_ID_VALUE            0x435a4354u
#define CZA_CT_VERSION_VALUE       0x00000001u
#define CZA_CT_TIMEOUT_CLASSES     16u
#define CZA_CT_MATRIX_WORDS        313u
#define CZA_CT_MATRIX_MASK         0x3fffffu
#define CZA_CT_TICK_PERIOD_RESET   575000000u
#define CZA_CT_TICK_PERIOD_MIN(rows) (256u * (uint32_t)(rows))

/* version and config fields */
#define CZA_CT_VERSION_MAJOR(v)        (((v) >> 16) & 0xffffu)
#define CZA_CT_VERSION_MINOR(v)        ((v) & 0xffffu)
#define CZA_CT_CONFIG0_BANKS(v)        ((v) & 0xffu)
#define CZA_CT_CONFIG0_ROWS(v)         (((v) >> 8) & 0xffffu)
#define CZA_CT_CONFIG0_QUEUE_DEPTH(v)  (((v) >> 24) & 0xffu)
#define CZA_CT_CONFIG1_INFLIGHT(v)     ((v) & 0xffu)
#define CZA_CT_CONFIG1_EVENT_FIFO(v)   (((v) >> 8) & 0xffu)
#define CZA_CT_CONFIG1_CLASSES(v)      (((v) >> 16) & 0xffu)
#define CZA_CT_CONFIG1_CMD_FIFO(v)     (((v) >> 24) & 0xffu)

/* control, reset value 0xd */
#define CZA_CT_CONTROL_ENABLE          (1u << 0)
#define CZA_CT_CONTROL_LOOSE           (1u << 1)
#define CZA_CT_CONTROL_CREATE_EVENTS   (1u << 2)
#define CZA_CT_CONTROL_EXPIRE_EVENTS   (1u << 3)
#define CZA_CT_CONTROL_RESET           0xdu

/* state and sticky bits */
#define CZA_CT_STATE_INIT_BUSY         (1u << 0)
#define CZA_CT_STATE_IDLE              (1u << 1)
#define CZA_CT_STATE_BUSY              (1u << 2)
#define CZA_CT_STATE_MATRIX_ALLOWED    (1u << 3)
#define CZA_CT_STATE_FLUSH             (1u << 4)
#define CZA_CT_STATE_INIT_PROGRESS(v)  (((v) >> 16) & 0xffffu)
#define CZA_CT_STICKY_OVERFLOW         (1u << 0)
#define CZA_CT_STICKY_FRAMING          (1u << 1)
#define CZA_CT_STICKY_CREATE_DROP      (1u << 2)
#define CZA_CT_STICKY_EXPIRE_DROP      (1u << 3)

/* fifo levels */
#define CZA_CT_LEVEL_EVENTS(v)         ((v) & 0xffu)
#define CZA_CT_LEVEL_INFLIGHT(v)       (((v) >> 8) & 0xffu)
#define CZA_CT_LEVEL_CMD_WORDS(v)      (((v) >> 16) & 0xffu)
#define CZA_CT_LEVEL_RSP_WORDS(v)      (((v) >> 24) & 0xffu)

/* command header */
#define CZA_CT_HEADER(opcode, length, tag) \
  ((uint32_t)(opcode) | ((uint32_t)(length) << 8) | ((uint32_t)(tag) << 16))

#define CZA_CT_OP_INSERT           0x01u
#define CZA_CT_OP_DELETE           0x02u
#define CZA_CT_OP_LOOKUP           0x03u
#define CZA_CT_OP_READ             0x04u
#define CZA_CT_OP_SET_MARK         0x05u
#define CZA_CT_OP_FLUSH            0x06u

#define CZA_CT_KEY_WORDS           10u
#define CZA_CT_LEN_INSERT          12u
#define CZA_CT_LEN_DELETE          10u
#define CZA_CT_LEN_LOOKUP          10u
#define CZA_CT_LEN_READ            1u
#define CZA_CT_LEN_SET_MARK        11u
#define CZA_CT_LEN_FLUSH           1u

/* payload fields */
#define CZA_CT_KEY_WORD0(zone, family, protocol) \
  (((uint32_t)(zone) & 0xffffu) | (((uint32_t)(family) & 0x1u) << 16) | \
   (((uint32_t)(protocol) & 0xffu) << 24))
#define CZA_CT_KEY_WORD9(src_port, dst_port) \
  (((uint32_t)(src_port) & 0xffffu) | (((uint32_t)(dst_port) & 0xffffu) << 16))
#define CZA_CT_INSERT_WORD10(state, established) \
  (((uint32_t)(state) & 0xfu) | (((uint32_t)((established) != 0)) << 4))
#define CZA_CT_FLUSH_WORD0(one_zone, zone) \
  ((uint32_t)((one_zone) != 0) | (((uint32_t)(zone) & 0xffffu) << 16))

/* response header */
#define CZA_CT_RSP_STATUS(v)       ((v) & 0xffu)
#define CZA_CT_RSP_WORDS(v)        (((v) >> 8) & 0xffu)
#define CZA_CT_RSP_TAG(v)          (((v) >> 16) & 0xffffu)

#define CZA_CT_STATUS_OK           0x00u
#define CZA_CT_STATUS_BAD_OPCODE   0x01u
#define CZA_CT_STATUS_BAD_LENGTH   0x02u
#define CZA_CT_STATUS_BAD_ARGUMENT 0x03u
#define CZA_CT_STATUS_FULL         0x04u
#define CZA_CT_STATUS_EXISTS       0x05u
#define CZA_CT_STATUS_NOT_FOUND    0x06u
#define CZA_CT_STATUS_ABORTED      0x08u

/* handle, in results, events and the first result word of key commands */
#define CZA_CT_HANDLE_BANK(v)      (((v) >> 12) & 0xfu)
#define CZA_CT_HANDLE_WAY(v)       (((v) >> 11) & 0x1u)
#define CZA_CT_HANDLE_ROW(v)       (((v) >> 2) & 0x1ffu)
#define CZA_CT_HANDLE_SLOT(v)      ((v) & 0x3u)
#define CZA_CT_HANDLE(bank, way, row, slot) \
  ((((uint32_t)(bank) & 0xfu) << 12) | (((uint32_t)(way) & 0x1u) << 11) | \
   (((uint32_t)(row) & 0x1ffu) << 2) | ((uint32_t)(slot) & 0x3u))

/* entry word of lookup (r1) and read (r0) */
#define CZA_CT_ENTRY_VALID(v)       ((v) & 0x1u)
#define CZA_CT_ENTRY_ORIENTATION(v) (((v) >> 1) & 0x1u)
#define CZA_CT_ENTRY_ESTABLISHED(v) (((v) >> 2) & 0x1u)
#define CZA_CT_ENTRY_STATE(v)       (((v) >> 4) & 0xfu)
#define CZA_CT_ENTRY_LAST_SEEN(v)   (((v) >> 16) & 0xffffu)

/* protocol states of an entry */
#define CZA_CT_CONNECTION_NONE        0u
#define CZA_CT_CONNECTION_SYN_SENT    1u
#define CZA_CT_CONNECTION_SYN_SENT2   2u
#define CZA_CT_CONNECTION_SYN_RECV    3u
#define CZA_CT_CONNECTION_ESTABLISHED 4u
#define CZA_CT_CONNECTION_FIN_WAIT    5u
#define CZA_CT_CONNECTION_CLOSE_WAIT  6u
#define CZA_CT_CONNECTION_LAST_ACK    7u
#define CZA_CT_CONNECTION_TIME_WAIT   8u
#define CZA_CT_CONNECTION_CLOSE       9u
#define CZA_CT_CONNECTION_UNREPLIED   10u
#define CZA_CT_CONNECTION_REPLIED     11u

#endif
