#pragma once

#include <cstdarg>
#include <cstdint>
#include <map>
#include <cstdio>
#include <stdexcept>
#include <string>

class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }

  uint64_t cycle = 0;
  int errors = 0;
  int max_printed = 60;
  int printed = 0;
  std::map<const char*, int> per_kind;
  int abort_after = 2000;
  bool verbose = false;
  // a self-test of a checker counts its errors here instead
  bool muted = false;
  int captured = 0;

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (muted) {
      captured++;
      return;
    }
    errors++;
    if (errors == abort_after) throw std::runtime_error("too many errors, test stopped");
    // a few of each kind, so one frequent fault does not hide the others
    if (++per_kind[format] > 4 || ++printed > max_printed) return;
    va_list args;
    va_start(args, format);
    std::fprintf(stdout, "ERROR @%llu: ", static_cast<unsigned long long>(cycle));
    std::vfprintf(stdout, format, args);
    std::fprintf(stdout, "\n");
    va_end(args);
    std::fflush(stdout);
  }

  void info(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::fprintf(stdout, "@%llu: ", static_cast<unsigned long long>(cycle));
    std::vfprintf(stdout, format, args);
    std::fprintf(stdout, "\n");
    va_end(args);
    std::fflush(stdout);
  }

  void debug(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (!verbose) return;
    va_list args;
    va_start(args, format);
    std::fprintf(stdout, "@%llu: ", static_cast<unsigned long long>(cycle));
    std::vfprintf(stdout, format, args);
    std::fprintf(stdout, "\n");
    va_end(args);
  }
};

#define ERROR(...) Log::get().error(__VA_ARGS__)
#define INFO(...) Log::get().info(__VA_ARGS__)
#define DEBUG(...) Log::get().debug(__VA_ARGS__)
