# Stamp comparison of the voter against carrier ramps of one channel

# Every landing runs the first part at each offset and the clean scene. The other parts and the
# masked and paired scenes run before a release, because each takes about five minutes.
TOP_TESTS += stamp_compare.plus0 stamp_compare.minus0 stamp_compare_clean.plus stamp_compare_clean.minus
RELEASE_TOP_TESTS += stamp_compare.plus1 stamp_compare.minus1 stamp_compare_masked.plus stamp_compare_masked.minus
stamp_compare.plus0_ARGS := +seed=$(SEED) +offset_hz=5000 +part=0
stamp_compare.plus1_ARGS := +seed=$(SEED) +offset_hz=5000 +part=1
stamp_compare.minus0_ARGS := +seed=$(SEED) +offset_hz=-5000 +part=0
stamp_compare.minus1_ARGS := +seed=$(SEED) +offset_hz=-5000 +part=1
stamp_compare_masked.plus_ARGS := +seed=$(SEED) +offset_hz=5000 +disabled=2
stamp_compare_masked.minus_ARGS := +seed=$(SEED) +offset_hz=-5000 +disabled=1
stamp_compare_clean.plus_ARGS := +seed=$(SEED) +offset_hz=5000
stamp_compare_clean.minus_ARGS := +seed=$(SEED) +offset_hz=-5000

# Ramps on both enabled channels before one sync word
RELEASE_TOP_TESTS += stamp_compare_pair.plus stamp_compare_pair.minus
stamp_compare_pair.plus_ARGS := +seed=$(SEED) +offset_hz=5000 +disabled=0
stamp_compare_pair.minus_ARGS := +seed=$(SEED) +offset_hz=-5000 +disabled=2
