# Rare cases at the top level, one for each cover point the other tests miss

TOP_TESTS += cover_stuck_bit cover_irq_clear cover_one_profile cover_sources_together cover_outlier.skew \
  cover_outlier.delay
cover_outlier.skew_ARGS := +part=0
cover_outlier.delay_ARGS := +part=1
