#pragma once
#include <cstdint>
#include <type_traits>

template <typename T>
inline void put_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    bool one = (value >> i) & 1u;
    if constexpr (std::is_integral_v<T>) {
      T mask = static_cast<T>(T(1) << bit);
      port = one ? static_cast<T>(port | mask) : static_cast<T>(port & ~mask);
    } else {
      uint32_t mask = 1u << (bit % 32);
      if (one) {
        port[bit / 32] |= mask;
      } else {
        port[bit / 32] &= ~mask;
      }
    }
  }
}

template <typename T>
inline uint64_t get_bits(const T& port, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint64_t one;
    if constexpr (std::is_integral_v<T>) {
      one = (static_cast<uint64_t>(port) >> bit) & 1u;
    } else {
      one = (port[bit / 32] >> (bit % 32)) & 1u;
    }
    value |= one << i;
  }
  return value;
}
