# Shared build settings of the top-level C++ harness

TOP_HARNESS_SOURCES := $(addprefix $(CURDIR)/dv/top/,bench.cpp adc_source.cpp apb_driver.cpp axi_memory.cpp host.cpp)
TOP_HARNESS_FLAGS := --cc --exe --build --top-module lrx_top -F rtl/lrx_top.f -F rtl/sim_macros.f \
  -CFLAGS -I$(CURDIR)/dv/top -CFLAGS -I$(CURDIR)/sw
