[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_job_queue.il

[files]
$LRX_FORMAL_MODELS/lrx_job_queue.il
