# Locator update loop running one term past the locator

[gold]
read_slang --top lrx_rs_bm rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_rs_decoder_pkg.sv rtl/backend/lrx_rs_bm.sv
prep -top lrx_rs_bm
memory_map

[gate]
read_slang --top lrx_rs_bm rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_rs_decoder_pkg.sv build/mutants_equiv/src/M32/lrx_rs_bm.sv
prep -top lrx_rs_bm
memory_map

[strategy sat]
use sat
depth 5
