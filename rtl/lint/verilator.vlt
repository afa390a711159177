`verilator_config

// Waivers, each with its reason, go below as lint_off lines limited by -file
// and -match.

// Package constants document the parameter ranges and reset values; a build
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/lnc_pkg.sv"

// The spare count is as wide as a slot number, and the router reports only
// the low bits that SLOT_STATUS.SPARES_FREE shows.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lnc_bist_if.sv" -match "*'spares_free'*"

// The retired count is as wide as a slot number, but a pool holds at most 194
// slots, so the eight bits of SLOT_STATUS.RETIRED carry every count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lnc_bist_if.sv" -match "*'retired'*"

// The stamp of a head is four of its fields, so the function takes the whole
// head and reads only those bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lnc_pkg.sv" -match "*'head'*"

// Read only by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'entry_free'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'read_index'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'write_index'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'ring_op'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'slot_state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'owner_vc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'owner_index'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'entry_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'ring_op_index'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'table_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_xbar_out.sv" -match "*'in_valid'*"

// Per-VC decode vectors span every VC number, and the local port's recovery
// VCs have no slots, so their bits are never read there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'write_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'read_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'vc_ring_request'*"

// The pool reads only the fields of the head it stores in flops.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf.sv" -match "*'in_head'*"

// The ring index port has the width of the deepest VC, and a shallower VC
// uses only its low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf_vc.sv" -match "*'ring_index'*"

// The depth of a grow candidate only picks it, before the register.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/lnc_ibuf_pool.sv" -match "*'grow_q'*"

// Outputs that a parent does not need are left open by name.
lint_off -rule PINCONNECTEMPTY

// The NI decodes only the header and command fields it needs, and each unit
// reads its own fields of the configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_initiator.sv" -match "*'rd_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_mesh.sv" -match "*'rsp_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_mesh.sv" -match "*'response_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_resp_unpack.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_resp_unpack.sv" -match "*'sideband'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_resp_unpack.sv" -match "*'next_sideband'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_req_unpack.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_tracker.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_slots.sv" -match "*'cfg'*"

// Helper functions take whole-width arguments and read some of their bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_axi_ni_eject.sv" -match "*'vc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/lnc_ni_pkg.sv" -match "*'kind'*"

// The reserved-queue parameter is read only by the FIFO's bound checker.
lint_off -rule UNUSEDPARAM -file "*rtl/ni/lnc_axi_ni_fifo.sv" -match "*'RESERVED'*"

// Stream build
// The stream NI shares the AXI NI's package for its flit helpers and drain
// figures, and leaves the AXI field widths unread.
lint_off -rule UNUSEDPARAM -file "*rtl/ni/lnc_ni_pkg.sv"
// Readiness of s_axis comes from the crossing's own write side.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni.sv" -match "*'tile_side_up'*"
// The mesh side reads only the probe and NI timing fields of the configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_mesh.sv" -match "*'cfg'*"
// Segments are whole in the mesh domain before their head goes out, so no
// source is ever aborted and the active flags are not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_mesh.sv" -match "*'src_active'*"
// Headers are decoded field by field, and the routing fields stay unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_mesh.sv" -match "*'back_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_mesh.sv" -match "*'back_chunk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_recv.sv" -match "*'hdr_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_recv.sv" -match "*'hdr_chunk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_pack.sv" -match "*'packet'*"
// Room is reserved before every push, and the checker asserts it, so the
// ready outputs of these queues are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_send_unit.sv" -match "*'unit_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_send.sv" -match "*'desc_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni_axis/lnc_axis_ni_deliver.sv" -match "*'q_in_ready'*"

// The output unit decodes VC grants from their one-hot copies. The binary VC
// grant of lnc_ovc_if stays for the checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lnc_ovc_if.sv" -match "*'va_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lnc_ovc_if.sv" -match "*'va_vc'*"
