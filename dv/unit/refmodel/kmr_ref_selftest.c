#include "../../ref/kmr_ref.h"

#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" int kmr_ref_selftest(void);
#else
int kmr_ref_selftest(void);
#endif

#define HOME0_LINE 0x0000123440ll
#define HOME1_LINE 0x4000567880ll
#define HOME2_LINE 0x8000abcd00ll

static const char *current;
static int failures;
static int cases;

static const uint32_t *value(long long line, long long version) {
  static uint32_t data[8][KMR_REF_LINE_WORDS];
  static int next;
  uint32_t *slot = data[next];
  next = (next + 1) & 7;
  kmr_ref_line_data(line, version, slot);
  return slot;
}

static int report(int source_line, int got, int expected) {
  printf("selftest %s: step at line %d returned %d, expected %d (%s)\n", current, source_line, got, expected,
         got ? kmr_ref_message() : "no error");
  return 1;
}

#define EXPECT(call, code)                                        \
  do {                                                            \
    int rc_ = (call);                                             \
    if (rc_ != (code)) return report(__LINE__, rc_, (code));      \
  } while (0)
#define OK(call) EXPECT(call, KMR_REF_OK)

/* store by a core that holds E or M, returns the new version */
static uint32_t stored[KMR_REF_LINE_WORDS];
#define STORE(s, c, k, line) OK(kmr_ref_store(s, c, k, line, stored))

/* legal sequences */
static int legal_basic(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_mem_read(0, line, value(line, 0), 0));
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_load(0, 0, 0, line, value(line, 0), 0));
  STORE(0, 0, 0, line);
  if (memcmp(stored, value(line, 1), sizeof stored)) return report(__LINE__, -1, 0);
  OK(kmr_ref_load(0, 0, 0, line, value(line, 1), 0));
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_SHARED, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_mem_write(0, line, value(line, 1), 0));
  OK(kmr_ref_fill(1, 2, 3, line, KMR_REF_S, value(line, 1), 0, 0));
  OK(kmr_ref_fill(2, 0, 0, line, KMR_REF_S, value(line, 1), 0, 0));
  OK(kmr_ref_load(1, 2, 3, line, value(line, 1), 0));
  OK(kmr_ref_snoop(1, 2, 3, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 1), 0));
  OK(kmr_ref_snoop(2, 0, 0, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 1), 0));
  OK(kmr_ref_mem_read(0, line, value(line, 1), 0));
  OK(kmr_ref_fill(3, 3, 7, line, KMR_REF_E, value(line, 1), 0, 0));
  STORE(3, 3, 7, line);
  OK(kmr_ref_writeback(3, 3, 7, line, value(line, 2), 0, 0));
  OK(kmr_ref_mem_write(0, line, value(line, 2), 0));
  OK(kmr_ref_final());
  if (kmr_ref_counter(KMR_REF_CNT_LOADS) != 3 || kmr_ref_counter(KMR_REF_CNT_STORES) != 2)
    return report(__LINE__, -1, 0);
  return 0;
}

static int legal_forward(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 1, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 1, 0, line);
  OK(kmr_ref_snoop(0, 1, 0, line, KMR_REF_SNP_FWD_SHARED, KMR_REF_I, 0, value(line, 0), 0));
  OK(kmr_ref_fill(0, 1, 5, line, KMR_REF_M, value(line, 1), 0, 0));
  OK(kmr_ref_load(0, 1, 5, line, value(line, 1), 0));
  STORE(0, 1, 5, line);
  OK(kmr_ref_snoop(0, 1, 5, line, KMR_REF_SNP_FWD_UNIQUE, KMR_REF_I, 0, value(line, 0), 0));
  OK(kmr_ref_fill(0, 1, 6, line, KMR_REF_M, value(line, 2), 0, 0));
  STORE(0, 1, 6, line);
  OK(kmr_ref_writeback(0, 1, 6, line, value(line, 3), 0, 0));
  OK(kmr_ref_mem_write(1, line, value(line, 3), 0));
  OK(kmr_ref_fill(0, 1, 2, line, KMR_REF_E, value(line, 3), 0, 0));
  OK(kmr_ref_snoop(0, 1, 2, line, KMR_REF_SNP_FWD_SHARED, KMR_REF_S, 0, value(line, 0), 0));
  OK(kmr_ref_fill(0, 1, 3, line, KMR_REF_S, value(line, 3), 0, 0));
  OK(kmr_ref_snoop(0, 1, 3, line, KMR_REF_SNP_FWD_SHARED, KMR_REF_S, 0, value(line, 0), 0));
  OK(kmr_ref_fill(0, 1, 4, line, KMR_REF_S, value(line, 3), 0, 0));
  OK(kmr_ref_evict(0, 1, 2, line));
  OK(kmr_ref_evict(0, 1, 3, line));
  OK(kmr_ref_evict(0, 1, 4, line));
  OK(kmr_ref_evict_done(0, 1, 3, line));
  OK(kmr_ref_evict_done(0, 1, 2, line));
  OK(kmr_ref_evict_done(0, 1, 4, line));
  OK(kmr_ref_final());
  return 0;
}

static int legal_upgrade(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(0, 0, 1, line, KMR_REF_S, value(line, 0), 0, 0));
  OK(kmr_ref_fill(3, 2, 1, line, KMR_REF_S, value(line, 0), 0, 0));
  OK(kmr_ref_snoop(3, 2, 1, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 0), 0));
  OK(kmr_ref_grant(0, 0, 1, line, KMR_REF_E));
  STORE(0, 0, 1, line);
  OK(kmr_ref_snoop(0, 0, 1, line, KMR_REF_SNP_INV, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_mem_write(2, line, value(line, 1), 0));
  OK(kmr_ref_final());
  return 0;
}

static int legal_writeback_crossing_snoop(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(1, 1, 1, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(1, 1, 1, line);
  OK(kmr_ref_snoop(1, 1, 1, line, KMR_REF_SNP_UNIQUE, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_writeback(1, 1, 1, line, value(line, 0), 0, 1));
  OK(kmr_ref_fill(2, 1, 1, line, KMR_REF_E, value(line, 1), 0, 0));
  OK(kmr_ref_mem_write(0, line, value(line, 1), 0));
  OK(kmr_ref_evict(2, 1, 1, line));
  OK(kmr_ref_evict_done(2, 1, 1, line));
  OK(kmr_ref_final());
  return 0;
}

static int legal_dirty_across_clusters(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(2, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(2, 0, 0, line);
  OK(kmr_ref_snoop(2, 0, 0, line, KMR_REF_SNP_SHARED, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_fill(2, 3, 2, line, KMR_REF_M, value(line, 1), 0, 0));
  OK(kmr_ref_load(2, 3, 2, line, value(line, 1), 0));
  OK(kmr_ref_writeback(2, 3, 2, line, value(line, 1), 0, 0));
  OK(kmr_ref_mem_write(1, line, value(line, 1), 0));
  OK(kmr_ref_final());
  return 0;
}

static int legal_all_cores(void) {
  long long line = HOME2_LINE;
  int s, c, k;
  for (s = 0; s < KMR_REF_SOCKETS; s++)
    for (c = 0; c < KMR_REF_CLUSTERS; c++)
      for (k = 0; k < KMR_REF_CORES; k++) {
        OK(kmr_ref_fill(s, c, k, line, KMR_REF_S, value(line, 0), 0, 0));
        OK(kmr_ref_load(s, c, k, line, value(line, 0), 0));
      }
  for (s = 0; s < KMR_REF_SOCKETS; s++)
    for (c = 0; c < KMR_REF_CLUSTERS; c++)
      for (k = 0; k < KMR_REF_CORES; k++)
        if (s || c || k) OK(kmr_ref_snoop(s, c, k, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 0), 0));
  OK(kmr_ref_grant(0, 0, 0, line, KMR_REF_E));
  STORE(0, 0, 0, line);
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_SHARED, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_mem_write(2, line, value(line, 1), 0));
  OK(kmr_ref_final());
  if (kmr_ref_counter(KMR_REF_CNT_LOADS) != 128) return report(__LINE__, -1, 0);
  return 0;
}

static int legal_poison_and_errors(void) {
  long long line = HOME0_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0xa5, sizeof junk);
  OK(kmr_ref_mem_read(0, line, junk, 1));
  OK(kmr_ref_fill(0, 2, 2, line, KMR_REF_S, junk, 1, 0));
  OK(kmr_ref_load(0, 2, 2, line, junk, 1));
  OK(kmr_ref_fill(0, 2, 3, line, KMR_REF_I, junk, 1, 1));
  if (kmr_ref_core_state(0, 2, 3, line) != KMR_REF_I) return report(__LINE__, -1, 0);
  OK(kmr_ref_fill(0, 2, 2, line, KMR_REF_I, junk, 1, 1));
  if (kmr_ref_core_state(0, 2, 2, line) != KMR_REF_S) return report(__LINE__, -1, 0);
  OK(kmr_ref_evict(0, 2, 2, line));
  OK(kmr_ref_evict_done(0, 2, 2, line));
  OK(kmr_ref_fill(0, 2, 3, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_snoop(0, 2, 3, line, KMR_REF_SNP_SHARED, KMR_REF_S, 1, junk, 1));
  OK(kmr_ref_mem_write(0, line, junk, 1));
  OK(kmr_ref_final());
  if (kmr_ref_counter(KMR_REF_CNT_LOADS_POISONED) != 1 || kmr_ref_counter(KMR_REF_CNT_FILLS_POISONED) != 3)
    return report(__LINE__, -1, 0);
  return 0;
}

static int legal_excluded_owner(void) {
  long long line = HOME1_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x5a, sizeof junk);
  OK(kmr_ref_fill(3, 1, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(3, 1, 0, line);
  OK(kmr_ref_exclude(3, 1, 0));
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_M, junk, 1, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_writeback(0, 0, 0, line, value(line, 2), 0, 0));
  OK(kmr_ref_mem_write(1, line, value(line, 2), 0));
  OK(kmr_ref_final());
  return 0;
}

static int legal_stale_memory_read(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_mem_read(0, line, value(line, 0), 0));
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_UNIQUE, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_E, value(line, 1), 0, 0));
  OK(kmr_ref_mem_write(0, line, value(line, 1), 0));
  OK(kmr_ref_final());
  if (kmr_ref_counter(KMR_REF_CNT_MEM_READS_STALE) != 1) return report(__LINE__, -1, 0);
  return 0;
}

/* illegal sequences, each flagged at its last step */
static int two_modified_holders(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  EXPECT(kmr_ref_fill(1, 0, 0, line, KMR_REF_M, value(line, 1), 0, 0), KMR_REF_ERR_SWMR);
  return 0;
}

static int owner_and_sharer(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0));
  EXPECT(kmr_ref_fill(2, 3, 4, line, KMR_REF_E, value(line, 0), 0, 0), KMR_REF_ERR_SWMR);
  return 0;
}

static int forward_keeps_owner(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  EXPECT(kmr_ref_fill(0, 0, 1, line, KMR_REF_S, value(line, 1), 0, 0), KMR_REF_ERR_SWMR);
  return 0;
}

static int stale_read(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_SHARED, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_mem_write(2, line, value(line, 1), 0));
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_S, value(line, 1), 0, 0));
  EXPECT(kmr_ref_load(1, 0, 0, line, value(line, 0), 0), KMR_REF_ERR_STALE_LOAD);
  return 0;
}

static int stale_fill_before_write_response(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(1, 0, 0, line);
  OK(kmr_ref_writeback(1, 0, 0, line, value(line, 1), 0, 0));
  OK(kmr_ref_mem_read(0, line, value(line, 0), 0));
  EXPECT(kmr_ref_fill(2, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0), KMR_REF_ERR_STALE_FILL);
  return 0;
}

static int stale_snoop_data(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(1, 0, 0, line);
  EXPECT(kmr_ref_snoop(1, 0, 0, line, KMR_REF_SNP_UNIQUE, KMR_REF_I, 1, value(line, 0), 0), KMR_REF_ERR_STALE_LOAD);
  return 0;
}

static int lost_store_cancelled(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 3, 3, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 3, 3, line);
  EXPECT(kmr_ref_writeback(0, 3, 3, line, value(line, 1), 0, 1), KMR_REF_ERR_LOST);
  return 0;
}

static int lost_store_never_written(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 3, 3, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 3, 3, line);
  OK(kmr_ref_writeback(0, 3, 3, line, value(line, 1), 0, 0));
  EXPECT(kmr_ref_final(), KMR_REF_ERR_LOST);
  return 0;
}

static int lost_store_dirty_evict(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(0, 3, 3, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 3, 3, line);
  EXPECT(kmr_ref_evict(0, 3, 3, line), KMR_REF_ERR_LOST);
  return 0;
}

static int memory_write_reordered(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_SHARED, KMR_REF_I, 1, value(line, 1), 0));
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_E, value(line, 1), 0, 0));
  STORE(1, 0, 0, line);
  OK(kmr_ref_writeback(1, 0, 0, line, value(line, 2), 0, 0));
  OK(kmr_ref_mem_write(0, line, value(line, 2), 0));
  EXPECT(kmr_ref_mem_write(0, line, value(line, 1), 0), KMR_REF_ERR_MEMORY);
  return 0;
}

static int store_without_ownership(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0));
  EXPECT(kmr_ref_store(0, 0, 0, line, stored), KMR_REF_ERR_STATE);
  return 0;
}

static int grant_without_copy(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0));
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 0), 0));
  EXPECT(kmr_ref_grant(0, 0, 0, line, KMR_REF_E), KMR_REF_ERR_STATE);
  return 0;
}

static int load_without_copy(void) {
  long long line = HOME1_LINE;
  EXPECT(kmr_ref_load(2, 2, 2, line, value(line, 0), 0), KMR_REF_ERR_STATE);
  return 0;
}

static int corrupted_fill(void) {
  long long line = HOME1_LINE;
  uint32_t data[KMR_REF_LINE_WORDS];
  memcpy(data, value(line, 0), sizeof data);
  data[9] ^= 0x00010000u;
  EXPECT(kmr_ref_fill(1, 1, 1, line, KMR_REF_S, data, 0, 0), KMR_REF_ERR_CORRUPT);
  return 0;
}

static int misrouted_fill(void) {
  long long line = HOME1_LINE;
  EXPECT(kmr_ref_fill(1, 1, 1, line, KMR_REF_S, value(HOME0_LINE, 0), 0, 0), KMR_REF_ERR_CORRUPT);
  return 0;
}

static int future_version(void) {
  long long line = HOME2_LINE;
  EXPECT(kmr_ref_fill(1, 1, 1, line, KMR_REF_S, value(line, 3), 0, 0), KMR_REF_ERR_CORRUPT);
  return 0;
}

static int shared_snoop_keeps_dirty(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(1, 1, 1, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(1, 1, 1, line);
  EXPECT(kmr_ref_snoop(1, 1, 1, line, KMR_REF_SNP_SHARED, KMR_REF_S, 1, value(line, 1), 0), KMR_REF_ERR_STATE);
  return 0;
}

static int invalidate_drops_dirty(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(1, 1, 1, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(1, 1, 1, line);
  EXPECT(kmr_ref_snoop(1, 1, 1, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 1), 0), KMR_REF_ERR_STATE);
  return 0;
}

static int forward_from_exclusive_invalidates(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(1, 1, 1, line, KMR_REF_E, value(line, 0), 0, 0));
  EXPECT(kmr_ref_snoop(1, 1, 1, line, KMR_REF_SNP_FWD_SHARED, KMR_REF_I, 0, value(line, 0), 0), KMR_REF_ERR_STATE);
  return 0;
}

static int memory_at_wrong_home(void) {
  long long line = HOME0_LINE;
  EXPECT(kmr_ref_mem_read(1, line, value(line, 0), 0), KMR_REF_ERR_MEMORY);
  return 0;
}

static int read_older_than_written(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(1, 0, 0, line);
  OK(kmr_ref_writeback(1, 0, 0, line, value(line, 1), 0, 0));
  OK(kmr_ref_mem_write(1, line, value(line, 1), 0));
  EXPECT(kmr_ref_mem_read(1, line, value(line, 0), 0), KMR_REF_ERR_MEMORY);
  return 0;
}

static int strict_memory_read(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_set_option(KMR_REF_OPT_STRICT_MEM_READ, 1));
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_mem_read(1, line, value(line, 0), 0));
  OK(kmr_ref_writeback(0, 0, 0, line, value(line, 1), 0, 0));
  EXPECT(kmr_ref_mem_read(1, line, value(line, 0), 0), KMR_REF_ERR_MEMORY);
  return 0;
}

static int unpoisoned_fill_after_lost_owner(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_exclude(0, 0, 0));
  EXPECT(kmr_ref_fill(1, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0), KMR_REF_ERR_STALE_FILL);
  return 0;
}

static int legal_lost_link(void) {
  long long line = HOME1_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x3c, sizeof junk);
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_lose_link(0, 1));
  STORE(0, 0, 0, line);
  OK(kmr_ref_fill(2, 0, 0, line, KMR_REF_I, junk, 1, 1));
  OK(kmr_ref_fill(0, 1, 0, line, KMR_REF_I, junk, 1, 1));
  OK(kmr_ref_snoop(0, 0, 0, line, KMR_REF_SNP_INV, KMR_REF_I, 1, value(line, 2), 0));
  OK(kmr_ref_mem_write(1, line, junk, 1));
  OK(kmr_ref_fill(2, 0, 0, line, KMR_REF_E, junk, 1, 0));
  STORE(2, 0, 0, line);
  OK(kmr_ref_writeback(2, 0, 0, line, value(line, 3), 0, 0));
  OK(kmr_ref_mem_write(1, line, value(line, 3), 0));
  OK(kmr_ref_final());
  return 0;
}

/* The home granted socket 0 the line, and the link went down before the Data arrived. */
static int legal_grant_lost_in_link(void) {
  long long line = HOME1_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x3c, sizeof junk);
  OK(kmr_ref_request(0, 0, 0, line));
  OK(kmr_ref_lose_link(0, 1));
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_I, junk, 1, 1));
  OK(kmr_ref_fill(1, 2, 0, line, KMR_REF_I, junk, 1, 1));
  OK(kmr_ref_mem_write(1, line, junk, 1));
  OK(kmr_ref_final());
  return 0;
}

/* A request of socket 0 to a home that it still reaches, or sent after the loss, is no poison
   source. */
static int error_fill_from_live_home(void) {
  long long line = HOME2_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x3c, sizeof junk);
  OK(kmr_ref_request(0, 0, 0, line));
  OK(kmr_ref_lose_link(0, 1));
  EXPECT(kmr_ref_fill(1, 2, 0, line, KMR_REF_I, junk, 1, 1), KMR_REF_ERR_POISON);
  return 0;
}

static int error_fill_after_request_past_loss(void) {
  long long line = HOME1_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x3c, sizeof junk);
  OK(kmr_ref_lose_link(0, 1));
  OK(kmr_ref_request(0, 0, 0, line));
  EXPECT(kmr_ref_fill(1, 2, 0, line, KMR_REF_I, junk, 1, 1), KMR_REF_ERR_POISON);
  return 0;
}

static int legal_reset_socket(void) {
  long long home = HOME2_LINE;
  long long other = HOME0_LINE;
  OK(kmr_ref_fill(1, 0, 0, home, KMR_REF_E, value(home, 0), 0, 0));
  STORE(1, 0, 0, home);
  OK(kmr_ref_fill(2, 0, 0, other, KMR_REF_E, value(other, 0), 0, 0));
  STORE(2, 0, 0, other);
  OK(kmr_ref_reset_socket(2));
  if (kmr_ref_core_state(2, 0, 0, other) != KMR_REF_I) return report(__LINE__, -1, 0);
  OK(kmr_ref_snoop(1, 0, 0, home, KMR_REF_SNP_INV, KMR_REF_I, 1, value(home, 1), 0));
  OK(kmr_ref_mem_read(2, home, value(home, 0), 0));
  OK(kmr_ref_fill(2, 1, 1, home, KMR_REF_E, value(home, 0), 0, 0));
  OK(kmr_ref_load(2, 1, 1, home, value(home, 0), 0));
  STORE(2, 1, 1, home);
  OK(kmr_ref_load(2, 1, 1, home, value(home, 2), 0));
  OK(kmr_ref_writeback(2, 1, 1, home, value(home, 2), 0, 0));
  OK(kmr_ref_mem_write(2, home, value(home, 2), 0));
  OK(kmr_ref_fill(2, 1, 1, other, KMR_REF_I, value(other, 0), 1, 1));
  OK(kmr_ref_final());
  return 0;
}

static int spurious_poison(void) {
  long long line = HOME0_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x77, sizeof junk);
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0));
  EXPECT(kmr_ref_fill(1, 0, 0, line, KMR_REF_S, junk, 1, 0), KMR_REF_ERR_POISON);
  return 0;
}

static int spurious_error_fill(void) {
  long long line = HOME0_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x77, sizeof junk);
  EXPECT(kmr_ref_fill(3, 0, 0, line, KMR_REF_I, junk, 1, 1), KMR_REF_ERR_POISON);
  return 0;
}

static int error_fill_grants_state(void) {
  long long line = HOME0_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x77, sizeof junk);
  OK(kmr_ref_mem_read(0, line, junk, 1));
  EXPECT(kmr_ref_fill(3, 0, 0, line, KMR_REF_S, junk, 1, 1), KMR_REF_ERR_STATE);
  return 0;
}

static int spurious_memory_poison(void) {
  long long line = HOME2_LINE;
  uint32_t junk[KMR_REF_LINE_WORDS];
  memset(junk, 0x77, sizeof junk);
  EXPECT(kmr_ref_mem_write(2, line, junk, 1), KMR_REF_ERR_POISON);
  return 0;
}

static int grant_to_exclusive(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(3, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  EXPECT(kmr_ref_grant(3, 0, 0, line, KMR_REF_E), KMR_REF_ERR_STATE);
  return 0;
}

/* A forward and a home snoop reach cores that have sent Evict, both answer as a miss, and the reader
   is served from memory. */
static int legal_snoops_after_evict(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(1, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_evict(1, 0, 0, line));
  OK(kmr_ref_snoop(1, 0, 0, line, KMR_REF_SNP_FWD_SHARED, KMR_REF_I, 0, value(line, 0), 0));
  OK(kmr_ref_fill(1, 0, 1, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_evict_done(1, 0, 0, line));
  OK(kmr_ref_snoop(1, 0, 1, line, KMR_REF_SNP_SHARED, KMR_REF_S, 1, value(line, 0), 0));
  OK(kmr_ref_evict(1, 0, 1, line));
  OK(kmr_ref_snoop(1, 0, 1, line, KMR_REF_SNP_INV, KMR_REF_I, 0, value(line, 0), 0));
  OK(kmr_ref_fill(0, 1, 1, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_evict_done(1, 0, 1, line));
  STORE(0, 1, 1, line);
  OK(kmr_ref_final());
  if (kmr_ref_counter(KMR_REF_CNT_EVICT_SNOOPS) != 2 || kmr_ref_counter(KMR_REF_CNT_EVICT_SNOOPS_DATA) != 1)
    return report(__LINE__, -1, 0);
  return 0;
}

static int load_after_evict(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(0, 0, 4, line, KMR_REF_S, value(line, 0), 0, 0));
  OK(kmr_ref_evict(0, 0, 4, line));
  EXPECT(kmr_ref_load(0, 0, 4, line, value(line, 0), 0), KMR_REF_ERR_STATE);
  return 0;
}

static int data_from_evicting_core(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(2, 3, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_evict(2, 3, 0, line));
  EXPECT(kmr_ref_snoop(2, 3, 0, line, KMR_REF_SNP_SHARED, KMR_REF_S, 1, value(line, 0), 0), KMR_REF_ERR_STATE);
  return 0;
}

static int fill_while_evicting(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(3, 0, 2, line, KMR_REF_S, value(line, 0), 0, 0));
  OK(kmr_ref_evict(3, 0, 2, line));
  EXPECT(kmr_ref_fill(3, 0, 2, line, KMR_REF_S, value(line, 0), 0, 0), KMR_REF_ERR_STATE);
  return 0;
}

static int evict_comp_without_evict(void) {
  long long line = HOME0_LINE;
  OK(kmr_ref_fill(1, 1, 1, line, KMR_REF_S, value(line, 0), 0, 0));
  EXPECT(kmr_ref_evict_done(1, 1, 1, line), KMR_REF_ERR_STATE);
  return 0;
}

static int evict_without_comp(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 2, 5, line, KMR_REF_S, value(line, 0), 0, 0));
  OK(kmr_ref_evict(0, 2, 5, line));
  EXPECT(kmr_ref_final(), KMR_REF_ERR_STATE);
  return 0;
}

static int store_lost_across_link(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  STORE(0, 0, 0, line);
  OK(kmr_ref_writeback(0, 0, 0, line, value(line, 1), 0, 0));
  OK(kmr_ref_lose_link(0, 2));
  EXPECT(kmr_ref_fill(2, 0, 0, line, KMR_REF_S, value(line, 0), 0, 0), KMR_REF_ERR_STALE_FILL);
  return 0;
}

static int event_from_excluded_core(void) {
  long long line = HOME1_LINE;
  OK(kmr_ref_fill(3, 1, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  OK(kmr_ref_exclude(3, 1, 0));
  EXPECT(kmr_ref_load(3, 1, 0, line, value(line, 0), 0), KMR_REF_ERR_ARGUMENT);
  return 0;
}

static int writeback_without_ownership(void) {
  long long line = HOME2_LINE;
  OK(kmr_ref_fill(0, 0, 0, line, KMR_REF_E, value(line, 0), 0, 0));
  EXPECT(kmr_ref_writeback(0, 0, 0, line, value(line, 0), 0, 0), KMR_REF_ERR_STATE);
  return 0;
}

typedef struct {
  const char *name;
  int (*run)(void);
} scenario_t;

static const scenario_t scenarios[] = {
    {"legal_basic", legal_basic},
    {"legal_forward", legal_forward},
    {"legal_upgrade", legal_upgrade},
    {"legal_writeback_crossing_snoop", legal_writeback_crossing_snoop},
    {"legal_dirty_across_clusters", legal_dirty_across_clusters},
    {"legal_all_cores", legal_all_cores},
    {"legal_poison_and_errors", legal_poison_and_errors},
    {"legal_excluded_owner", legal_excluded_owner},
    {"legal_stale_memory_read", legal_stale_memory_read},
    {"legal_lost_link", legal_lost_link},
    {"legal_reset_socket", legal_reset_socket},
    {"legal_grant_lost_in_link", legal_grant_lost_in_link},
    {"legal_snoops_after_evict", legal_snoops_after_evict},
    {"load_after_evict", load_after_evict},
    {"data_from_evicting_core", data_from_evicting_core},
    {"error_fill_from_live_home", error_fill_from_live_home},
    {"error_fill_after_request_past_loss", error_fill_after_request_past_loss},
    {"fill_while_evicting", fill_while_evicting},
    {"evict_comp_without_evict", evict_comp_without_evict},
    {"evict_without_comp", evict_without_comp},
    {"two_modified_holders", two_modified_holders},
    {"owner_and_sharer", owner_and_sharer},
    {"forward_keeps_owner", forward_keeps_owner},
    {"stale_read", stale_read},
    {"stale_fill_before_write_response", stale_fill_before_write_response},
    {"stale_snoop_data", stale_snoop_data},
    {"lost_store_cancelled", lost_store_cancelled},
    {"lost_store_never_written", lost_store_never_written},
    {"lost_store_dirty_evict", lost_store_dirty_evict},
    {"memory_write_reordered", memory_write_reordered},
    {"store_without_ownership", store_without_ownership},
    {"grant_without_copy", grant_without_copy},
    {"load_without_copy", load_without_copy},
    {"corrupted_fill", corrupted_fill},
    {"misrouted_fill", misrouted_fill},
    {"future_version", future_version},
    {"shared_snoop_keeps_dirty", shared_snoop_keeps_dirty},
    {"invalidate_drops_dirty", invalidate_drops_dirty},
    {"forward_from_exclusive_invalidates", forward_from_exclusive_invalidates},
    {"memory_at_wrong_home", memory_at_wrong_home},
    {"strict_memory_read", strict_memory_read},
    {"read_older_than_written", read_older_than_written},
    {"unpoisoned_fill_after_lost_owner", unpoisoned_fill_after_lost_owner},
    {"spurious_poison", spurious_poison},
    {"spurious_error_fill", spurious_error_fill},
    {"error_fill_grants_state", error_fill_grants_state},
    {"spurious_memory_poison", spurious_memory_poison},
    {"grant_to_exclusive", grant_to_exclusive},
    {"store_lost_across_link", store_lost_across_link},
    {"event_from_excluded_core", event_from_excluded_core},
    {"writeback_without_ownership", writeback_without_ownership},
};

int kmr_ref_selftest(void) {
  size_t i;
  failures = 0;
  cases = 0;
  for (i = 0; i < sizeof scenarios / sizeof scenarios[0]; i++) {
    current = scenarios[i].name;
    kmr_ref_init();
    cases++;
    if (scenarios[i].run()) {
      failures++;
    } else if (!strncmp(current, "legal_", 6) && kmr_ref_counter(KMR_REF_CNT_ERRORS)) {
      printf("selftest %s: legal sequence flagged: %s\n", current, kmr_ref_message());
      failures++;
    } else if (strncmp(current, "legal_", 6) && kmr_ref_counter(KMR_REF_CNT_ERRORS) != 1) {
      printf("selftest %s: %lld violations flagged, expected one\n", current, kmr_ref_counter(KMR_REF_CNT_ERRORS));
      failures++;
    } else {
      printf("selftest %s: ok", current);
      if (kmr_ref_counter(KMR_REF_CNT_ERRORS)) printf(" (flagged: %s)", kmr_ref_message());
      printf("\n");
    }
  }
  kmr_ref_init();
  printf("selftest: %d sequences, %d failed\n", cases, failures);
  return failures;
}
