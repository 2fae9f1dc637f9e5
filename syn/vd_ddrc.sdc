# =============================================================================
# vd_ddrc.sdc : clocks and port delays of the controller and its units
# =============================================================================

# Clocks, in ps
set core_period 2500
set apb_period  10000

create_clock -name clk -period $core_period [get_ports clk_i]

# The register file is the only unit with the APB clock. The same file
# constrains every unit laid out on its own, so that clock is optional.
set apb_clock [llength [get_ports -quiet pclk_i]]
if {$apb_clock} {
  create_clock -name pclk -period $apb_period [get_ports pclk_i]

  # The register handshake crosses through synchronizers only
  set_clock_groups -asynchronous -group {clk} -group {pclk}
}

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set clock_names {clk_i pclk_i}
set reset_names {rst_ni presetn_i}
set apb_names   {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
                 pready_o prdata_o pslverr_o}

set core_in  {}
set core_out {}
set apb_in   {}
set apb_out  {}
set reset_in {}

foreach port [all_inputs] {
  set base [regsub {\[.*$} [get_name $port] {}]
  if {$base in $clock_names} {
    continue
  } elseif {$base in $reset_names} {
    lappend reset_in $port
  } elseif {$apb_clock && $base in $apb_names} {
    lappend apb_in $port
  } else {
    lappend core_in $port
  }
}

foreach port [all_outputs] {
  set base [regsub {\[.*$} [get_name $port] {}]
  if {$apb_clock && $base in $apb_names} {
    lappend apb_out $port
  } else {
    lappend core_out $port
  }
}

# -----------------------------------------------------------------------------
# Port budgets: 20 % of the period outside the block, 2 % hold margin
# -----------------------------------------------------------------------------
foreach {ports clock period kind} [list \
  $core_in  clk  $core_period input \
  $core_out clk  $core_period output \
  $apb_in   pclk $apb_period  input \
  $apb_out  pclk $apb_period  output] {
  if {[llength $ports] == 0} {
    continue
  }
  set_${kind}_delay -max [expr {0.20 * $period}] -clock $clock $ports
  set_${kind}_delay -min [expr {0.02 * $period}] -clock $clock $ports
}

# Resets assert asynchronously and release through the reset synchronizers,
# so their ports carry a delay for completeness and no timed path.
if {[llength $reset_in]} {
  set_input_delay 0 -clock clk $reset_in
  set_false_path -from $reset_in
}
