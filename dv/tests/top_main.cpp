// Top-level test entry

#include <cstdio>
#include <cstring>
#include <string>

#include "tb_top.h"

// Tests listed in their own files
const std::vector<TestEntry>& fdmt_test_list();
const std::vector<TestEntry>& search_test_list();
const std::vector<TestEntry>& usecase_test_list();
const std::vector<TestEntry>& regs_test_list();
const std::vector<TestEntry>& accept_test_list();
const std::vector<TestEntry>& gap_pending_test_list();
const std::vector<TestEntry>& stress_test_list();

int main(int argc, char** argv) {
  std::string name;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
  }

  std::vector<TestEntry> tests = test_list();
  tests.insert(tests.end(), fdmt_test_list().begin(), fdmt_test_list().end());
  tests.insert(tests.end(), search_test_list().begin(), search_test_list().end());
  tests.insert(tests.end(), usecase_test_list().begin(), usecase_test_list().end());
  tests.insert(tests.end(), regs_test_list().begin(), regs_test_list().end());
  tests.insert(tests.end(), accept_test_list().begin(), accept_test_list().end());
  tests.insert(tests.end(), gap_pending_test_list().begin(), gap_pending_test_list().end());
  tests.insert(tests.end(), stress_test_list().begin(), stress_test_list().end());

  for (const TestEntry& entry : tests) {
    if (name != entry.name) continue;
    TopHarness harness(name, argc, argv);
    harness.progress("%s", entry.summary);
    harness.power_on();
    entry.body(harness);
    harness.final_check();
    return harness.finish();
  }

  std::printf("unknown test '%s'; tests:", name.c_str());
  for (const TestEntry& entry : tests) std::printf(" %s", entry.name);
  std::printf("\nFAIL %s\n", name.empty() ? "(none)" : name.c_str());
  return 2;
}
