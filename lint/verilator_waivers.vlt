`verilator_config
// Lint waivers of the Verilator checks. Every waiver names the file (and where possible the signal) and its
// reason. Nothing is waived globally.

// Shared package constants: a configuration uses only the constants that apply to it (the other
// configuration's parameter set, maintenance port numbers used by requesters not yet built).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ard_pkg.sv"
// The injection kinds of units not yet built (port parity) are defined with the register map.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ard_csr_pkg.sv" -match "*INJ_*"

// Top-level inputs and unit outputs consumed by units that are not yet built (refresh and power
// manager, scrub and error log, DFI sequencer, safety supervisor with the fault collector that
// takes the monitor's cim_fault_* pulses); each is listed in README.md under "Not yet built".
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_test_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_init_complete'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_ctrlupd_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_phyupd_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_phyupd_type'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_lp_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_quiesce_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'port_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'rq_mnt_scrub_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'mnt_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'cim_fault_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'err_*'*"

// Register addresses of the unit register packages that their units (not yet built) will
// decode; each waiver goes when its unit lands.
lint_off -rule UNUSEDPARAM -file "*rtl/scrub/ard_scrub_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/safety/ard_safety_regs_pkg.sv"
