# The statistical, latency and load targets measured again with erasure decoding
# enabled, at the setting that the float study recommends (ERASURE_CTRL ENABLE 1,
# THRESHOLD 2, MAX 4). None of them is registered with make test.
#
#   test-backend_erasure_latency[_diversity]         latency_realtime_errata and latency_all16_errata
#   test-backend_erasure_latency_loaded[_diversity]  latency_loaded_errata
#   test-backend_erasure_load[_diversity]            load, 250-byte frames
#   test-backend_erasure_load_full[_diversity]       load_full, 2,000-byte frames
#   test-backend_erasure_acquisition[_diversity]     acquisition, 512 bursts and 512 noise bursts
#   test-backend_erasure_accuracy[_diversity]        accuracy at the float model's SER point
#   test-backend_erasure_codewords[_diversity]       codeword failure rate against the float model
#   test-backend_erasure_acquisition_4096            acquisition_4096 in eight parts
#
# The latency scenarios send a full erasure list and byte errors that only the
# errata decode corrects in every codeword, so that each job takes the decoder's
# longest path. Every other target runs the scenario of its release twin on the
# same samples.
ERASURE_SETTING ?= 2,4
ERASURE_CASES = $(BACKEND_CASES) --erasure $(ERASURE_SETTING)

.PHONY: $(addprefix test-backend_erasure_,latency latency_diversity latency_loaded latency_loaded_diversity \
  load load_diversity load_full load_full_diversity acquisition acquisition_diversity accuracy accuracy_diversity \
  codewords codewords_diversity acquisition_4096)

# Latency
ERASURE_LATENCY_RUNS := latency_realtime_errata latency_all16_errata
ERASURE_LATENCY_DIVERSITY_RUNS := latency_realtime_errata_diversity latency_all16_errata_diversity

define erasure_latency_runs
	@status=0; \
	for run in $(2); do \
	  $(ERASURE_CASES) $$run --out build/$(1)/$$run && \
	  $(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/$(1)/$$run || status=1; \
	done; \
	exit $$status
endef

test-backend_erasure_latency: backend-sim
	$(call erasure_latency_runs,backend_erasure_latency,$(ERASURE_LATENCY_RUNS))

test-backend_erasure_latency_diversity: backend-sim
	$(call erasure_latency_runs,backend_erasure_latency_diversity,$(ERASURE_LATENCY_DIVERSITY_RUNS))

test-backend_erasure_latency_loaded test-backend_erasure_latency_loaded_diversity: \
  test-backend_erasure_latency_loaded%: backend-sim
	$(ERASURE_CASES) latency_loaded_errata$* --out build/backend_erasure_latency_loaded$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_erasure_latency_loaded$*

# Load, acquisition and accuracy on the release scenarios
test-backend_erasure_load test-backend_erasure_load_diversity test-backend_erasure_load_full \
  test-backend_erasure_load_full_diversity test-backend_erasure_acquisition \
  test-backend_erasure_acquisition_diversity: test-backend_erasure_%: backend-sim
	$(ERASURE_CASES) $* --out build/backend_erasure_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_erasure_$*

test-backend_erasure_accuracy test-backend_erasure_accuracy_diversity: test-backend_erasure_%: backend-sim
	$(ERASURE_CASES) $* --out build/backend_erasure_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_erasure_$* +records=build/backend_erasure_$*/records.txt \
	  +verdict=0
	$(PYTHON) dv/backend/check_accuracy.py build/backend_erasure_$*

# Codeword failure rate, the same samples with erasure decoding off and on, and
# the float model on bursts of the same lengths, offsets and timing phases
CODEWORDS_FLOAT_JOBS ?= 1

test-backend_erasure_codewords test-backend_erasure_codewords_diversity: test-backend_erasure_%: backend-sim
	$(ERASURE_CASES) erasure_$* --out build/backend_erasure_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_erasure_$* +erasure=0 \
	  +records=build/backend_erasure_$*/records_off.txt
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_erasure_$* +erasure=1 \
	  +records=build/backend_erasure_$*/records_on.txt
	$(PYTHON) dv/backend/compare_erasure.py build/backend_erasure_$*
	$(PYTHON) dv/backend/check_codewords.py build/backend_erasure_$* --jobs $(CODEWORDS_FLOAT_JOBS)

# The 4,096-burst acquisition, parts and sum as in test-backend_acquisition_4096
ERASURE_ACQUISITION_4096 := build/backend_erasure_acquisition_4096

test-backend_erasure_acquisition_4096: backend-sim
	$(call acquisition_parts,test-backend_erasure_acquisition_4096_part,$(ERASURE_ACQUISITION_4096)/part,\
	  $(ACQUISITION_PARTS))

test-backend_erasure_acquisition_4096_part%: backend-sim
	$(call acquisition_part,$(ERASURE_CASES),acquisition_4096,$(ERASURE_ACQUISITION_4096)/part$*,$*)
