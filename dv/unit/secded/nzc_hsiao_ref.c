#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* check bit r covers data bit j when bit r of column j is set; columns 0 to 55
   are the weight-3 bytes in ascending order, columns 56 to 63 are 0x1f rotated
   left by 0 to 7 */
static int popcount8(unsigned value) {
  int count = 0;
  for (; value != 0; value >>= 1) {
    count += value & 1u;
  }
  return count;
}

static uint8_t nzc_hsiao_column(int index) {
  int seen = 0;
  for (unsigned value = 0; value < 256; value++) {
    if (popcount8(value) == 3) {
      if (seen == index) {
        return (uint8_t)value;
      }
      seen++;
    }
  }
  int rotation = index - 56;
  return (uint8_t)(((0x1fu << rotation) | (0x1fu >> (8 - rotation))) & 0xffu);
}

uint8_t nzc_hsiao_check(uint64_t data) {
  uint8_t check = 0;
  for (int row = 0; row < 8; row++) {
    int parity = 0;
    for (int column = 0; column < 64; column++) {
      if (((nzc_hsiao_column(column) >> row) & 1u) != 0) {
        parity ^= (int)((data >> column) & 1u);
      }
    }
    check |= (uint8_t)(parity << row);
  }
  return check;
}

/* syndrome of a single error at code bit index, data bits 0 to 63 then check
   bits 64 to 71 */
uint8_t nzc_hsiao_syndrome(int index) {
  if (index < 64) {
    return nzc_hsiao_column(index);
  }
  return (uint8_t)(1u << (index - 64));
}

#ifdef __cplusplus
}
#endif
