[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 44

[engines]
smtbmc bitwuzla

[script]
read_rtlil lrx_canceller.il
chformal -assert -remove c:u_check.settings_latched_a c:u_check.bypass_a c:u_check.delay_owner_a c:u_check.ring_owner_a c:u_check.first_output_zero_a c:u_check.passed_block_exact_a c:u_check.tap_write_owner_a

[files]
$LRX_FORMAL_MODELS/lrx_canceller.il
