[tasks]
cover

[options]
cover: mode cover
cover: depth 18
vcd off

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_job_queue.il

[files]
$LRX_FORMAL_MODELS/lrx_job_queue.il
