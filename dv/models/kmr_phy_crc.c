#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#define KMR_PHY_CRC_BYTES 60

#ifdef __cplusplus
extern "C" {
#endif

/* byte i of the flit is bits 8i+7..8i, and svBitVecVal word k holds bits 32k+31..32k */
uint32_t kmr_phy_crc32(const svBitVecVal *data) {
  unsigned char bytes[KMR_PHY_CRC_BYTES];
  for (int i = 0; i < KMR_PHY_CRC_BYTES; i++) {
    bytes[i] = (unsigned char)(data[i / 4] >> (8 * (i % 4)));
  }
  return (uint32_t)crc32(0L, bytes, KMR_PHY_CRC_BYTES);
}

#ifdef __cplusplus
}
#endif
