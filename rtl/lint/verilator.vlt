`verilator_config

// the package serves both variants and the testbench, so neither top reads every constant of it
lint_off -rule UNUSEDPARAM -file "*rtl/msa_pkg.sv"

// behavioural models of the SRAM macros stand in for hard macros and are not taped out
lint_off -file "*dv/macros/*"

// msa_channel takes whole row and column indices so that callers need not slice them, and reads only
// bit 0 of each
lint_off -rule UNUSEDSIGNAL -file "*rtl/msa_pkg.sv" -match "Bits of function variable are not used: 'row'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msa_pkg.sv" -match "Bits of function variable are not used: 'col'*"

// A reset named in an assertion's disable iff is taken by the linter for a synchronous use,
// although no flop samples it there. The waiver covers only the outputs of the reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/msa_reset_sync.sv" -match "*.settled'"
