#ifndef KMR_REF_H
#define KMR_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* system size */
#define KMR_REF_SOCKETS 4
#define KMR_REF_CLUSTERS 4
#define KMR_REF_CORES 8
#define KMR_REF_ALL_CORES (KMR_REF_SOCKETS * KMR_REF_CLUSTERS * KMR_REF_CORES)
#define KMR_REF_LINE_WORDS 16

/* core states, as in the include file */
#define KMR_REF_I 0
#define KMR_REF_S 1
#define KMR_REF_E 2
#define KMR_REF_M 3

/* cluster snoop opcodes, as in the include file */
#define KMR_REF_SNP_FWD_SHARED 0
#define KMR_REF_SNP_FWD_UNIQUE 1
#define KMR_REF_SNP_SHARED 2
#define KMR_REF_SNP_UNIQUE 3
#define KMR_REF_SNP_INV 4

/* return codes */
#define KMR_REF_OK 0
#define KMR_REF_ERR_SWMR 1
#define KMR_REF_ERR_STALE_LOAD 2
#define KMR_REF_ERR_STALE_FILL 3
#define KMR_REF_ERR_CORRUPT 4
#define KMR_REF_ERR_STATE 5
#define KMR_REF_ERR_LOST 6
#define KMR_REF_ERR_MEMORY 7
#define KMR_REF_ERR_ARGUMENT 8
#define KMR_REF_ERR_POISON 9

/* counters */
#define KMR_REF_CNT_MESSAGES 0
#define KMR_REF_CNT_LOADS 1
#define KMR_REF_CNT_LOADS_POISONED 2
#define KMR_REF_CNT_STORES 3
#define KMR_REF_CNT_FILLS 4
#define KMR_REF_CNT_FILLS_POISONED 5
#define KMR_REF_CNT_GRANTS 6
#define KMR_REF_CNT_SNOOPS 7
#define KMR_REF_CNT_EVICTS 8
#define KMR_REF_CNT_WRITEBACKS 9
#define KMR_REF_CNT_WRITEBACKS_CANCELLED 10
#define KMR_REF_CNT_MEM_WRITES 11
#define KMR_REF_CNT_MEM_READS 12
#define KMR_REF_CNT_MEM_READS_STALE 13
#define KMR_REF_CNT_ERRORS 14
#define KMR_REF_CNT_LINES 15
#define KMR_REF_CNT_LINES_LOST 16
#define KMR_REF_CNT_EVICT_SNOOPS 17
#define KMR_REF_CNT_EVICT_SNOOPS_DATA 18
#define KMR_REF_COUNTERS 19

/* options */
#define KMR_REF_OPT_STRICT_MEM_READ 0
#define KMR_REF_OPT_ALLOW_POISON 1
#define KMR_REF_OPTIONS 2

/* Line data is handed over as 16 words of 32 bits, word 0 holding bits 31:0 (svBitVecVal layout of a
 * bit [511:0]). Every value of a line is an expansion of its version in the line's coherence order. */
int kmr_ref_init(void);
int kmr_ref_set_option(int option, int value);
void kmr_ref_line_data(long long line, long long version, uint32_t *data);
int kmr_ref_version_of(long long line, const uint32_t *data, long long *version);
int kmr_ref_initial_data(long long line, uint32_t *data);

/* core events */
int kmr_ref_load(int socket, int cluster, int core, long long line, const uint32_t *data, int poison);
int kmr_ref_store(int socket, int cluster, int core, long long line, uint32_t *data);
int kmr_ref_fill(int socket, int cluster, int core, long long line, int state, const uint32_t *data,
                 int poison, int error);
int kmr_ref_grant(int socket, int cluster, int core, long long line, int state);
int kmr_ref_snoop(int socket, int cluster, int core, long long line, int op, int new_state, int has_data,
                  const uint32_t *data, int poison);
/* an Evict is reported when the core sends it, and its Comp when it arrives */
int kmr_ref_evict(int socket, int cluster, int core, long long line);
int kmr_ref_evict_done(int socket, int cluster, int core, long long line);
int kmr_ref_writeback(int socket, int cluster, int core, long long line, const uint32_t *data, int poison,
                      int cancelled);
/* a read sent toward another home, which may list the socket as a holder before any core fills */
int kmr_ref_request(int socket, int cluster, int core, long long line);
int kmr_ref_exclude(int socket, int cluster, int core);
/* a dirty copy that its core can no longer read, whose value is lost */
int kmr_ref_poison(int socket, int cluster, int core, long long line);
int kmr_ref_excluded_fill(int socket, int cluster, int core, long long line, int state);

/* faults that legitimately lose data */
int kmr_ref_lose_link(int socket_a, int socket_b);
int kmr_ref_reset_socket(int socket);

/* memory events at the home's AXI ports, a write reported when its response is given; a read is
 * issued only after the write response of every earlier write of its line */
int kmr_ref_mem_write(int socket, long long line, const uint32_t *data, int poison);
int kmr_ref_mem_read(int socket, long long line, const uint32_t *data, int poison);

/* end of test and reporting */
int kmr_ref_final(void);
const char *kmr_ref_message(void);
long long kmr_ref_counter(int which);
const char *kmr_ref_summary(void);
int kmr_ref_core_state(int socket, int cluster, int core, long long line);
long long kmr_ref_latest(long long line);

#ifdef __cplusplus
}
#endif

#endif
