# Alignment part loop running one index past the four parts

[gold]
read_slang --top lrx_matched_filter --blackboxed-module fakeram7_2048x39 rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv rtl/macros/fakeram7_2048x39.sv rtl/backend/lrx_matched_filter.sv
prep -top lrx_matched_filter
memory_map

[gate]
read_slang --top lrx_matched_filter --blackboxed-module fakeram7_2048x39 rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv rtl/macros/fakeram7_2048x39.sv build/mutants_equiv/src/M41/lrx_matched_filter.sv
prep -top lrx_matched_filter
memory_map

[strategy sat]
use sat
depth 5
