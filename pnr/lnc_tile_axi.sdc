# Memory build tile layout constraints

# Set periods in picoseconds
set mesh_period 1876
set tile_period 2500
set port_share 0.2

# Create clocks
create_clock -name clk_mesh -period $mesh_period [get_ports clk_mesh]
create_clock -name clk_tile -period $tile_period [get_ports clk_tile]

# Split ports by domain
set clock_ports [get_ports {clk_mesh clk_tile}]
set static_ports [get_ports {tile* fuse_*}]
set tile_inputs [get_ports -filter "direction == input" {s_axi_* m_axi_* s_apb_* rst_tile_n}]
set tile_outputs [get_ports -filter "direction == output" {s_axi_* m_axi_* s_apb_* irq}]
set link_rx_ports [get_ports {link_rx_valid* link_rx_word*}]
set link_tx_ports [get_ports {link_tx_valid* link_tx_word*}]
set mesh_inputs [all_inputs -no_clocks]
foreach port [concat $static_ports $tile_inputs $link_rx_ports $clock_ports] {
  set mesh_inputs [delete_from_list $mesh_inputs $port]
}
set mesh_outputs [all_outputs]
foreach port [concat $tile_outputs $link_tx_ports] {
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
constrain_ports clk_mesh $mesh_period [concat $mesh_inputs $static_ports] $mesh_outputs $port_share
constrain_ports clk_tile $tile_period $tile_inputs $tile_outputs $port_share

# Split the link cycle
# The sender gets 70% of the period up to link_tx, the wire 20% and the
# receiver 10% from link_rx to its input register, as in synthesis.
set link_sender_share 0.7
set link_wire_share 0.2
set link_receiver_share 0.1

# Count the link delays from the clock at a link register
# A link joins two tiles whose mesh clock trees are built alike, so the
# neighbor launches a word, and takes one, when the clock reaches its link
# registers. Each port's delays count from the clock's arrival at this
# tile's own input register of that port, which stands for the neighbor's
# register, so the clock tree's insertion delay is not taken as skew.
set link_ports_per_side 4
set link_word_bits [expr {[llength [get_ports {link_rx_word*}]] / $link_ports_per_side}]
for {set side 0} {$side < $link_ports_per_side} {incr side} {
  set reference [get_pins -quiet "u_tile.u_core.u_router.g_link\\\[$side\\\].u_link.u_rx.word\\\[0\\\]\$_DFF_P_/CLK"]
  if {[llength $reference] != 1} {
    error "no single clock pin of the input register of link $side"
  }
  set rx_names [list "link_rx_valid\[$side\]"]
  set tx_names [list "link_tx_valid\[$side\]"]
  for {set bit [expr {$side * $link_word_bits}]} {$bit < ($side + 1) * $link_word_bits} {incr bit} {
    lappend rx_names "link_rx_word\[$bit\]"
    lappend tx_names "link_tx_word\[$bit\]"
  }
  set rx_ports [get_ports $rx_names]
  set tx_ports [get_ports $tx_names]
  set_input_delay -max [expr {$mesh_period * ($link_sender_share + $link_wire_share)}] \
    -clock clk_mesh -reference_pin $reference $rx_ports
  set_input_delay -min 0 -clock clk_mesh -reference_pin $reference $rx_ports
  set_output_delay -max [expr {$mesh_period * ($link_wire_share + $link_receiver_share)}] \
    -clock clk_mesh -reference_pin $reference $tx_ports
  set_output_delay -min 0 -clock clk_mesh -reference_pin $reference $tx_ports
}

# Leave straps untimed
# The coordinate and the fuses are fixed while the tile runs. Their delays
# stay set so that every port has a minimum and a maximum.
set_false_path -from $static_ports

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
