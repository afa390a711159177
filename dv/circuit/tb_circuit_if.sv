// Circuit testbench signals

interface tb_circuit_if;
  import lnc_pkg::*;

  localparam int unsigned MAX_TILES = MESH_DIM_MAX * MESH_DIM_MAX;
  localparam int unsigned LINK_W_MAX = link_word_w(FLIT_W_MAX);

  logic                                                clk;
  logic                                                rst_n;

  // Local ports, driven by the sources and sinks
  logic                                                inject_valid           [MAX_TILES];
  flit_sb_t                                            inject_sb              [MAX_TILES];
  logic           [    FLIT_W_MAX-1:0]                 inject_data            [MAX_TILES];
  credit_msg_t                                         eject_credit           [MAX_TILES];

  // Local ports, driven by the routers
  logic                                                eject_valid            [MAX_TILES];
  flit_sb_t                                            eject_sb               [MAX_TILES];
  logic           [    FLIT_W_MAX-1:0]                 eject_data             [MAX_TILES];
  credit_msg_t                                         inject_credit          [MAX_TILES];

  // Configuration and fuses, static between resets
  mesh_cfg_t                                           cfg                    [MAX_TILES];
  logic                                                fuse_tile_dead         [MAX_TILES];
  logic           [               3:0]                 fuse_link_dead         [MAX_TILES];
  logic           [               3:0]                 fuse_neighbor_dead     [MAX_TILES];
  logic           [               3:0][           3:0] fuse_neighbor_link_dead[MAX_TILES];

  // Link faults in operation, by sending tile and mesh index
  logic           [               3:0]                 link_cut               [MAX_TILES];
  logic           [               3:0]                 link_corrupt           [MAX_TILES];
  logic           [               3:0]                 soft_link_dead         [MAX_TILES];

  // Router status and link words as sent
  logic           [               3:0]                 tx_valid               [MAX_TILES];
  logic           [NUM_MESH_PORTS-1:0][LINK_W_MAX-1:0] tx_word                [MAX_TILES];
  logic           [               3:0]                 link_dead              [MAX_TILES];
  logic                                                router_dead            [MAX_TILES];
  fault_map_t                                          fault_map              [MAX_TILES];
  router_events_t                                      events                 [MAX_TILES];

  // Allocator grants by output port, and the switch grant's input port one-hot
  logic           [     NUM_PORTS-1:0]                 va_grant               [MAX_TILES];
  logic           [     NUM_PORTS-1:0][ NUM_PORTS-1:0] st_grant               [MAX_TILES];
endinterface
