// =============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// =============================================================================

`verilator_config

// Pointer helpers take a plain count, of which only the low bits can be nonzero
lint_off -rule UNUSEDSIGNAL -file "*/hw_lsu_pkg.sv" -match "*function variable*'n'*"

// The store-set index folds only the low PC bits
lint_off -rule UNUSEDSIGNAL -file "*/hw_lsu_pkg.sv" -match "*function variable*'pc'*"

// A narrow meaning of the LQ entry link reads only its own low bits
lint_off -rule UNUSEDSIGNAL -file "*/hw_lsu_pkg.sv" -match "*function variable*'link'*"

// Assertions use the reset as their disable condition, which is synchronous use
lint_off -rule SYNCASYNCNET -file "*/hw_lsu.sv" -match "*rst_ni*"
