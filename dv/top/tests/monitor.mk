# Safety monitor tests at the top level

TOP_TESTS += monitor_frozen.0 monitor_frozen.1 monitor_noise monitor_silent monitor_two_failed monitor_content \
  monitor_stall monitor_edges monitor_clear monitor_clear_held monitor_reset monitor_first_cycle monitor_selftest \
  monitor_strobe monitor_selftest_abort monitor_overdue_on
monitor_frozen.0_ARGS := +part=0
monitor_frozen.1_ARGS := +part=1
