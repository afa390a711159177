# NI constraints
# Times are in picoseconds, the unit of the ASAP7 libraries.

set mesh_period 1876
set tile_period 2500
set port_share 0.2

# Create clocks
create_clock -name clk_mesh -period $mesh_period [get_ports clk_mesh]
create_clock -name clk_tile -period $tile_period [get_ports clk_tile]

# Split ports by domain
# The AXI ports belong to the tile clock and the router's local port, the
# configuration and the events to the mesh clock.
set clock_ports [get_ports {clk_mesh clk_tile}]
set reset_ports [get_ports {rst_mesh_n rst_tile_n}]
set tile_inputs [get_ports -filter "direction == input" {s_axi_* m_axi_*}]
set tile_outputs [get_ports -filter "direction == output" {s_axi_* m_axi_*}]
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
  set_input_delay -max [expr {$period * $share}] -clock $clock $inputs
  set_input_delay -min 0 -clock $clock $inputs
  set_output_delay -max [expr {$period * $share}] -clock $clock $outputs
  set_output_delay -min 0 -clock $clock $outputs
}
constrain_ports clk_mesh $mesh_period $mesh_inputs $mesh_outputs $port_share
constrain_ports clk_tile $tile_period $tile_inputs $tile_outputs $port_share

# Leave resets untimed
# Reset nets are not buffered before placement, so only data pins are timed
# until then.
set_false_path -from $reset_ports

# Bound the crossings by the shorter period
# The clocks are not cut as asynchronous groups. A Gray pointer is seen one
# bit change at a time only if the skew between its bits stays below one
# period of the clock that launches it, and a crossing FIFO entry is read only
# after its write pointer has passed the synchronizer. The shorter of the two
# periods bounds every path between the domains in both directions, because
# the mesh clock launches pointers toward the tile side too.
set crossing_bound [expr {min($mesh_period, $tile_period)}]
set_max_delay $crossing_bound -from [get_clocks clk_tile] -to [get_clocks clk_mesh]
set_max_delay $crossing_bound -from [get_clocks clk_mesh] -to [get_clocks clk_tile]
