[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_rs_selection.il

[files]
$LRX_FORMAL_MODELS/lrx_rs_selection.il
