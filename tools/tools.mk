# Vendor tool commands, included by the top Makefile.
# Inputs from the Makefile: BUILD, RTL, NPROC, SIM_MACROS_F, MACRO_MODULES.

GATESYN ?= gatesyn

# Elaboration check: the full design with the macros as black boxes.
# The macro models only declare the ports here; their bodies are not built.
ELAB_TOP := lrx_top
ELAB_DIR := $(BUILD)/elab
ELAB_MACRO_FILES := $(sort $(wildcard $(RTL)/macros/*.sv))
ELAB_FLAGS := --rules chip --no-latches --no-async --no-three-state --rising-only \
              --clock i_clk --reset i_rst_n --threads $(NPROC)

.PHONY: elab

elab:
	@mkdir -p $(ELAB_DIR)
	@if [ ! -f $(RTL)/$(ELAB_TOP).f ]; then echo "elab: ERROR: $(RTL)/$(ELAB_TOP).f does not exist" >&2; exit 1; fi
	@if [ -z "$(ELAB_MACRO_FILES)" ]; then echo "elab: ERROR: no macro models in $(RTL)/macros" >&2; exit 1; fi
	@echo "elab: $(GATESYN) lint on $(ELAB_TOP), macros as black boxes"
	@status=0; \
	$(GATESYN) lint --top $(ELAB_TOP) $(ELAB_FLAGS) \
	  $(foreach file,$(ELAB_MACRO_FILES),--ours $(file)) \
	  $(foreach module,$(MACRO_MODULES),--blackbox $(module)) \
	  --lists $(ELAB_DIR)/$(ELAB_TOP)_ --elab $(ELAB_DIR)/$(ELAB_TOP)_elab.sv \
	  -F $(RTL)/$(ELAB_TOP).f > $(ELAB_DIR)/gatesyn.log 2>&1 || status=$$?; \
	cat $(ELAB_DIR)/gatesyn.log; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED (exit $$status), see $(ELAB_DIR)/gatesyn.log" >&2; exit 1; fi; \
	if [ -s $(ELAB_DIR)/$(ELAB_TOP)_latch.txt ]; then \
	  echo "elab: FAILED, latches listed in $(ELAB_DIR)/$(ELAB_TOP)_latch.txt" >&2; exit 1; fi; \
	echo "elab: clean"

TOOLS_HELP := 'elab       synthesis reads $(ELAB_TOP) with the macros as black boxes and refuses latches, loops, undriven and multiply driven nets'
