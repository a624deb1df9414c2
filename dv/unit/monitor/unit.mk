UNIT_TESTS += monitor
monitor_TOP := tb_monitor_top
monitor_FLIST := dv/unit/monitor/monitor.f
monitor_CPP := dv/unit/monitor/tb_monitor.cpp
monitor_ARGS := +seed=1 +cycles=2000000
monitor_DEPS := dv/model/tlm/qf_tlm_monitor.h dv/unit/monitor/tb_monitor_top.sv

# Directed cases that the random streams leave out
UNIT_TESTS += monitor_restart monitor_overdue_on monitor_watchdog_on monitor_leak_passages monitor_selftest_masked monitor_stamp \
  monitor_overdue_raise monitor_watchdog_raise monitor_leak_raise
monitor_restart_BIN := monitor
monitor_restart_ARGS := +open=1
monitor_overdue_on_BIN := monitor
monitor_overdue_on_ARGS := +open=2
monitor_watchdog_on_BIN := monitor
monitor_watchdog_on_ARGS := +open=3
monitor_leak_passages_BIN := monitor
monitor_leak_passages_ARGS := +open=4
monitor_selftest_masked_BIN := monitor
monitor_selftest_masked_ARGS := +open=5
monitor_stamp_BIN := monitor
monitor_stamp_ARGS := +open=6
monitor_overdue_raise_BIN := monitor
monitor_overdue_raise_ARGS := +open=7
monitor_watchdog_raise_BIN := monitor
monitor_watchdog_raise_ARGS := +open=8
monitor_leak_raise_BIN := monitor
monitor_leak_raise_ARGS := +open=9
