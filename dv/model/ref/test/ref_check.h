// Check macro and result line for the reference self-tests
#pragma once

#include <cstdio>

static int ref_failures = 0;
static int ref_checks = 0;

#define REF_CHECK(cond)                                                    \
  do {                                                                     \
    ++ref_checks;                                                          \
    if (!(cond)) {                                                         \
      ++ref_failures;                                                      \
      std::printf("%s:%d: check failed: %s\n", __FILE__, __LINE__, #cond); \
    }                                                                      \
  } while (0)

#define REF_CHECK_EQ(seen, expected)                                                             \
  do {                                                                                           \
    ++ref_checks;                                                                                \
    unsigned long long seen_value = (unsigned long long)(seen);                                  \
    unsigned long long expected_value = (unsigned long long)(expected);                          \
    if (seen_value != expected_value) {                                                          \
      ++ref_failures;                                                                            \
      std::printf("%s:%d: %s = 0x%llx, expected 0x%llx\n", __FILE__, __LINE__, #seen, seen_value, \
                  expected_value);                                                               \
    }                                                                                            \
  } while (0)

inline int ref_result(const char* name) {
  if (ref_failures == 0 && ref_checks > 0) {
    std::printf("PASS %s (%d checks)\n", name, ref_checks);
    return 0;
  }
  std::printf("FAIL %s (%d of %d checks failed)\n", name, ref_failures, ref_checks);
  return 1;
}
