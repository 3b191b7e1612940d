[tasks]
cover

[options]
cover: mode cover
cover: depth 27

[engines]
smtbmc yices

[script]
read_rtlil lrx_rs_selection.il

[files]
$LRX_FORMAL_MODELS/lrx_rs_selection.il
