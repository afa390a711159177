# Lint tops
# Each top names its file list, and optionally its module (_TOP) and parameters (_PARAMS).

# Common primitives
LINT_TOPS += lnc_sync
lnc_sync_FLIST := rtl/common/common.f

LINT_TOPS += lnc_reset_sync
lnc_reset_sync_FLIST := rtl/common/common.f

LINT_TOPS += lnc_cdc_reset_ctrl
lnc_cdc_reset_ctrl_FLIST := rtl/common/common.f

LINT_TOPS += lnc_cdc_fifo
lnc_cdc_fifo_FLIST := rtl/common/common.f

LINT_TOPS += lnc_crc16
lnc_crc16_FLIST := rtl/common/common.f

LINT_TOPS += lnc_secded_enc
lnc_secded_enc_FLIST := rtl/common/common.f

LINT_TOPS += lnc_secded_dec
lnc_secded_dec_FLIST := rtl/common/common.f

LINT_TOPS += lnc_rr_arb
lnc_rr_arb_FLIST := rtl/common/common.f

LINT_TOPS += lnc_prio_rr_arb
lnc_prio_rr_arb_FLIST := rtl/common/common.f

LINT_TOPS += lnc_ram_1r1w
lnc_ram_1r1w_FLIST := rtl/common/common.f

# Slot pool size, so that the wrapper maps onto macros
LINT_TOPS += lnc_ram_1r1w_macro
lnc_ram_1r1w_macro_FLIST := rtl/common/common.f
lnc_ram_1r1w_macro_TOP := lnc_ram_1r1w
lnc_ram_1r1w_macro_PARAMS := WIDTH=280 DEPTH=58

# Router, through its flat synthesis wrapper
LINT_TOPS += lnc_router_syn
lnc_router_syn_FLIST := syn/lnc_router_syn.f

# Memory build
# A 2 x 2 mesh elaborates every branch of the grid, each side of a tile both
# with a neighbor and at the edge, in a fraction of the time of the 4 x 4
# default, whose sixteen tiles are distinct instances to the lint tools.
LINT_TOPS += lnc_mesh_axi
lnc_mesh_axi_FLIST := rtl/lnc_mesh_axi.f
lnc_mesh_axi_PARAMS := MESH_X=2 MESH_Y=2

# AXI NI, through its flat synthesis wrapper
LINT_TOPS += lnc_axi_ni
lnc_axi_ni_FLIST := syn/lnc_axi_ni_syn.f
lnc_axi_ni_TOP := lnc_axi_ni_syn

# Memory build tile, with the synthesis wrapper around it
LINT_TOPS += lnc_tile_axi
lnc_tile_axi_FLIST := syn/lnc_tile_axi_syn.f
lnc_tile_axi_TOP := lnc_tile_axi_syn

# Stream build
# The stream NI has interface ports toward the router, so its tile is the
# smallest top with flat ports that holds it.
LINT_TOPS += lnc_tile_axis
lnc_tile_axis_FLIST := rtl/lnc_mesh_axis.f

LINT_TOPS += lnc_mesh_axis
lnc_mesh_axis_FLIST := rtl/lnc_mesh_axis.f
lnc_mesh_axis_PARAMS := MESH_X=2 MESH_Y=2
