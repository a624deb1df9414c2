# Self-test injector tests through the loop coupler

TOP_TESTS += selftest_clean selftest_offset.plus selftest_offset.minus selftest_channel_fault.0 \
  selftest_channel_fault.1 selftest_abort selftest_passage_wait selftest_reset selftest_interval \
  selftest_request_during selftest_blocked.0 selftest_blocked.1
selftest_offset.plus_ARGS := +offset_hz=5000
selftest_offset.minus_ARGS := +offset_hz=-5000
selftest_channel_fault.0_ARGS := +part=0
selftest_channel_fault.1_ARGS := +part=1
selftest_blocked.0_ARGS := +part=0
selftest_blocked.1_ARGS := +part=1
