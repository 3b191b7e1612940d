[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_dma_axi.il

[files]
$LRX_FORMAL_MODELS/lrx_dma_axi.il
