# Arbor-DDRC timing constraints (times in ps, the ASAP7 library unit).
# One file for the top level (ard_ddrc_<configuration>) and for every unit synthesized alone:
# clocks and port domains are created only for the ports that exist.
#   clk       controller and DFI clock, 400 MHz   port i_clk
#   aclk_<p>  AXI port p clock, 500 MHz           port i_aclk[p] (a unit: i_aclk)
#   pclk      APB clock, 100 MHz                  port i_pclk
# Input and output delays: at most 20% of the period of the port's clock and at least 0 (an
# input may change right after its clock edge; an output is held by no more than the receiving
# flop's own hold time, which the receiving side's constraints carry), on every port but the
# clocks and the raw resets.

set clk_period  2500
set aclk_period 2000
set pclk_period 10000
set io_pct      0.2
set io_min_delay 0

# ---------------------------------------------------------------------------------------------
# Clocks
# ---------------------------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports i_clk]

set aclk_names {}
set aclk_ports [get_ports -quiet i_aclk]
set aclk_count [llength $aclk_ports]
foreach port $aclk_ports {
  set name [get_full_name $port]
  set idx 0
  regexp {\[([0-9]+)\]$} $name -> idx
  create_clock -name aclk_$idx -period $aclk_period $port
  lappend aclk_names aclk_$idx
}

set pclk_ports [get_ports -quiet i_pclk]
if {[llength $pclk_ports] > 0} {
  create_clock -name pclk -period $pclk_period $pclk_ports
}

# The clocks are mutually asynchronous: no edge relation between two domains means anything.
# Every crossing goes through the common cells: two-flop synchronizers for levels and toggles,
# gray-pointer asynchronous FIFOs for the AXI channels, the request/acknowledge bundle crossing
# for APB accesses; none of them needs a fixed phase between the clocks. -allow_paths keeps the
# crossing paths timed, because OpenSTA lets a clock group take precedence over a maximum delay
# on the same path (the crossing would then be unconstrained); the bounds follow below.
set clock_names [concat clk $aclk_names]
if {[llength $pclk_ports] > 0} {
  lappend clock_names pclk
}
if {[llength $clock_names] > 1} {
  set clock_groups {}
  foreach name $clock_names {
    lappend clock_groups -group $name
  }
  set_clock_groups -asynchronous -allow_paths -name async_domains {*}$clock_groups
}

proc ard_clock_period {clock_name} {
  global clk_period aclk_period pclk_period
  if {$clock_name eq "clk"} {
    return $clk_period
  } elseif {$clock_name eq "pclk"} {
    return $pclk_period
  }
  return $aclk_period
}

# Crossing bounds, a maximum delay instead of a false path, clock latency ignored (the paths
# are data paths between unrelated edges):
# - every path from one domain to another: one period of the destination clock. FIFO storage
#   is read through a multiplexer in the destination domain only after the write pointer has
#   passed two synchronizer flops, and bundle data is taken two destination edges after the
#   request toggle; data that settles within one destination period is stable when taken.
# - gray pointer to the first synchronizer flop: the smallest period of the design's clocks
#   (every asynchronous FIFO sits between a port clock and clk). The skew between pointer bits
#   stays below one period of either clock, so the synchronized pointer is always a value the
#   pointer held (at most one bit in transition).
# - no hold check between domains: a capture edge has no defined relation to the launch edge;
#   the synchronizers absorb metastability.
set min_period $clk_period
foreach name $clock_names {
  set min_period [expr {min($min_period, [ard_clock_period $name])}]
}
foreach src $clock_names {
  foreach dst $clock_names {
    if {$src ne $dst} {
      set_max_delay [ard_clock_period $dst] -ignore_clock_latency \
        -from [get_clocks $src] -to [get_clocks $dst]
      set_false_path -hold -from [get_clocks $src] -to [get_clocks $dst]
    }
  }
}
set gray_ptr_cells [get_cells -quiet {*wptr_gray_r* *rptr_gray_r*}]
set gray_sync_cells [get_cells -quiet {*u_sync_wptr*stage_r* *u_sync_rptr*stage_r*}]
if {[llength $gray_ptr_cells] > 0 && [llength $gray_sync_cells] > 0} {
  set_max_delay $min_period -ignore_clock_latency -from $gray_ptr_cells -to $gray_sync_cells
}

# ---------------------------------------------------------------------------------------------
# Port domains
# ---------------------------------------------------------------------------------------------
# AXI channel signals belong to their port's clock; APB signals to pclk; everything else to
# clk. A top-level AXI bus packs the ports side by side: bit b of a bus of W bits belongs to
# port b / (W / NUM_PORTS).
set axi_re {^[io]_((aw|ar)(id|addr|len|size|burst|lock|cache|prot|qos|addr_par|valid|ready)}
append axi_re {|w(data|strb|data_par|last|valid|ready)|b(id|resp|valid|ready)}
append axi_re {|r(id|data|data_par|resp|last|valid|ready)|arst_n)$}
set apb_re {^[io]_p(addr|sel|enable|write|wdata|strb|prot|rdata|ready|slverr|rst_n)$}
set clock_port_re {^i_(clk|aclk|pclk)$}
# Raw reset inputs of the top level: asynchronous, taken only by the reset synchronizers.
set raw_reset_re {^i_(aresetn|presetn)$}
set is_top [expr {[llength [get_ports -quiet i_aresetn]] > 0}]

proc ard_port_clock {port} {
  global axi_re apb_re aclk_count
  set name [get_full_name $port]
  set base $name
  set bit 0
  regexp {^(.*)\[([0-9]+)\]$} $name -> base bit
  if {[regexp $axi_re $base]} {
    if {$aclk_count <= 1} {
      return aclk_0
    }
    # get_ports of a bus name returns all its bits
    set width [llength [get_ports $base]]
    return aclk_[expr {$bit / (($width + $aclk_count - 1) / $aclk_count)}]
  }
  if {[regexp $apb_re $base]} {
    return pclk
  }
  return clk
}

foreach port [all_inputs] {
  set name [get_full_name $port]
  set base $name
  regexp {^(.*)\[([0-9]+)\]$} $name -> base
  if {[regexp $clock_port_re $base]} {
    continue
  }
  if {[regexp $raw_reset_re $base] || ($is_top && $base eq "i_rst_n")} {
    continue
  }
  set clock_name [ard_port_clock $port]
  set_input_delay -max [expr {$io_pct * [ard_clock_period $clock_name]}] -clock $clock_name $port
  set_input_delay -min $io_min_delay -clock $clock_name $port
}

foreach port [all_outputs] {
  set clock_name [ard_port_clock $port]
  set_output_delay -max [expr {$io_pct * [ard_clock_period $clock_name]}] -clock $clock_name \
    $port
  set_output_delay -min $io_min_delay -clock $clock_name $port
}

# The raw reset inputs of the top level (i_aresetn[p], i_rst_n, i_presetn) are asynchronous to
# every clock. Each enters its domain's reset synchronizer (ard_rst_sync), which passes the
# assertion on at once (raw reset ANDed with the synchronizer chain) and the release only through
# the chain; the release is therefore timed as an ordinary path from the last chain flop, and
# the assertion reaches the domain's synchronous resets asynchronously, which is harmless because
# the reset stays asserted for more cycles than the chain is long. No input delay is set on them
# and their paths are not timed.
if {$is_top} {
  set_false_path -from [get_ports -quiet {i_aresetn i_presetn i_rst_n}]
}
