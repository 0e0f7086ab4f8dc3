#include <stddef.h>
#include <stdint.h>
#include <string.h>

/* Both simulators compile this file from the file list without include paths. */
#include "../../sw/sal_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Access kinds, in the order of the testbench's enumeration */
#define ACCESS_RO  0
#define ACCESS_RW  1
#define ACCESS_W1C 2
#define ACCESS_WO  3

struct header_register {
  const char *name;
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
  int access;
  int in_group;
};

struct header_field {
  const char *name;
  int reg;
  uint32_t mask;
  int shift;
  uint32_t builds;
};

struct header_value {
  const char *name;
  uint32_t value;
};

/* REGISTERS */
#define GLOBAL_REG(name, access) \
  { #name, SAL_REG_##name, SAL_##name##_MASK, SAL_##name##_RESET, access, 0 }
#define GROUP_REG(name, access) \
  { #name, SAL_GRP_##name, SAL_GRP_##name##_MASK, SAL_GRP_##name##_RESET, access, 1 }

enum {
  R_ID,
  R_STATUS,
  R_IRQ_STATUS,
  R_IRQ_ENABLE,
  R_NODE_MAC_LO,
  R_NODE_MAC_HI,
  R_NODE_IP,
  R_UDP_PORT,
  R_IP_TTL,
  R_PRESCALE,
  R_SUPP_INTERVAL,
  R_RETRY_DELAY,
  R_HOLDOFF,
  R_ACK_INTERVAL,
  R_ACK_QUIET,
  R_MISSED_LIMIT,
  R_TAIL_INTERVAL,
  R_PACE_RATE,
  R_PARK_LIMIT,
  R_GROUP_ENABLE,
  R_GROUP_JOIN,
  R_GROUP_DISABLE_DONE,
  R_GROUP_ERROR,
  R_STATS_CLEAR,
  R_GROUP_IP,
  R_PARENT_IP,
  R_PARENT_MAC_LO,
  R_PARENT_MAC_HI,
  R_TREE,
  R_RING_BASE_LO,
  R_RING_BASE_HI,
  R_RING_LOG2,
  R_RECORD_BASE_LO,
  R_RECORD_BASE_HI,
  R_SEG_LEN,
  R_START_PSN,
  R_DOORBELL,
  R_STATUS_A,
  R_STATUS_B,
  R_STATUS_C,
  R_COUNT
};

#define TREE_FIELDS                                                                 \
  (SAL_GRP_TREE_CHILD_INDEX_MASK | SAL_GRP_TREE_LEVEL_MASK | SAL_GRP_TREE_CHILD_MASK_MASK | \
   SAL_GRP_TREE_SHARE_MASK)

/* ID and STATUS read as whole words. STATS_CLEAR holds nothing. */
static const struct header_register registers[R_COUNT] = {
    {"ID", SAL_REG_ID, SAL_ID_BUILD_MASK | SAL_ID_VERSION_MASK | SAL_ID_MAGIC_MASK, 0u, ACCESS_RO, 0},
    {"STATUS", SAL_REG_STATUS, SAL_STATUS_INIT_DONE_MASK, SAL_STATUS_RESET, ACCESS_RO, 0},
    {"IRQ_STATUS", SAL_REG_IRQ_STATUS, SAL_IRQ_ALL_MASK, SAL_IRQ_STATUS_RESET, ACCESS_W1C, 0},
    {"IRQ_ENABLE", SAL_REG_IRQ_ENABLE, SAL_IRQ_ALL_MASK, SAL_IRQ_ENABLE_RESET, ACCESS_RW, 0},
    GLOBAL_REG(NODE_MAC_LO, ACCESS_RW),
    GLOBAL_REG(NODE_MAC_HI, ACCESS_RW),
    GLOBAL_REG(NODE_IP, ACCESS_RW),
    GLOBAL_REG(UDP_PORT, ACCESS_RW),
    GLOBAL_REG(IP_TTL, ACCESS_RW),
    GLOBAL_REG(PRESCALE, ACCESS_RW),
    GLOBAL_REG(SUPP_INTERVAL, ACCESS_RW),
    GLOBAL_REG(RETRY_DELAY, ACCESS_RW),
    GLOBAL_REG(HOLDOFF, ACCESS_RW),
    GLOBAL_REG(ACK_INTERVAL, ACCESS_RW),
    GLOBAL_REG(ACK_QUIET, ACCESS_RW),
    GLOBAL_REG(MISSED_LIMIT, ACCESS_RW),
    GLOBAL_REG(TAIL_INTERVAL, ACCESS_RW),
    GLOBAL_REG(PACE_RATE, ACCESS_RW),
    GLOBAL_REG(PARK_LIMIT, ACCESS_RW),
    GLOBAL_REG(GROUP_ENABLE, ACCESS_RW),
    GLOBAL_REG(GROUP_JOIN, ACCESS_RW),
    GLOBAL_REG(GROUP_DISABLE_DONE, ACCESS_RO),
    GLOBAL_REG(GROUP_ERROR, ACCESS_RO),
    {"STATS_CLEAR", SAL_REG_STATS_CLEAR, 0u, 0u, ACCESS_WO, 0},
    GROUP_REG(GROUP_IP, ACCESS_RW),
    GROUP_REG(PARENT_IP, ACCESS_RW),
    GROUP_REG(PARENT_MAC_LO, ACCESS_RW),
    GROUP_REG(PARENT_MAC_HI, ACCESS_RW),
    {"TREE", SAL_GRP_TREE, TREE_FIELDS, SAL_GRP_TREE_RESET, ACCESS_RW, 1},
    GROUP_REG(RING_BASE_LO, ACCESS_RW),
    GROUP_REG(RING_BASE_HI, ACCESS_RW),
    GROUP_REG(RING_LOG2, ACCESS_RW),
    GROUP_REG(RECORD_BASE_LO, ACCESS_RW),
    GROUP_REG(RECORD_BASE_HI, ACCESS_RW),
    GROUP_REG(SEG_LEN, ACCESS_RW),
    GROUP_REG(START_PSN, ACCESS_RW),
    GROUP_REG(DOORBELL, ACCESS_RW),
    GROUP_REG(STATUS_A, ACCESS_RO),
    GROUP_REG(STATUS_B, ACCESS_RO),
    GROUP_REG(STATUS_C, ACCESS_RO),
};

/* FIELDS */
#define FIELD(name, reg, prefix) \
  { #name, reg, prefix##_MASK, prefix##_SHIFT, prefix##_BUILDS }

static const struct header_field fields[] = {
    {"ID_BUILD", R_ID, SAL_ID_BUILD_MASK, SAL_ID_BUILD_SHIFT, SAL_ID_BUILDS},
    {"ID_VERSION", R_ID, SAL_ID_VERSION_MASK, SAL_ID_VERSION_SHIFT, SAL_ID_BUILDS},
    {"ID_MAGIC", R_ID, SAL_ID_MAGIC_MASK, SAL_ID_MAGIC_SHIFT, SAL_ID_BUILDS},
    FIELD(INIT_DONE, R_STATUS, SAL_STATUS_INIT_DONE),
    FIELD(COMPLETION, R_IRQ_STATUS, SAL_IRQ_COMPLETION),
    FIELD(ERROR, R_IRQ_STATUS, SAL_IRQ_ERROR),
    FIELD(CHILD_DROP, R_IRQ_STATUS, SAL_IRQ_CHILD_DROP),
    FIELD(COMPLETION, R_IRQ_ENABLE, SAL_IRQ_COMPLETION),
    FIELD(ERROR, R_IRQ_ENABLE, SAL_IRQ_ERROR),
    FIELD(CHILD_DROP, R_IRQ_ENABLE, SAL_IRQ_CHILD_DROP),
    FIELD(NODE_MAC_LO, R_NODE_MAC_LO, SAL_NODE_MAC_LO),
    FIELD(NODE_MAC_HI, R_NODE_MAC_HI, SAL_NODE_MAC_HI),
    FIELD(NODE_IP, R_NODE_IP, SAL_NODE_IP),
    FIELD(UDP_PORT, R_UDP_PORT, SAL_UDP_PORT),
    FIELD(IP_TTL, R_IP_TTL, SAL_IP_TTL),
    FIELD(PRESCALE, R_PRESCALE, SAL_PRESCALE),
    FIELD(SUPP_INTERVAL, R_SUPP_INTERVAL, SAL_SUPP_INTERVAL),
    FIELD(RETRY_DELAY, R_RETRY_DELAY, SAL_RETRY_DELAY),
    FIELD(HOLDOFF, R_HOLDOFF, SAL_HOLDOFF),
    FIELD(ACK_INTERVAL, R_ACK_INTERVAL, SAL_ACK_INTERVAL),
    FIELD(ACK_QUIET, R_ACK_QUIET, SAL_ACK_QUIET),
    FIELD(MISSED_LIMIT, R_MISSED_LIMIT, SAL_MISSED_LIMIT),
    FIELD(TAIL_INTERVAL, R_TAIL_INTERVAL, SAL_TAIL_INTERVAL),
    FIELD(PACE_RATE, R_PACE_RATE, SAL_PACE_RATE),
    FIELD(PARK_LIMIT, R_PARK_LIMIT, SAL_PARK_LIMIT),
    FIELD(GROUP_ENABLE, R_GROUP_ENABLE, SAL_GROUP_ENABLE),
    FIELD(GROUP_JOIN, R_GROUP_JOIN, SAL_GROUP_JOIN),
    FIELD(GROUP_DISABLE_DONE, R_GROUP_DISABLE_DONE, SAL_GROUP_DISABLE_DONE),
    FIELD(GROUP_ERROR, R_GROUP_ERROR, SAL_GROUP_ERROR),
    FIELD(STATS_CLEAR_ALL, R_STATS_CLEAR, SAL_STATS_CLEAR_ALL),
    FIELD(GROUP_IP, R_GROUP_IP, SAL_GRP_GROUP_IP),
    FIELD(PARENT_IP, R_PARENT_IP, SAL_GRP_PARENT_IP),
    FIELD(PARENT_MAC_LO, R_PARENT_MAC_LO, SAL_GRP_PARENT_MAC_LO),
    FIELD(PARENT_MAC_HI, R_PARENT_MAC_HI, SAL_GRP_PARENT_MAC_HI),
    FIELD(CHILD_INDEX, R_TREE, SAL_GRP_TREE_CHILD_INDEX),
    FIELD(LEVEL, R_TREE, SAL_GRP_TREE_LEVEL),
    FIELD(CHILD_MASK, R_TREE, SAL_GRP_TREE_CHILD_MASK),
    FIELD(SHARE, R_TREE, SAL_GRP_TREE_SHARE),
    FIELD(RING_BASE_LO, R_RING_BASE_LO, SAL_GRP_RING_BASE_LO),
    FIELD(RING_BASE_HI, R_RING_BASE_HI, SAL_GRP_RING_BASE_HI),
    FIELD(RING_LOG2, R_RING_LOG2, SAL_GRP_RING_LOG2),
    FIELD(RECORD_BASE_LO, R_RECORD_BASE_LO, SAL_GRP_RECORD_BASE_LO),
    FIELD(RECORD_BASE_HI, R_RECORD_BASE_HI, SAL_GRP_RECORD_BASE_HI),
    FIELD(SEG_LEN, R_SEG_LEN, SAL_GRP_SEG_LEN),
    FIELD(START_PSN, R_START_PSN, SAL_GRP_START_PSN),
    FIELD(DOORBELL, R_DOORBELL, SAL_GRP_DOORBELL),
    FIELD(STATUS_A, R_STATUS_A, SAL_GRP_STATUS_A),
    FIELD(STATUS_B, R_STATUS_B, SAL_GRP_STATUS_B),
    FIELD(STATUS_C, R_STATUS_C, SAL_GRP_STATUS_C),
};

#define FIELD_COUNT ((int)(sizeof fields / sizeof fields[0]))

/* CONSTANTS */
#define CONSTANT(name, value) \
  { #name, (uint32_t)(value) }

static const struct header_value constants[] = {
    CONSTANT(BUILD_SOURCE, SAL_BUILD_SOURCE),
    CONSTANT(BUILD_RECEIVER, SAL_BUILD_RECEIVER),
    CONSTANT(GROUPS, SAL_GROUPS),
    CONSTANT(CHILDREN, SAL_CHILDREN),
    CONSTANT(GROUP_BASE, SAL_GROUP_BASE),
    CONSTANT(GROUP_STRIDE, SAL_GROUP_STRIDE),
    CONSTANT(CHILD_BASE, SAL_CHILD_BASE),
    CONSTANT(CHILD_ADDR_RESET, SAL_CHILD_ADDR_RESET),
    CONSTANT(STAT_BASE, SAL_STAT_BASE),
    CONSTANT(STAT_COUNT, SAL_STAT_COUNT),
    CONSTANT(STAT_RESET, SAL_STAT_RESET),
    CONSTANT(IRQ_COMPLETION, SAL_IRQ_COMPLETION_MASK),
    CONSTANT(IRQ_ERROR, SAL_IRQ_ERROR_MASK),
    CONSTANT(IRQ_CHILD_DROP, SAL_IRQ_CHILD_DROP_MASK),
    CONSTANT(IRQ_ALL, SAL_IRQ_ALL_MASK),
    CONSTANT(STATS_CLEAR_ALL, SAL_STATS_CLEAR_ALL_MASK),
    CONSTANT(INIT_DONE, SAL_STATUS_INIT_DONE_MASK),
    CONSTANT(PSN_MASK, SAL_PSN_MASK),
    CONSTANT(RING_LOG2_MIN, SAL_GRP_RING_LOG2_MIN),
    CONSTANT(RING_LOG2_MAX, SAL_GRP_RING_LOG2_MAX),
    CONSTANT(SEG_LEN_MAX, SAL_GRP_SEG_LEN_MAX),
};

/* STATISTICS COUNTERS */
#define STAT(name) \
  { #name, SAL_STAT_##name }

static const struct header_value stats[] = {
    STAT(TX_DATA),          STAT(TX_REPAIR),         STAT(TX_NACK),           STAT(TX_ACK),
    STAT(TX_CONFIRM),       STAT(TX_SYNC),           STAT(RX_DATA),           STAT(RX_REPAIR),
    STAT(RX_NACK),          STAT(RX_ACK),            STAT(RX_CONFIRM),        STAT(RX_SYNC),
    STAT(DROP_MAC_STATUS),  STAT(DROP_RUNT),         STAT(DROP_OVERSIZE),     STAT(DROP_ETHERTYPE),
    STAT(DROP_IP_VERSION),  STAT(DROP_FRAGMENT),     STAT(DROP_IP_CHECKSUM),  STAT(DROP_PROTOCOL),
    STAT(DROP_LENGTH),      STAT(DROP_UDP_PORT),     STAT(DROP_DST_MAC),      STAT(DROP_DST_IP),
    STAT(DROP_GROUP),       STAT(DROP_OPCODE),       STAT(DROP_BAD_LEN),      STAT(DROP_NO_BUFFER),
    STAT(DUPLICATE),        STAT(OUT_OF_WINDOW),     STAT(RING_FULL),         STAT(LOST),
    STAT(NACK_SENT),        STAT(NACK_FORWARDED),    STAT(NACK_ABSORBED),     STAT(CHILD_DROP),
    STAT(CHILD_READMIT),    STAT(CHILD_BAD_IP),      STAT(ACK_IGNORED),       STAT(REPAIR_HELD),
    STAT(RELEASED_ERROR),   STAT(BEYOND_NEXT_ERROR), STAT(UNALIGNED),         STAT(ACK_ERROR),
    STAT(ACK_OLD),          STAT(TAIL_PROBE),        STAT(AXI_ERROR),
};

#define STAT_NAMES ((int)(sizeof stats / sizeof stats[0]))

static int register_known(int index) { return index >= 0 && index < R_COUNT; }

static int field_known(int index) { return index >= 0 && index < FIELD_COUNT; }

static int build_known(int build) {
  return build == (int)SAL_BUILD_SOURCE || build == (int)SAL_BUILD_RECEIVER;
}

/* Bits of the register that the build holds: its fields of that build */
static uint32_t register_kept(int index, int build) {
  uint32_t kept = 0u;
  int field;
  for (field = 0; field < FIELD_COUNT; field++) {
    if (fields[field].reg == index && (fields[field].builds & SAL_IN(build)) != 0u) {
      kept |= fields[field].mask;
    }
  }
  return kept & registers[index].mask;
}

/* REGISTERS */
int sal_header_register_count(void) { return R_COUNT; }

const char *sal_header_register_name(int index) {
  return register_known(index) ? registers[index].name : "";
}

int sal_header_register_find(const char *name) {
  int index;
  for (index = 0; index < R_COUNT; index++) {
    if (strcmp(registers[index].name, name) == 0) {
      return index;
    }
  }
  return -1;
}

int sal_header_register_in_group(int index) {
  return register_known(index) ? registers[index].in_group : 0;
}

int sal_header_register_access(int index) {
  return register_known(index) ? registers[index].access : -1;
}

unsigned int sal_header_register_address(int index, int group) {
  if (!register_known(index)) {
    return 0xFFFFFFFFu;
  }
  if (registers[index].in_group) {
    return SAL_GROUP_REG(group, registers[index].offset);
  }
  return registers[index].offset;
}

unsigned int sal_header_register_mask(int index) {
  return register_known(index) ? registers[index].mask : 0u;
}

unsigned int sal_header_register_kept(int index, int build) {
  return register_known(index) && build_known(build) ? register_kept(index, build) : 0u;
}

/* STATUS reads with INIT_DONE set once the initialisation is over, which is
 * when a first access can complete. A field of the other build reads 0. */
unsigned int sal_header_register_reset(int index, int build) {
  if (!register_known(index) || !build_known(build)) {
    return 0xFFFFFFFFu;
  }
  if (index == R_ID) {
    return SAL_ID_RESET(build);
  }
  if (index == R_STATUS) {
    return SAL_STATUS_RESET | SAL_STATUS_INIT_DONE_MASK;
  }
  return registers[index].reset & register_kept(index, build);
}

/* Value a register of the build holds after a write with byte strobes, clamps
 * included */
unsigned int sal_header_register_written(int index, int build, unsigned int old_value,
                                         unsigned int data, unsigned int strobe) {
  uint32_t lanes = 0u;
  uint32_t value;
  int lane;
  if (!register_known(index) || !build_known(build) || registers[index].access != ACCESS_RW) {
    return old_value;
  }
  for (lane = 0; lane < 4; lane++) {
    if (strobe & (1u << lane)) {
      lanes |= 0xFFu << (8 * lane);
    }
  }
  value = ((old_value & ~lanes) | (data & lanes)) & register_kept(index, build);
  if (index == R_RING_LOG2) {
    if (value < SAL_GRP_RING_LOG2_MIN) {
      value = SAL_GRP_RING_LOG2_MIN;
    } else if (value > SAL_GRP_RING_LOG2_MAX) {
      value = SAL_GRP_RING_LOG2_MAX;
    }
  }
  if (index == R_SEG_LEN && value > SAL_GRP_SEG_LEN_MAX) {
    value = SAL_GRP_SEG_LEN_MAX;
  }
  return value;
}

/* FIELDS */
int sal_header_field_count(void) { return FIELD_COUNT; }

const char *sal_header_field_name(int index) { return field_known(index) ? fields[index].name : ""; }

int sal_header_field_register(int index) { return field_known(index) ? fields[index].reg : -1; }

unsigned int sal_header_field_mask(int index) { return field_known(index) ? fields[index].mask : 0u; }

int sal_header_field_shift(int index) { return field_known(index) ? fields[index].shift : -1; }

int sal_header_field_in_build(int index, int build) {
  return field_known(index) && build_known(build) && (fields[index].builds & SAL_IN(build)) != 0u;
}

/* Field value placed in its register */
unsigned int sal_header_field_value(int index, unsigned int value) {
  if (!field_known(index)) {
    return 0u;
  }
  return (value << fields[index].shift) & fields[index].mask;
}

/* CONSTANTS */
int sal_header_constant_known(const char *name) {
  size_t index;
  for (index = 0; index < sizeof constants / sizeof constants[0]; index++) {
    if (strcmp(constants[index].name, name) == 0) {
      return 1;
    }
  }
  return 0;
}

unsigned int sal_header_constant(const char *name) {
  size_t index;
  for (index = 0; index < sizeof constants / sizeof constants[0]; index++) {
    if (strcmp(constants[index].name, name) == 0) {
      return constants[index].value;
    }
  }
  return 0xFFFFFFFFu;
}

/* STATISTICS COUNTERS AND CHILD ADDRESSES */
int sal_header_stat_names(void) { return STAT_NAMES; }

const char *sal_header_stat_name(int position) {
  return position >= 0 && position < STAT_NAMES ? stats[position].name : "";
}

int sal_header_stat_index(const char *name) {
  int position;
  for (position = 0; position < STAT_NAMES; position++) {
    if (strcmp(stats[position].name, name) == 0) {
      return (int)stats[position].value;
    }
  }
  return -1;
}

unsigned int sal_header_stat_address(int index) { return SAL_STAT(index); }

unsigned int sal_header_child_address(int group, int child) { return SAL_CHILD_ADDR(group, child); }

unsigned int sal_header_group_bit(int group) { return SAL_GROUP_BIT(group); }

#ifdef __cplusplus
}
#endif
