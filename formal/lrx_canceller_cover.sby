[tasks]
cover

[options]
cover: mode cover
cover: depth 50
vcd off

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_canceller.il

[files]
$LRX_FORMAL_MODELS/lrx_canceller.il
