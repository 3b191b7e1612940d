[tasks]
cover

[options]
vcd_sim on
cover: mode cover
cover: depth 18

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_job_queue.il

[files]
$LRX_FORMAL_MODELS/lrx_job_queue.il
