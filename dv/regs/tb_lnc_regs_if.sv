// Register block testbench signals

interface tb_lnc_regs_if;
  import lnc_pkg::*;

  localparam int PORT_VCS = 2 * (`TB_NUM_VC + `TB_NUM_RVC);
  localparam int SPARES_W = 3;
  localparam int RETIRED_W = 8;

  logic clk_tile;
  logic clk_mesh;
  logic rst_tile_n;
  logic rst_mesh_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Mesh side
  coord_t tile;
  router_events_t router_events;
  ni_events_t ni_events;
  fault_map_t fault_map;
  logic router_dead;
  logic [NUM_MESH_PORTS-1:0] soft_link_dead;
  logic [NUM_PORTS-1:0][SPARES_W-1:0] slot_spares_free;
  logic [NUM_PORTS-1:0][RETIRED_W-1:0] slot_retired;
  logic [NUM_PORTS-1:0] slot_port_failed;
  logic [NUM_PORTS-1:0][PORT_VCS-1:0][DEPTH_W-1:0] vc_depths;
  mesh_cfg_t cfg;
endinterface
