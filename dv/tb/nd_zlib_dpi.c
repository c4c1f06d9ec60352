/* zlib CRC-32 for the testbenches, over one 16-byte block given as two little-endian halves */
#include <stdint.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

uint32_t nd_zlib_crc_block(uint32_t crc, uint64_t lo, uint64_t hi) {
  unsigned char buf[16];
  int i;

  for (i = 0; i < 8; i++) {
    buf[i] = (unsigned char)(lo >> (8 * i));
    buf[8 + i] = (unsigned char)(hi >> (8 * i));
  }
  return (uint32_t)crc32((uLong)crc, buf, 16);
}

#ifdef __cplusplus
}
#endif
