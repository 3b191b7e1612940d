[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_rings.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_rings.il
