# Lane term loop running one term past the four locator terms. The extra
# write lands outside the packed term array and is dropped.

[gold]
read_slang --top lrx_rs_chien rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_rs_decoder_pkg.sv rtl/backend/lrx_rs_chien.sv
prep -top lrx_rs_chien
memory_map

[gate]
read_slang --top lrx_rs_chien rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_rs_decoder_pkg.sv build/mutants_equiv/src/M48/lrx_rs_chien.sv
prep -top lrx_rs_chien
memory_map

# The Forney products form one partition that the SAT strategy takes minutes
# on, so it goes to an SMT solver, which proves it by one-step induction in
# seconds. A partition that this strategy cannot prove fails the job.
[strategy forney]
use sby
depth 1
engine smtbmc bitwuzla
pin lrx_rs_chien.error_value_nxt
noapply *

[strategy sat]
use sat
depth 5
