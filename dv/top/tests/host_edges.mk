# Host interface edge cases at the top level

TOP_TESTS += host_reset_access host_apply_edge host_overflow_clear host_irq_causes
