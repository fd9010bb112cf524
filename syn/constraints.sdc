# ==============================================================================
# constraints.sdc : clocks and port timing
# ==============================================================================

# ------------------------------------------------------------------------------
# Clocks
# ------------------------------------------------------------------------------
# Times are in picoseconds and loads in femtofarads. The flow reads the abc
# target from the first clk_period line, which must therefore stay the first
# period in the file.
set clk_period         2500
set pclk_period        2500

create_clock -name clk_i -period $clk_period [get_ports clk_i]

if {[llength [get_ports -quiet pclk_i]] > 0} {
  create_clock -name pclk_i -period $pclk_period [get_ports pclk_i]
}

# ------------------------------------------------------------------------------
# Clock crossings
# ------------------------------------------------------------------------------
# The crossings are the bridge request payload and the request and
# core-in-reset levels into the word clock, and the response, the acknowledge
# and the interrupt into pclk_i. The four-phase handshake reads the payload
# and the response two or more receiving edges after they settle, and each
# level enters a two-flop synchronizer. Every crossing path is therefore
# bounded to one period of its receiving clock, without clock latency, and
# hold is not checked across the domains because the clocks have no phase
# relation.
if {[llength [get_clocks -quiet pclk_i]] > 0} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks pclk_i] \
      $pclk_period
  set_max_delay -ignore_clock_latency -from [get_clocks pclk_i] -to [get_clocks clk_i] \
      $clk_period
  set_false_path -hold -from [get_clocks clk_i] -to [get_clocks pclk_i]
  set_false_path -hold -from [get_clocks pclk_i] -to [get_clocks clk_i]
}

# ------------------------------------------------------------------------------
# Port budgets
# ------------------------------------------------------------------------------
# Shares of the period of the clock that owns the port
set input_max_share    0.40
set input_min_share    0.05
set output_max_share   0.40
set output_min_share   0.00

set driving_cell       BUFx2_ASAP7_75t_R
set output_load        3.9

# APB ports, the APB reset and the interrupt belong to pclk_i
# A unit laid out alone has no pclk_i, and its ports all belong to clk_i
proc port_clock {port} {
  set name [get_full_name $port]
  if {[llength [get_clocks -quiet pclk_i]] == 0} {
    return clk_i
  }
  if {[string match apb_* $name] || $name eq "preset_ni" || $name eq "irq_o"} {
    return pclk_i
  }
  return clk_i
}

proc clock_period {clock} {
  return [get_property [get_clocks $clock] period]
}

foreach port [all_inputs -no_clocks] {
  set clock  [port_clock $port]
  set period [clock_period $clock]
  set_input_delay -clock $clock -max [expr {$period * $input_max_share}] $port
  set_input_delay -clock $clock -min [expr {$period * $input_min_share}] $port
}

foreach port [all_outputs] {
  set clock  [port_clock $port]
  set period [clock_period $clock]
  set_output_delay -clock $clock -max [expr {$period * $output_max_share}] $port
  set_output_delay -clock $clock -min [expr {$period * $output_min_share}] $port
}

set_driving_cell -lib_cell $driving_cell -pin Y [all_inputs -no_clocks]
set_load $output_load [all_outputs]

# ------------------------------------------------------------------------------
# Resets
# ------------------------------------------------------------------------------
# Recovery and removal are left untimed in synthesis alone, because the reset
# nets have no buffer tree yet. Layout times them on the built reset tree.
if {![info exists ::env(NRC_LAYOUT)]} {
  set_false_path -to [all_registers -async_pins]
}
