// Target exclusive ID pairing

module lnc_axi_ni_exclusive #(
    parameter  int ENTRIES   = 4,
    localparam int SLOT_W    = lnc_ni_pkg::TARGET_ID_W,
    localparam int NUM_SLOTS = lnc_ni_pkg::NUM_SLOTS,
    localparam int ID_W      = lnc_ni_pkg::ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_up,

    // Look up the initiator thread of a request at its tail
    input  lnc_pkg::coord_t              src,
    input  logic            [  ID_W-1:0] id,
    output logic                         paired,
    output logic            [SLOT_W-1:0] paired_id,

    // Queued exclusive reads and paired exclusive writes
    input logic              reserve,
    input logic [SLOT_W-1:0] reserve_slot,
    input logic              claim,
    input logic [SLOT_W-1:0] claim_slot,

    // Write responses
    input  logic              response_valid,
    input  logic [SLOT_W-1:0] response_id,
    output logic [SLOT_W-1:0] response_slot,

    // IDs kept from reuse
    output logic [NUM_SLOTS-1:0] held
);

  import lnc_pkg::*;

  localparam int INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  typedef struct packed {
    coord_t            src;
    logic [ID_W-1:0]   id;
    logic [SLOT_W-1:0] slot;
  } reservation_t;

  typedef struct packed {
    logic [SLOT_W-1:0] id;
    logic [SLOT_W-1:0] slot;
  } loan_t;

  logic [ENTRIES-1:0] reserved;
  reservation_t reservation[ENTRIES];
  logic [ENTRIES-1:0] lent;
  loan_t loan[ENTRIES];
  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] free_reservation;
  logic [ENTRIES-1:0] free_loan;
  logic [ENTRIES-1:0] loan_hit;
  logic [INDEX_W-1:0] victim;
  logic [INDEX_W-1:0] reserve_index;
  logic [INDEX_W-1:0] loan_index;

  // Find the thread's reservation
  always_comb begin
    paired_id = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      hit[e] = reserved[e] && (reservation[e].src == src) && (reservation[e].id == id);
      if (hit[e]) begin
        paired_id = reservation[e].slot;
      end
    end
  end

  // Pair only while a loan entry is free
  // A write that finds none fails, which the exclusive protocol allows.
  assign free_loan = ~lent;
  assign paired = (hit != '0) && (free_loan != '0);

  // Pick entries
  always_comb begin
    free_reservation = ~reserved;
    reserve_index = victim;
    loan_index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (free_reservation[e]) begin
        reserve_index = INDEX_W'(e);
      end
      if (free_loan[e]) begin
        loan_index = INDEX_W'(e);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (hit[e]) begin
        reserve_index = INDEX_W'(e);
      end
    end
  end

  // Map a write response back to its slot
  always_comb begin
    response_slot = response_id;
    for (int e = 0; e < ENTRIES; e++) begin
      loan_hit[e] = lent[e] && (loan[e].id == response_id);
      if (loan_hit[e]) begin
        response_slot = loan[e].slot;
      end
    end
  end

  // Keep reserved and lent IDs from reuse
  always_comb begin
    held = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (reserved[e]) begin
        held[reservation[e].slot] = 1'b1;
      end
      if (lent[e]) begin
        held[loan[e].id] = 1'b1;
      end
    end
  end

  // Update reservations and loans
  // Reservations end with the mesh side, because the requests behind them are
  // dropped. Loans end only with their write response, which the slave still
  // owes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      lent <= '0;
      victim <= '0;
    end else begin
      if (!mesh_up) begin
        reserved <= '0;
      end else if (reserve) begin
        reserved[reserve_index] <= 1'b1;
        if (free_reservation == '0 && hit == '0) begin
          victim <= (int'(victim) == ENTRIES - 1) ? '0 : victim + INDEX_W'(1);
        end
      end else if (claim && paired) begin
        reserved <= reserved & ~hit;
        lent[loan_index] <= 1'b1;
      end
      if (response_valid) begin
        lent <= lent & ~loan_hit;
        if (claim && paired) begin
          lent[loan_index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      reservation[reserve_index] <= '{src: src, id: id, slot: reserve_slot};
    end
    if (claim && paired) begin
      loan[loan_index] <= '{id: paired_id, slot: claim_slot};
    end
  end

endmodule
