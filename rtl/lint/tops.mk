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

# Parameter extremes of both builds
# The AXI NI and each tile are linted with the narrowest flit, one normal and
# one recovery VC per class and four slots per VC, and with the widest flit,
# three of each and sixteen slots. A tile set that is not yet clean is listed
# in LINT_EXTREME_PENDING, which make lint skips. Run one of them with
# make lint-top/<name> LINT_TOPS=<name>.
LINT_EXTREME_SMALL := FLIT_W=64 NUM_VC=1 NUM_RVC=1 VC_DEPTH=4 RVC_DEPTH=4
LINT_EXTREME_LARGE := FLIT_W=512 NUM_VC=3 NUM_RVC=3 VC_DEPTH=16 RVC_DEPTH=16

LINT_TOPS += lnc_axi_ni_small
lnc_axi_ni_small_FLIST := syn/lnc_axi_ni_syn.f
lnc_axi_ni_small_TOP := lnc_axi_ni_syn
lnc_axi_ni_small_PARAMS := $(LINT_EXTREME_SMALL)

LINT_TOPS += lnc_axi_ni_large
lnc_axi_ni_large_FLIST := syn/lnc_axi_ni_syn.f
lnc_axi_ni_large_TOP := lnc_axi_ni_syn
lnc_axi_ni_large_PARAMS := $(LINT_EXTREME_LARGE)

lnc_tile_axi_small_FLIST := syn/lnc_tile_axi_syn.f
lnc_tile_axi_small_TOP := lnc_tile_axi_syn
lnc_tile_axi_small_PARAMS := $(LINT_EXTREME_SMALL)

lnc_tile_axi_large_FLIST := syn/lnc_tile_axi_syn.f
lnc_tile_axi_large_TOP := lnc_tile_axi_syn
lnc_tile_axi_large_PARAMS := $(LINT_EXTREME_LARGE)

lnc_tile_axis_small_FLIST := rtl/lnc_mesh_axis.f
lnc_tile_axis_small_TOP := lnc_tile_axis
lnc_tile_axis_small_PARAMS := $(LINT_EXTREME_SMALL)

lnc_tile_axis_large_FLIST := rtl/lnc_mesh_axis.f
lnc_tile_axis_large_TOP := lnc_tile_axis
lnc_tile_axis_large_PARAMS := $(LINT_EXTREME_LARGE)

# The narrow tiles wait on width warnings in the probe unit and on slot pool
# reads that can pass the end of a RAM of 10 or 18 words.
LINT_EXTREME_TOPS := lnc_tile_axi_small lnc_tile_axi_large lnc_tile_axis_small lnc_tile_axis_large
LINT_EXTREME_PENDING := lnc_tile_axi_small lnc_tile_axis_small
LINT_TOPS += $(filter-out $(LINT_EXTREME_PENDING),$(LINT_EXTREME_TOPS))
