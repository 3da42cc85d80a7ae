// Testbench access to the bank macro memories

`verilator_config

// Let the upset tests flip stored bits of the bank macros through the simulator
public_flat_rw -module "fakeram7_256x256" -var "mem"
