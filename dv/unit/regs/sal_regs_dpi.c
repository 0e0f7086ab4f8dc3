#include <stddef.h>
#include <stdint.h>
#include <string.h>

/* Both simulators compile this file without include paths, so the header is
 * named relative to it. */
#include "../../../sw/sal_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum access { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_WO };

struct reg_entry {
  const char *name;
  uint32_t offset; /* absolute, or within the group */
  uint32_t mask;
  uint32_t reset;
  int access;
  int in_group;
  uint32_t kept[SAL_BUILD_RECEIVER + 1u]; /* bits a build holds, by build number */
};

struct named_value {
  const char *name;
  uint32_t value;
  int shift;
};

struct field_entry {
  const char *name;
  const char *reg;
  uint32_t mask;
  int shift;
  uint32_t builds;
};

/* Bits of a field that a build holds. The name is pasted in two parts,
 * because a group register's own name is its offset macro. */
#define KEPT_IN(base, name, build) \
  ((((base##name##_BUILDS) & SAL_IN(build)) != 0u) ? base##name##_MASK : 0u)
#define KEPT(base, name) \
  { 0u, KEPT_IN(base, name, SAL_BUILD_SOURCE), KEPT_IN(base, name, SAL_BUILD_RECEIVER) }
#define IRQ_KEPT(build) \
  (KEPT_IN(SAL_IRQ_, COMPLETION, build) | KEPT_IN(SAL_IRQ_, ERROR, build) | \
   KEPT_IN(SAL_IRQ_, CHILD_DROP, build))
#define TREE_KEPT(build) \
  (KEPT_IN(SAL_GRP_TREE_, CHILD_INDEX, build) | KEPT_IN(SAL_GRP_TREE_, LEVEL, build) | \
   KEPT_IN(SAL_GRP_TREE_, CHILD_MASK, build) | KEPT_IN(SAL_GRP_TREE_, SHARE, build))

#define GLOBAL(name, access) \
  { #name, SAL_REG_##name, SAL_##name##_MASK, SAL_##name##_RESET, access, 0, KEPT(SAL_, name) }
#define GROUP(name, access) \
  { #name, SAL_GRP_##name, SAL_GRP_##name##_MASK, SAL_GRP_##name##_RESET, access, 1, \
    KEPT(SAL_GRP_, name) }
#define FIELD(name, prefix, reg) \
  { #name, #reg, prefix##_MASK, prefix##_SHIFT, prefix##_BUILDS }
#define CONSTANT(name, value) \
  { #name, value, 0 }
#define STAT(name) \
  { #name, SAL_STAT_##name, 0 }

/* REGISTERS */
static const struct reg_entry registers[] = {
    {"ID", SAL_REG_ID, 0xFFFFFFFFu, 0u, ACCESS_RO, 0,
     {0u, (SAL_ID_BUILDS & SAL_IN_SOURCE) != 0u ? 0xFFFFFFFFu : 0u,
      (SAL_ID_BUILDS & SAL_IN_RECEIVER) != 0u ? 0xFFFFFFFFu : 0u}},
    {"STATUS", SAL_REG_STATUS, SAL_STATUS_INIT_DONE_MASK, SAL_STATUS_RESET, ACCESS_RO, 0,
     KEPT(SAL_STATUS_, INIT_DONE)},
    {"IRQ_STATUS", SAL_REG_IRQ_STATUS, SAL_IRQ_ALL_MASK, SAL_IRQ_STATUS_RESET, ACCESS_W1C, 0,
     {0u, IRQ_KEPT(SAL_BUILD_SOURCE), IRQ_KEPT(SAL_BUILD_RECEIVER)}},
    {"IRQ_ENABLE", SAL_REG_IRQ_ENABLE, SAL_IRQ_ALL_MASK, SAL_IRQ_ENABLE_RESET, ACCESS_RW, 0,
     {0u, IRQ_KEPT(SAL_BUILD_SOURCE), IRQ_KEPT(SAL_BUILD_RECEIVER)}},
    GLOBAL(NODE_MAC_LO, ACCESS_RW),
    GLOBAL(NODE_MAC_HI, ACCESS_RW),
    GLOBAL(NODE_IP, ACCESS_RW),
    GLOBAL(UDP_PORT, ACCESS_RW),
    GLOBAL(IP_TTL, ACCESS_RW),
    GLOBAL(PRESCALE, ACCESS_RW),
    GLOBAL(SUPP_INTERVAL, ACCESS_RW),
    GLOBAL(RETRY_DELAY, ACCESS_RW),
    GLOBAL(HOLDOFF, ACCESS_RW),
    GLOBAL(ACK_INTERVAL, ACCESS_RW),
    GLOBAL(ACK_QUIET, ACCESS_RW),
    GLOBAL(MISSED_LIMIT, ACCESS_RW),
    GLOBAL(TAIL_INTERVAL, ACCESS_RW),
    GLOBAL(PACE_RATE, ACCESS_RW),
    GLOBAL(PARK_LIMIT, ACCESS_RW),
    GLOBAL(GROUP_ENABLE, ACCESS_RW),
    GLOBAL(GROUP_JOIN, ACCESS_RW),
    GLOBAL(GROUP_DISABLE_DONE, ACCESS_RO),
    GLOBAL(GROUP_ERROR, ACCESS_RO),
    {"STATS_CLEAR", SAL_REG_STATS_CLEAR, SAL_STATS_CLEAR_ALL_MASK, 0u, ACCESS_WO, 0,
     KEPT(SAL_STATS_CLEAR_, ALL)},
    GROUP(GROUP_IP, ACCESS_RW),
    GROUP(PARENT_IP, ACCESS_RW),
    GROUP(PARENT_MAC_LO, ACCESS_RW),
    GROUP(PARENT_MAC_HI, ACCESS_RW),
    {"TREE", SAL_GRP_TREE,
     SAL_GRP_TREE_CHILD_INDEX_MASK | SAL_GRP_TREE_LEVEL_MASK | SAL_GRP_TREE_CHILD_MASK_MASK |
         SAL_GRP_TREE_SHARE_MASK,
     SAL_GRP_TREE_RESET, ACCESS_RW, 1, {0u, TREE_KEPT(SAL_BUILD_SOURCE), TREE_KEPT(SAL_BUILD_RECEIVER)}},
    GROUP(RING_BASE_LO, ACCESS_RW),
    GROUP(RING_BASE_HI, ACCESS_RW),
    GROUP(RING_LOG2, ACCESS_RW),
    GROUP(RECORD_BASE_LO, ACCESS_RW),
    GROUP(RECORD_BASE_HI, ACCESS_RW),
    GROUP(SEG_LEN, ACCESS_RW),
    GROUP(START_PSN, ACCESS_RW),
    GROUP(DOORBELL, ACCESS_RW),
    GROUP(STATUS_A, ACCESS_RO),
    GROUP(STATUS_B, ACCESS_RO),
    GROUP(STATUS_C, ACCESS_RO),
};

#define REGISTER_COUNT ((int)(sizeof registers / sizeof registers[0]))
#define FIELD_COUNT    (sizeof fields / sizeof fields[0])

/* FIELDS */
static const struct field_entry fields[] = {
    {"ID_BUILD", "ID", SAL_ID_BUILD_MASK, SAL_ID_BUILD_SHIFT, SAL_ID_BUILDS},
    {"ID_VERSION", "ID", SAL_ID_VERSION_MASK, SAL_ID_VERSION_SHIFT, SAL_ID_BUILDS},
    {"ID_MAGIC", "ID", SAL_ID_MAGIC_MASK, SAL_ID_MAGIC_SHIFT, SAL_ID_BUILDS},
    FIELD(STATUS_INIT_DONE, SAL_STATUS_INIT_DONE, STATUS),
    FIELD(IRQ_COMPLETION, SAL_IRQ_COMPLETION, IRQ_ENABLE),
    FIELD(IRQ_ERROR, SAL_IRQ_ERROR, IRQ_ENABLE),
    FIELD(IRQ_CHILD_DROP, SAL_IRQ_CHILD_DROP, IRQ_ENABLE),
    FIELD(NODE_MAC_LO, SAL_NODE_MAC_LO, NODE_MAC_LO),
    FIELD(NODE_MAC_HI, SAL_NODE_MAC_HI, NODE_MAC_HI),
    FIELD(NODE_IP, SAL_NODE_IP, NODE_IP),
    FIELD(UDP_PORT, SAL_UDP_PORT, UDP_PORT),
    FIELD(IP_TTL, SAL_IP_TTL, IP_TTL),
    FIELD(PRESCALE, SAL_PRESCALE, PRESCALE),
    FIELD(SUPP_INTERVAL, SAL_SUPP_INTERVAL, SUPP_INTERVAL),
    FIELD(RETRY_DELAY, SAL_RETRY_DELAY, RETRY_DELAY),
    FIELD(HOLDOFF, SAL_HOLDOFF, HOLDOFF),
    FIELD(ACK_INTERVAL, SAL_ACK_INTERVAL, ACK_INTERVAL),
    FIELD(ACK_QUIET, SAL_ACK_QUIET, ACK_QUIET),
    FIELD(MISSED_LIMIT, SAL_MISSED_LIMIT, MISSED_LIMIT),
    FIELD(TAIL_INTERVAL, SAL_TAIL_INTERVAL, TAIL_INTERVAL),
    FIELD(PACE_RATE, SAL_PACE_RATE, PACE_RATE),
    FIELD(PARK_LIMIT, SAL_PARK_LIMIT, PARK_LIMIT),
    FIELD(GROUP_ENABLE, SAL_GROUP_ENABLE, GROUP_ENABLE),
    FIELD(GROUP_JOIN, SAL_GROUP_JOIN, GROUP_JOIN),
    FIELD(GROUP_DISABLE_DONE, SAL_GROUP_DISABLE_DONE, GROUP_DISABLE_DONE),
    FIELD(GROUP_ERROR, SAL_GROUP_ERROR, GROUP_ERROR),
    FIELD(STATS_CLEAR_ALL, SAL_STATS_CLEAR_ALL, STATS_CLEAR),
    FIELD(GROUP_IP, SAL_GRP_GROUP_IP, GROUP_IP),
    FIELD(PARENT_IP, SAL_GRP_PARENT_IP, PARENT_IP),
    FIELD(PARENT_MAC_LO, SAL_GRP_PARENT_MAC_LO, PARENT_MAC_LO),
    FIELD(PARENT_MAC_HI, SAL_GRP_PARENT_MAC_HI, PARENT_MAC_HI),
    FIELD(TREE_CHILD_INDEX, SAL_GRP_TREE_CHILD_INDEX, TREE),
    FIELD(TREE_LEVEL, SAL_GRP_TREE_LEVEL, TREE),
    FIELD(TREE_CHILD_MASK, SAL_GRP_TREE_CHILD_MASK, TREE),
    FIELD(TREE_SHARE, SAL_GRP_TREE_SHARE, TREE),
    FIELD(RING_BASE_LO, SAL_GRP_RING_BASE_LO, RING_BASE_LO),
    FIELD(RING_BASE_HI, SAL_GRP_RING_BASE_HI, RING_BASE_HI),
    FIELD(RING_LOG2, SAL_GRP_RING_LOG2, RING_LOG2),
    FIELD(RECORD_BASE_LO, SAL_GRP_RECORD_BASE_LO, RECORD_BASE_LO),
    FIELD(RECORD_BASE_HI, SAL_GRP_RECORD_BASE_HI, RECORD_BASE_HI),
    FIELD(SEG_LEN, SAL_GRP_SEG_LEN, SEG_LEN),
    FIELD(START_PSN, SAL_GRP_START_PSN, START_PSN),
    FIELD(DOORBELL, SAL_GRP_DOORBELL, DOORBELL),
    FIELD(STATUS_A, SAL_GRP_STATUS_A, STATUS_A),
    FIELD(STATUS_B, SAL_GRP_STATUS_B, STATUS_B),
    FIELD(STATUS_C, SAL_GRP_STATUS_C, STATUS_C),
};

/* CONSTANTS */
static const struct named_value constants[] = {
    CONSTANT(BUILD_SOURCE, SAL_BUILD_SOURCE),
    CONSTANT(BUILD_RECEIVER, SAL_BUILD_RECEIVER),
    CONSTANT(ID_VERSION, SAL_ID_VERSION),
    CONSTANT(ID_MAGIC, SAL_ID_MAGIC),
    CONSTANT(IRQ_ALL, SAL_IRQ_ALL_MASK),
    CONSTANT(GROUPS, SAL_GROUPS),
    CONSTANT(CHILDREN, SAL_CHILDREN),
    CONSTANT(GROUP_BASE, SAL_GROUP_BASE),
    CONSTANT(GROUP_STRIDE, SAL_GROUP_STRIDE),
    CONSTANT(RING_LOG2_MIN, SAL_GRP_RING_LOG2_MIN),
    CONSTANT(RING_LOG2_MAX, SAL_GRP_RING_LOG2_MAX),
    CONSTANT(SEG_LEN_MAX, SAL_GRP_SEG_LEN_MAX),
    CONSTANT(CHILD_ADDR_RESET, SAL_CHILD_ADDR_RESET),
    CONSTANT(STAT_COUNT, SAL_STAT_COUNT),
    CONSTANT(STAT_RESET, SAL_STAT_RESET),
};

/* STATISTICS COUNTERS */
static const struct named_value stats[] = {
    STAT(TX_DATA),
    STAT(TX_REPAIR),
    STAT(TX_NACK),
    STAT(TX_ACK),
    STAT(TX_CONFIRM),
    STAT(TX_SYNC),
    STAT(RX_DATA),
    STAT(RX_REPAIR),
    STAT(RX_NACK),
    STAT(RX_ACK),
    STAT(RX_CONFIRM),
    STAT(RX_SYNC),
    STAT(DROP_MAC_STATUS),
    STAT(DROP_RUNT),
    STAT(DROP_OVERSIZE),
    STAT(DROP_ETHERTYPE),
    STAT(DROP_IP_VERSION),
    STAT(DROP_FRAGMENT),
    STAT(DROP_IP_CHECKSUM),
    STAT(DROP_PROTOCOL),
    STAT(DROP_LENGTH),
    STAT(DROP_UDP_PORT),
    STAT(DROP_DST_MAC),
    STAT(DROP_DST_IP),
    STAT(DROP_GROUP),
    STAT(DROP_OPCODE),
    STAT(DROP_BAD_LEN),
    STAT(DROP_NO_BUFFER),
    STAT(DUPLICATE),
    STAT(OUT_OF_WINDOW),
    STAT(RING_FULL),
    STAT(LOST),
    STAT(NACK_SENT),
    STAT(NACK_FORWARDED),
    STAT(NACK_ABSORBED),
    STAT(CHILD_DROP),
    STAT(CHILD_READMIT),
    STAT(CHILD_BAD_IP),
    STAT(ACK_IGNORED),
    STAT(REPAIR_HELD),
    STAT(RELEASED_ERROR),
    STAT(BEYOND_NEXT_ERROR),
    STAT(UNALIGNED),
    STAT(ACK_ERROR),
    STAT(ACK_OLD),
    STAT(TAIL_PROBE),
    STAT(AXI_ERROR),
};

static const struct named_value *find_value(const struct named_value *table, size_t count,
                                            const char *name) {
  size_t index;
  for (index = 0; index < count; index++) {
    if (strcmp(table[index].name, name) == 0) {
      return &table[index];
    }
  }
  return NULL;
}

static const struct field_entry *find_field(const char *name) {
  size_t index;
  for (index = 0; index < FIELD_COUNT; index++) {
    if (strcmp(fields[index].name, name) == 0) {
      return &fields[index];
    }
  }
  return NULL;
}

static int valid_register(int id) { return id >= 0 && id < REGISTER_COUNT; }

static int valid_build(int build) {
  return build == (int)SAL_BUILD_SOURCE || build == (int)SAL_BUILD_RECEIVER;
}

/* REGISTER LOOKUPS */
int sal_reg_count(void) { return REGISTER_COUNT; }

int sal_reg_find(const char *name) {
  int id;
  for (id = 0; id < REGISTER_COUNT; id++) {
    if (strcmp(registers[id].name, name) == 0) {
      return id;
    }
  }
  return -1;
}

const char *sal_reg_name(int id) { return valid_register(id) ? registers[id].name : "?"; }

unsigned int sal_reg_offset(int id, int group) {
  if (!valid_register(id)) {
    return 0xFFFFFFFFu;
  }
  if (registers[id].in_group) {
    return SAL_GROUP_REG(group, registers[id].offset);
  }
  return registers[id].offset;
}

unsigned int sal_reg_mask(int id) { return valid_register(id) ? registers[id].mask : 0u; }

unsigned int sal_reg_kept(int id, int build) {
  return valid_register(id) && valid_build(build) ? registers[id].kept[build] : 0u;
}

/* A field of the other build reads 0 from reset on */
unsigned int sal_reg_reset(int id, int build) {
  if (!valid_register(id) || !valid_build(build)) {
    return 0xFFFFFFFFu;
  }
  if (registers[id].offset == SAL_REG_ID && !registers[id].in_group) {
    return SAL_ID_RESET(build);
  }
  return registers[id].reset & registers[id].kept[build];
}

int sal_reg_access(int id) { return valid_register(id) ? registers[id].access : -1; }

int sal_reg_in_group(int id) { return valid_register(id) ? registers[id].in_group : 0; }

/* FIELDS AND CONSTANTS */
int sal_field_known(const char *name) { return find_field(name) != NULL; }

unsigned int sal_field_mask(const char *name) {
  const struct field_entry *field = find_field(name);
  return field ? field->mask : 0u;
}

int sal_field_shift(const char *name) {
  const struct field_entry *field = find_field(name);
  return field ? field->shift : -1;
}

int sal_field_in_build(const char *name, int build) {
  const struct field_entry *field = find_field(name);
  return field != NULL && valid_build(build) && (field->builds & SAL_IN(build)) != 0u;
}

int sal_field_count(void) { return (int)FIELD_COUNT; }

const char *sal_field_name(int index) {
  return index >= 0 && index < (int)FIELD_COUNT ? fields[index].name : "";
}

const char *sal_field_register(int index) {
  return index >= 0 && index < (int)FIELD_COUNT ? fields[index].reg : "";
}

int sal_const_known(const char *name) {
  return find_value(constants, sizeof constants / sizeof constants[0], name) != NULL;
}

unsigned int sal_const(const char *name) {
  const struct named_value *constant =
      find_value(constants, sizeof constants / sizeof constants[0], name);
  return constant ? constant->value : 0xFFFFFFFFu;
}

/* ADDRESS WINDOWS */
unsigned int sal_child_offset(int group, int child) { return SAL_CHILD_ADDR(group, child); }

unsigned int sal_stat_offset(int index) { return SAL_STAT(index); }

int sal_stat_index(const char *name) {
  const struct named_value *stat = find_value(stats, sizeof stats / sizeof stats[0], name);
  return stat ? (int)stat->value : -1;
}

int sal_stat_names(void) { return (int)(sizeof stats / sizeof stats[0]); }

#ifdef __cplusplus
}
#endif
