[tasks]
cover

[options]
cover: mode cover
cover: depth 20
vcd off

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_reuse.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_reuse.il
