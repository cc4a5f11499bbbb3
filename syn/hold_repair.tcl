# Flow hook of make pnr (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL): the timing repair after the clock
# tree and after global routing may insert hold buffers up to 100 % of the unit's
# instances (the flow's own limit is 20 %). The flow sources a hook inside a procedure, so the
# limit is a global variable.
#
# Reason: a unit laid out alone takes every input with a minimum input delay of 0 (syn/ard.sdc),
# so each input bit that a flop captures directly needs its own delay of about the clock tree's
# latency (about 100 ps) before that flop. A unit that registers wide input buses (ard_errlog,
# ard_scrub, ard_arb) needs more hold buffers than 20 % of its instances, and the flow stops at
# its buffer limit (RSZ-0060) with hold violations left. The constraints and the hold check are
# unchanged: this setting only lets the repair finish.
set ::ard_hold_buf_pct 100
if {[llength [info procs ard_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper ard_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    ard_flow_repair_timing_helper {*}$args -max_buffer_percent $::ard_hold_buf_pct
  }
}
