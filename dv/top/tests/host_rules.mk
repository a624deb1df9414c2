# Host interface rules at the top level: strobes, clears, clamps and lost completions

TOP_TESTS += host_strobe_none host_clear_read host_abort_clamp host_vote_lost
