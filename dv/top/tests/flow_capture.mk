# Framer capture time-out at the top level

TOP_TESTS += flow_capture_timeout flow_capture_timeout.first
flow_capture_timeout.first_ARGS := +channel=0
