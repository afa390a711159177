// Stream receiver credits and counts

module lnc_axis_ni_recv_report #(
    parameter int CHANNELS = 4,
    parameter int PLACES = 4,
    localparam int SEQ_W = lnc_axis_ni_pkg::SEQUENCE_W,
    localparam int GEN_W = lnc_axis_ni_pkg::GEN_W,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W
) (
    input logic clk,
    input logic rst_n,

    // Channel state
    input lnc_pkg::coord_t                key_src   [CHANNELS],
    input logic            [ EPOCH_W-1:0] key_epoch [CHANNELS],
    input logic            [   GEN_W-1:0] key_gen   [CHANNELS],
    input logic            [   SEQ_W-1:0] total     [CHANNELS],
    input logic            [   SEQ_W-1:0] head_seq  [CHANNELS],
    input logic            [  PLACES-1:0] slot_valid[CHANNELS],
    input logic            [CHANNELS-1:0] gap,

    // Credit packets to inject
    input  logic                          [CHANNELS-1:0] credit_req,
    output logic                          [CHANNELS-1:0] credit_grant,
    output logic                                         credit_valid,
    input  logic                                         credit_ready,
    output lnc_axis_ni_pkg::packet_desc_t                credit_desc,

    // Skipped and dropped segments
    input logic [CHANNELS-1:0] skip,
    input logic [CHANNELS-1:0] drop_arrival,
    input logic [CHANNELS-1:0] drop_delivery,
    input logic [CHANNELS-1:0] drop_reset,

    // Events and status
    output logic [lnc_pkg::NI_EVENT_W-1:0] timeout_event,
    output logic [CHANNELS-1:0]            skip_event,
    output logic [CHANNELS-1:0]            drop_event,
    output logic [CHANNELS-1:0][SEQ_W-1:0] status_seq,
    output logic [CHANNELS-1:0]            status_gap
);

  import lnc_axis_ni_pkg::*;

  localparam int DROP_BACKLOG_W = 8;

  if ($clog2(CHANNELS + 1) > lnc_pkg::NI_EVENT_W) begin : g_skip_width_error
    $error("CHANNELS is too large for the NI's event count");
  end

  logic [DROP_BACKLOG_W-1:0] drop_backlog[CHANNELS];
  logic [CHANNELS-1:0] drop_arrival_q;
  logic [CHANNELS-1:0] drop_delivery_q;
  logic [CHANNELS-1:0] drop_reset_q;
  logic [DROP_BACKLOG_W-1:0] reset_places_q[CHANNELS];

  // Return credits
  lnc_rr_arb #(
      .N(CHANNELS)
  ) u_credit_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (credit_req),
      .advance(credit_valid && credit_ready),
      .grant  (credit_grant)
  );

  always_comb begin
    credit_desc = '0;
    for (int i = 0; i < CHANNELS; i++) begin
      if (credit_grant[i]) begin
        credit_desc.dst = key_src[i];
        credit_desc.channel = TID_W'(i);
        credit_desc.epoch = key_epoch[i];
        credit_desc.gen = key_gen[i];
        credit_desc.seq = total[i];
      end
    end
  end

  assign credit_valid = (credit_req != '0);

  // Count skipped segments
  // The counter takes the skips of all channels in a cycle together, so no
  // count waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_event <= '0;
      skip_event <= '0;
    end else begin
      timeout_event <= lnc_pkg::NI_EVENT_W'($countones(skip));
      skip_event <= skip;
    end
  end

  // Count dropped segments
  // Drops on arrival, at delivery and by a key reset can fall in the same
  // cycle, so each channel keeps a backlog that its counter takes one a cycle.
  // The backlog cannot wrap, because every arriving segment is dropped at most
  // once, at most one arrives in a cycle and at most PLACES wait in places, so
  // it stays below PLACES + 3. The drops are registered before the backlog's
  // adder, because the arrival's header checks decide them late in the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_arrival_q <= '0;
      drop_delivery_q <= '0;
      drop_reset_q <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        reset_places_q[i] <= '0;
      end
    end else begin
      drop_arrival_q <= drop_arrival;
      drop_delivery_q <= drop_delivery;
      drop_reset_q <= drop_reset;
      for (int i = 0; i < CHANNELS; i++) begin
        reset_places_q[i] <= DROP_BACKLOG_W'($countones(slot_valid[i]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CHANNELS; i++) begin
        drop_backlog[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CHANNELS; i++) begin
        drop_backlog[i] <= drop_backlog[i] +
            DROP_BACKLOG_W'(drop_arrival_q[i]) +
            DROP_BACKLOG_W'(drop_delivery_q[i]) +
            (drop_reset_q[i] ? reset_places_q[i] : '0) -
            DROP_BACKLOG_W'(drop_backlog[i] != '0);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      drop_event[i] = (drop_backlog[i] != '0);
    end
  end

  // Report channel state
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      status_seq[i] = head_seq[i];
      status_gap[i] = gap[i];
    end
  end

endmodule
