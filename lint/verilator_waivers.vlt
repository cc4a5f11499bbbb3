`verilator_config
// Lint waivers of the Verilator checks. Every waiver names the file (and where possible the signal) and its
// reason. Nothing is waived globally.

// Shared package constants: a configuration uses only the constants that apply to it (the other
// configuration's parameter set).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ard_pkg.sv"

// Top-level input without a consumer: the clock-gate test enable is for the technology's clock
// gates (rtl/common/ard_clk_gate.sv), which no unit instantiates yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_test_en'*"
// The read return path's per-line error summary (o_err_*) is superseded by the decoder report
// (dec_report), which every consumer takes; the summary ports are still on ard_rdret.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'err_*'*"
