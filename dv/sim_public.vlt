// ============================================================================
// sim_public.vlt  Signals the testbenches read on Verilator
// ============================================================================

`verilator_config

// The top level is public to the testbench for reads and writes. Below it,
// every signal is readable only, because a signal writable from outside makes
// the model evaluate the whole design at each input change.
public_flat_rd -module "*" -var "*"
