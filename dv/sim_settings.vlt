`verilator_config
// Settings of the simulation builds that leave the design's behaviour unchanged

// The canceller's delay-line assertion reads one entry of its 32 KB input
// shadow. Kept as a signal of its own, that entry is what the simulator
// samples for the assertion, instead of a copy of the whole shadow at every
// evaluation, which cost the back-end model about a sixth of its time.
public_flat_rd -module "lrx_canceller" -var "delayed_expected"
