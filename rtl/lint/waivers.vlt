`verilator_config
// ============================================================================
// waivers.vlt  Lint waivers, each with its reason
// ============================================================================

// The PDK macro models share one file, as a vendor model library does.
lint_off -rule DECLFILENAME -file "*asap7_macro_models.sv"

// The package holds the constants of every unit, and each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*aud_pkg.sv"

// Record fields named queue are struct members, which the linter's C++ model renames.
lint_off -rule SYMRSVDWORD -file "*aud_pkg.sv"

// The package holds the constants of every unit, and a unit build reads only
// its own share of them.
lint_off -rule UNUSEDPARAM -file "*rtl/aud_pkg.sv"

// Record fields such as queue clash only with C++ words in the simulator's
// generated code, which renames them.
lint_off -rule SYMRSVDWORD

// The receive package holds the sizes and records of every receive unit, and
// each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/aud_rx_pkg.sv"
