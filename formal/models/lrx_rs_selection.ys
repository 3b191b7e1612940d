# lrx_rs_decoder with the lane results and Berlekamp-Massey updates cut free
read_slang -DFORMAL ../rtl/pkg/lrx_pkg.sv ../rtl/backend/lrx_rs_decoder_pkg.sv ../rtl/backend/lrx_rs_bm_step.sv ../rtl/backend/lrx_rs_errata_bm.sv ../rtl/backend/lrx_rs_bm.sv ../rtl/backend/lrx_rs_chien.sv ../rtl/backend/lrx_rs_decoder.sv lrx_rs_selection_formal.sv --top lrx_rs_selection_formal
prep -top lrx_rs_selection_formal
cutpoint w:u_dec.u_chien.eval_hit_r w:u_dec.u_chien.eval_odd_r w:u_dec.u_chien.eval_value_r w:u_dec.u_chien.eval_errata_hit_r w:u_dec.u_chien.eval_errata_odd_r w:u_dec.u_chien.eval_errata_value_r
cutpoint w:u_dec.u_bm.step_delta w:u_dec.u_bm.step_locator w:u_dec.u_bm.u_errata.step_delta w:u_dec.u_bm.u_errata.step_locator w:u_dec.u_bm.u_errata.gamma_product
memory_map
opt -fast
flatten
opt -full
splitcells
splitnets -driver
opt_clean
