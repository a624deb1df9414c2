# Repeat combining at the top level

TOP_TESTS += combine_off combine_weak.plus combine_weak.minus combine_false_sync combine_exit combine_exit.weak \
  combine_coast combine_selftest combine_lone combine_switch.many combine_switch.one combine_switch.many_strong \
  combine_switch.one_strong combine_step.weak combine_step.strong
combine_weak.plus_ARGS := +offset_hz=5000
combine_weak.minus_ARGS := +offset_hz=-5000 +ready_percent=40
combine_exit.weak_ARGS := +weak=1 +offset_hz=-3000
combine_switch.many_ARGS := +one_bit=0
combine_switch.one_ARGS := +one_bit=1
combine_switch.many_strong_ARGS := +one_bit=0 +strong=2 +ready_percent=40
# Stimulus seed 6 sets a valid single copy of B against two valid combined copies of A at the first
# B repeat, which only the conflict rule keeps from a record
combine_switch.one_strong_ARGS := +one_bit=1 +strong=0 +seed=6 +conflict=1
combine_step.weak_ARGS := +offset_hz=-5000
combine_step.strong_ARGS := +strong=1 +offset_hz=5000
