# Job queue order and priority properties (the formal harness) under random traffic
TESTS += job_queue_props

test-job_queue_props:
	@mkdir -p $(BUILD)/job_queue_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_job_queue_formal \
	  rtl/pkg/lrx_pkg.sv rtl/common/lrx_fifo.sv rtl/backend/lrx_job_queue.sv \
	  formal/lrx_job_queue_formal.sv formal/tb_lrx_job_queue_formal.sv \
	  --Mdir $(BUILD)/job_queue_props -o sim
	$(BUILD)/job_queue_props/sim $(VL_RUN_ARGS)
