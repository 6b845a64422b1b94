// CRC-32 and CRC-32C
#pragma once
#include <cstddef>
#include <cstdint>

namespace bw {

// Compute a reflected CRC with the given reversed polynomial
inline uint32_t crc_reflected(const uint8_t* data, size_t length, uint32_t reversed_poly) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ ((crc & 1u) ? reversed_poly : 0u);
  }
  return crc ^ 0xFFFFFFFFu;
}

inline uint32_t crc32_zlib(const uint8_t* data, size_t length) {
  return crc_reflected(data, length, 0xEDB88320u);
}

inline uint32_t crc32c(const uint8_t* data, size_t length) {
  return crc_reflected(data, length, 0x82F63B78u);
}

}  // namespace bw
