`verilator_config

// Shared include files: every module sees every encoding and uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"

// Shared include files: the helper functions are used by some modules only
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/*.vh"

// Shared include files: each module declares its own copy of the helper functions, and Verilator
// reports the copy of a module instantiated inside a generate loop as hiding its parent's copy
lint_off -rule VARHIDDEN -file "*" -match "*hides declaration in upper scope: 'lt_*_bits'"
lint_off -rule VARHIDDEN -file "*" -match "*hides declaration in upper scope: 'lt_bank_*'"
