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
	  --sdc $(SYNTH_SDC) --stat $(SYNTH_DIR)/cells.txt --stages $(SYNTH_DIR)/stages -o $(SYNTH_DIR)/$(SYNTH_TOP).v \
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
FORMAL_SVA_PAYLOAD := $(FORMAL_SVA_PKG) $(abspath rtl/common/lrx_fifo.sv rtl/common/lrx_ram_sp.sv \
                        rtl/backend/lrx_rs_decoder_pkg.sv rtl/backend/lrx_payload_pkg.sv \
                        rtl/backend/lrx_job_queue.sv rtl/backend/lrx_payload_erasure.sv \
                        rtl/backend/lrx_payload_drain.sv \
                        rtl/backend/lrx_payload.sv) -F $(abspath $(SIM_MACROS_F)) \
                        $(abspath formal/lrx_payload_formal.sv formal/tb_lrx_payload_formal.sv)
FORMAL_SVA_DETECTOR_DIVERSITY := $(FORMAL_SVA_PKG) $(abspath rtl/pkg/lrx_tables_pkg.sv \
                                   rtl/common/lrx_cordic.sv rtl/backend/lrx_detector_rotor.sv \
                                   rtl/backend/lrx_detector_scale.sv rtl/backend/lrx_detector.sv \
                                   formal/lrx_detector_diversity_formal.sv \
                                   formal/tb_lrx_detector_diversity_formal.sv)
FORMAL_SVA_DETECTOR_STALL := $(FORMAL_SVA_PKG) $(abspath rtl/pkg/lrx_tables_pkg.sv \
                               rtl/common/lrx_cordic.sv rtl/backend/lrx_detector_rotor.sv \
                               rtl/backend/lrx_detector_scale.sv rtl/backend/lrx_detector.sv \
                               formal/lrx_detector_stall_formal.sv \
                               formal/tb_lrx_detector_stall_formal.sv)
FORMAL_SVA_TIMING_WEIGHTS := $(FORMAL_SVA_PKG) $(abspath rtl/common/lrx_ram_sp.sv rtl/common/lrx_fifo.sv \
                               rtl/common/lrx_cordic.sv rtl/backend/lrx_farrow.sv \
                               rtl/backend/lrx_timing_estimator.sv rtl/backend/lrx_timing_power.sv \
                               rtl/backend/lrx_timing.sv) -F $(abspath $(SIM_MACROS_F)) \
                               $(abspath formal/lrx_timing_weights_formal.sv \
                               formal/tb_lrx_timing_weights_formal.sv)
FORMAL_SVA_FRAME_SYNC_HOLD := $(FORMAL_SVA_PKG) $(abspath rtl/pkg/lrx_tables_pkg.sv \
                                 rtl/common/lrx_ram_sp.sv rtl/common/lrx_cordic.sv \
                                 rtl/backend/lrx_frame_sync_rotor.sv rtl/backend/lrx_frame_sync_remap.sv \
                                 rtl/backend/lrx_frame_sync_header.sv \
                                 rtl/backend/lrx_frame_sync_correlator.sv \
                                 rtl/backend/lrx_frame_sync.sv) -F $(abspath $(SIM_MACROS_F)) \
                                 $(abspath formal/tb_lrx_frame_sync_hold_formal.sv)
FORMAL_SVA_RS_SELECTION := $(FORMAL_SVA_PKG) $(abspath rtl/backend/lrx_rs_decoder_pkg.sv \
                              rtl/backend/lrx_rs_bm_step.sv rtl/backend/lrx_rs_errata_bm.sv \
                              rtl/backend/lrx_rs_bm.sv rtl/backend/lrx_rs_chien.sv \
                              rtl/backend/lrx_rs_decoder.sv formal/lrx_rs_selection_formal.sv \
                              formal/tb_lrx_rs_selection_formal.sv)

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
	$(call formal_sva_run,payload,$(FORMAL_SVA_PAYLOAD),tb_lrx_payload_formal)
	$(call formal_sva_run,detector_diversity,$(FORMAL_SVA_DETECTOR_DIVERSITY),tb_lrx_detector_diversity_formal)
	$(call formal_sva_run,detector_stall,$(FORMAL_SVA_DETECTOR_STALL),tb_lrx_detector_stall_formal)
	$(call formal_sva_run,timing_weights,$(FORMAL_SVA_TIMING_WEIGHTS),tb_lrx_timing_weights_formal)
	$(call formal_sva_run,frame_sync_hold,$(FORMAL_SVA_FRAME_SYNC_HOLD),tb_lrx_frame_sync_hold_formal)
	$(call formal_sva_run,rs_selection,$(FORMAL_SVA_RS_SELECTION),tb_lrx_rs_selection_formal)

# Place and route: the OpenROAD flow scripts with laypnr in place of openroad, from the
# netlist of make synth and the settings of syn/config.mk and syn/lrx_top.sdc.
# The flow keeps its own folders (logs, objects, reports, results) in PNR_DIR.
LAYPNR ?= laypnr
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_CONFIG := syn/config.mk
PNR_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v
PNR_TARGET ?= finish
PNR_FLOW_ARGS ?=
# The flow's own make gets none of our make's variables or flags
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES -u MAKELEVEL \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(abspath $(PNR_DIR)) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  POST_DETAIL_ROUTE_TCL=$(abspath tools/pnr_post_route.tcl) NUM_CORES=$(PNR_CORES)
PNR_CHECK = $(PYTHON) scripts/check_pnr.py --flow $(PNR_DIR) --design $(SYNTH_TOP) --platform asap7 \
  --sdc syn/$(SYNTH_TOP).sdc --period 2778 --corners WC BC

.PHONY: pnr pnr-check

pnr:
	@if [ -z "$(FLOW_HOME)" ]; then echo "pnr: ERROR: FLOW_HOME is not set (the OpenROAD flow with the ASAP7 platform)" >&2; exit 1; fi
	@if [ ! -f $(PNR_NETLIST) ] || [ -n "$$(find $(RTL) syn -newer $(PNR_NETLIST) \( -name '*.sv' -o -name '*.f' -o -name '*.sdc' \) | head -1)" ]; then \
	  $(MAKE) --no-print-directory synth; fi
	@mkdir -p $(PNR_DIR)
	@echo "pnr: the OpenROAD flow with $(LAYPNR) on $(PNR_NETLIST), $(PNR_CORES) cores, log in $(PNR_DIR)/flow.log"
	@status=0; \
	cd $(PNR_DIR) && $(PNR_FLOW) $(PNR_FLOW_ARGS) $(PNR_TARGET) > flow.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then tail -40 flow.log; echo "pnr: FAILED (exit $$status), see $(PNR_DIR)/flow.log" >&2; exit 1; fi
	@$(PNR_CHECK)

# The pass criteria alone, on the reports of the last make pnr
pnr-check:
	@$(PNR_CHECK)

# Equivalence of a netlist and the RTL with eqcheck. The reference is the RTL as
# gatesyn ref writes it, with the RAM macros as Liberty cells, so both sides meet
# them at their pins. eqcheck refuses inputs in its working folder and paths through
# links, so it runs in EQ_DIR with its inputs in EQ_DIR/in. Only exit 0 is a proof.
# golden_x dont_care: the findings of the reference name x (kind x, from indexing and
# from a constant; at d5f393c among them the guarded reads past the end of arrays of
# the payload unit and the RS decoder, SV-276), and under golden_x free no netlist
# that picks a value there can pass.
# The netlist of make synth took 1,051 s with 3 threads on a busy machine (a run with
# 3,600 s and 2 threads under heavier load ended undecided), hence the budget.
EQCHECK ?= eqcheck
EQ_DIR := $(BUILD)/eqcheck
EQ_BUDGET_S ?= 5400
EQ_THREADS ?= 4
EQ_ROUTED_NETLIST = $(PNR_DIR)/results/asap7/$(SYNTH_TOP)/base/6_final.v
EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# $(1) run name, $(2) netlist
define eqcheck_run
	@if [ ! -f $(2) ]; then echo "eqcheck: ERROR: $(2) does not exist" >&2; exit 1; fi
	@if [ ! -d $(SYNTH_DIR)/stages ]; then echo "eqcheck: ERROR: no $(SYNTH_DIR)/stages, run make synth" >&2; exit 1; fi
	@rm -rf $(EQ_DIR)/$(1) && mkdir -p $(EQ_DIR)/$(1)/in/lib
	@for lib in $(EQ_LIBS); do \
	  case $$lib in *.gz) gzip -dc $$lib > $(EQ_DIR)/$(1)/in/lib/$$(basename $$lib .gz) ;; \
	               *) cp $$lib $(EQ_DIR)/$(1)/in/lib/ ;; esac; done
	@echo "eqcheck $(1): reference of the RTL by $(GATESYN) ref"
	@$(GATESYN) ref --top $(SYNTH_TOP) $(foreach lib,$(EQ_LIBS),--lib $(lib)) \
	  $(foreach module,$(MACRO_MODULES),--blackbox $(module)) --threads $(EQ_THREADS) \
	  -o $(EQ_DIR)/$(1)/in/ref.v --findings $(EQ_DIR)/$(1)/in/ref.findings \
	  -F $(RTL)/$(SYNTH_TOP).f > $(EQ_DIR)/$(1)/ref.log 2>&1 \
	  || { cat $(EQ_DIR)/$(1)/ref.log; echo "eqcheck $(1): FAILED, no reference" >&2; exit 1; }
	@cp $(2) $(EQ_DIR)/$(1)/in/net.v
	@cp -r $(SYNTH_DIR)/stages $(EQ_DIR)/$(1)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	  echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	  echo "liberty_files: [$$(cd $(EQ_DIR)/$(1) && ls in/lib/* | sed "s/.*/'&'/" | paste -sd, -)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; } > $(EQ_DIR)/$(1)/job.yaml
	@echo "eqcheck $(1): $(EQCHECK) on $(2), budget $(EQ_BUDGET_S) s, log in $(EQ_DIR)/$(1)"
	@status=0; cd $(EQ_DIR)/$(1) && $(EQCHECK) --config job.yaml > run.log 2>&1 || status=$$?; \
	  tail -20 run.log; \
	  case $$status in 0) echo "eqcheck $(1): PROVED equivalent" ;; \
	    1) echo "eqcheck $(1): FAILED, not equivalent" >&2; exit 1 ;; \
	    2) echo "eqcheck $(1): FAILED, no answer within the budget" >&2; exit 1 ;; \
	    *) echo "eqcheck $(1): FAILED, exit $$status" >&2; exit 1 ;; esac
endef

.PHONY: lec lec-synth

# The routed netlist of make pnr against the RTL
lec:
	$(call eqcheck_run,routed,$(EQ_ROUTED_NETLIST))

# The netlist of make synth against the RTL
lec-synth:
	$(call eqcheck_run,synth,$(SYNTH_DIR)/$(SYNTH_TOP).v)

# Gate-level simulation of a netlist with the ASAP7 cell models of the flow and the
# project's RAM macro models. GL_NETLIST is the netlist of make synth unless given.
GL_DIR := $(BUILD)/gatelevel
GL_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(addprefix $(GL_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
             asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
             asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GL_MACROS = $(abspath $(sort $(wildcard $(RTL)/macros/*.sv)))
GL_THREADS ?= 2
# The register test that gatelevel-regs builds: the short form by default, or
# GL_REGS_TEST=dv/top/test_regs.cpp for the whole test (some 1.6 million cycles)
GL_REGS_TEST ?= tools/gatelevel/test_regs_gate.cpp
GL_REGS_DIR = $(GL_DIR)/$(basename $(notdir $(GL_REGS_TEST)))

.PHONY: gatelevel gatelevel-reset gatelevel-regs

gatelevel: gatelevel-reset gatelevel-regs

# Four-state in Poppy from X: every register and RAM word starts unknown, and the
# control outputs must be known in reset and after it (tools/gatelevel/tb_reset_x.sv)
gatelevel-reset:
	@if [ ! -f $(GL_NETLIST) ]; then echo "gatelevel-reset: ERROR: $(GL_NETLIST) does not exist" >&2; exit 1; fi
	@mkdir -p $(GL_DIR)/reset
	@echo "gatelevel-reset: $(POPPY) sim, four-state from X, on $(GL_NETLIST)"
	@status=0; cd $(GL_DIR)/reset && $(POPPY) sim -nospecify --threads $(GL_THREADS) --build-threads $(GL_THREADS) \
	  $(GL_CELLS) $(GL_MACROS) $(abspath $(GL_NETLIST)) $(abspath tools/gatelevel/tb_reset_x.sv) \
	  --top tb_reset_x --seed 1 > sim.log 2>&1 || status=$$?; cat sim.log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' sim.log || grep -q '^ERROR' sim.log; then \
	  echo "gatelevel-reset: FAILED, see $(GL_DIR)/reset/sim.log" >&2; exit 1; fi

# The register test of make test-regs (dv/top/test_regs.cpp and its harness) on the
# netlist in place of the RTL, by default without its counter phase (GL_REGS_TEST above;
# tools/gatelevel/test_regs_gate.cpp tells why), built by poppy verilate with the
# simulator flags of the Makefile.
gatelevel-regs:
	@if [ ! -f $(GL_NETLIST) ]; then echo "gatelevel-regs: ERROR: $(GL_NETLIST) does not exist" >&2; exit 1; fi
	@mkdir -p $(GL_REGS_DIR)
	@echo "gatelevel-regs: $(POPPY) verilate of $(GL_REGS_TEST) on $(GL_NETLIST)"
	@$(POPPY) verilate $(VL_FLAGS) --cc --exe --build --top-module $(SYNTH_TOP) \
	  $(GL_CELLS) $(GL_MACROS) $(abspath $(GL_NETLIST)) \
	  -CFLAGS -I$(CURDIR)/dv/top -CFLAGS -I$(CURDIR)/sw $(TOP_HARNESS_SOURCES) $(abspath $(GL_REGS_TEST)) \
	  --Mdir $(GL_REGS_DIR) -o sim > $(GL_REGS_DIR)/build.log 2>&1 \
	  || { tail -40 $(GL_REGS_DIR)/build.log; echo "gatelevel-regs: FAILED to build" >&2; exit 1; }
	$(GL_REGS_DIR)/sim $(VL_RUN_ARGS)

TOOLS_HELP += 'pnr        place and route of $(SYNTH_TOP) in the OpenROAD flow ($(PNR_CORES) cores), then pnr-check; flow folders in $(PNR_DIR)' \
              'pnr-check  pass criteria of the last layout: routed, no DRC, no negative slack at WC and BC, port delays' \
              'lec        eqcheck proves the routed netlist of make pnr equal to the RTL (macros at their pins), in $(EQ_DIR)/routed' \
              'lec-synth  the same proof for the netlist of make synth, in $(EQ_DIR)/synth' \
              'gatelevel  gatelevel-reset and gatelevel-regs on GL_NETLIST (default: the netlist of make synth)' \
              'gatelevel-reset  four-state run from X: control outputs known in and after reset' \
              'gatelevel-regs   the register test (test_regs.cpp without its counter phase) on the netlist'
