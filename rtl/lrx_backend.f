pkg/lrx_pkg.sv
pkg/lrx_tables_pkg.sv
backend/lrx_rs_decoder_pkg.sv
backend/lrx_payload_pkg.sv
backend/lrx_dma_pkg.sv
backend/lrx_canceller_pkg.sv
common/lrx_ram_sp.sv
common/lrx_ram_1r1w.sv
common/lrx_fifo.sv
common/lrx_cordic.sv
backend/lrx_canceller_ring.sv
backend/lrx_canceller_rise.sv
backend/lrx_canceller_phase.sv
backend/lrx_canceller_taps.sv
backend/lrx_canceller_lms.sv
backend/lrx_canceller.sv
backend/lrx_matched_filter.sv
backend/lrx_burst_detect.sv
backend/lrx_farrow.sv
backend/lrx_timing_estimator.sv
backend/lrx_timing_power.sv
backend/lrx_timing.sv
backend/lrx_detector_scale.sv
backend/lrx_detector_rotor.sv
backend/lrx_detector.sv
backend/lrx_frame_sync_correlator.sv
backend/lrx_frame_sync_rotor.sv
backend/lrx_frame_sync_remap.sv
backend/lrx_frame_sync_header.sv
backend/lrx_frame_sync.sv
backend/lrx_job_queue.sv
backend/lrx_payload_erasure.sv
backend/lrx_payload_drain.sv
backend/lrx_payload.sv
backend/lrx_rs_errata_bm.sv
backend/lrx_rs_bm_step.sv
backend/lrx_rs_bm.sv
backend/lrx_rs_chien.sv
backend/lrx_rs_decoder.sv
backend/lrx_dma_issue.sv
backend/lrx_dma_write.sv
backend/lrx_dma_response.sv
backend/lrx_dma_buffer.sv
backend/lrx_dma.sv
backend/lrx_backend.sv
