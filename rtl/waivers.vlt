// =============================================================================
// waivers.vlt : Verilator waivers that cannot sit inline
// =============================================================================

`verilator_config

// The package holds the constants of every unit, and each build reads a part.
lint_off -rule UNUSEDPARAM -file "*/gdb_pkg.sv"

// The overhead helper takes a whole profile entry and reads three of its
// fields.
lint_off -rule UNUSEDSIGNAL -file "*/gdb_pkg.sv" -match "*'profile'*"
