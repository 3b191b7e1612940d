[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 14

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_pair.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_pair.il
