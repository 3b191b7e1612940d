# Logical instead of arithmetic shift ahead of a cast that keeps only low bits

[gold]
read_slang --top lrx_farrow rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_farrow.sv
prep -top lrx_farrow
memory_map

[gate]
read_slang --top lrx_farrow rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv build/mutants_equiv/src/M26/lrx_farrow.sv
prep -top lrx_farrow
memory_map

[strategy sat]
use sat
depth 5
