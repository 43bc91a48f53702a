#pragma once

#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace gdv {

// scalar ports (CData, SData, IData, QData)
template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
inline uint64_t get_bits(const T& port, int lsb, int width) {
  const uint64_t value = static_cast<uint64_t>(port) >> lsb;
  return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
inline void set_bits(T& port, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lsb;
  const uint64_t merged = (static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask);
  port = static_cast<T>(merged);
}

// wide ports, at most 64 bits per call
template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    const int word = (lsb + bit) / 32;
    const int offset = (lsb + bit) % 32;
    const int take = (32 - offset) < (width - bit) ? (32 - offset) : (width - bit);
    const uint64_t chunk = (static_cast<uint64_t>(port[word]) >> offset) &
                           (take == 32 ? 0xFFFFFFFFull : ((uint64_t{1} << take) - 1));
    value |= chunk << bit;
    bit += take;
  }
  return value;
}

template <std::size_t N>
inline void set_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width;) {
    const int word = (lsb + bit) / 32;
    const int offset = (lsb + bit) % 32;
    const int take = (32 - offset) < (width - bit) ? (32 - offset) : (width - bit);
    const uint32_t mask = (take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1)) << offset;
    const uint32_t chunk = static_cast<uint32_t>(value >> bit) << offset;
    port[word] = (port[word] & ~mask) | (chunk & mask);
    bit += take;
  }
}

// byte-aligned data fields
template <std::size_t N>
inline void get_bytes(const VlWide<N>& port, int first_byte, int count, uint8_t* out) {
  for (int index = 0; index < count; ++index) {
    const int byte = first_byte + index;
    out[index] = static_cast<uint8_t>(port[byte / 4] >> (8 * (byte % 4)));
  }
}

template <std::size_t N>
inline void set_bytes(VlWide<N>& port, int first_byte, int count, const uint8_t* in) {
  for (int index = 0; index < count; ++index) {
    const int byte = first_byte + index;
    const int shift = 8 * (byte % 4);
    port[byte / 4] = (port[byte / 4] & ~(0xFFu << shift)) | (static_cast<uint32_t>(in[index]) << shift);
  }
}

}  // namespace gdv
