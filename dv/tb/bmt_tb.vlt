`verilator_config

// Let the testbench set the power-up state of the reset synchronizers
public_flat_rw -module "bmt_rst_sync" -var "sync_q"
