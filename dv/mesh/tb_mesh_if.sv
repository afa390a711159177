// Mesh testbench local ports

interface tb_mesh_if;
  import lnc_pkg::*;

  localparam int unsigned MAX_TILES = MESH_DIM_MAX * MESH_DIM_MAX;

  logic                         clk;
  logic                         rst_n;

  // Driven by the sources and sinks
  logic                         inject_valid [MAX_TILES];
  flit_sb_t                     inject_sb    [MAX_TILES];
  logic        [FLIT_W_MAX-1:0] inject_data  [MAX_TILES];
  credit_msg_t                  eject_credit [MAX_TILES];

  // Driven by the routers
  logic                         eject_valid  [MAX_TILES];
  flit_sb_t                     eject_sb     [MAX_TILES];
  logic        [FLIT_W_MAX-1:0] eject_data   [MAX_TILES];
  credit_msg_t                  inject_credit[MAX_TILES];
endinterface
