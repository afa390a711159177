// Mesh-side tag tracker

module lnc_axi_ni_tracker #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int TIME_W = lnc_ni_pkg::TIME_W,
    localparam int FENCE_W = lnc_ni_pkg::FENCE_W,
    localparam int WINDOW = lnc_ni_pkg::EPOCH_WINDOW,
    localparam int NT = MESH_X * MESH_Y
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            tile_up,
    input lnc_pkg::mesh_cfg_t              cfg,

    // Slice numbers of the current slice and the STAMP_LIFE - 1 before it
    output lnc_pkg::stamp_window_t stamp_window,

    // Epochs of the tags at the heads of the request queues
    input  logic [   TAG_W-1:0] rd_tag,
    output logic [ EPOCH_W-1:0] rd_generation,
    output logic                rd_usable,
    input  logic [   TAG_W-1:0] wr_tag,
    output logic [ EPOCH_W-1:0] wr_generation,
    output logic                wr_usable,
    output logic [NUM_TAGS-1:0] unusable,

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
    input  logic               discard,

    // Destination holds
    output logic [NT-1:0] held,
    output logic          sweeping,

    // Timeouts and tile resets so far
    output logic [FENCE_W-1:0] fence,

    // Timeout notices
    output logic             notice_valid,
    input  logic             notice_ready,
    output logic [TAG_W-1:0] notice_tag,
    output logic             notice_write,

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
  logic [EPOCH_W-1:0] generation[NUM_TAGS];
  logic [WINDOW-1:0] abandoned[NUM_TAGS];
  logic [SLICE_W-1:0] slice_cycle;
  logic [EPOCH_W-1:0] slice;
  logic slice_end;
  logic [EPOCH_W-1:0] register_epoch;
  logic [EPOCH_W-1:0] check_offset;
  logic [EPOCH_W-1:0] late_offset;
  logic [EPOCH_W-1:0] abandon_offset;
  logic [WINDOW-1:0] late_clear;
  logic [WINDOW-1:0] abandon_set;
  logic late_orphan;
  logic check_late;
  logic late_take;
  logic late_q;
  logic [TAG_W-1:0] late_tag_q;
  logic [EPOCH_W-1:0] late_epoch_q;
  logic late_orphan_q;
  logic late_same;
  logic [NUM_TAGS-1:0] orphan_clear;
  logic abandon;
  logic [EPOCH_W-1:0] scan_generation;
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
  logic [TIME_W-1:0] now;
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

  // Place of the lowest clear bit of an abandoned set
  function automatic logic [EPOCH_W-1:0] first_free(logic [WINDOW-1:0] used);
    logic [EPOCH_W-1:0] place;
    place = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (!used[i]) begin
        place = EPOCH_W'(i);
      end
    end
    return place;
  endfunction

  // Count mesh cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + TIME_W'(1);
    end
  end

  // Count slices
  // Slice s opens the window of epochs s to s + WINDOW - 1. An epoch comes
  // back into a window only 16 - WINDOW slices after it left one, and no
  // answer whose stamp is older than STAMP_LIFE slices is taken, so the
  // answers of abandoned uses cannot complete later ones.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_cycle <= '0;
      for (int i = 0; i < STAMP_LIFE; i++) begin
        stamp_window[i] <= stamp_t'(-i);
      end
    end else begin
      slice_cycle <= slice_cycle + SLICE_W'(1);
      if (slice_end) begin
        stamp_window[0] <= stamp_window[0] + 1'b1;
        for (int i = 1; i < STAMP_LIFE; i++) begin
          stamp_window[i] <= stamp_window[i-1];
        end
      end
    end
  end

  assign slice = stamp_window[0][EPOCH_W-1:0];
  assign slice_end = (slice_cycle == '1);

  // Notice the start of a tile reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_up_q <= 1'b0;
    end else begin
      tile_up_q <= tile_up;
    end
  end

  assign tile_down = tile_up_q && !tile_up;

  // Check a response against the open use of its tag
  assign check_match = check_tag_valid && valid[check_tag] &&
                       (write[check_tag] == check_write) && (check_epoch == generation[check_tag]);

  // Recognize the late answer of an abandoned use
  // A tag that timed out or was left open by a tile reset is abandoned when
  // the scan next reaches it, so its answer can still arrive before that.
  assign late_orphan = orphan[check_tag] && (write[check_tag] == check_write) &&
                       (check_epoch == generation[check_tag]);
  assign check_offset = check_epoch - slice;
  assign check_late = check_tag_valid && !check_match &&
                      (late_orphan || ((check_offset < EPOCH_W'(WINDOW)) &&
                                       abandoned[check_tag][check_offset[$clog2(WINDOW)-1:0]]));
  assign late_take = discard && check_late;

  // Apply a late answer in the next cycle
  // The lookup by the arriving head is too slow to steer the tag state in the
  // same cycle. The tag's bit stays set for that cycle, which only keeps its
  // epoch out of use a cycle longer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else begin
      late_q <= late_take;
    end
  end

  always_ff @(posedge clk) begin
    if (late_take) begin
      late_tag_q   <= check_tag;
      late_epoch_q <= check_epoch;
    end
  end

  assign late_orphan_q = orphan[late_tag_q] && (late_epoch_q == generation[late_tag_q]);

  // Give request heads the first epoch of their tag's window that is free
  assign rd_generation = slice + first_free(abandoned[rd_tag]);
  assign rd_usable = !(&abandoned[rd_tag]) && !orphan[rd_tag];
  assign wr_generation = slice + first_free(abandoned[wr_tag]);
  assign wr_usable = !(&abandoned[wr_tag]) && !orphan[wr_tag];
  assign register_epoch = register_write ? wr_generation : rd_generation;

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_unusable
    assign unusable[t] = (&abandoned[t]) || orphan[t];
  end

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

  // Abandon the use of a tag that timed out or was open at a tile reset
  // The timeout only marks the tag, because its age check is too slow to
  // steer the epoch state in the same cycle. The epoch of the next tag to
  // scan is read a cycle ahead, and a marked tag takes no new epoch.
  assign late_same = late_q && (late_tag_q == scan_tag);
  assign abandon = sweep_hit && !(late_same && late_orphan_q);

  always_ff @(posedge clk) begin
    scan_generation <= generation[scan_index];
  end

  // Place abandoned and answered epochs in the window
  // An epoch outside the window needs no bit, because it comes back into a
  // window only after the bound on late answers.
  assign abandon_offset = scan_generation - slice;
  assign late_offset = late_epoch_q - slice;
  assign abandon_set = (abandon && (abandon_offset < EPOCH_W'(WINDOW))) ?
      (WINDOW'(1) << abandon_offset) : '0;
  assign late_clear = (late_q && (late_offset < EPOCH_W'(WINDOW))) ?
      (WINDOW'(1) << late_offset) : '0;

  // Clear the marks of swept tags and of tags whose answer came
  // A tile reset in the same cycle must drop them too, or an epoch would
  // be abandoned with no answer left to come.
  always_comb begin
    orphan_clear = '0;
    if (sweep_hit) begin
      orphan_clear[scan_tag] = 1'b1;
    end
    if (late_q && late_orphan_q) begin
      orphan_clear[late_tag_q] = 1'b1;
    end
  end

  // Collect destinations to hold
  always_comb begin
    hold_add = '0;
    if ((expire && write[scan_tag]) || (sweep_hit && sweeping)) begin
      hold_add[tile_number(scan_entry.dst)] = 1'b1;
    end
  end

  // Update tag state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      write <= '0;
      orphan <= '0;
      sweep_count <= '0;
    end else if (tile_down) begin
      orphan <= (orphan & ~orphan_clear) | valid;
      valid <= '0;
      sweep_count <= SWEEP_W'(NUM_TAGS + 1);
    end else begin
      if (sweep_count != '0) begin
        sweep_count <= sweep_count - SWEEP_W'(1);
      end
      orphan <= orphan & ~orphan_clear;
      if (expire) begin
        valid[scan_tag]  <= 1'b0;
        orphan[scan_tag] <= 1'b1;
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

  // Keep the epoch of every open use and the abandoned epochs of the window
  // The sets move down one place at the end of every slice. A mesh reset
  // loses every packet, so it clears them.
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_generation
    logic [WINDOW-1:0] kept;

    assign kept = ((abandon && (scan_tag == TAG_W'(t))) ? abandon_set : '0) |
        (abandoned[t] & ~((late_q && (late_tag_q == TAG_W'(t))) ? late_clear : '0));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        generation[t] <= '0;
        abandoned[t]  <= '0;
      end else begin
        abandoned[t] <= slice_end ? (kept >> 1) : kept;
        if (register_valid && (register_tag == TAG_W'(t))) begin
          generation[t] <= register_epoch;
        end
      end
    end
  end

  // Count timeouts and tile resets for the order at the targets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence <= '0;
    end else if (expire || (tile_down && (valid != '0))) begin
      fence <= fence + FENCE_W'(1);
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
      drain_bound <= DRAIN_W'(FIXED_DRAIN);
      drain_count <= '0;
    end else begin
      drain_bound <= DRAIN_W'(FIXED_DRAIN) +
          DRAIN_W'(cfg.probe_ttl) * (DRAIN_W'(cfg.backoff_limit) + DRAIN_W'(12));
      if (drain_tick) begin
        drain_count <= '0;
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
