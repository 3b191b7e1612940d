# lrx_canceller with the RAMs replaced by one watched word each
read_slang -DFORMAL ../rtl/pkg/lrx_pkg.sv ../rtl/pkg/lrx_tables_pkg.sv lrx_canceller_ram_watch.sv ../rtl/backend/lrx_canceller_pkg.sv ../rtl/backend/lrx_canceller_ring.sv ../rtl/backend/lrx_canceller_rise.sv ../rtl/backend/lrx_canceller_phase.sv ../rtl/backend/lrx_canceller_taps.sv ../rtl/backend/lrx_canceller_lms.sv ../rtl/backend/lrx_canceller.sv lrx_canceller_check.sv lrx_canceller_formal.sv --top lrx_canceller_formal
cutpoint a:anyseq
cutpoint w:u_can.gen_antenna*.u_lms.lm_re_r w:u_can.gen_antenna*.u_lms.lm_im_r
prep -top lrx_canceller_formal
memory_map
opt -fast
flatten
opt -full
splitcells
splitnets -driver
opt_clean
