// Tile register file

module lnc_regs_file
  import lnc_pkg::*;
  import lnc_regs_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned FLIT_W = FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit STREAM = 1'b0,
    parameter int unsigned SEGMENT_FLITS = 4,
    parameter int unsigned CHANNEL_SEGMENTS = 4,
    parameter int unsigned SPARES_W = 3,
    parameter int unsigned RETIRED_W = 8,
    parameter int unsigned PORT_VCS = NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
           lnc_reg_if.slave                                                  bus,
           lnc_cfg_if.regs                                                   cfg_bus,
    input  coord_t                                                           tile,
    input  ni_events_t                                                       ni_events,
    input  fault_map_t                                                       fault_map,
    input  logic                                                             router_dead,
    output logic            [NUM_MESH_PORTS-1:0]                             soft_link_dead,
    input  logic            [     NUM_PORTS-1:0][ SPARES_W-1:0]              slot_spares_free,
    input  logic            [     NUM_PORTS-1:0][RETIRED_W-1:0]              slot_retired,
    input  logic            [     NUM_PORTS-1:0]                             slot_port_failed,
    input  logic            [     NUM_PORTS-1:0][ PORT_VCS-1:0][DEPTH_W-1:0] vc_depths,
    output logic                                                             irq,
    output logic            [               4:0]                             segment_len,
    output logic            [               4:0]                             stream_credits,
    output logic            [              15:0]                             stream_timeout,
    input  logic            [              15:0][         31:0]              stream_status = '0,
    input  logic            [              15:0]                             stream_sent = '0,
    input  logic            [              15:0]                             stream_notice = '0,
    input  logic            [              15:0]                             stream_skipped = '0,
    input  logic            [              15:0]                             stream_dropped = '0
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned NUM_COUNTERS = 14;
  localparam int unsigned LINK_COUNTERS = 8;
  localparam int unsigned COUNTER_AW = $clog2(NUM_COUNTERS);
  localparam int unsigned NUM_INTERRUPTS = 5;
  localparam int unsigned DEPTHS_PER_REG = 4;
  localparam int unsigned DEPTH_REGS = 3;

  // Status arrays span every value of their address fields
  localparam int unsigned PORT_SPAN = 8;
  localparam int unsigned VC_PORT_SPAN = 1 << COORD_W;
  localparam int unsigned DEPTH_REG_SPAN = 4;
  localparam int unsigned DEPTH_FIELD_W = 8;
  localparam int unsigned K_MAX = 4;

  typedef logic [ADDR_W-1:0] addr_t;

  logic [ 4:0] segment_len_q;
  logic [ 4:0] stream_credits_q;
  logic [15:0] stream_timeout_q;
  typedef logic [DATA_W-1:0] data_t;

  // Register offsets
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_TILE_INFO = 12'h004;
  localparam addr_t ADDR_BUILD_INFO = 12'h008;
  localparam addr_t ADDR_ROUTE_CFG = 12'h010;
  localparam addr_t ADDR_BIST_CFG = 12'h014;
  localparam addr_t ADDR_LINK_CFG = 12'h018;
  localparam addr_t ADDR_ERROR_WINDOW = 12'h01C;
  localparam addr_t ADDR_NI_TIMEOUT = 12'h020;
  localparam addr_t ADDR_STREAM_CFG = 12'h030;
  localparam addr_t ADDR_STREAM_CREDITS = 12'h034;
  localparam addr_t ADDR_STREAM_TIMEOUT = 12'h038;
  localparam addr_t ADDR_STREAM_REGION = 12'h200;
  localparam int unsigned CHANNEL_COUNTERS = 4;
  localparam int unsigned CHANNEL_BLOCKS = CHANNEL_COUNTERS + 1;
  localparam addr_t CHANNEL_BLOCK_BYTES = 12'h040;
  localparam addr_t ADDR_FAULT_MAP = 12'h040;
  localparam addr_t ADDR_FAULT_SET = 12'h044;
  localparam addr_t ADDR_FAULT_STATUS = 12'h04C;
  localparam addr_t ADDR_FAULT_ENABLE = 12'h050;
  localparam addr_t ADDR_SLOT_STATUS = 12'h080;
  localparam addr_t ADDR_VC_DEPTH = 12'h0A0;
  localparam addr_t ADDR_COUNTERS = 12'h100;
  localparam addr_t ADDR_CNT_CLEAR = 12'h120;
  localparam addr_t ADDR_CNT_THRESHOLD = 12'h124;
  localparam addr_t ADDR_INT_STATUS = 12'h140;
  localparam addr_t ADDR_INT_ENABLE = 12'h144;
  localparam addr_t ADDR_PROBE_COUNTERS = 12'h160;

  localparam addr_t SLOT_STATUS_STRIDE = 12'h004;
  localparam addr_t VC_DEPTH_PORT_STRIDE = 12'h010;
  localparam addr_t COUNTER_STRIDE = 12'h004;

  localparam data_t ID_VALUE = 32'h4C4E_0001;

  // Counter indices
  typedef enum int unsigned {
    CNT_CRC_ERROR  = 0,
    CNT_REPLAY     = 1,
    CNT_CORRECTED  = 2,
    CNT_POISONED   = 3,
    CNT_LINK_DEATH = 4,
    CNT_DECERR     = 5,
    CNT_SLVERR     = 6,
    CNT_TIMEOUT    = 7,
    CNT_PROBE      = 8,
    CNT_NACK       = 9,
    CNT_KILL       = 10,
    CNT_NOTICE     = 11,
    CNT_DROPPED    = 12,
    CNT_LATE       = 13
  } counter_e;

  // CNT_CLEAR bits past the stream fields
  localparam int unsigned CLEAR_LOW_W = 13;
  localparam int unsigned CLEAR_LATE_BIT = 16;
  localparam int unsigned CLEAR_DROPPED_BIT = 17;

  // Registers the read port selects
  typedef enum int unsigned {
    READ_ID             = 0,
    READ_TILE_INFO      = 1,
    READ_BUILD_INFO     = 2,
    READ_ROUTE_CFG      = 3,
    READ_BIST_CFG       = 4,
    READ_LINK_CFG       = 5,
    READ_ERROR_WINDOW   = 6,
    READ_NI_TIMEOUT     = 7,
    READ_FAULT_MAP      = 8,
    READ_FAULT_SET      = 9,
    READ_FAULT_STATUS   = 10,
    READ_FAULT_ENABLE   = 11,
    READ_CNT_CLEAR      = 12,
    READ_CNT_THRESHOLD  = 13,
    READ_INT_STATUS     = 14,
    READ_INT_ENABLE     = 15,
    READ_STREAM_CFG     = 16,
    READ_STREAM_CREDITS = 17,
    READ_STREAM_TIMEOUT = 18,
    READ_CHANNEL        = 19,
    READ_SLOT_STATUS    = 20,
    READ_VC_DEPTH       = 21,
    READ_COUNTER        = 22
  } read_e;

  localparam int unsigned NUM_READS = 23;

  // Interrupt bits
  typedef enum int unsigned {
    INT_LINK_DIED     = 0,
    INT_PORT_FAILED   = 1,
    INT_SLOT_RETIRED  = 2,
    INT_COUNTER_LIMIT = 3,
    INT_NI_TIMEOUT    = 4
  } interrupt_e;

  // Register fields
  typedef struct packed {
    logic [7:0] reserved_high;
    logic [7:0] backoff_limit;
    logic       reserved_k;
    logic [2:0] k_distance;
    logic [3:0] detour_limit;
    logic [7:0] probe_ttl;
  } route_cfg_t;

  typedef struct packed {
    logic        bist_enable;
    logic [6:0]  reserved;
    logic [7:0]  bist_retention;
    logic [15:0] bist_period;
  } bist_cfg_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] error_threshold;
    logic [7:0] replay_timeout;
    logic [7:0] heartbeat_timeout;
  } link_cfg_t;

  typedef struct packed {
    logic        port_failed;
    logic [14:0] reserved_high;
    logic [7:0]  retired;
    logic [4:0]  reserved_low;
    logic [2:0]  spares_free;
  } slot_status_t;

  mesh_cfg_t cfg_q;
  mesh_cfg_t cfg_next;
  logic [NUM_MESH_PORTS-1:0] fault_set_q;
  counter_t [NUM_COUNTERS-1:0] count_q;
  logic [NUM_COUNTERS-1:0][INCREMENT_W-1:0] increment;
  logic [NUM_COUNTERS-1:0] count_clear;
  logic count_limit;
  counter_t threshold_q;
  logic [NUM_INTERRUPTS-1:0] status_q;
  logic [NUM_INTERRUPTS-1:0] status_next;
  logic [NUM_INTERRUPTS-1:0] status_set;
  logic [NUM_INTERRUPTS-1:0] enable_q;
  logic [NUM_INTERRUPTS-1:0] enable_next;
  logic [DATA_W-1:0] fault_state;
  logic [DATA_W-1:0] fault_state_q;
  logic fault_status_q;
  logic fault_status_next;
  logic fault_enable_q;
  logic fault_enable_next;

  addr_t addr;
  data_t wdata;
  logic aligned;
  logic mapped;
  logic refused;
  logic write_enable;
  data_t read_data;
  logic [NUM_READS-1:0] read_hit;
  data_t [NUM_READS-1:0] read_word;
  route_cfg_t route_write;
  bist_cfg_t bist_write;
  link_cfg_t link_write;
  logic unused_fields;
  slot_status_t [PORT_SPAN-1:0] slot_status;
  data_t [VC_PORT_SPAN-1:0][DEPTH_REG_SPAN-1:0] depth_status;
  logic [COORD_W-1:0] vc_port;
  logic [1:0] vc_register;
  logic [2:0] slot_port;
  logic [COUNTER_AW-1:0] counter_index;
  counter_t [(1 << COUNTER_AW)-1:0] count_view;
  logic [CHANNEL_COUNTERS-1:0] channel_clear;
  data_t channel_word;

  // Count set bits of an event vector
  function automatic logic [INCREMENT_W-1:0] count_ones(logic [NUM_PORTS-1:0] bits);
    logic [INCREMENT_W-1:0] total;
    total = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      total = total + INCREMENT_W'(bits[i]);
    end
    return total;
  endfunction

  // Depth a VC can have in a port pool
  // The local port has no recovery slots, and VC numbers past the last class
  // read as zero.
  function automatic logic [DEPTH_W-1:0] depth_field(int unsigned port, int unsigned vc,
                                                     logic [DEPTH_W-1:0] depth);
    if (vc >= PORT_VCS) begin
      return '0;
    end
    if (port == int'(PORT_LOCAL) && vc_is_recovery(VC_W'(vc), NUM_VC, NUM_RVC)) begin
      return '0;
    end
    return depth;
  endfunction

  // Arrange pool status as registers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_status
    always_comb begin
      slot_status[p] = '0;
      slot_status[p].port_failed = slot_port_failed[p];
      slot_status[p].retired = slot_retired[p];
      slot_status[p].spares_free = slot_spares_free[p];
    end

    for (genvar r = 0; r < DEPTH_REGS; r++) begin : g_register
      for (genvar n = 0; n < DEPTHS_PER_REG; n++) begin : g_field
        localparam int unsigned VC = r * DEPTHS_PER_REG + n;
        assign depth_status[p][r][n*DEPTH_FIELD_W+:DEPTH_FIELD_W] =
            (VC < PORT_VCS) ? DEPTH_FIELD_W'(depth_field(
            p, VC, vc_depths[p][VC%PORT_VCS]
        )) : '0;
      end
    end
  end

  // Read absent ports and registers as zero
  for (genvar p = NUM_PORTS; p < PORT_SPAN; p++) begin : g_absent_slot_status
    assign slot_status[p] = '0;
  end

  for (genvar p = 0; p < VC_PORT_SPAN; p++) begin : g_absent_depth_status
    for (genvar r = 0; r < DEPTH_REG_SPAN; r++) begin : g_register
      if (p >= NUM_PORTS || r >= DEPTH_REGS) begin : g_zero
        assign depth_status[p][r] = '0;
      end
    end
  end

  // Decode the access
  assign addr = bus.addr;
  assign wdata = bus.wdata;
  assign aligned = (addr[1:0] == 2'b00);
  assign route_write = route_cfg_t'(wdata);
  assign bist_write = bist_cfg_t'(wdata);
  assign link_write = link_cfg_t'(wdata);
  assign vc_port = COORD_W'(addr[7:4] - ADDR_VC_DEPTH[7:4]);
  assign vc_register = addr[3:2];
  assign slot_port = addr[4:2];
  assign counter_index = (addr >= ADDR_PROBE_COUNTERS)
      ? COUNTER_AW'(LINK_COUNTERS) + COUNTER_AW'(addr[4:2]) : COUNTER_AW'(addr[4:2]);

  // Pad the counters to a power of two for the read multiplexer
  assign count_view = (COUNTER_W << COUNTER_AW)'(count_q);
  assign fault_state = {7'd0, router_dead, fault_map};

  // Match each register's address
  // The ranges do not overlap, so at most one match is set.
  assign read_hit[READ_ID] = addr == ADDR_ID;
  assign read_hit[READ_TILE_INFO] = addr == ADDR_TILE_INFO;
  assign read_hit[READ_BUILD_INFO] = addr == ADDR_BUILD_INFO;
  assign read_hit[READ_ROUTE_CFG] = addr == ADDR_ROUTE_CFG;
  assign read_hit[READ_BIST_CFG] = addr == ADDR_BIST_CFG;
  assign read_hit[READ_LINK_CFG] = addr == ADDR_LINK_CFG;
  assign read_hit[READ_ERROR_WINDOW] = addr == ADDR_ERROR_WINDOW;
  assign read_hit[READ_NI_TIMEOUT] = addr == ADDR_NI_TIMEOUT;
  assign read_hit[READ_FAULT_MAP] = addr == ADDR_FAULT_MAP;
  assign read_hit[READ_FAULT_SET] = addr == ADDR_FAULT_SET;
  assign read_hit[READ_FAULT_STATUS] = addr == ADDR_FAULT_STATUS;
  assign read_hit[READ_FAULT_ENABLE] = addr == ADDR_FAULT_ENABLE;
  assign read_hit[READ_CNT_CLEAR] = addr == ADDR_CNT_CLEAR;
  assign read_hit[READ_CNT_THRESHOLD] = addr == ADDR_CNT_THRESHOLD;
  assign read_hit[READ_INT_STATUS] = addr == ADDR_INT_STATUS;
  assign read_hit[READ_INT_ENABLE] = addr == ADDR_INT_ENABLE;
  assign read_hit[READ_STREAM_CFG] = STREAM && (addr == ADDR_STREAM_CFG);
  assign read_hit[READ_STREAM_CREDITS] = STREAM && (addr == ADDR_STREAM_CREDITS);
  assign read_hit[READ_STREAM_TIMEOUT] = STREAM && (addr == ADDR_STREAM_TIMEOUT);
  assign read_hit[READ_CHANNEL] = STREAM && (addr >= ADDR_STREAM_REGION) &&
      (addr < ADDR_STREAM_REGION + addr_t'(CHANNEL_BLOCKS) * CHANNEL_BLOCK_BYTES);
  assign read_hit[READ_SLOT_STATUS] = (addr >= ADDR_SLOT_STATUS) &&
      (addr < ADDR_SLOT_STATUS + addr_t'(NUM_PORTS) * SLOT_STATUS_STRIDE);
  assign read_hit[READ_VC_DEPTH] = (addr >= ADDR_VC_DEPTH) &&
      (addr < ADDR_VC_DEPTH + addr_t'(NUM_PORTS) * VC_DEPTH_PORT_STRIDE) &&
      (int'(vc_register) < DEPTH_REGS);
  assign read_hit[READ_COUNTER] = ((addr >= ADDR_COUNTERS) &&
      (addr < ADDR_COUNTERS + addr_t'(LINK_COUNTERS) * COUNTER_STRIDE)) ||
      ((addr >= ADDR_PROBE_COUNTERS) &&
      (addr < ADDR_PROBE_COUNTERS + addr_t'(NUM_COUNTERS - LINK_COUNTERS) * COUNTER_STRIDE));

  // Form each register's read word
  always_comb begin
    read_word = '0;
    read_word[READ_ID] = ID_VALUE;
    read_word[READ_TILE_INFO][16] = STREAM;
    read_word[READ_TILE_INFO][15:12] = COORD_W'(MESH_Y - 1);
    read_word[READ_TILE_INFO][11:8] = COORD_W'(MESH_X - 1);
    read_word[READ_TILE_INFO][7:4] = tile.y;
    read_word[READ_TILE_INFO][3:0] = tile.x;
    read_word[READ_BUILD_INFO][28:24] = 5'(RVC_DEPTH);
    read_word[READ_BUILD_INFO][20:16] = 5'(VC_DEPTH);
    read_word[READ_BUILD_INFO][15:14] = 2'(NUM_RVC);
    read_word[READ_BUILD_INFO][13:12] = 2'(NUM_VC);
    read_word[READ_BUILD_INFO][9:0] = 10'(FLIT_W);
    read_word[READ_ROUTE_CFG][23:16] = cfg_q.backoff_limit;
    read_word[READ_ROUTE_CFG][14:12] = cfg_q.k_distance;
    read_word[READ_ROUTE_CFG][11:8] = cfg_q.detour_limit;
    read_word[READ_ROUTE_CFG][7:0] = cfg_q.probe_ttl;
    read_word[READ_BIST_CFG][31] = cfg_q.bist_enable;
    read_word[READ_BIST_CFG][23:16] = cfg_q.bist_retention;
    read_word[READ_BIST_CFG][15:0] = cfg_q.bist_period;
    read_word[READ_LINK_CFG][23:16] = cfg_q.error_threshold;
    read_word[READ_LINK_CFG][15:8] = cfg_q.replay_timeout;
    read_word[READ_LINK_CFG][7:0] = cfg_q.heartbeat_timeout;
    read_word[READ_ERROR_WINDOW][15:0] = cfg_q.error_window;
    read_word[READ_NI_TIMEOUT][15:0] = cfg_q.ni_timeout;
    read_word[READ_FAULT_MAP] = fault_state;
    read_word[READ_FAULT_SET][3:0] = fault_set_q;
    read_word[READ_FAULT_STATUS][0] = fault_status_q;
    read_word[READ_FAULT_ENABLE][0] = fault_enable_q;
    read_word[READ_CNT_THRESHOLD] = threshold_q;
    read_word[READ_INT_STATUS][NUM_INTERRUPTS-1:0] = status_q;
    read_word[READ_INT_ENABLE][NUM_INTERRUPTS-1:0] = enable_q;
    read_word[READ_STREAM_CFG][4:0] = segment_len_q;
    read_word[READ_STREAM_CREDITS][4:0] = stream_credits_q;
    read_word[READ_STREAM_TIMEOUT][15:0] = stream_timeout_q;
    read_word[READ_CHANNEL] = channel_word;
    read_word[READ_SLOT_STATUS] = slot_status[slot_port];
    read_word[READ_VC_DEPTH] = depth_status[vc_port][vc_register];
    read_word[READ_COUNTER] = count_view[counter_index];
  end

  // Read the addressed register
  // The matched word is taken by an OR over all words, which synthesis builds
  // as a tree. A case statement here became one select after another, about
  // thirty cells deep from the APB address.
  always_comb begin
    mapped = aligned && (read_hit != '0);
    read_data = '0;
    for (int r = 0; r < NUM_READS; r++) begin
      read_data = read_data | (read_word[r] & {DATA_W{aligned && read_hit[r]}});
    end
  end

  // Drop reserved write bits
  assign unused_fields = ^{
    route_write.reserved_high,
    route_write.reserved_k,
    bist_write.reserved,
    link_write.reserved
  };

  // Refuse K above its range
  assign refused = bus.write && (((addr == ADDR_ROUTE_CFG) &&
                                   (route_write.k_distance > 3'(K_MAX))) ||
                                  ((addr == ADDR_STREAM_CFG) &&
                                   ((wdata[4:0] == '0) || (wdata[4:0] > 5'(SEGMENT_FLITS)))) ||
                                  ((addr == ADDR_STREAM_CREDITS) &&
                                   ((wdata[4:0] == '0) || (wdata[4:0] > 5'(CHANNEL_SEGMENTS)))));

  assign write_enable = bus.valid && bus.write && mapped && !refused;

  // Answer in the same cycle
  assign bus.ready = 1'b1;
  assign bus.error = !mapped || refused;
  assign bus.rdata = (bus.write || !mapped) ? '0 : read_data;

  // Update configuration
  always_comb begin
    cfg_next = cfg_q;
    if (write_enable) begin
      case (addr)
        ADDR_ROUTE_CFG: begin
          cfg_next.backoff_limit = route_write.backoff_limit;
          cfg_next.k_distance = route_write.k_distance;
          cfg_next.detour_limit = route_write.detour_limit;
          cfg_next.probe_ttl = route_write.probe_ttl;
        end
        ADDR_BIST_CFG: begin
          cfg_next.bist_enable = bist_write.bist_enable;
          cfg_next.bist_retention = bist_write.bist_retention;
          cfg_next.bist_period = bist_write.bist_period;
        end
        ADDR_LINK_CFG: begin
          cfg_next.error_threshold = link_write.error_threshold;
          cfg_next.replay_timeout = link_write.replay_timeout;
          cfg_next.heartbeat_timeout = link_write.heartbeat_timeout;
        end
        ADDR_ERROR_WINDOW: begin
          cfg_next.error_window = wdata[15:0];
        end
        ADDR_NI_TIMEOUT: begin
          cfg_next.ni_timeout = wdata[15:0];
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= MESH_CFG_RESET;
      fault_set_q <= '0;
      threshold_q <= '1;
      segment_len_q <= 5'(SEGMENT_FLITS);
      stream_credits_q <= 5'(CHANNEL_SEGMENTS);
      stream_timeout_q <= '0;
    end else begin
      if (write_enable && addr == ADDR_STREAM_CFG) begin
        segment_len_q <= wdata[4:0];
      end
      if (write_enable && addr == ADDR_STREAM_CREDITS) begin
        stream_credits_q <= wdata[4:0];
      end
      if (write_enable && addr == ADDR_STREAM_TIMEOUT) begin
        stream_timeout_q <= wdata[15:0];
      end
      cfg_q <= cfg_next;
      if (write_enable && addr == ADDR_FAULT_SET) begin
        fault_set_q <= wdata[NUM_MESH_PORTS-1:0];
      end
      if (write_enable && addr == ADDR_CNT_THRESHOLD) begin
        threshold_q <= wdata;
      end
    end
  end

  assign cfg_bus.cfg = cfg_q;
  assign segment_len = segment_len_q;
  assign stream_credits = stream_credits_q;
  assign stream_timeout = stream_timeout_q;
  assign soft_link_dead = fault_set_q;

  // Gather event increments
  assign increment[CNT_CRC_ERROR] = count_ones(NUM_PORTS'(cfg_bus.events.crc_error));
  assign increment[CNT_REPLAY] = count_ones(NUM_PORTS'(cfg_bus.events.replay));
  assign increment[CNT_CORRECTED] = count_ones(cfg_bus.events.corrected);
  assign increment[CNT_POISONED] = count_ones(cfg_bus.events.poisoned);
  assign increment[CNT_LINK_DEATH] = count_ones(NUM_PORTS'(cfg_bus.events.link_died));
  assign increment[CNT_DECERR] = INCREMENT_W'(ni_events.decerr);
  assign increment[CNT_SLVERR] = INCREMENT_W'(ni_events.slverr);
  assign increment[CNT_TIMEOUT] = INCREMENT_W'(ni_events.timeout);
  assign increment[CNT_PROBE] = INCREMENT_W'(cfg_bus.events.probe.launched);
  assign increment[CNT_NACK] = INCREMENT_W'(cfg_bus.events.probe.nack);
  assign increment[CNT_KILL] = INCREMENT_W'(cfg_bus.events.probe.kill);
  assign increment[CNT_NOTICE] = INCREMENT_W'(cfg_bus.events.probe.decerr_notice);
  assign increment[CNT_DROPPED] = INCREMENT_W'(cfg_bus.events.probe.class1_dropped);
  assign increment[CNT_LATE] = INCREMENT_W'(ni_events.late_response);

  assign count_clear = (write_enable && addr == ADDR_CNT_CLEAR) ?
      {wdata[CLEAR_LATE_BIT], wdata[CLEAR_LOW_W-1:0]} : '0;
  assign channel_clear = (write_enable && addr == ADDR_CNT_CLEAR) ?
      {wdata[CLEAR_DROPPED_BIT], wdata[CLEAR_LOW_W+:CHANNEL_COUNTERS-1]} : '0;

  // Step the tile and channel counters
  lnc_regs_counters #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .STREAM      (STREAM)
  ) u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .threshold      (threshold_q),
      .increment      (increment),
      .clear          (count_clear),
      .count          (count_q),
      .channel_status (stream_status),
      .channel_sent   (stream_sent),
      .channel_notice (stream_notice),
      .channel_skipped(stream_skipped),
      .channel_dropped(stream_dropped),
      .channel_clear  (channel_clear),
      .read_block     (addr[8:6]),
      .read_channel   (addr[5:2]),
      .read_word      (channel_word),
      .limit          (count_limit)
  );

  // Set and clear interrupt status
  // An event wins over a write of 1 to its bit in the same cycle.
  assign status_set[INT_LINK_DIED] = |cfg_bus.events.link_died;
  assign status_set[INT_PORT_FAILED] = |cfg_bus.events.port_failed;
  assign status_set[INT_SLOT_RETIRED] = |cfg_bus.events.slot_retired;
  assign status_set[INT_COUNTER_LIMIT] = count_limit;
  assign status_set[INT_NI_TIMEOUT] = (ni_events.timeout != '0);

  always_comb begin
    status_next = status_q | status_set;
    enable_next = enable_q;
    if (write_enable && addr == ADDR_INT_STATUS) begin
      status_next = (status_q & ~wdata[NUM_INTERRUPTS-1:0]) | status_set;
    end
    if (write_enable && addr == ADDR_INT_ENABLE) begin
      enable_next = wdata[NUM_INTERRUPTS-1:0];
    end
  end

  // Note every change of the fault state
  // The copy follows the state through the mesh reset, so the fuses loaded
  // there raise nothing.
  always_comb begin
    fault_status_next = fault_status_q || (fault_state != fault_state_q);
    fault_enable_next = fault_enable_q;
    if (write_enable && addr == ADDR_FAULT_STATUS && wdata[0]) begin
      fault_status_next = fault_state != fault_state_q;
    end
    if (write_enable && addr == ADDR_FAULT_ENABLE) begin
      fault_enable_next = wdata[0];
    end
  end

  always_ff @(posedge clk) begin
    fault_state_q <= fault_state;
  end

  // Register the interrupt from next-state values
  // This keeps the line a flop output for the tile synchronizer without adding
  // a mesh cycle of delay beyond the one of the limit crossings.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      fault_status_q <= 1'b0;
      fault_enable_q <= 1'b0;
      irq <= 1'b0;
    end else begin
      status_q <= status_next;
      enable_q <= enable_next;
      fault_status_q <= fault_status_next;
      fault_enable_q <= fault_enable_next;
      irq <= |(status_next & enable_next) || (fault_status_next && fault_enable_next);
    end
  end

endmodule
