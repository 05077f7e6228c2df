`verilator_config
// The macro declarations are port lists only.
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macros.v"
lint_off -rule UNDRIVEN -file "*syn/asap7_macros.v"
lint_off -rule DECLFILENAME -file "*syn/asap7_macros.v"
// The multiply-divide unit and the FPU are placeholders in this release; their operands are unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bv_muldiv.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bv_fpu.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bv_fpu_*.v"
