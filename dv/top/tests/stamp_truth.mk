# Record stamps against the true sync boundaries

TOP_TESTS += stamp_truth.plus stamp_truth.minus stamp_truth_masked stamp_truth_ramp.plus stamp_truth_ramp.minus \
  stamp_truth_word1 stamp_truth_selftest
stamp_truth.plus_ARGS := +seed=$(SEED) +offset_hz=5000
stamp_truth.minus_ARGS := +seed=$(SEED) +offset_hz=-5000
stamp_truth_masked_ARGS := +seed=$(SEED) +offset_hz=-5000 +disabled=1
stamp_truth_ramp.plus_ARGS := +seed=$(SEED) +offset_hz=5000 +ramp_sign=1
stamp_truth_ramp.minus_ARGS := +seed=$(SEED) +offset_hz=-5000 +ramp_sign=-1
stamp_truth_word1_ARGS := +seed=$(SEED) +offset_hz=5000 +lead_bits=48
stamp_truth_selftest_ARGS := +seed=$(SEED) +offset_hz=5000

# Passages of one scene run as separate tests, each drawing the passages before it
TOP_TESTS += stamp_truth_weak.plus0 stamp_truth_weak.plus1 stamp_truth_weak.minus0 stamp_truth_weak.minus1 \
  stamp_truth_onset.0 stamp_truth_onset.1
stamp_truth_weak.plus0_ARGS := +seed=$(SEED) +offset_hz=5000 +noisy=0 +passages=1
stamp_truth_weak.plus1_ARGS := +seed=$(SEED) +offset_hz=5000 +noisy=0 +passages=2 +first_passage=1
stamp_truth_weak.minus0_ARGS := +seed=$(SEED) +offset_hz=-5000 +noisy=2 +passages=1
stamp_truth_weak.minus1_ARGS := +seed=$(SEED) +offset_hz=-5000 +noisy=2 +passages=2 +first_passage=1
stamp_truth_onset.0_ARGS := +seed=$(SEED) +offset_hz=-5000 +lead_bits=40 +passages=1
stamp_truth_onset.1_ARGS := +seed=$(SEED) +offset_hz=-5000 +lead_bits=40 +passages=2 +first_passage=1
