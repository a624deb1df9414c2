# Self-test rules against a live transponder (design review SR-6) and the loop restart at each end

TOP_TESTS += selftest_quiet_restart selftest_real_abort selftest_loop_restart selftest_loop_restart.swap
selftest_loop_restart.swap_ARGS := +part=1
