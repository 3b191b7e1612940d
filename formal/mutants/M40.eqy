# Output generate loop running one antenna past the two lanes. The copy reads
# and writes out of range, which the gate read allows as a warning.

[gold]
read_slang --top lrx_cic rtl/pkg/lrx_pkg.sv rtl/frontend/lrx_cic.sv
prep -top lrx_cic
memory_map

[gate]
read_slang -Wno-error=index-oob --top lrx_cic rtl/pkg/lrx_pkg.sv build/mutants_equiv/src/M40/lrx_cic.sv
prep -top lrx_cic
memory_map

[strategy sat]
use sat
depth 5
