# Minimum of the two redundant sign counts, strict or non-strict compare. The
# CORDIC is a black box in both reads, so its outputs are shared and its inputs
# are compared.

[gold]
read_slang --top lrx_timing_estimator --blackboxed-module lrx_cordic rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_cordic.sv rtl/backend/lrx_timing_estimator.sv
prep -top lrx_timing_estimator
memory_map

[gate]
read_slang --top lrx_timing_estimator --blackboxed-module lrx_cordic rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_cordic.sv build/mutants_equiv/src/M15/lrx_timing_estimator.sv
prep -top lrx_timing_estimator
memory_map

[strategy sat]
use sat
depth 5
