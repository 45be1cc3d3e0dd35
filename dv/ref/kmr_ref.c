#include "kmr_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LINE_MASK 0xffffffffffull
#define LINE_HOME_SHIFT 38

typedef struct {
  uint64_t line;
  uint64_t latest;
  uint64_t mem_version;
  uint64_t mem_highest;
  int mem_poison;
  int lost;
  int may_poison;
  int undefined;
  int valid_count;
  int exclusive_count;
  int held_sockets;
  uint8_t state[KMR_REF_ALL_CORES];
  uint8_t poison[KMR_REF_ALL_CORES];
  uint8_t evicting[KMR_REF_ALL_CORES];
  uint64_t version[KMR_REF_ALL_CORES];
} line_t;

static line_t **table;
static uint64_t table_size;
static uint64_t table_used;
static long long counters[KMR_REF_COUNTERS];
static int options[KMR_REF_OPTIONS];
static uint8_t excluded[KMR_REF_ALL_CORES];
static uint8_t lost_pair[KMR_REF_SOCKETS][KMR_REF_SOCKETS];
static uint8_t reset_home[KMR_REF_SOCKETS];
static char message[1024];
static char summary[1024];

static const char *state_name[4] = {"I", "S", "E", "M"};
static const char *snoop_name[5] = {"SnpFwdShared", "SnpFwdUnique", "SnpShared", "SnpUnique", "SnpInv"};

/* hashing */
static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static uint64_t word_key(uint64_t line, int word) {
  return mix64(((line << 3) | (uint64_t)word) ^ 0x4b4d520000000000ull);
}

/* reporting */
static int fail(int code, const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(message, sizeof message, format, args);
  va_end(args);
  counters[KMR_REF_CNT_ERRORS]++;
  return code;
}

static int core_index(int socket, int cluster, int core) {
  if (socket < 0 || socket >= KMR_REF_SOCKETS || cluster < 0 || cluster >= KMR_REF_CLUSTERS || core < 0 ||
      core >= KMR_REF_CORES)
    return -1;
  return (socket * KMR_REF_CLUSTERS + cluster) * KMR_REF_CORES + core;
}

static const char *core_name(int index) {
  static char name[4][48];
  static int next;
  char *text = name[next];
  next = (next + 1) & 3;
  snprintf(text, sizeof name[0], "socket %d cluster %d core %d", index / (KMR_REF_CLUSTERS * KMR_REF_CORES),
           (index / KMR_REF_CORES) % KMR_REF_CLUSTERS, index % KMR_REF_CORES);
  return text;
}

/* line table */
static void table_free(void) {
  uint64_t i;
  for (i = 0; i < table_size; i++) {
    free(table[i]);
  }
  free(table);
  table = NULL;
  table_size = 0;
  table_used = 0;
}

static void table_insert(line_t *entry) {
  uint64_t slot = mix64(entry->line) & (table_size - 1);
  while (table[slot]) slot = (slot + 1) & (table_size - 1);
  table[slot] = entry;
}

static void table_grow(void) {
  line_t **old = table;
  uint64_t old_size = table_size;
  uint64_t i;
  table_size = old_size ? old_size * 2 : 1024;
  table = (line_t **)calloc(table_size, sizeof(line_t *));
  if (!table) {
    fprintf(stderr, "kmr_ref: out of memory\n");
    exit(2);
  }
  for (i = 0; i < old_size; i++)
    if (old[i]) table_insert(old[i]);
  free(old);
}

static line_t *find_line(uint64_t line) {
  uint64_t slot;
  if (!table_size) return NULL;
  slot = mix64(line) & (table_size - 1);
  while (table[slot]) {
    if (table[slot]->line == line) return table[slot];
    slot = (slot + 1) & (table_size - 1);
  }
  return NULL;
}

static line_t *get_line(long long address) {
  uint64_t line = (uint64_t)address & LINE_MASK;
  line_t *entry = find_line(line);
  if (entry) return entry;
  if (2 * (table_used + 1) > table_size) table_grow();
  entry = (line_t *)calloc(1, sizeof(line_t));
  if (!entry) {
    fprintf(stderr, "kmr_ref: out of memory\n");
    exit(2);
  }
  entry->line = line;
  entry->undefined = reset_home[(line >> LINE_HOME_SHIFT) & 3];
  table_insert(entry);
  table_used++;
  counters[KMR_REF_CNT_LINES]++;
  return entry;
}

/* data encoding */
void kmr_ref_line_data(long long line, long long version, uint32_t *data) {
  int word;
  for (word = 0; word < 8; word++) {
    uint64_t value = word_key((uint64_t)line & LINE_MASK, word) ^ (uint64_t)version;
    data[2 * word] = (uint32_t)value;
    data[2 * word + 1] = (uint32_t)(value >> 32);
  }
}

int kmr_ref_version_of(long long line, const uint32_t *data, long long *version) {
  uint64_t first = 0;
  int word;
  for (word = 0; word < 8; word++) {
    uint64_t value = ((uint64_t)data[2 * word + 1] << 32) | data[2 * word];
    value ^= word_key((uint64_t)line & LINE_MASK, word);
    if (word == 0)
      first = value;
    else if (value != first)
      return 0;
  }
  *version = (long long)first;
  return 1;
}

int kmr_ref_initial_data(long long line, uint32_t *data) {
  kmr_ref_line_data(line, 0, data);
  return KMR_REF_OK;
}

/* decode a line value and make sure it belongs to the line's coherence order */
/* the known line whose value a wrong line's data is, for the report */
static const char *data_owner(const uint32_t *data) {
  static char text[96];
  uint64_t slot;
  long long value;
  for (slot = 0; slot < table_size; slot++)
    if (table[slot] && kmr_ref_version_of((long long)table[slot]->line, data, &value)) {
      snprintf(text, sizeof text, ", it is version %lld of line 0x%010llx", value,
               (unsigned long long)table[slot]->line);
      return text;
    }
  return "";
}

static int decode(line_t *entry, const uint32_t *data, uint64_t *version, const char *what) {
  long long value;
  if (!kmr_ref_version_of((long long)entry->line, data, &value))
    return fail(KMR_REF_ERR_CORRUPT, "%s of line 0x%010llx carries data that is no value of the line%s", what,
                (unsigned long long)entry->line, data_owner(data));
  if ((uint64_t)value > entry->latest)
    return fail(KMR_REF_ERR_CORRUPT, "%s of line 0x%010llx carries version %llu, beyond the latest %llu", what,
                (unsigned long long)entry->line, (unsigned long long)value, (unsigned long long)entry->latest);
  *version = (uint64_t)value;
  return KMR_REF_OK;
}

/* core state bookkeeping */
static int cut_off(const line_t *entry, int index);

/* A copy granted across a lost link after the loss was declared (the link carries traffic until it
   actually goes down) may later cost an error completion at the home, as one held before it. */
static void set_state(line_t *entry, int index, int state) {
  int old = entry->state[index];
  if (state != KMR_REF_I) {
    entry->held_sockets |= 1 << (index / (KMR_REF_CLUSTERS * KMR_REF_CORES));
    if (cut_off(entry, index)) entry->may_poison = 1;
  }
  if (old != KMR_REF_I) entry->valid_count--;
  if (old == KMR_REF_E || old == KMR_REF_M) entry->exclusive_count--;
  entry->state[index] = (uint8_t)state;
  if (state != KMR_REF_I) entry->valid_count++;
  if (state == KMR_REF_E || state == KMR_REF_M) entry->exclusive_count++;
}

static int check_swmr(line_t *entry, const char *event) {
  int index, owner = -1, other = -1;
  if (entry->exclusive_count == 0 || (entry->exclusive_count == 1 && entry->valid_count == 1)) return KMR_REF_OK;
  for (index = 0; index < KMR_REF_ALL_CORES; index++) {
    if (entry->state[index] == KMR_REF_I) continue;
    if (owner < 0 && entry->state[index] >= KMR_REF_E)
      owner = index;
    else if (other < 0)
      other = index;
  }
  if (owner < 0 || other < 0) {
    owner = owner < 0 ? 0 : owner;
    other = other < 0 ? 0 : other;
  }
  return fail(KMR_REF_ERR_SWMR, "after %s, line 0x%010llx is held in %s by %s and in %s by %s", event,
              (unsigned long long)entry->line, state_name[entry->state[owner]], core_name(owner),
              state_name[entry->state[other]], core_name(other));
}

static int home_of(const line_t *entry) { return (int)(entry->line >> LINE_HOME_SHIFT) & 3; }

static int socket_of(int index) { return index / (KMR_REF_CLUSTERS * KMR_REF_CORES); }

/* a core that has lost its path to the line's home, or the reverse */
static int cut_off(const line_t *entry, int index) { return lost_pair[socket_of(index)][home_of(entry)]; }

/* poison and error fills need a source the testbench has declared or the model has seen */
static int check_poison(line_t *entry, int index, const char *what) {
  if (entry->may_poison || entry->undefined || cut_off(entry, index) || options[KMR_REF_OPT_ALLOW_POISON])
    return KMR_REF_OK;
  return fail(KMR_REF_ERR_POISON, "%s of line 0x%010llx to %s is poisoned with no poison source",
              what, (unsigned long long)entry->line, core_name(index));
}

/* a core with an Evict outstanding has no other request for the line, so nothing may grant it the line */
static int check_not_evicting(const line_t *entry, int index, const char *what) {
  if (!entry->evicting[index]) return KMR_REF_OK;
  return fail(KMR_REF_ERR_STATE, "%s of line 0x%010llx to %s, whose Evict of the line has no Comp yet", what,
              (unsigned long long)entry->line, core_name(index));
}

static int prepare(int socket, int cluster, int core, long long line, line_t **entry, int *index,
                   const char *event) {
  *index = core_index(socket, cluster, core);
  if (*index < 0)
    return fail(KMR_REF_ERR_ARGUMENT, "%s names socket %d cluster %d core %d, outside the system", event, socket,
                cluster, core);
  if ((unsigned long long)line > LINE_MASK)
    return fail(KMR_REF_ERR_ARGUMENT, "%s names line 0x%llx, wider than 40 bits", event, (unsigned long long)line);
  if (excluded[*index])
    return fail(KMR_REF_ERR_ARGUMENT, "%s reported by excluded %s", event, core_name(*index));
  *entry = get_line(line);
  counters[KMR_REF_CNT_MESSAGES]++;
  return KMR_REF_OK;
}

/* public interface */
int kmr_ref_init(void) {
  table_free();
  memset(counters, 0, sizeof counters);
  memset(options, 0, sizeof options);
  memset(excluded, 0, sizeof excluded);
  memset(lost_pair, 0, sizeof lost_pair);
  memset(reset_home, 0, sizeof reset_home);
  message[0] = 0;
  return KMR_REF_OK;
}

int kmr_ref_set_option(int option, int value) {
  if (option < 0 || option >= KMR_REF_OPTIONS) return fail(KMR_REF_ERR_ARGUMENT, "unknown option %d", option);
  options[option] = value;
  return KMR_REF_OK;
}

int kmr_ref_load(int socket, int cluster, int core, long long line, const uint32_t *data, int poison) {
  line_t *entry;
  int index, rc;
  uint64_t version;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "load"))) return rc;
  if (entry->state[index] == KMR_REF_I)
    return fail(KMR_REF_ERR_STATE, "load of line 0x%010llx by %s, which holds no copy",
                (unsigned long long)entry->line, core_name(index));
  if (poison || entry->poison[index]) {
    if (!poison)
      return fail(KMR_REF_ERR_STATE, "load of line 0x%010llx by %s returns no poison from a poisoned copy",
                  (unsigned long long)entry->line, core_name(index));
    counters[KMR_REF_CNT_LOADS_POISONED]++;
    return KMR_REF_OK;
  }
  if ((rc = decode(entry, data, &version, "load"))) return rc;
  counters[KMR_REF_CNT_LOADS]++;
  if (version != entry->latest && !entry->undefined)
    return fail(KMR_REF_ERR_STALE_LOAD, "load of line 0x%010llx by %s returned version %llu, latest is %llu",
                (unsigned long long)entry->line, core_name(index), (unsigned long long)version,
                (unsigned long long)entry->latest);
  return KMR_REF_OK;
}

int kmr_ref_store(int socket, int cluster, int core, long long line, uint32_t *data) {
  line_t *entry;
  int index, rc;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "store"))) return rc;
  if (entry->state[index] != KMR_REF_E && entry->state[index] != KMR_REF_M)
    return fail(KMR_REF_ERR_STATE, "store to line 0x%010llx by %s in %s", (unsigned long long)entry->line,
                core_name(index), state_name[entry->state[index]]);
  entry->latest++;
  entry->lost = cut_off(entry, index);
  if (entry->lost) entry->may_poison = 1;
  if (socket_of(index) == home_of(entry)) entry->undefined = 0;
  entry->version[index] = entry->latest;
  entry->poison[index] = 0;
  set_state(entry, index, KMR_REF_M);
  counters[KMR_REF_CNT_STORES]++;
  kmr_ref_line_data((long long)entry->line, (long long)entry->latest, data);
  return check_swmr(entry, "store");
}

int kmr_ref_fill(int socket, int cluster, int core, long long line, int state, const uint32_t *data, int poison,
                 int error) {
  line_t *entry;
  int index, rc;
  uint64_t version;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "fill"))) return rc;
  counters[KMR_REF_CNT_FILLS]++;
  if ((rc = check_not_evicting(entry, index, "fill"))) return rc;

  /* an error fill grants no state and leaves the core's copy as it was */
  if (error) {
    counters[KMR_REF_CNT_FILLS_POISONED]++;
    if (state != KMR_REF_I || !poison)
      return fail(KMR_REF_ERR_STATE, "error fill of line 0x%010llx to %s with state %s and poison %d",
                  (unsigned long long)entry->line, core_name(index), state_name[state & 3], poison);
    return check_poison(entry, index, "error fill");
  }
  if (state < KMR_REF_S || state > KMR_REF_M)
    return fail(KMR_REF_ERR_STATE, "fill of line 0x%010llx to %s grants state %d", (unsigned long long)entry->line,
                core_name(index), state);
  if (poison) {
    counters[KMR_REF_CNT_FILLS_POISONED]++;
    if ((rc = check_poison(entry, index, "fill"))) return rc;
    entry->version[index] = entry->latest;
    entry->poison[index] = 1;
  } else {
    if ((rc = decode(entry, data, &version, "fill"))) return rc;
    if (version != entry->latest && !entry->undefined) {
      set_state(entry, index, state);
      return fail(KMR_REF_ERR_STALE_FILL, "fill of line 0x%010llx to %s in %s carries version %llu, latest is %llu",
                  (unsigned long long)entry->line, core_name(index), state_name[state], (unsigned long long)version,
                  (unsigned long long)entry->latest);
    }
    entry->version[index] = version;
    entry->poison[index] = 0;
  }
  set_state(entry, index, state);
  return check_swmr(entry, "fill");
}

int kmr_ref_grant(int socket, int cluster, int core, long long line, int state) {
  line_t *entry;
  int index, rc;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "grant"))) return rc;
  counters[KMR_REF_CNT_GRANTS]++;
  if ((rc = check_not_evicting(entry, index, "dataless grant"))) return rc;
  if (state != KMR_REF_E)
    return fail(KMR_REF_ERR_STATE, "dataless grant of line 0x%010llx to %s in state %d",
                (unsigned long long)entry->line, core_name(index), state);
  if (entry->state[index] != KMR_REF_S)
    return fail(KMR_REF_ERR_STATE, "dataless grant of line 0x%010llx to %s, which holds it in %s",
                (unsigned long long)entry->line, core_name(index), state_name[entry->state[index]]);
  if (!entry->poison[index] && !entry->undefined && entry->version[index] != entry->latest)
    return fail(KMR_REF_ERR_STALE_FILL, "dataless grant of line 0x%010llx to %s, whose copy is version %llu of %llu",
                (unsigned long long)entry->line, core_name(index), (unsigned long long)entry->version[index],
                (unsigned long long)entry->latest);
  set_state(entry, index, state);
  return check_swmr(entry, "grant");
}

int kmr_ref_snoop(int socket, int cluster, int core, long long line, int op, int new_state, int has_data,
                  const uint32_t *data, int poison) {
  line_t *entry;
  int index, rc, old, expect_state, expect_data;
  uint64_t version;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "snoop response"))) return rc;
  if (op < KMR_REF_SNP_FWD_SHARED || op > KMR_REF_SNP_INV)
    return fail(KMR_REF_ERR_ARGUMENT, "snoop response with opcode %d", op);
  counters[KMR_REF_CNT_SNOOPS]++;
  old = entry->state[index];

  /* a core that has sent Evict answers from I, and the bridge must serve the snoop without it */
  if (entry->evicting[index]) {
    counters[KMR_REF_CNT_EVICT_SNOOPS]++;
    if (op != KMR_REF_SNP_INV) counters[KMR_REF_CNT_EVICT_SNOOPS_DATA]++;
  }

  /* the transition the core must make */
  expect_data = 0;
  switch (op) {
    case KMR_REF_SNP_SHARED:
      expect_state = old == KMR_REF_I || old == KMR_REF_M ? KMR_REF_I : KMR_REF_S;
      expect_data = old != KMR_REF_I;
      break;
    case KMR_REF_SNP_UNIQUE:
      expect_state = KMR_REF_I;
      expect_data = old != KMR_REF_I;
      break;
    case KMR_REF_SNP_INV:
      expect_state = KMR_REF_I;
      expect_data = old == KMR_REF_M;
      break;
    case KMR_REF_SNP_FWD_SHARED:
      expect_state = old == KMR_REF_I || old == KMR_REF_M ? KMR_REF_I : KMR_REF_S;
      break;
    default:
      expect_state = KMR_REF_I;
      break;
  }
  if (new_state != expect_state || has_data != expect_data)
    return fail(KMR_REF_ERR_STATE, "%s of line 0x%010llx at %s in %s answered with %s %s data, expected %s %s data",
                snoop_name[op], (unsigned long long)entry->line, core_name(index), state_name[old],
                state_name[new_state & 3], has_data ? "with" : "without", state_name[expect_state],
                expect_data ? "with" : "without");

  /* returned data is the core's copy and the latest value */
  if (has_data && !poison) {
    if ((rc = decode(entry, data, &version, "snoop data"))) return rc;
    if (version != entry->latest && !entry->undefined)
      return fail(KMR_REF_ERR_STALE_LOAD, "%s of line 0x%010llx at %s returned version %llu, latest is %llu",
                  snoop_name[op], (unsigned long long)entry->line, core_name(index), (unsigned long long)version,
                  (unsigned long long)entry->latest);
  }
  if (has_data && poison) entry->may_poison = 1;
  if (has_data && old == KMR_REF_M && (poison || cut_off(entry, index))) entry->lost = 1;
  set_state(entry, index, new_state);
  return check_swmr(entry, "snoop response");
}

int kmr_ref_evict(int socket, int cluster, int core, long long line) {
  line_t *entry;
  int index, rc;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "evict"))) return rc;
  counters[KMR_REF_CNT_EVICTS]++;
  if (entry->evicting[index])
    return fail(KMR_REF_ERR_STATE, "second Evict of line 0x%010llx by %s before the Comp of the first",
                (unsigned long long)entry->line, core_name(index));
  if (entry->state[index] != KMR_REF_S && entry->state[index] != KMR_REF_E)
    return fail(KMR_REF_ERR_LOST, "clean eviction of line 0x%010llx by %s in %s", (unsigned long long)entry->line,
                core_name(index), state_name[entry->state[index]]);
  set_state(entry, index, KMR_REF_I);
  entry->evicting[index] = 1;
  return KMR_REF_OK;
}

int kmr_ref_evict_done(int socket, int cluster, int core, long long line) {
  line_t *entry;
  int index, rc;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "Comp of an Evict"))) return rc;
  if (!entry->evicting[index])
    return fail(KMR_REF_ERR_STATE, "Comp of an Evict of line 0x%010llx to %s, which sent no Evict",
                (unsigned long long)entry->line, core_name(index));
  entry->evicting[index] = 0;
  if (entry->state[index] != KMR_REF_I)
    return fail(KMR_REF_ERR_STATE, "Comp of an Evict of line 0x%010llx finds %s holding it in %s",
                (unsigned long long)entry->line, core_name(index), state_name[entry->state[index]]);
  return KMR_REF_OK;
}

int kmr_ref_writeback(int socket, int cluster, int core, long long line, const uint32_t *data, int poison,
                      int cancelled) {
  line_t *entry;
  int index, rc;
  uint64_t version;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "writeback"))) return rc;
  if (cancelled) {
    counters[KMR_REF_CNT_WRITEBACKS_CANCELLED]++;
    if (entry->state[index] != KMR_REF_I)
      return fail(KMR_REF_ERR_LOST, "cancelled writeback of line 0x%010llx by %s, which still holds it in %s",
                  (unsigned long long)entry->line, core_name(index), state_name[entry->state[index]]);
    return KMR_REF_OK;
  }
  counters[KMR_REF_CNT_WRITEBACKS]++;
  if (entry->state[index] != KMR_REF_M)
    return fail(KMR_REF_ERR_STATE, "writeback data of line 0x%010llx from %s in %s", (unsigned long long)entry->line,
                core_name(index), state_name[entry->state[index]]);
  if (!poison) {
    if ((rc = decode(entry, data, &version, "writeback data"))) return rc;
    if (version != entry->latest && !entry->undefined)
      return fail(KMR_REF_ERR_STALE_LOAD, "writeback of line 0x%010llx by %s carries version %llu, latest is %llu",
                  (unsigned long long)entry->line, core_name(index), (unsigned long long)version,
                  (unsigned long long)entry->latest);
  } else {
    entry->lost = 1;
    entry->may_poison = 1;
  }
  if (cut_off(entry, index)) entry->lost = 1;
  set_state(entry, index, KMR_REF_I);
  return KMR_REF_OK;
}

int kmr_ref_poison(int socket, int cluster, int core, long long line) {
  line_t *entry;
  int index, rc;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "poison"))) return rc;
  if (entry->state[index] != KMR_REF_M)
    return fail(KMR_REF_ERR_STATE, "poison of line 0x%010llx in %s, which holds it in %s",
                (unsigned long long)entry->line, core_name(index), state_name[entry->state[index]]);
  entry->poison[index] = 1;
  entry->may_poison = 1;
  entry->lost = 1;
  counters[KMR_REF_CNT_LINES_LOST]++;
  return KMR_REF_OK;
}

/* The home records a grant that it has sent to a socket lost before the Data arrived as if the
   CompAck had come, so such a socket counts as a holder from its request on. A request sent once
   the path to the home is lost never reaches it. */
int kmr_ref_request(int socket, int cluster, int core, long long line) {
  line_t *entry;
  int index, rc;
  if ((rc = prepare(socket, cluster, core, line, &entry, &index, "request"))) return rc;
  if (home_of(entry) != socket && !cut_off(entry, index)) entry->held_sockets |= 1 << socket;
  return KMR_REF_OK;
}

/* a copy that vanishes with its core: the line may now be poisoned, and its value is lost if it was dirty */
static void drop_copy(line_t *entry, int index) {
  entry->may_poison = 1;
  if (entry->state[index] == KMR_REF_M && entry->version[index] == entry->latest) {
    entry->lost = 1;
    counters[KMR_REF_CNT_LINES_LOST]++;
  }
  set_state(entry, index, KMR_REF_I);
}

int kmr_ref_exclude(int socket, int cluster, int core) {
  int index = core_index(socket, cluster, core);
  uint64_t slot;
  if (index < 0)
    return fail(KMR_REF_ERR_ARGUMENT, "exclusion names socket %d cluster %d core %d, outside the system", socket,
                cluster, core);
  if (excluded[index]) return KMR_REF_OK;
  excluded[index] = 1;
  for (slot = 0; slot < table_size; slot++) {
    line_t *entry = table[slot];
    if (!entry) continue;
    entry->evicting[index] = 0;
    if (entry->state[index] == KMR_REF_I) continue;
    drop_copy(entry, index);
  }
  return KMR_REF_OK;
}

/* data that reaches a core after it was excluded is gone with it, and dirty data is lost */
int kmr_ref_excluded_fill(int socket, int cluster, int core, long long line, int state) {
  int index = core_index(socket, cluster, core);
  line_t *entry;
  if (index < 0 || !excluded[index])
    return fail(KMR_REF_ERR_ARGUMENT, "fill of an excluded core names socket %d cluster %d core %d, which is not excluded",
                socket, cluster, core);
  entry = get_line(line);
  counters[KMR_REF_CNT_MESSAGES]++;
  entry->may_poison = 1;
  if (state == KMR_REF_M) {
    entry->lost = 1;
    counters[KMR_REF_CNT_LINES_LOST]++;
  }
  return KMR_REF_OK;
}

int kmr_ref_lose_link(int socket_a, int socket_b) {
  uint64_t slot;
  int index;
  if (socket_a < 0 || socket_a >= KMR_REF_SOCKETS || socket_b < 0 || socket_b >= KMR_REF_SOCKETS ||
      socket_a == socket_b)
    return fail(KMR_REF_ERR_ARGUMENT, "link between sockets %d and %d", socket_a, socket_b);
  lost_pair[socket_a][socket_b] = 1;
  lost_pair[socket_b][socket_a] = 1;
  for (slot = 0; slot < table_size; slot++) {
    line_t *entry = table[slot];
    if (!entry) continue;
    /* An Evict or WriteBack of a socket that has let the line go may die in the failing link, and
       the home then still lists that socket, so its later transactions may end with an error. */
    if (lost_pair[socket_a][home_of(entry)] && (entry->held_sockets >> socket_a & 1)) entry->may_poison = 1;
    if (lost_pair[socket_b][home_of(entry)] && (entry->held_sockets >> socket_b & 1)) entry->may_poison = 1;
    for (index = 0; index < KMR_REF_ALL_CORES; index++) {
      if (entry->state[index] == KMR_REF_I || !cut_off(entry, index)) continue;
      entry->may_poison = 1;
      if (entry->state[index] == KMR_REF_M) entry->lost = 1;
    }
  }
  return KMR_REF_OK;
}

int kmr_ref_reset_socket(int socket) {
  uint64_t slot;
  int index, other;
  if (socket < 0 || socket >= KMR_REF_SOCKETS) return fail(KMR_REF_ERR_ARGUMENT, "reset of socket %d", socket);
  for (other = 0; other < KMR_REF_SOCKETS; other++)
    if (other != socket) {
      lost_pair[socket][other] = 1;
      lost_pair[other][socket] = 1;
    }
  reset_home[socket] = 1;
  for (slot = 0; slot < table_size; slot++) {
    line_t *entry = table[slot];
    if (!entry) continue;
    if (home_of(entry) == socket) {
      entry->undefined = 1;
      entry->may_poison = 1;
    }
    if (entry->held_sockets >> socket & 1) entry->may_poison = 1;
    for (index = 0; index < KMR_REF_ALL_CORES; index++) {
      if (socket_of(index) == socket) entry->evicting[index] = 0;
      if (entry->state[index] == KMR_REF_I) continue;
      if (socket_of(index) == socket) {
        drop_copy(entry, index);
      } else if (cut_off(entry, index)) {
        entry->may_poison = 1;
        if (entry->state[index] == KMR_REF_M) entry->lost = 1;
      }
    }
  }
  return KMR_REF_OK;
}

static int check_home(int socket, line_t *entry, const char *what) {
  int home = (int)(entry->line >> LINE_HOME_SHIFT) & 3;
  counters[KMR_REF_CNT_MESSAGES]++;
  if (socket != home)
    return fail(KMR_REF_ERR_MEMORY, "%s of line 0x%010llx at socket %d, whose home is socket %d", what,
                (unsigned long long)entry->line, socket, home);
  return KMR_REF_OK;
}

int kmr_ref_mem_write(int socket, long long line, const uint32_t *data, int poison) {
  line_t *entry = get_line(line);
  int rc;
  uint64_t version;
  if ((rc = check_home(socket, entry, "memory write"))) return rc;
  counters[KMR_REF_CNT_MEM_WRITES]++;
  if (poison) {
    entry->mem_poison = 1;
    if (entry->may_poison || entry->undefined || options[KMR_REF_OPT_ALLOW_POISON]) return KMR_REF_OK;
    return fail(KMR_REF_ERR_POISON, "memory write of line 0x%010llx is poisoned with no poison source",
                (unsigned long long)entry->line);
  }
  if ((rc = decode(entry, data, &version, "memory write"))) return rc;
  if (version < entry->mem_highest && !entry->undefined)
    return fail(KMR_REF_ERR_MEMORY, "memory write of line 0x%010llx puts back version %llu after version %llu",
                (unsigned long long)entry->line, (unsigned long long)version,
                (unsigned long long)entry->mem_highest);
  entry->mem_version = version;
  entry->mem_highest = version;
  entry->mem_poison = 0;
  return KMR_REF_OK;
}

int kmr_ref_mem_read(int socket, long long line, const uint32_t *data, int poison) {
  line_t *entry = get_line(line);
  int rc, index, owned = 0;
  uint64_t version;
  if ((rc = check_home(socket, entry, "memory read"))) return rc;
  counters[KMR_REF_CNT_MEM_READS]++;
  if (poison) {
    entry->may_poison = 1;
    return KMR_REF_OK;
  }
  if ((rc = decode(entry, data, &version, "memory read"))) return rc;

  /* reads are issued only after the write response of every earlier write of the line, and a write
   * is reported at its response, so memory returns the last write reported */
  if (version != entry->mem_version && !entry->mem_poison && !entry->undefined)
    return fail(KMR_REF_ERR_MEMORY, "memory read of line 0x%010llx returns version %llu, the last write was version %llu",
                (unsigned long long)entry->line, (unsigned long long)version,
                (unsigned long long)entry->mem_version);
  if (version == entry->latest || entry->undefined) return KMR_REF_OK;
  counters[KMR_REF_CNT_MEM_READS_STALE]++;
  if (!options[KMR_REF_OPT_STRICT_MEM_READ]) return KMR_REF_OK;
  for (index = 0; index < KMR_REF_ALL_CORES; index++)
    if (entry->state[index] == KMR_REF_M) owned = 1;
  if (owned) return KMR_REF_OK;
  return fail(KMR_REF_ERR_MEMORY, "memory read of line 0x%010llx returns version %llu, latest is %llu and no core owns it",
              (unsigned long long)entry->line, (unsigned long long)version, (unsigned long long)entry->latest);
}

int kmr_ref_final(void) {
  uint64_t slot;
  int index;
  for (slot = 0; slot < table_size; slot++) {
    line_t *entry = table[slot];
    int owner = -1;
    if (!entry) continue;
    for (index = 0; index < KMR_REF_ALL_CORES; index++) {
      if (entry->evicting[index])
        return fail(KMR_REF_ERR_STATE, "Evict of line 0x%010llx by %s never received its Comp",
                    (unsigned long long)entry->line, core_name(index));
      if (entry->state[index] == KMR_REF_M) owner = index;
    }
    if (owner >= 0 || entry->lost || entry->undefined) continue;
    if (entry->mem_poison && !entry->may_poison)
      return fail(KMR_REF_ERR_LOST, "line 0x%010llx ends poisoned in memory with no value lost",
                  (unsigned long long)entry->line);
    if (!entry->mem_poison && entry->mem_version != entry->latest)
      return fail(KMR_REF_ERR_LOST, "line 0x%010llx ends with version %llu in memory, latest is %llu and no core owns it",
                  (unsigned long long)entry->line, (unsigned long long)entry->mem_version,
                  (unsigned long long)entry->latest);
  }
  return KMR_REF_OK;
}

const char *kmr_ref_message(void) { return message; }

long long kmr_ref_counter(int which) {
  if (which < 0 || which >= KMR_REF_COUNTERS) return -1;
  return counters[which];
}

const char *kmr_ref_summary(void) {
  snprintf(summary, sizeof summary,
           "messages %lld, loads checked %lld (%lld poisoned), stores %lld, fills %lld (%lld poisoned), grants %lld, "
           "snoops %lld, evicts %lld, writebacks %lld (%lld cancelled), memory writes %lld, memory reads %lld "
           "(%lld stale), lines %lld (%lld lost), snoops after an Evict %lld (%lld not SnpInv), errors %lld",
           counters[KMR_REF_CNT_MESSAGES], counters[KMR_REF_CNT_LOADS], counters[KMR_REF_CNT_LOADS_POISONED],
           counters[KMR_REF_CNT_STORES], counters[KMR_REF_CNT_FILLS], counters[KMR_REF_CNT_FILLS_POISONED],
           counters[KMR_REF_CNT_GRANTS], counters[KMR_REF_CNT_SNOOPS], counters[KMR_REF_CNT_EVICTS],
           counters[KMR_REF_CNT_WRITEBACKS], counters[KMR_REF_CNT_WRITEBACKS_CANCELLED],
           counters[KMR_REF_CNT_MEM_WRITES], counters[KMR_REF_CNT_MEM_READS], counters[KMR_REF_CNT_MEM_READS_STALE],
           counters[KMR_REF_CNT_LINES], counters[KMR_REF_CNT_LINES_LOST], counters[KMR_REF_CNT_EVICT_SNOOPS],
           counters[KMR_REF_CNT_EVICT_SNOOPS_DATA], counters[KMR_REF_CNT_ERRORS]);
  return summary;
}

int kmr_ref_core_state(int socket, int cluster, int core, long long line) {
  int index = core_index(socket, cluster, core);
  line_t *entry = find_line((uint64_t)line & LINE_MASK);
  if (index < 0 || !entry) return KMR_REF_I;
  return entry->state[index];
}

long long kmr_ref_latest(long long line) {
  line_t *entry = find_line((uint64_t)line & LINE_MASK);
  return entry ? (long long)entry->latest : 0;
}
