# Erasure decoding at the top level in one run: the setting sampled per frame,
# three and four byte errors in a shortened final codeword under both settings,
# a faded payload and a reset with erasure decoding on, four and five
# unreliable wrong bytes and a conflict in final codewords of 75 bytes and more,
# and both antennas. The former e2e_erasure_long and e2e_erasure_diversity
# targets run it too.
TESTS += e2e_erasure

test-e2e_erasure: e2e-sim
	$(call e2e_run,e2e_erasure,erasure)

.PHONY: test-e2e_erasure_long test-e2e_erasure_diversity
test-e2e_erasure_long test-e2e_erasure_diversity: test-e2e_erasure

# The same case shortened by 1.6 million cycles, outside make test, which runs
# the longer case
.PHONY: test-e2e_erasure_short
test-e2e_erasure_short: e2e-sim
	$(call e2e_run,e2e_erasure_short,erasure_short)
