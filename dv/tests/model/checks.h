// Pass and fail counts of the model checks

#ifndef CHECKS_H
#define CHECKS_H

#include <cstdio>
#include <string>

inline int passed = 0;
inline int failed = 0;

// Flush every result line, so a crash leaves the lines before it in the log.
inline void check(bool condition, const std::string& name) {
  if (condition)
    ++passed;
  else
    ++failed;
  std::printf("%s %s\n", condition ? "PASS" : "FAIL", name.c_str());
  std::fflush(stdout);
}

// print the summary line and return the exit status
inline int summary() {
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

#endif
