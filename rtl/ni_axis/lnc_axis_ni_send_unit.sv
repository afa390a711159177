// Stream sender unit queue

module lnc_axis_ni_send_unit #(
    parameter int FLIT_W = 256,
    parameter int SEGMENT_FLITS = 4,
    localparam int UNIT_W = lnc_axis_ni_pkg::unit_width(FLIT_W),
    localparam int UNIT_COUNT_W = $clog2(2 * SEGMENT_FLITS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Beats of the open segment
    input  logic                               take,
    input  logic [lnc_axis_ni_pkg::DATA_W-1:0] data,
    input  logic [lnc_axis_ni_pkg::KEEP_W-1:0] keep,
    input  logic                               last,
    input  logic                               segment_end,
    input  logic                               close,
    output logic                               full,
    output logic                               push,

    // Units to inject
    output logic                    unit_valid,
    input  logic                    unit_ready,
    output logic [      UNIT_W-1:0] unit_data,
    output logic [UNIT_COUNT_W-1:0] unit_count
);

  import lnc_axis_ni_pkg::*;

  localparam int G = beats_per_unit(FLIT_W);
  localparam int BEAT_W = (G > 1) ? $clog2(G + 1) : 1;

  logic [BEAT_W-1:0] acc_beats;
  logic [G-1:0][DATA_W-1:0] acc_data;
  logic [G-1:0][KEEP_W-1:0] acc_keep;
  logic [BEAT_W-1:0] new_beats;
  logic [UNIT_W-1:0] unit_in;
  logic unit_in_ready;

  // Fill the unit
  assign new_beats = acc_beats + BEAT_W'(1);
  assign full = (new_beats == BEAT_W'(G));
  assign push = (take && (full || last || segment_end)) || (close && (acc_beats != '0));

  always_comb begin
    logic [G-1:0][DATA_W-1:0] unit_beats;
    logic [G-1:0][KEEP_W-1:0] unit_keep;
    logic [BEAT_W-1:0] beats;
    unit_beats = acc_data;
    unit_keep = acc_keep;
    beats = acc_beats;
    if (take) begin
      unit_beats[acc_beats] = data;
      unit_keep[acc_beats] = keep;
      beats = new_beats;
    end
    unit_in = '0;
    unit_in[BEATS_LSB+:8] = 8'(beats);
    for (int b = 0; b < G; b++) begin
      unit_in[KEEP_W*b+:KEEP_W] = unit_keep[b];
      unit_in[CHUNK_W*(b+1)+:DATA_W] = unit_beats[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_beats <= '0;
      acc_data  <= '0;
      acc_keep  <= '0;
    end else begin
      if (take) begin
        acc_data[acc_beats] <= data;
        acc_keep[acc_beats] <= keep;
      end
      if (push) begin
        acc_beats <= '0;
      end else if (take) begin
        acc_beats <= new_beats;
      end
    end
  end

  // Queue whole units
  lnc_axi_ni_fifo #(
      .WIDTH   (UNIT_W),
      .DEPTH   (2 * SEGMENT_FLITS),
      .RESERVED(1'b1)
  ) u_units (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_ready (unit_in_ready),
      .in_data  (unit_in),
      .out_valid(unit_valid),
      .out_ready(unit_ready),
      .out_data (unit_data),
      .count    (unit_count)
  );

endmodule
