// Numeric plusargs of the unit testbenches.
#pragma once

#include <verilated.h>

#include <cstdlib>
#include <cstring>
#include <string>

// Value of +NAME=VALUE on the command line, or the fallback when it is absent
// or empty.
inline long tb_plusarg(const char* name, long fallback) {
  const std::string key = std::string(name) + "=";
  const char* arg = Verilated::commandArgsPlusMatch(key.c_str());
  const std::size_t prefix = key.size() + 1;  // leading '+'
  if (!arg || std::strlen(arg) <= prefix) return fallback;
  return std::atol(arg + prefix);
}
