# Erasure decoding at the top level: the setting sampled per frame, three and
# four byte errors in a shortened final codeword under both settings, a faded
# payload and a reset with erasure decoding on (e2e_erasure), four and five
# unreliable wrong bytes and a conflict in final codewords of 75 bytes and
# more (e2e_erasure_long), and both antennas (e2e_erasure_diversity)
TESTS += e2e_erasure e2e_erasure_long e2e_erasure_diversity

test-e2e_erasure test-e2e_erasure_long test-e2e_erasure_diversity: test-e2e_%: e2e-sim
	$(call e2e_run,e2e_$*,$*)
