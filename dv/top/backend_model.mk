# The back-end harness compares every record with the bit-true model, so the
# shared back-end simulation links the model's units

BACKEND_MODEL := $(addprefix dv/model/,lrx_common.cpp lrx_matched_filter.cpp lrx_burst_detect.cpp \
  lrx_timing.cpp lrx_detector.cpp lrx_frame_sync.cpp lrx_payload.cpp lrx_dma.cpp lrx_canceller.cpp lrx_frontend.cpp lrx_backend.cpp)
BACKEND_HARNESS += $(BACKEND_MODEL)

$(BACKEND_SIM): $(BACKEND_MODEL) dv/model/lrx_model.h dv/model/lrx_tables.h
