[tasks]
cover

[options]
cover: mode cover
cover: depth 10
vcd off

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_pair.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_pair.il
