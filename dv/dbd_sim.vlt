`verilator_config
// Settings of the simulation builds, each under its reason.

// LDPC
// The rotator stages are one array, which Verilator orders as a single signal and reports as a
// combinational loop (UNOPTFLAT). Split into one signal per stage, the chain orders cleanly.
split_var -module "dbd_ldpc_rotate" -var "stage"
