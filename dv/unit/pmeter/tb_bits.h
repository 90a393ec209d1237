#pragma once
#include <cstdint>
#include <type_traits>

template <typename T>
inline void put_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint64_t b = (value >> i) & 1u;
    if constexpr (std::is_integral_v<T>) {
      T mask = static_cast<T>(T(1) << bit);
      port = b ? static_cast<T>(port | mask) : static_cast<T>(port & ~mask);
    } else {
      uint32_t mask = 1u << (bit % 32);
      if (b) port[bit / 32] |= mask; else port[bit / 32] &= ~mask;
    }
  }
}

template <typename T>
inline uint64_t get_bits(const T& port, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint64_t b;
    if constexpr (std::is_integral_v<T>) {
      b = (static_cast<uint64_t>(port) >> bit) & 1u;
    } else {
      b = (port[bit / 32] >> (bit % 32)) & 1u;
    }
    v |= b << i;
  }
  return v;
}

#ifndef LM_NUM_CORES
#define LM_NUM_CORES 32
#endif
#ifndef LM_NUM_RAILS
#define LM_NUM_RAILS 4
#endif
#ifndef LM_NUM_EVENTS
#define LM_NUM_EVENTS 16
#endif
#ifndef LM_ACT_W
#define LM_ACT_W 16
#endif
