// AXI NI initiator side

module lnc_axi_ni_initiator #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int ADDR_W = 40,
    parameter int TILE_LSB = 32,
    parameter int ROB_BEATS = 512,
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS
) (
    input logic                           clk,
    input logic                           rst_n,
    input lnc_pkg::coord_t                tile,
    input logic                           tile_dead,
    input logic                           mesh_up,
    input logic            [NUM_TAGS-1:0] tag_unusable,

    // AXI4 slave
    lnc_axi_if.slave s_axi,

    // Request flits
    output logic                             rd_flit_valid,
    input  logic                             rd_flit_ready,
    output lnc_pkg::flit_kind_e              rd_flit_kind,
    output logic                [FLIT_W-1:0] rd_flit_data,
    output logic                             wr_flit_valid,
    input  logic                             wr_flit_ready,
    output lnc_pkg::flit_kind_e              wr_flit_kind,
    output logic                [FLIT_W-1:0] wr_flit_data,

    // Response flits
    input  logic                             resp_flit_valid,
    output logic                             resp_flit_ready,
    input  lnc_pkg::flit_kind_e              resp_flit_kind,
    input  logic                             resp_flit_poison,
    input  logic                [FLIT_W-1:0] resp_flit_data,

    // Completions with an error
    output logic [1:0] decerr_events,
    output logic [1:0] slverr_events
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int ROB_AW = $clog2(ROB_BEATS);
  localparam int REGION_W = 6;
  localparam int OPEN_W = $clog2(NUM_TAGS + 1);
  localparam int ROB_W = DATA_W + 2;
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int OLD_W = $clog2(QUEUE_DEPTH + 2);
  localparam int CMD_DEPTH = 2;
  localparam int CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int TILE_FIELD_END = TILE_LSB + 8;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    attr_t             attr;
  } request_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    coord_t            dst;
    logic              local_error;
    logic [ADDR_W-1:0] addr;
    attr_t             attr;
  } command_t;

  logic mesh_up_q;
  logic mesh_down;
  logic [OPEN_W-1:0] open_count;
  logic open_two;
  logic open_one;
  logic turn_read;
  logic ar_room;
  logic aw_room;

  request_t ar_in;
  request_t aw_in;
  request_t ar_head;
  request_t aw_head;
  logic ar_head_valid;
  logic aw_head_valid;
  logic ar_load;
  logic aw_load;
  request_t ar;
  logic [BEAT_COUNT_W-1:0] ar_beats;
  request_t aw;
  logic ar_valid;
  logic aw_valid;
  logic ar_take;
  logic aw_take;
  logic ar_fifo_ready;
  logic aw_fifo_ready;
  coord_t ar_dst;
  coord_t aw_dst;
  logic ar_no_tile;
  logic aw_no_tile;
  logic ar_local;
  logic aw_local;
  logic [QUEUE_COUNT_W-1:0] ar_queued;
  logic [QUEUE_COUNT_W-1:0] aw_queued;
  logic [OLD_W-1:0] ar_old;
  logic [OLD_W-1:0] aw_old;
  logic ar_stale;
  logic aw_stale;
  resp_e ar_local_resp;
  resp_e aw_local_resp;

  command_t rd_cmd_in;
  command_t wr_cmd_in;
  command_t rd_cmd;
  command_t wr_cmd;
  logic rd_cmd_push;
  logic rd_cmd_ready;
  logic rd_cmd_valid;
  logic rd_cmd_pop;
  logic wr_cmd_ready;
  logic wr_cmd_valid;
  logic wr_cmd_pop;
  logic [CMD_COUNT_W-1:0] rd_cmd_count;
  logic [CMD_COUNT_W-1:0] wr_cmd_count;
  logic [CMD_COUNT_W-1:0] rd_cmd_old;
  logic [CMD_COUNT_W-1:0] wr_cmd_old;
  logic rd_cmd_stale;
  logic wr_cmd_stale;

  logic rd_tag_ok;
  logic [TAG_W-1:0] rd_tag;
  logic rd_same_pending;
  logic wr_tag_ok;
  logic [TAG_W-1:0] wr_tag;
  logic wr_same_busy;
  logic rob_reserve_ok;
  logic [ROB_AW-1:0] rob_reserve_base;
  logic [REGION_W-1:0] rob_reserve_region;

  logic cpl_valid;
  logic [TAG_W-1:0] cpl_tag;
  resp_e cpl_resp;
  logic cpl_error;
  logic wdone_valid;
  logic [TAG_W-1:0] wdone_tag;
  logic [TAG_W-1:0] lookup_tag;
  logic [ROB_AW-1:0] lookup_rob_base;
  logic rob_wr_en;
  logic [ROB_AW-1:0] rob_wr_addr;
  logic [ROB_W-1:0] rob_wr_data;
  logic rob_rd_en;
  logic [ROB_AW-1:0] rob_rd_addr;
  logic [ROB_W-1:0] rob_rd_data;

  logic [NUM_TAGS-1:0] r_ready;
  logic [NUM_TAGS-1:0] b_ready;
  logic [TAG_W-1:0] r_info_tag;
  logic [ID_W-1:0] r_info_id;
  logic [LEN_W-1:0] r_info_len;
  logic [ROB_AW-1:0] r_info_rob_base;
  logic [REGION_W-1:0] r_info_rob_region;
  logic r_info_local;
  logic r_info_error;
  resp_e r_info_resp;
  logic [TAG_W-1:0] b_info_tag;
  logic [ID_W-1:0] b_info_id;
  resp_e b_info_resp;
  logic r_free_valid;
  logic [TAG_W-1:0] r_free_tag;
  logic b_free_valid;
  logic rob_free_valid;
  logic [REGION_W-1:0] rob_free_region;

  // Detect the mesh side going down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mesh_up_q <= 1'b0;
    end else begin
      mesh_up_q <= mesh_up;
    end
  end

  assign mesh_down = mesh_up_q && !mesh_up;

  // Take read and write addresses
  assign ar_in = '{
          id: s_axi.arid,
          addr: s_axi.araddr,
          attr: '{
              reserved: '0,
              advance: 1'b0,
              stale: 1'b0,
              fence: '0,
              id: s_axi.arid,
              len: s_axi.arlen,
              size: s_axi.arsize,
              burst: s_axi.arburst,
              lock: s_axi.arlock,
              cache: s_axi.arcache,
              prot: s_axi.arprot,
              qos: s_axi.arqos
          }
      };
  assign aw_in = '{
          id: s_axi.awid,
          addr: s_axi.awaddr,
          attr: '{
              reserved: '0,
              advance: 1'b0,
              stale: 1'b0,
              fence: '0,
              id: s_axi.awid,
              len: s_axi.awlen,
              size: s_axi.awsize,
              burst: s_axi.awburst,
              lock: s_axi.awlock,
              cache: s_axi.awcache,
              prot: s_axi.awprot,
              qos: s_axi.awqos
          }
      };
  assign s_axi.arready = ar_fifo_ready && mesh_up && ar_room;
  assign s_axi.awready = aw_fifo_ready && mesh_up && aw_room;

  // Count transactions open at the port, from AW or AR to B or the last R
  // Requests wait in the address FIFOs and stages before they get a tag, so
  // the port itself keeps the count within the tags. With one place left the
  // two channels take turns at it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count <= '0;
      turn_read <= 1'b0;
    end else begin
      open_count <= open_count + OPEN_W'(s_axi.arvalid && s_axi.arready) +
          OPEN_W'(s_axi.awvalid && s_axi.awready) - OPEN_W'(s_axi.bvalid && s_axi.bready) -
          OPEN_W'(s_axi.rvalid && s_axi.rready && s_axi.rlast);
      turn_read <= !turn_read;
    end
  end

  assign open_two = (open_count < OPEN_W'(NUM_TAGS - 1));
  assign open_one = (open_count < OPEN_W'(NUM_TAGS));
  assign ar_room = open_two || (open_one && turn_read);
  assign aw_room = open_two || (open_one && !turn_read);

  lnc_axi_ni_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s_axi.arvalid && mesh_up && ar_room),
      .in_ready (ar_fifo_ready),
      .in_data  (ar_in),
      .out_valid(ar_head_valid),
      .out_ready(ar_load),
      .out_data (ar_head),
      .count    (ar_queued)
  );

  lnc_axi_ni_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s_axi.awvalid && mesh_up && aw_room),
      .in_ready (aw_fifo_ready),
      .in_data  (aw_in),
      .out_valid(aw_head_valid),
      .out_ready(aw_load),
      .out_data (aw_head),
      .count    (aw_queued)
  );

  // Stage the oldest address of each channel
  // The tag table compares the staged request's ID with all 64 tags while it
  // is loaded, so the issue decision below reads registered match vectors.
  assign ar_load = ar_head_valid && (!ar_valid || ar_take);
  assign aw_load = aw_head_valid && (!aw_valid || aw_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
    end else begin
      if (!ar_valid || ar_take) begin
        ar_valid <= ar_head_valid;
      end
      if (!aw_valid || aw_take) begin
        aw_valid <= aw_head_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar <= ar_head;
      ar_beats <= BEAT_COUNT_W'(ar_head.attr.len) + BEAT_COUNT_W'(1);
    end
    if (aw_load) begin
      aw <= aw_head;
    end
  end

  // Count the requests and commands held when the mesh side goes down
  // Everything in the address FIFOs, the stages and the command FIFOs at that
  // edge was taken before the reset. The number of such entries ahead is kept
  // rather than a count of resets, which would wrap and could call an old
  // command current again while its write waits for W beats. A stale request
  // leaves in order as a local request that completes with SLVERR, or with
  // DECERR when its address reaches no tile. A stale command is dropped by
  // its packetizer, and the write packetizer takes and drops its W beats.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_old <= '0;
      aw_old <= '0;
      rd_cmd_old <= '0;
      wr_cmd_old <= '0;
    end else if (mesh_down) begin
      ar_old <= OLD_W'(ar_queued) + OLD_W'(ar_valid);
      aw_old <= OLD_W'(aw_queued) + OLD_W'(aw_valid);
      rd_cmd_old <= rd_cmd_count - CMD_COUNT_W'(rd_cmd_valid && rd_cmd_pop);
      wr_cmd_old <= wr_cmd_count - CMD_COUNT_W'(wr_cmd_valid && wr_cmd_pop);
    end else begin
      if (ar_take && ar_stale) begin
        ar_old <= ar_old - OLD_W'(1);
      end
      if (aw_take && aw_stale) begin
        aw_old <= aw_old - OLD_W'(1);
      end
      if (rd_cmd_pop && rd_cmd_stale) begin
        rd_cmd_old <= rd_cmd_old - CMD_COUNT_W'(1);
      end
      if (wr_cmd_pop && wr_cmd_stale) begin
        wr_cmd_old <= wr_cmd_old - CMD_COUNT_W'(1);
      end
    end
  end

  assign ar_stale = (ar_old != '0);
  assign aw_stale = (aw_old != '0);
  assign rd_cmd_stale = (rd_cmd_old != '0);
  assign wr_cmd_stale = (wr_cmd_old != '0);

  // Decode the destination tile
  function automatic logic outside_mesh(logic [ADDR_W-1:0] addr);
    coord_t dst;
    logic   outside;
    dst = coord_t'(addr[TILE_LSB+:8]);
    outside = (int'(dst.x) >= MESH_X) || (int'(dst.y) >= MESH_Y);
    if (ADDR_W > TILE_FIELD_END) begin
      outside = outside || ((addr >> TILE_FIELD_END) != '0);
    end
    return outside;
  endfunction

  assign ar_dst = coord_t'(ar.addr[TILE_LSB+:8]);
  assign aw_dst = coord_t'(aw.addr[TILE_LSB+:8]);
  assign ar_no_tile = tile_dead || outside_mesh(ar.addr);
  assign aw_no_tile = tile_dead || outside_mesh(aw.addr);
  assign ar_local = ar_no_tile || ar_stale;
  assign aw_local = aw_no_tile || aw_stale;
  assign ar_local_resp = ar_no_tile ? RESP_DECERR : RESP_SLVERR;
  assign aw_local_resp = aw_no_tile ? RESP_DECERR : RESP_SLVERR;

  // Issue a read once tag, order and buffer space allow
  assign ar_take = ar_valid && mesh_up && rd_tag_ok &&
                   (ar_local || (!rd_same_pending && rob_reserve_ok && rd_cmd_ready));
  assign rd_cmd_push = ar_take && !ar_local;
  assign rd_cmd_in = '{
          tag: rd_tag,
          dst: ar_dst,
          local_error: 1'b0,
          addr: ar.addr,
          attr: ar.attr
      };

  // Issue a write once no write with its ID is outstanding
  assign aw_take = aw_valid && mesh_up && wr_tag_ok && !wr_same_busy && wr_cmd_ready;
  assign wr_cmd_in = '{
          tag: wr_tag,
          dst: aw_dst,
          local_error: aw_local,
          addr: aw.addr,
          attr: aw.attr
      };

  lnc_axi_ni_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(CMD_DEPTH)
  ) u_rd_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rd_cmd_push),
      .in_ready (rd_cmd_ready),
      .in_data  (rd_cmd_in),
      .out_valid(rd_cmd_valid),
      .out_ready(rd_cmd_pop),
      .out_data (rd_cmd),
      .count    (rd_cmd_count)
  );

  lnc_axi_ni_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(CMD_DEPTH)
  ) u_wr_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_take),
      .in_ready (wr_cmd_ready),
      .in_data  (wr_cmd_in),
      .out_valid(wr_cmd_valid),
      .out_ready(wr_cmd_pop),
      .out_data (wr_cmd),
      .count    (wr_cmd_count)
  );

  // Tags
  lnc_axi_ni_tags #(
      .ROB_AW  (ROB_AW),
      .REGION_W(REGION_W)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .mesh_up          (mesh_up),
      .unusable         (tag_unusable),
      .rd_load          (ar_load),
      .rd_load_id       (ar_head.id),
      .rd_load_dst      (ar_head.addr[TILE_LSB+:8]),
      .rd_alloc_fire    (ar_take),
      .rd_id            (ar.id),
      .rd_dst           (ar_dst),
      .rd_len           (ar.attr.len),
      .rd_local         (ar_local),
      .rd_local_resp    (ar_local_resp),
      .rd_rob_base      (rob_reserve_base),
      .rd_rob_region    (rob_reserve_region),
      .rd_tag_ok        (rd_tag_ok),
      .rd_tag           (rd_tag),
      .rd_same_pending  (rd_same_pending),
      .wr_load          (aw_load),
      .wr_load_id       (aw_head.id),
      .wr_alloc_fire    (aw_take),
      .wr_id            (aw.id),
      .wr_local         (aw_local),
      .wr_local_resp    (aw_local_resp),
      .wr_tag_ok        (wr_tag_ok),
      .wr_tag           (wr_tag),
      .wr_same_busy     (wr_same_busy),
      .cpl_valid        (cpl_valid),
      .cpl_tag          (cpl_tag),
      .cpl_resp         (cpl_resp),
      .cpl_error        (cpl_error),
      .wdone_valid      (wdone_valid),
      .wdone_tag        (wdone_tag),
      .lookup_tag       (lookup_tag),
      .lookup_rob_base  (lookup_rob_base),
      .r_ready          (r_ready),
      .b_ready          (b_ready),
      .r_info_tag       (r_info_tag),
      .r_info_id        (r_info_id),
      .r_info_len       (r_info_len),
      .r_info_rob_base  (r_info_rob_base),
      .r_info_rob_region(r_info_rob_region),
      .r_info_local     (r_info_local),
      .r_info_error     (r_info_error),
      .r_info_resp      (r_info_resp),
      .b_info_tag       (b_info_tag),
      .b_info_id        (b_info_id),
      .b_info_resp      (b_info_resp),
      .r_free_valid     (r_free_valid),
      .r_free_tag       (r_free_tag),
      .b_free_valid     (b_free_valid),
      .b_free_tag       (b_info_tag)
  );

  // Reorder buffer
  lnc_axi_ni_rob #(
      .WIDTH  (ROB_W),
      .DEPTH  (ROB_BEATS),
      .REGIONS(1 << REGION_W)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .reserve_beats (ar_beats),
      .reserve_ok    (rob_reserve_ok),
      .reserve_fire  (rd_cmd_push),
      .reserve_base  (rob_reserve_base),
      .reserve_region(rob_reserve_region),
      .free_valid    (rob_free_valid),
      .free_region   (rob_free_region),
      .wr_en         (rob_wr_en),
      .wr_addr       (rob_wr_addr),
      .wr_data       (rob_wr_data),
      .rd_en         (rob_rd_en),
      .rd_addr       (rob_rd_addr),
      .rd_data       (rob_rd_data)
  );

  // Packetize requests
  lnc_axi_ni_rd_pack #(
      .FLIT_W(FLIT_W),
      .ADDR_W(ADDR_W)
  ) u_rd_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .tile     (tile),
      .cmd_valid(rd_cmd_valid),
      .cmd_ready(rd_cmd_pop),
      .cmd_tag  (rd_cmd.tag),
      .cmd_dst  (rd_cmd.dst),
      .cmd_addr (rd_cmd.addr),
      .cmd_attr (rd_cmd.attr),
      .cmd_stale(rd_cmd_stale),
      .out_valid(rd_flit_valid),
      .out_ready(rd_flit_ready),
      .out_kind (rd_flit_kind),
      .out_data (rd_flit_data)
  );

  lnc_axi_ni_wr_pack #(
      .FLIT_W(FLIT_W),
      .ADDR_W(ADDR_W)
  ) u_wr_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .tile       (tile),
      .mesh_up    (mesh_up),
      .cmd_valid  (wr_cmd_valid),
      .cmd_ready  (wr_cmd_pop),
      .cmd_tag    (wr_cmd.tag),
      .cmd_dst    (wr_cmd.dst),
      .cmd_local  (wr_cmd.local_error),
      .cmd_addr   (wr_cmd.addr),
      .cmd_attr   (wr_cmd.attr),
      .cmd_stale  (wr_cmd_stale),
      .w_valid    (s_axi.wvalid),
      .w_ready    (s_axi.wready),
      .w_data     (s_axi.wdata),
      .w_strb     (s_axi.wstrb),
      .w_last     (s_axi.wlast),
      .out_valid  (wr_flit_valid),
      .out_ready  (wr_flit_ready),
      .out_kind   (wr_flit_kind),
      .out_data   (wr_flit_data),
      .wdone_valid(wdone_valid),
      .wdone_tag  (wdone_tag)
  );

  // Unpack responses
  lnc_axi_ni_resp_unpack #(
      .FLIT_W(FLIT_W),
      .ROB_AW(ROB_AW)
  ) u_resp_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .mesh_up        (mesh_up),
      .in_valid       (resp_flit_valid),
      .in_ready       (resp_flit_ready),
      .in_kind        (resp_flit_kind),
      .in_poison      (resp_flit_poison),
      .in_data        (resp_flit_data),
      .cpl_valid      (cpl_valid),
      .cpl_tag        (cpl_tag),
      .cpl_resp       (cpl_resp),
      .cpl_error      (cpl_error),
      .lookup_tag     (lookup_tag),
      .lookup_rob_base(lookup_rob_base),
      .rob_wr_en      (rob_wr_en),
      .rob_wr_addr    (rob_wr_addr),
      .rob_wr_data    (rob_wr_data)
  );

  lnc_axi_ni_release #(
      .ROB_AW  (ROB_AW),
      .REGION_W(REGION_W)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .mesh_up          (mesh_up),
      .r_ready          (r_ready),
      .b_ready          (b_ready),
      .r_info_tag       (r_info_tag),
      .r_info_id        (r_info_id),
      .r_info_len       (r_info_len),
      .r_info_rob_base  (r_info_rob_base),
      .r_info_rob_region(r_info_rob_region),
      .r_info_local     (r_info_local),
      .r_info_error     (r_info_error),
      .r_info_resp      (r_info_resp),
      .b_info_tag       (b_info_tag),
      .b_info_id        (b_info_id),
      .b_info_resp      (b_info_resp),
      .r_free_valid     (r_free_valid),
      .r_free_tag       (r_free_tag),
      .b_free_valid     (b_free_valid),
      .rob_free_valid   (rob_free_valid),
      .rob_free_region  (rob_free_region),
      .rob_rd_en        (rob_rd_en),
      .rob_rd_addr      (rob_rd_addr),
      .rob_rd_data      (rob_rd_data),
      .s_axi_bid        (s_axi.bid),
      .s_axi_bresp      (s_axi.bresp),
      .s_axi_bvalid     (s_axi.bvalid),
      .s_axi_bready     (s_axi.bready),
      .s_axi_rid        (s_axi.rid),
      .s_axi_rdata      (s_axi.rdata),
      .s_axi_rresp      (s_axi.rresp),
      .s_axi_rlast      (s_axi.rlast),
      .s_axi_rvalid     (s_axi.rvalid),
      .s_axi_rready     (s_axi.rready),
      .decerr_events    (decerr_events),
      .slverr_events    (slverr_events)
  );

endmodule
