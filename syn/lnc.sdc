# Leticia-NoC constraints
# Times are in picoseconds, the unit of the ASAP7 libraries.

set mesh_period 1876
set tile_period 2500
set port_share 0.2

# Create clocks
# Every tile clock is asynchronous to the mesh clock. Tile domains never
# talk to each other directly, so one clock stands for all of them.
set mesh_clock_ports [get_ports -quiet {clk clk_mesh}]
set tile_clock_ports [get_ports -quiet {clk_tile*}]
if {[llength $mesh_clock_ports] > 0} {
  create_clock -name clk_mesh -period $mesh_period $mesh_clock_ports
}
if {[llength $tile_clock_ports] > 0} {
  create_clock -name clk_tile -period $tile_period $tile_clock_ports
}

# Bound the crossings by the shorter period
# The clocks are not cut as asynchronous groups. A Gray pointer is seen one
# bit change at a time only if the skew between its bits stays below one
# period of the clock that launches it, so the shorter of the two periods
# bounds every path between the domains in both directions.
if {[llength $mesh_clock_ports] > 0 && [llength $tile_clock_ports] > 0} {
  set crossing_bound [expr {min($mesh_period, $tile_period)}]
  set_max_delay $crossing_bound -from [get_clocks clk_tile] -to [get_clocks clk_mesh]
  set_max_delay $crossing_bound -from [get_clocks clk_mesh] -to [get_clocks clk_tile]
}

# Split ports by domain
# AXI, AXI-Stream and APB ports and the interrupt belong to the tile clock.
set clock_ports [concat $mesh_clock_ports $tile_clock_ports]
set reset_ports [get_ports -quiet {rst*}]
set tile_patterns {*axi* *apb* irq*}
set tile_inputs [get_ports -quiet -filter "direction == input" $tile_patterns]
set tile_outputs [get_ports -quiet -filter "direction == output" $tile_patterns]
set mesh_inputs [all_inputs -no_clocks]
foreach port [concat $reset_ports $tile_inputs $clock_ports] {
  set mesh_inputs [delete_from_list $mesh_inputs $port]
}
set mesh_outputs [all_outputs]
foreach port $tile_outputs {
  set mesh_outputs [delete_from_list $mesh_outputs $port]
}

# Set port delays
proc constrain_ports {clock period inputs outputs share} {
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$period * $share}] -clock $clock $inputs
    set_input_delay -min 0 -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$period * $share}] -clock $clock $outputs
    set_output_delay -min 0 -clock $clock $outputs
  }
}
if {[llength $mesh_clock_ports] > 0} {
  constrain_ports clk_mesh $mesh_period $mesh_inputs $mesh_outputs $port_share
}
if {[llength $tile_clock_ports] > 0} {
  constrain_ports clk_tile $tile_period $tile_inputs $tile_outputs $port_share
}

# Leave resets untimed
# Reset nets are not buffered before placement, so only data pins are timed
# until then. Fuse inputs are static and sampled in reset.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
set fuse_ports [get_ports -quiet {fuse_*}]
if {[llength $fuse_ports] > 0} {
  set_false_path -from $fuse_ports
}
