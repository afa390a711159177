# Router constraints
# Times are in picoseconds, the unit of the ASAP7 libraries.

source [file join [file dirname [info script]] lnc.sdc]

# Split the link cycle
# A link word leaves the sender's output register, passes its CRC and crosses
# the wire to the receiver's input register in one mesh cycle. The sender gets
# 70% of the period up to its link_tx port, the wire 20% and the receiver 10%
# from its link_rx port to the input register, setup included.
set link_sender_share 0.7
set link_wire_share 0.2
set link_receiver_share 0.1

set link_rx_ports [get_ports {link_rx_valid* link_rx_word*}]
set link_tx_ports [get_ports {link_tx_valid* link_tx_word*}]

set_input_delay -max [expr {$mesh_period * ($link_sender_share + $link_wire_share)}] \
  -clock clk_mesh $link_rx_ports
set_input_delay -min 0 -clock clk_mesh $link_rx_ports
set_output_delay -max [expr {$mesh_period * ($link_wire_share + $link_receiver_share)}] \
  -clock clk_mesh $link_tx_ports
set_output_delay -min 0 -clock clk_mesh $link_tx_ports
