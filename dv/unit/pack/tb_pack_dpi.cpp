// =============================================================================
// tb_pack_dpi.cpp : zlib CRC-32 reference for the flit checker
// =============================================================================

#include <zlib.h>

#include "svdpi.h"

namespace {
constexpr int kBodyBytes = 60;
}

extern "C" unsigned int tb_crc32(const svBitVecVal* body) {
  unsigned char bytes[kBodyBytes];
  for (int k = 0; k < kBodyBytes; k++) {
    bytes[k] = static_cast<unsigned char>((body[k / 4] >> (8 * (k % 4))) & 0xFFu);
  }
  return static_cast<unsigned int>(crc32(0L, bytes, kBodyBytes));
}
