[tasks]
cover

[options]
vcd_sim on
cover: mode cover
cover: depth 23

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_axi.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_axi.il
