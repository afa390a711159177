// Mesh-side target slot table

module lnc_axi_ni_slots #(
    localparam int SLOT_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int NUM_SLOTS = lnc_ni_pkg::NUM_SLOTS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tile_up,
    input logic [NUM_SLOTS-1:0] tile_busy,

    // Allocate for a request sent to the target
    output logic                              alloc_ok,
    output logic                 [SLOT_W-1:0] alloc_slot,
    input  logic                              alloc_fire,
    input  lnc_pkg::coord_t                   alloc_src,
    input  lnc_pkg::ret_handle_t              alloc_ret,
    input  logic                              alloc_qos,
    input  lnc_pkg::stamp_t                   alloc_stamp,

    // Slices in which a stamp is fresh
    input lnc_pkg::stamp_window_t stamp_window,

    // Look up a response from the target
    input  logic                 [SLOT_W-1:0] lookup_slot,
    output logic                              lookup_valid,
    output lnc_pkg::coord_t                   lookup_src,
    output lnc_pkg::ret_handle_t              lookup_ret,
    output logic                              lookup_qos,
    output lnc_pkg::stamp_t                   lookup_stamp,
    output logic                              lookup_expired,
    input  logic                              free_fire,

    // Answer every open request once the tile resets
    output logic                 walk_valid,
    input  logic                 walk_ready,
    output lnc_pkg::coord_t      walk_src,
    output lnc_pkg::ret_handle_t walk_ret,
    output logic                 walk_qos,
    output lnc_pkg::stamp_t      walk_stamp,
    output logic                 walk_expired
);

  import lnc_pkg::*;

  typedef struct packed {
    coord_t      src;
    ret_handle_t ret;
    logic        qos;
    stamp_t      stamp;
  } slot_t;

  logic [NUM_SLOTS-1:0] valid;
  logic [NUM_SLOTS-1:0] walk_pending;
  logic [NUM_SLOTS-1:0] free_slots;
  logic [NUM_SLOTS-1:0] alloc_onehot;
  logic [NUM_SLOTS-1:0] walk_onehot;
  logic [SLOT_W-1:0] walk_slot;
  slot_t entry[NUM_SLOTS];
  logic tile_up_q;
  logic tile_down;
  logic [NUM_SLOTS-1:0] expired;
  logic [SLOT_W-1:0] scan_slot;
  logic scan_expire;

  // Keep the lowest set bit
  // The prefix OR doubles its span each step, so the depth grows with log N
  // instead of the ripple of an increment.
  function automatic logic [NUM_SLOTS-1:0] lowest_one(logic [NUM_SLOTS-1:0] vector);
    logic [NUM_SLOTS-1:0] below;
    below = vector << 1;
    for (int span = 1; span < NUM_SLOTS; span *= 2) begin
      below |= below << span;
    end
    return vector & ~below;
  endfunction

  function automatic logic [SLOT_W-1:0] encode(logic [NUM_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (onehot[i]) begin
        index = index | SLOT_W'(i);
      end
    end
    return index;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_up_q <= 1'b0;
    end else begin
      tile_up_q <= tile_up;
    end
  end

  assign tile_down = tile_up_q && !tile_up;

  // Pick a slot that neither side uses
  assign free_slots = ~valid & ~tile_busy;
  assign alloc_onehot = lowest_one(free_slots);
  assign alloc_ok = (free_slots != '0);
  assign alloc_slot = encode(alloc_onehot);

  // Look up a response
  assign lookup_valid = valid[lookup_slot];
  assign lookup_src = entry[lookup_slot].src;
  assign lookup_ret = entry[lookup_slot].ret;
  assign lookup_qos = entry[lookup_slot].qos;
  assign lookup_stamp = entry[lookup_slot].stamp;
  assign lookup_expired = expired[lookup_slot];

  // Walk the slots open at a tile reset
  assign walk_onehot = lowest_one(walk_pending);
  assign walk_slot = encode(walk_onehot);
  assign walk_valid = (walk_pending != '0);
  assign walk_src = entry[walk_slot].src;
  assign walk_ret = entry[walk_slot].ret;
  assign walk_qos = entry[walk_slot].qos;
  assign walk_stamp = entry[walk_slot].stamp;
  assign walk_expired = expired[walk_slot];

  // Scan one slot per cycle for a stamp that has left the window
  // A stamp leaves the window only at a slice end, so every open slot is
  // marked within NUM_SLOTS cycles of its expiry, long before the stamp could
  // come round into the window again. A slave that answers late therefore
  // never sends an answer with a stamp that looks fresh.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_slot <= '0;
    end else begin
      scan_slot <= scan_slot + 1'b1;
    end
  end

  assign scan_expire = valid[scan_slot] && !stamp_fresh(entry[scan_slot].stamp, stamp_window);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired <= '0;
    end else begin
      if (scan_expire) begin
        expired[scan_slot] <= 1'b1;
      end
      if (alloc_fire) begin
        expired[alloc_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      walk_pending <= '0;
    end else begin
      if (tile_down) begin
        walk_pending <= walk_pending | valid;
      end else if (walk_valid && walk_ready) begin
        walk_pending[walk_slot] <= 1'b0;
        valid[walk_slot] <= 1'b0;
      end
      if (free_fire) begin
        valid[lookup_slot] <= 1'b0;
      end
      if (alloc_fire) begin
        valid[alloc_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      entry[alloc_slot] <= '{src: alloc_src, ret: alloc_ret, qos: alloc_qos, stamp: alloc_stamp};
    end
  end

endmodule
