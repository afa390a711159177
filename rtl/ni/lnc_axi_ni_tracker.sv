// Mesh-side tag tracker

module lnc_axi_ni_tracker #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int TIME_W = lnc_ni_pkg::TIME_W,
    localparam int NT = MESH_X * MESH_Y
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            tile_up,
    input lnc_pkg::mesh_cfg_t              cfg,
    input logic               [TIME_W-1:0] now,

    // Request heads entering the network
    input logic                        register_valid,
    input logic            [TAG_W-1:0] register_tag,
    input logic                        register_write,
    input lnc_pkg::coord_t             register_dst,

    // Response heads leaving the network
    input  logic               check_tag_valid,
    input  logic [  TAG_W-1:0] check_tag,
    input  logic               check_write,
    input  logic [EPOCH_W-1:0] check_epoch,
    output logic               check_match,
    input  logic               accept,

    // Destination holds
    output logic [     NT-1:0] held,
    output logic               sweeping,
    output logic [EPOCH_W-1:0] epoch,

    // Timeout notices
    output logic             notice_valid,
    input  logic             notice_ready,
    output logic [TAG_W-1:0] notice_tag,
    output logic             notice_write,

    output logic drain_toggle,
    output logic timeout_event
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int ENTRY_W = TIME_W + 8;
  localparam int NT_W = (NT > 1) ? $clog2(NT) : 1;
  localparam int SWEEP_W = TAG_W + 1;
  localparam int NOTICE_DEPTH = 4;
  localparam int FIXED_DRAIN = 4 * (MESH_X + MESH_Y - 2) + packet_flits_max(FLIT_W);

  typedef struct packed {
    logic [TIME_W-1:0] start;
    coord_t            dst;
  } entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             write;
  } notice_t;

  logic [NUM_TAGS-1:0] valid;
  logic [NUM_TAGS-1:0] write;
  logic [NUM_TAGS-1:0] orphan;
  logic [NT-1:0] hold_new;
  logic [NT-1:0] hold_old;
  logic [NT-1:0] hold_add;
  logic tile_up_q;
  logic tile_down;
  logic [SWEEP_W-1:0] sweep_count;

  logic [TAG_W-1:0] scan_index;
  logic [TAG_W-1:0] scan_tag;
  logic scan_stale;
  entry_t scan_entry;
  logic [TIME_W-1:0] scan_age;
  logic [15:0] timeout;
  logic expire;
  logic sweep_hit;

  logic notice_push_ready;
  notice_t notice_in;
  notice_t notice_out;

  logic [DRAIN_W-1:0] drain_bound;
  logic [DRAIN_W-1:0] drain_count;
  logic drain_tick;

  // Tile number of a coordinate
  function automatic logic [NT_W-1:0] tile_number(coord_t where);
    return NT_W'(int'(where.y) * MESH_X + int'(where.x));
  endfunction

  // Notice the start of a tile reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_up_q <= 1'b0;
    end else begin
      tile_up_q <= tile_up;
    end
  end

  assign tile_down = tile_up_q && !tile_up;

  // Check a response against its tag
  assign check_match = check_tag_valid && valid[check_tag] &&
                       (write[check_tag] == check_write) && (check_epoch == epoch);

  // Scan one entry a cycle for timeouts and orphans
  lnc_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_TAGS)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (register_valid),
      .wr_addr(register_tag),
      .wr_data({now, register_dst}),
      .rd_en  (1'b1),
      .rd_addr(scan_index),
      .rd_data(scan_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_index <= '0;
      scan_tag   <= '0;
      scan_stale <= 1'b1;
    end else begin
      scan_index <= scan_index + TAG_W'(1);
      scan_tag   <= scan_index;
      scan_stale <= register_valid && (register_tag == scan_index);
    end
  end

  // Expire a tag that waited too long, unless its response is being taken
  assign timeout = (cfg.ni_timeout == '0) ? 16'd1 : cfg.ni_timeout;
  assign scan_age = now - scan_entry.start;
  assign expire = valid[scan_tag] && !scan_stale && (scan_age >= TIME_W'(timeout)) &&
                  notice_push_ready && !(register_valid && (register_tag == scan_tag)) &&
                  !(accept && (check_tag == scan_tag)) &&
                  !(check_tag_valid && (check_tag == scan_tag));
  assign sweep_hit = orphan[scan_tag];
  assign timeout_event = expire;

  // Collect destinations to hold
  always_comb begin
    hold_add = '0;
    if ((expire && write[scan_tag]) || sweep_hit) begin
      hold_add[tile_number(scan_entry.dst)] = 1'b1;
    end
  end

  // Update tag state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      write <= '0;
      orphan <= '0;
      epoch <= '0;
      sweep_count <= '0;
    end else if (tile_down) begin
      orphan <= orphan | valid;
      valid <= '0;
      epoch <= epoch + EPOCH_W'(1);
      sweep_count <= SWEEP_W'(NUM_TAGS + 1);
    end else begin
      if (sweep_count != '0) begin
        sweep_count <= sweep_count - SWEEP_W'(1);
      end
      if (sweep_hit) begin
        orphan[scan_tag] <= 1'b0;
      end
      if (expire) begin
        valid[scan_tag] <= 1'b0;
      end
      if (accept) begin
        valid[check_tag] <= 1'b0;
      end
      if (register_valid) begin
        valid[register_tag] <= 1'b1;
        write[register_tag] <= register_write;
      end
    end
  end

  // Hold requests to a destination until old packets have drained
  assign held = hold_new | hold_old;
  assign sweeping = (sweep_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_new <= '0;
      hold_old <= '0;
    end else if (drain_tick) begin
      hold_old <= hold_new;
      hold_new <= hold_add;
    end else begin
      hold_new <= hold_new | hold_add;
    end
  end

  // Time the drain bound
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_bound  <= DRAIN_W'(FIXED_DRAIN);
      drain_count  <= '0;
      drain_toggle <= 1'b0;
    end else begin
      drain_bound <= DRAIN_W'(FIXED_DRAIN) +
          DRAIN_W'(cfg.probe_ttl) * (DRAIN_W'(cfg.backoff_limit) + DRAIN_W'(12));
      if (drain_tick) begin
        drain_count  <= '0;
        drain_toggle <= !drain_toggle;
      end else begin
        drain_count <= drain_count + DRAIN_W'(1);
      end
    end
  end

  assign drain_tick = (drain_count >= drain_bound);

  // Queue timeout notices
  assign notice_in  = '{tag: scan_tag, write: write[scan_tag]};

  lnc_axi_ni_fifo #(
      .WIDTH($bits(notice_t)),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (tile_down),
      .in_valid (expire),
      .in_ready (notice_push_ready),
      .in_data  (notice_in),
      .out_valid(notice_valid),
      .out_ready(notice_ready),
      .out_data (notice_out),
      .count    ()
  );

  assign notice_tag   = notice_out.tag;
  assign notice_write = notice_out.write;

endmodule
