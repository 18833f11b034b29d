// =============================================================================
// tb_crc.cpp : zlib CRC-32 of a flit for the wire monitor
// =============================================================================

#include <cstdint>
#include <zlib.h>

#include "svdpi.h"

// Flit bytes 0..59 arrive as 15 words of 32 bits, byte k in word k/4
extern "C" int tb_flit_crc(const svBitVecVal* flit) {
    unsigned char bytes[60];
    for (int k = 0; k < 60; ++k) {
        bytes[k] = static_cast<unsigned char>((flit[k / 4] >> (8 * (k % 4))) & 0xFFu);
    }
    uLong crc = crc32(0L, Z_NULL, 0);
    crc = crc32(crc, bytes, 60);
    return static_cast<int>(static_cast<uint32_t>(crc));
}
