# Ambert-QEC timing constraints

set core_period 12.5
set apb_period  40.0

# Port budgets
# The maximum delays are shares of each clock's period. An input delay is the
# share that the driver has used and an output delay the share left to the
# receiver, so the two sides of a port compose only where the output share and
# the input share add up to at least one period. A unit or a decoder gets half
# the period on each side of every port. Its slack against these budgets is a
# figure of that unit alone, and the decoder and instance runs time the paths
# between units whole. The instance, the only block with both clocks, meets the
# chip's budgets of the specification's port timing instead. The negative
# minimum output delay stands for a 0.3 ns hold time at the receiving register,
# which the instance must meet on its own side.
set unit_max_share     0.50
set instance_max_share 0.40
set input_min_delay   0.50
set output_min_delay -0.30

set driving_cell sg13g2_buf_4
set driving_pin  X
set port_load    0.010

# Split the node store's read data between the graph store and the growth engine
# The graph store drives o_acc_rdata from its SRAM macros through one
# multiplexer, and their clock-to-output alone takes over half the period at the
# slow corner. The growth engine registers i_acc_rdata behind one bank select.
# The graph store therefore keeps 70% of the period and the growth engine 30%,
# and the two shares again add up to one period.
set memory_read_output_share 0.30
set memory_read_input_share  0.70
set memory_read_outputs {o_acc_rdata}
set memory_read_inputs  {i_acc_rdata}

# Refuse budgets that do not compose
# Each pair is the output share of a driving unit and the input share of the
# unit that receives it. Synthesis and every layout step read this file, so a
# pair under one period stops them.
foreach {pair output_share input_share} [list \
    default $unit_max_share $unit_max_share \
    node_store_read $memory_read_output_share $memory_read_input_share] {
  if {$output_share + $input_share < 0.999} {
    error "port budgets of $pair add up to [format %.2f [expr {$output_share + $input_share}]] of a period, under one"
  }
}

set reset_ports {i_rst_n i_presetn}
set apb_ports {
  i_presetn i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot
  o_prdata o_pready o_pslverr o_irq
}

# Find a port's clock domain
proc port_base_name {port} {
  regsub {\[.*$} [get_full_name $port] {} name
  return $name
}

proc domain_ports {ports apb_names has_core has_apb wanted} {
  set found {}
  foreach port $ports {
    set name [port_base_name $port]
    if {$name eq "i_clk" || $name eq "i_pclk"} {
      continue
    }
    set domain core
    if {!$has_core || ($has_apb && [lsearch -exact $apb_names $name] >= 0)} {
      set domain apb
    }
    if {$domain eq $wanted} {
      lappend found $port
    }
  }
  return $found
}

# Create the clocks that the block has
set clocks {}
if {[llength [get_ports -quiet i_clk]] > 0} {
  create_clock -name core_clk -period $core_period [get_ports i_clk]
  lappend clocks core
}
if {[llength [get_ports -quiet i_pclk]] > 0} {
  create_clock -name apb_clk -period $apb_period [get_ports i_pclk]
  lappend clocks apb
}
set has_core [expr {[lsearch -exact $clocks core] >= 0}]
set has_apb  [expr {[lsearch -exact $clocks apb] >= 0}]

# Pick the budgets of a unit or of the instance
set input_max_share  $unit_max_share
set output_max_share $unit_max_share
if {$has_core && $has_apb} {
  set input_max_share  $instance_max_share
  set output_max_share $instance_max_share
}

set_clock_uncertainty -setup 0.20 [all_clocks]
set_clock_uncertainty -hold 0.05 [all_clocks]
set_clock_transition 0.15 [all_clocks]

# Bound the register crossing
# The bridge loads its address, data, strobes and direction on the i_pclk edge
# that raises its request, and the register file loads its read data and error
# on the i_clk edge that raises its acknowledge. Only the request and the
# acknowledge pass synchronizers, and each side takes the other's bus two of its
# own cycles after its synchronizer first sees the edge (25 ns in the core, two
# APB periods in the bridge). Every path between the clocks is therefore held to
# one core period of data path, without clock latency, which is half the core's
# wait and within the bridge's at any APB period over 6.25 ns. Only the paths
# into the first stage of each synchronizer are cut. A clock group or a false
# path between the clocks would override these maximum delays, so neither is
# used.
set crossing_max_delay $core_period
set crossing_min_delay 0.0
set crossing_synchronizers {
  u_regs.u_req_sync              apb_clk
  u_apb_bridge.u_ack_sync        core_clk
  u_apb_bridge.u_core_ready_sync core_clk
  u_apb_bridge.u_irq_sync        core_clk
}

# Find a register by its flat name, or by its hierarchical one before flattening
proc crossing_cells {path} {
  set cells [get_cells -quiet "${path}*"]
  if {[llength $cells] == 0} {
    set cells [get_cells -quiet "[string map {. /} $path]*"]
  }
  return $cells
}

if {[llength $clocks] == 2} {
  foreach {launch capture} {apb_clk core_clk core_clk apb_clk} {
    set_max_delay -ignore_clock_latency $crossing_max_delay \
      -from [get_clocks $launch] -to [get_clocks $capture]
    set_min_delay -ignore_clock_latency $crossing_min_delay \
      -from [get_clocks $launch] -to [get_clocks $capture]
  }
  foreach {synchronizer launch} $crossing_synchronizers {
    set first_stage [crossing_cells $synchronizer.meta_r]
    if {[llength $first_stage] == 0} {
      puts "amb_qec.sdc: no first stage of $synchronizer, its input stays bounded"
      continue
    }
    set_false_path -from [get_clocks $launch] -to $first_stage
  }
}

# Apply port delays by domain
foreach domain $clocks {
  set clock ${domain}_clk
  set period [expr {$domain eq "core" ? $core_period : $apb_period}]
  set inputs [domain_ports [all_inputs] $apb_ports $has_core $has_apb $domain]
  set outputs [domain_ports [all_outputs] $apb_ports $has_core $has_apb $domain]

  foreach port $inputs {
    set share $input_max_share
    if {[lsearch -exact $memory_read_inputs [port_base_name $port]] >= 0} {
      set share $memory_read_input_share
    }
    set_input_delay -clock $clock -max [expr {$share * $period}] $port
  }
  foreach port $outputs {
    set share $output_max_share
    if {[lsearch -exact $memory_read_outputs [port_base_name $port]] >= 0} {
      set share $memory_read_output_share
    }
    set_output_delay -clock $clock -max [expr {$share * $period}] $port
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -min $input_min_delay $inputs
    set_driving_cell -lib_cell $driving_cell -pin $driving_pin $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -min $output_min_delay $outputs
    set_load $port_load $outputs
  }
}

# Leave the paths through a unit to the blocks that hold it
# A path from an input port to an output port without a register has no share
# of its own when each side of every port takes half the period. The instance
# run times such paths whole, from register to register, and a decoder's timing
# models keep their arcs, so a unit or decoder run leaves them out.
if {!($has_core && $has_apb)} {
  foreach domain $clocks {
    set through_inputs [domain_ports [all_inputs] $apb_ports $has_core $has_apb $domain]
    set through_outputs [domain_ports [all_outputs] $apb_ports $has_core $has_apb $domain]
    if {[llength $through_inputs] > 0 && [llength $through_outputs] > 0} {
      set_false_path -from $through_inputs -to $through_outputs
    }
  }
}

# Leave the reset ports untimed until they are buffered
# Each reset port fans out to thousands of data pins through one unbuffered net
# until the resizer runs after global placement, and its estimate there would
# drag the whole clock. syn/time_resets.tcl removes this exception from clock
# tree synthesis on, so the routed design times the resets like any input.
set present_resets {}
foreach name $reset_ports {
  if {[llength [get_ports -quiet $name]] > 0} {
    lappend present_resets $name
  }
}
if {[llength $present_resets] > 0} {
  set_false_path -from [get_ports $present_resets]
}
