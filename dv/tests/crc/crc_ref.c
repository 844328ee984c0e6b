#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* bit i of the vector is word i / 32, bit i % 32, as for a packed bit argument */
uint32_t ref_crc32(const uint32_t *message, int count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = count - 1; i >= 0; i--) {
    uint32_t bit = (message[i / 32] >> (i % 32)) & 1u;
    uint32_t feedback = (crc >> 31) ^ bit;
    crc <<= 1;
    if (feedback) crc ^= 0x04C11DB7u;
  }
  return crc;
}

#ifdef __cplusplus
}
#endif
