# Record stamps against the true sync boundaries

TOP_TESTS += stamp_truth.plus stamp_truth.minus stamp_truth_masked stamp_truth_weak.plus stamp_truth_weak.minus \
  stamp_truth_ramp stamp_truth_onset stamp_truth_word1 stamp_truth_selftest
stamp_truth.plus_ARGS := +seed=$(SEED) +offset_hz=5000
stamp_truth.minus_ARGS := +seed=$(SEED) +offset_hz=-5000
stamp_truth_masked_ARGS := +seed=$(SEED) +offset_hz=-5000 +disabled=1
stamp_truth_weak.plus_ARGS := +seed=$(SEED) +offset_hz=5000 +noisy=0
stamp_truth_weak.minus_ARGS := +seed=$(SEED) +offset_hz=-5000 +noisy=2
stamp_truth_ramp_ARGS := +seed=$(SEED) +offset_hz=5000
stamp_truth_onset_ARGS := +seed=$(SEED) +offset_hz=-5000 +lead_bits=40
stamp_truth_word1_ARGS := +seed=$(SEED) +offset_hz=5000 +lead_bits=48
stamp_truth_selftest_ARGS := +seed=$(SEED) +offset_hz=5000
