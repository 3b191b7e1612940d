[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 28

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_reuse.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_reuse.il
