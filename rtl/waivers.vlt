// =============================================================================
// waivers.vlt : Verilator waivers that cannot sit inline
// =============================================================================

`verilator_config

// The package holds the constants of every unit, and each build reads a part.
lint_off -rule UNUSEDPARAM -file "*/gdb_pkg.sv"

// The overhead helper takes a whole profile entry and reads three of its
// fields.
lint_off -rule UNUSEDSIGNAL -file "*/gdb_pkg.sv" -match "*'profile'*"

// The units leave the RAM wrappers' error outputs open until they take the
// code into use.
lint_off -rule PINMISSING -file "*/gdb_*.sv" -match "*missing pin: 'o_read_code'"
lint_off -rule PINMISSING -file "*/gdb_*.sv" -match "*missing pin: 'o_read_corrected'"
lint_off -rule PINMISSING -file "*/gdb_*.sv" -match "*missing pin: 'o_read_uncorrectable'"
