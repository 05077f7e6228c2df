`verilator_config
// The macro declarations are port lists only.
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macros.v"
lint_off -rule UNDRIVEN -file "*syn/asap7_macros.v"
lint_off -rule DECLFILENAME -file "*syn/asap7_macros.v"
