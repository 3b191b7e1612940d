[tasks]
cover

[options]
vcd off
cover: mode cover
cover: depth 36

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_payload_record.il

[files]
$LRX_FORMAL_MODELS/lrx_payload_record.il
