// Top-level testbench entry

#include <cstdio>
#include <exception>

#include "harness/harness.h"

int main(int argc, char** argv) {
  qf::TestArgs args;
  args.argc = argc;
  args.argv = argv;
  args.test = qf::plusarg_string(argc, argv, "test", "");
  args.seed = static_cast<uint64_t>(qf::plusarg(argc, argv, "seed", 1));
  args.part = static_cast<int>(qf::plusarg(argc, argv, "part", 0));

  // Refuse an unknown test rather than pass with nothing run
  qf::TestBody body = qf::find_test(args.test);
  if (!body) {
    std::printf("no test named '%s'\n", args.test.c_str());
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  qf::Harness tb(args);
  tb.checker().progress("test %s seed %llu part %d", args.test.c_str(), static_cast<unsigned long long>(args.seed),
                        args.part);
  try {
    body(tb);
  } catch (const qf::WatchdogExpired& error) {
    tb.checker().check(false, "%s", error.what());
  } catch (const std::exception& error) {
    tb.checker().check(false, "exception: %s", error.what());
  }
  tb.checker().progress("%llu cycles simulated", static_cast<unsigned long long>(tb.total_cycles()));
  return tb.checker().finish();
}
