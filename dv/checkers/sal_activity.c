#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES, AS IN THE PACKAGE */
#define NODES 32
#define SITES (1 << 17)
#define RAM_SITES 4096
#define TIMEBASES 64

/* The counts are kept here, not in the package, because Verilator builds each
 * receiver of the top-level testbench as a model of its own, which holds its
 * own copy of every package variable. */

/* RUNNING COUNTS */
static uint64_t enable_bits;
static uint64_t cycles;
static uint64_t ram_accesses;
static uint64_t node_enable_bits[NODES];
static uint64_t node_cycles[NODES];
static uint64_t node_ram_accesses[NODES];
static uint64_t flop_enables[SITES];
static uint64_t ram_count[RAM_SITES];
static int counting;

/* INVENTORY */
static uint64_t total_bits;
static uint64_t node_total_bits[NODES];
static int node_timed[NODES];
static uint32_t flop_sites;
static uint32_t ram_sites;
static uint32_t timebase_sites;
static char *flop_path[SITES];
static uint32_t flop_node[SITES];
static char *ram_path[RAM_SITES];
static uint32_t ram_node[RAM_SITES];
static char *timebase_path[TIMEBASES];
static uint32_t timebase_node[TIMEBASES];

static uint32_t node_index(uint32_t node) { return node < NODES ? node : 0; }

static char *copy_of(const char *text) {
  char *copy = (char *)malloc(strlen(text) + 1);
  if (copy != NULL) strcpy(copy, text);
  return copy;
}

/* REGISTRATION */
uint32_t sal_activity_register_flops(const char *path, uint32_t node, uint32_t bits) {
  node = node_index(node);
  total_bits += bits;
  node_total_bits[node] += bits;
  if (flop_sites >= SITES) return SITES;
  flop_path[flop_sites] = copy_of(path);
  flop_node[flop_sites] = node;
  flop_enables[flop_sites] = 0;
  return flop_sites++;
}

uint32_t sal_activity_register_ram(const char *path, uint32_t node) {
  node = node_index(node);
  if (ram_sites >= RAM_SITES) return RAM_SITES;
  ram_path[ram_sites] = copy_of(path);
  ram_node[ram_sites] = node;
  ram_count[ram_sites] = 0;
  return ram_sites++;
}

int sal_activity_register_timebase(const char *path, uint32_t node) {
  node = node_index(node);
  if (timebase_sites < TIMEBASES) {
    timebase_path[timebase_sites] = copy_of(path);
    timebase_node[timebase_sites] = node;
    timebase_sites++;
  }
  if (node_timed[node]) return 0;
  node_timed[node] = 1;
  return 1;
}

/* UPDATES */
void sal_activity_flops_enabled(uint32_t site, uint32_t node, uint32_t bits) {
  node = node_index(node);
  enable_bits += bits;
  node_enable_bits[node] += bits;
  if (site < SITES) flop_enables[site]++;
}

void sal_activity_ram_used(uint32_t site, uint32_t node, uint32_t accesses) {
  node = node_index(node);
  ram_accesses += accesses;
  node_ram_accesses[node] += accesses;
  if (site < RAM_SITES) ram_count[site] += accesses;
}

void sal_activity_node_cycle(uint32_t node, int counts) {
  cycles++;
  if (counts) node_cycles[node_index(node)]++;
}

void sal_activity_reset_counts(void) {
  enable_bits = 0;
  cycles = 0;
  ram_accesses = 0;
  memset(node_enable_bits, 0, sizeof node_enable_bits);
  memset(node_cycles, 0, sizeof node_cycles);
  memset(node_ram_accesses, 0, sizeof node_ram_accesses);
  memset(flop_enables, 0, sizeof flop_enables);
  memset(ram_count, 0, sizeof ram_count);
}

void sal_activity_set_counting(int on) { counting = on; }

int sal_activity_counting(void) { return counting; }

/* TOTALS, SELECTED BY THE PACKAGE'S COUNT KINDS */
uint64_t sal_activity_total(int kind) {
  switch (kind) {
    case 0: return enable_bits;
    case 1: return total_bits;
    case 2: return cycles;
    case 3: return ram_accesses;
    default: return 0;
  }
}

uint64_t sal_activity_node(int kind, uint32_t node) {
  node = node_index(node);
  switch (kind) {
    case 0: return node_enable_bits[node];
    case 1: return node_total_bits[node];
    case 2: return node_cycles[node];
    case 3: return node_ram_accesses[node];
    default: return 0;
  }
}

/* SITES */
uint32_t sal_activity_flop_sites(void) { return flop_sites; }

const char *sal_activity_flop_path(uint32_t site) {
  return site < flop_sites && flop_path[site] != NULL ? flop_path[site] : "";
}

uint32_t sal_activity_flop_node(uint32_t site) { return site < flop_sites ? flop_node[site] : 0; }

uint64_t sal_activity_flop_enables(uint32_t site) { return site < flop_sites ? flop_enables[site] : 0; }

uint32_t sal_activity_ram_sites(void) { return ram_sites; }

const char *sal_activity_ram_path(uint32_t site) {
  return site < ram_sites && ram_path[site] != NULL ? ram_path[site] : "";
}

uint32_t sal_activity_ram_node(uint32_t site) { return site < ram_sites ? ram_node[site] : 0; }

uint64_t sal_activity_ram_count(uint32_t site) { return site < ram_sites ? ram_count[site] : 0; }

uint32_t sal_activity_timebase_sites(void) { return timebase_sites; }

const char *sal_activity_timebase_path(uint32_t site) {
  return site < timebase_sites && timebase_path[site] != NULL ? timebase_path[site] : "";
}

uint32_t sal_activity_timebase_node(uint32_t site) {
  return site < timebase_sites ? timebase_node[site] : 0;
}

#ifdef __cplusplus
}
#endif
