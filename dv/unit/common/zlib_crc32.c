#include <zlib.h>

#include "svdpi.h"

// verilator builds this file with the c++ compiler
#ifdef __cplusplus
extern "C" {
#endif

int tb_zlib_crc32(const svBitVecVal *data, int bytes) {
  unsigned char buffer[128];
  for (int index = 0; index < bytes && index < (int)sizeof buffer; index++) {
    buffer[index] = (unsigned char)(data[index / 4] >> (8 * (index % 4)));
  }
  return (int)crc32(crc32(0L, Z_NULL, 0), buffer, (uInt)bytes);
}

#ifdef __cplusplus
}
#endif
