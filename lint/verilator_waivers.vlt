`verilator_config
// Lint waivers of the Verilator checks. Every waiver names the file (and where possible the signal) and its
// reason. Nothing is waived globally.

// Shared package constants: a configuration uses only the constants that apply to it (the other
// configuration's parameter set, maintenance port numbers used by requesters not yet built).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ard_pkg.sv"
// The injection kinds of units not yet built (port parity) are defined with the register map.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ard_csr_pkg.sv" -match "*INJ_*"

// Top-level inputs and unit outputs consumed by units that are not yet built (command integrity
// monitor with ALERT_n recovery, scrub and error log, DFI sequencer,
// safety supervisor); each is listed in README.md under "Not yet built".
// Top-level inputs and unit outputs consumed by units that are not yet built (refresh and power
// manager, scrub and error log, DFI sequencer, safety supervisor with the fault collector that
// takes the monitor's cim_fault_* pulses); each is listed in README.md under "Not yet built".
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_test_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_init_complete'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_ctrlupd_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_phyupd_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_phyupd_type'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'port_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'rq_mnt_scrub_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'mnt_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'cim_fault_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'err_*'*"
// Decoder report and corrected line: consumed by the error log and the scrub unit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'dec_report'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'dec_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'i_dfi_alert_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'reg_wr_*'*"
// The read return path's error address and syndrome go to the error log (not yet built).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'err_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'err_syndrome'*"
// Handshake timeouts of the refresh and power manager, for the fault collector (safety
// supervisor, not yet built).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'refresh_fault_tmo_*'*"

// Register addresses of the unit register packages that their units (not yet built) will
// decode; each waiver goes when its unit lands.
lint_off -rule UNUSEDPARAM -file "*rtl/scrub/ard_scrub_regs_pkg.sv"
// The device marks go to the decoder's mark input, and the mark pulse to the fault collector.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'dev_mark'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'errlog_fault_dev_mark'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ard_ddrc.sv" -match "*'scrub_fault_ue'*"
lint_off -rule UNUSEDPARAM -file "*rtl/cim/ard_cim_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/safety/ard_safety_regs_pkg.sv"
