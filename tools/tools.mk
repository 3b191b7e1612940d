# Vendor tool commands, included by the top Makefile.
# Inputs from the Makefile: BUILD, RTL, NPROC, SIM_MACROS_F, MACRO_MODULES.

GATESYN ?= gatesyn

# Elaboration check: the full design with the macros as black boxes.
# The macro models only declare the ports here; their bodies are not built.
ELAB_TOP := lrx_top
ELAB_DIR := $(BUILD)/elab
ELAB_MACRO_FILES := $(sort $(wildcard $(RTL)/macros/*.sv))
ELAB_FLAGS := --rules chip --portable --no-latches --no-async --no-three-state --rising-only \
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

# Synthesis of the full design at the ASAP7 slow corner (RVT), macros from their Liberty.
# The standard cell Liberty comes first because the first file sets the units.
SYNTH_TOP := lrx_top
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/$(SYNTH_TOP).sdc
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                    SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach module,$(MACRO_MODULES),$(ASAP7_LIB_DIR)/$(module).lib)
SYNTH_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'
SYNTH_FLAGS := --reset i_rst_n --same-polarity --threads $(NPROC)

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@if [ -z "$(FLOW_HOME)" ]; then echo "synth: ERROR: FLOW_HOME is not set (the OpenROAD flow with the ASAP7 platform)" >&2; exit 1; fi
	@for file in $(RTL)/$(SYNTH_TOP).f $(SYNTH_SDC) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
	  if [ ! -f $$file ]; then echo "synth: ERROR: $$file does not exist" >&2; exit 1; fi; \
	done
	@echo "synth: $(GATESYN) on $(SYNTH_TOP) at the slow corner"
	@status=0; \
	$(GATESYN) --top $(SYNTH_TOP) $(SYNTH_FLAGS) \
	  $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use $(cell)) \
	  --sdc $(SYNTH_SDC) --stat $(SYNTH_DIR)/cells.txt -o $(SYNTH_DIR)/$(SYNTH_TOP).v \
	  -F $(RTL)/$(SYNTH_TOP).f > $(SYNTH_DIR)/gatesyn.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then cat $(SYNTH_DIR)/gatesyn.log; echo "synth: FAILED (exit $$status)" >&2; exit 1; fi; \
	{ grep -E 'FLOW-04[0-9]' $(SYNTH_DIR)/gatesyn.log; grep -E 'Chip area|sequential elements' $(SYNTH_DIR)/cells.txt; } \
	  > $(SYNTH_DIR)/report.txt || true; \
	cat $(SYNTH_DIR)/report.txt; \
	if grep -qE 'SDC-002|Error' $(SYNTH_DIR)/gatesyn.log; then \
	  grep -E 'SDC-002|Error' $(SYNTH_DIR)/gatesyn.log; echo "synth: FAILED, see $(SYNTH_DIR)/gatesyn.log" >&2; exit 1; fi; \
	if ! grep -q 'FLOW-040' $(SYNTH_DIR)/gatesyn.log; then echo "synth: FAILED, no area and slack summary" >&2; exit 1; fi; \
	echo "synth: area and worst slack in $(SYNTH_DIR)/report.txt"

TOOLS_HELP := 'elab       synthesis reads $(ELAB_TOP) with the macros as black boxes and refuses latches, loops, undriven and multiply driven nets' \
              'synth      synthesis of $(SYNTH_TOP) at the ASAP7 slow corner, area and worst slack in $(SYNTH_DIR)/report.txt'

# Concurrent forms of the formal properties, four-state, in the simulator
FORMAL_SVA_DIR := $(BUILD)/formal_sva
POPPY ?= poppy

.PHONY: formal-sva

# Each harness runs from its sources and must end in PASS with no error report
FORMAL_SVA_PKG := $(abspath rtl/pkg/lrx_pkg.sv)
FORMAL_SVA_DMA_PATH := $(abspath rtl/backend/lrx_dma_pkg.sv rtl/common/lrx_fifo.sv \
                         rtl/backend/lrx_dma_issue.sv rtl/backend/lrx_dma_write.sv \
                         rtl/backend/lrx_dma_response.sv)
FORMAL_SVA_JOB_QUEUE := $(FORMAL_SVA_PKG) $(abspath rtl/common/lrx_fifo.sv \
                          rtl/backend/lrx_job_queue.sv formal/lrx_job_queue_formal.sv \
                          formal/tb_lrx_job_queue_formal.sv)
FORMAL_SVA_DMA_AXI := $(FORMAL_SVA_PKG) $(FORMAL_SVA_DMA_PATH) \
                        $(abspath formal/lrx_dma_axi_formal.sv formal/tb_lrx_dma_axi_formal.sv)
FORMAL_SVA_DMA := $(FORMAL_SVA_PKG) $(FORMAL_SVA_DMA_PATH) \
                    $(abspath rtl/common/lrx_ram_1r1w.sv rtl/backend/lrx_dma_buffer.sv \
                    rtl/backend/lrx_dma.sv) -F $(abspath $(SIM_MACROS_F)) \
                    $(abspath formal/lrx_dma_formal.sv formal/tb_lrx_dma_formal.sv)

define formal_sva_run
	cd $(FORMAL_SVA_DIR) && $(POPPY) sim $(2) --top $(3) --seed 1 > $(1).log 2>&1; status=$$?; \
	  cat $(1).log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(1).log || grep -q '^ERROR' $(1).log; then \
	    echo "formal-sva: $(1) FAILED" >&2; exit 1; fi
endef

formal-sva:
	@mkdir -p $(FORMAL_SVA_DIR)
	cd $(FORMAL_SVA_DIR) && $(POPPY) sim $(abspath rtl/common/lrx_fifo.sv) \
	  $(abspath formal/lrx_fifo_formal.sv) $(abspath formal/tb_lrx_fifo_formal.sv) \
	  --top tb_lrx_fifo_formal --seed 1 > fifo.log 2>&1; status=$$?; cat fifo.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' fifo.log; then echo "formal-sva: FAILED" >&2; exit 1; fi
	$(call formal_sva_run,job_queue,$(FORMAL_SVA_JOB_QUEUE),tb_lrx_job_queue_formal)
	$(call formal_sva_run,dma_axi,$(FORMAL_SVA_DMA_AXI),tb_lrx_dma_axi_formal)
	$(call formal_sva_run,dma,$(FORMAL_SVA_DMA),tb_lrx_dma_formal)
