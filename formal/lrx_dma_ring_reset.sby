[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 18

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_ring_reset.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_ring_reset.il
