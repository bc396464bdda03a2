// Error count and report of the logUp unit testbenches
#pragma once

#include <cstdarg>
#include <cstdio>

inline int g_errors = 0;

// Print the first 20 errors and count all of them
inline void fail(const char* format, ...) {
  if (g_errors++ >= 20) return;
  std::va_list args;
  va_start(args, format);
  std::printf("error: ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}
