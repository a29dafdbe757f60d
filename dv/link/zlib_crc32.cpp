// zlib crc32() of the first bytes of a cell, for the link and spray testbenches
#include <cstdint>
#include <svdpi.h>
#include <zlib.h>

extern "C" uint32_t bcf_zlib_crc32(const svBitVecVal* data, uint32_t bytes) {
    unsigned char buffer[256];
    if (bytes > sizeof(buffer)) bytes = sizeof(buffer);
    for (uint32_t index = 0; index < bytes; index++) {
        buffer[index] = static_cast<unsigned char>(data[index / 4] >> (8 * (index % 4)));
    }
    return static_cast<uint32_t>(crc32(0L, buffer, bytes));
}
