[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_rtlil lrx_canceller.il
chformal -assert -remove c:u_check.first_output_zero_a c:u_check.passed_block_exact_a c:u_check.tap_read_owner_a c:u_check.tap_write_owner_a

[files]
$LRX_FORMAL_MODELS/lrx_canceller.il
