#include <stdio.h>
#include <string.h>

#include "svdpi.h"

/* room for the shipped sizes of kmr_defs.vh; kmr_sys_image_sizes() takes the sizes of the build,
   which may be the reduced configuration, and refuses any that does not fit */
#define IMAGE_SOCKETS 4
#define IMAGE_SLICES 4
#define IMAGE_CLUSTERS 4
#define IMAGE_SF_SETS 2048
#define IMAGE_SF_BITS (20 * 37)
#define IMAGE_SF_WORDS ((IMAGE_SF_BITS + 31) / 32)
#define IMAGE_DIR_SETS 4096
#define IMAGE_DIR_WAYS 16
#define IMAGE_DIR_WORDS 2

#ifdef __cplusplus
extern "C" {
#endif

/* The images live here rather than in a package, so that every Verilated model of the build (the
   slices are verilated on their own) writes the one copy that the inclusion check reads. */
static svBitVecVal sf_data[IMAGE_SOCKETS][IMAGE_SLICES][IMAGE_CLUSTERS][IMAGE_SF_SETS][IMAGE_SF_WORDS];
static unsigned char sf_written[IMAGE_SOCKETS][IMAGE_SLICES][IMAGE_CLUSTERS][IMAGE_SF_SETS];
static int sf_owner[IMAGE_SOCKETS][IMAGE_SLICES];

static svBitVecVal dir_data[IMAGE_SOCKETS][IMAGE_SLICES][IMAGE_DIR_SETS * IMAGE_DIR_WAYS][IMAGE_DIR_WORDS];
static unsigned char dir_written[IMAGE_SOCKETS][IMAGE_SLICES][IMAGE_DIR_SETS * IMAGE_DIR_WAYS];
static unsigned char dir_bcast[IMAGE_SOCKETS][IMAGE_SLICES][IMAGE_DIR_SETS];
static int dir_owner[IMAGE_SOCKETS][IMAGE_SLICES];

static char problem[256];
static int instances;
static int sf_sets = IMAGE_SF_SETS;
static int sf_words = IMAGE_SF_WORDS;
static int dir_sets = IMAGE_DIR_SETS;
static int dir_keys = IMAGE_DIR_SETS * IMAGE_DIR_WAYS;
static int dir_bits = 30;

static void note_problem(const char* what, int socket, int slice, int index) {
  if (problem[0] == '\0')
    snprintf(problem, sizeof problem, "%s (socket %d slice %d index %d)", what, socket, slice, index);
}

static int in_range(int socket, int slice) {
  return socket >= 0 && socket < IMAGE_SOCKETS && slice >= 0 && slice < IMAGE_SLICES;
}

const char* kmr_sys_image_problem(void) { return problem; }

int kmr_sys_image_instance(void) { return ++instances; }

int kmr_sys_image_sizes(int sets, int bits, int directory_sets, int directory_ways,
                        int directory_bits) {
  if (sets < 1 || sets > IMAGE_SF_SETS || bits < 1 || bits > IMAGE_SF_BITS || directory_sets < 1 ||
      directory_sets > IMAGE_DIR_SETS || directory_ways < 1 || directory_ways > IMAGE_DIR_WAYS ||
      directory_bits < 1 || directory_bits > 32 * IMAGE_DIR_WORDS)
    return 0;
  sf_sets = sets;
  sf_words = (bits + 31) / 32;
  dir_sets = directory_sets;
  dir_keys = directory_sets * directory_ways;
  dir_bits = directory_bits;
  return 1;
}

/* each bound image announces its socket and slice once, so that two arrays landing on one
   place are seen */
void kmr_sys_image_sf_register(int socket, int slice, int instance) {
  if (!in_range(socket, slice)) {
    note_problem("snoop filter image outside the system", socket, slice, instance);
    return;
  }
  if (sf_owner[socket][slice] != 0 && sf_owner[socket][slice] != instance)
    note_problem("two snoop filter images claim one slice", socket, slice, instance);
  sf_owner[socket][slice] = instance;
}

void kmr_sys_image_dir_register(int socket, int slice, int instance) {
  if (!in_range(socket, slice)) {
    note_problem("directory image outside the system", socket, slice, instance);
    return;
  }
  if (dir_owner[socket][slice] != 0 && dir_owner[socket][slice] != instance)
    note_problem("two directory images claim one slice", socket, slice, instance);
  dir_owner[socket][slice] = instance;
}

int kmr_sys_image_sf_known(int socket, int slice) {
  return in_range(socket, slice) && sf_owner[socket][slice] != 0;
}

int kmr_sys_image_dir_known(int socket, int slice) {
  return in_range(socket, slice) && dir_owner[socket][slice] != 0;
}

/* snoop filter, one whole set per write */
void kmr_sys_image_sf_clear(int socket, int slice, int cluster) {
  if (!in_range(socket, slice) || cluster < 0 || cluster >= IMAGE_CLUSTERS) return;
  memset(sf_written[socket][slice][cluster], 0, sizeof sf_written[socket][slice][cluster]);
}

void kmr_sys_image_sf_write(int socket, int slice, int cluster, int set, const svBitVecVal* data) {
  if (!in_range(socket, slice) || cluster < 0 || cluster >= IMAGE_CLUSTERS || set < 0 ||
      set >= sf_sets) {
    note_problem("snoop filter write outside the image", socket, slice, set);
    return;
  }
  memcpy(sf_data[socket][slice][cluster][set], data, sizeof(svBitVecVal) * sf_words);
  sf_written[socket][slice][cluster][set] = 1;
}

int kmr_sys_image_sf_read(int socket, int slice, int cluster, int set, svBitVecVal* data) {
  memset(data, 0, sizeof(svBitVecVal) * sf_words);
  if (!in_range(socket, slice) || cluster < 0 || cluster >= IMAGE_CLUSTERS || set < 0 ||
      set >= sf_sets || !sf_written[socket][slice][cluster][set])
    return 0;
  memcpy(data, sf_data[socket][slice][cluster][set], sizeof(svBitVecVal) * sf_words);
  return 1;
}

/* directory, one way per write, keyed {set, way} */
void kmr_sys_image_dir_clear(int socket, int slice) {
  if (!in_range(socket, slice)) return;
  memset(dir_written[socket][slice], 0, sizeof dir_written[socket][slice]);
  memset(dir_bcast[socket][slice], 0, sizeof dir_bcast[socket][slice]);
}

void kmr_sys_image_dir_write(int socket, int slice, int key, const svBitVecVal* entry) {
  if (!in_range(socket, slice) || key < 0 || key >= dir_keys) {
    note_problem("directory write outside the image", socket, slice, key);
    return;
  }
  for (int word = 0; word < IMAGE_DIR_WORDS; word++) {
    int left = dir_bits - 32 * word;
    svBitVecVal mask = left >= 32 ? ~0u : left > 0 ? (1u << left) - 1 : 0;
    dir_data[socket][slice][key][word] = left > 0 ? entry[word] & mask : 0;
  }
  dir_written[socket][slice][key] = 1;
}

void kmr_sys_image_dir_broadcast(int socket, int slice, int set) {
  if (!in_range(socket, slice) || set < 0 || set >= dir_sets) {
    note_problem("directory broadcast outside the image", socket, slice, set);
    return;
  }
  dir_bcast[socket][slice][set] = 1;
}

int kmr_sys_image_dir_read(int socket, int slice, int key, svBitVecVal* entry) {
  int words = (dir_bits + 31) / 32;
  memset(entry, 0, sizeof(svBitVecVal) * words);
  if (!in_range(socket, slice) || key < 0 || key >= dir_keys || !dir_written[socket][slice][key])
    return 0;
  memcpy(entry, dir_data[socket][slice][key], sizeof(svBitVecVal) * words);
  return 1;
}

int kmr_sys_image_dir_is_broadcast(int socket, int slice, int set) {
  return in_range(socket, slice) && set >= 0 && set < dir_sets && dir_bcast[socket][slice][set];
}

#ifdef __cplusplus
}
#endif
