// Stream sender syncs and probes

module lnc_axis_ni_send_sync #(
    parameter int CHANNELS = 4,
    localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1,
    localparam int DRAIN_W = lnc_ni_pkg::DRAIN_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic [       15:0] ni_timeout,
    input logic [DRAIN_W-1:0] drain_bound,
    input logic               restarting,
    input logic               restart_done,

    // Channel state and events, one bit per channel
    input logic [CHANNELS-1:0] settled,
    input logic [CHANNELS-1:0] in_msg,
    input logic [CHANNELS-1:0] segment_open,
    input logic [CHANNELS-1:0] opened,
    input logic [CHANNELS-1:0] renewed,
    input logic [CHANNELS-1:0] retried,
    input logic [CHANNELS-1:0] credit_seen,
    input logic [CHANNELS-1:0] credit_taken,
    input logic [CHANNELS-1:0] notice_seen,
    input logic [CHANNELS-1:0] notice_decerr,

    // Syncs to send
    output logic            sync_valid,
    input  logic            sync_ready,
    output logic [CH_W-1:0] sync_channel,

    // Route state
    output logic [CHANNELS-1:0] unreachable,
    output logic [CHANNELS-1:0] route_lost,
    output logic [CHANNELS-1:0] probe_start,
    output logic [CHANNELS-1:0] probed
);

  import lnc_axis_ni_pkg::*;

  localparam int ANSWER_W = 16 + LOST_SYNC_SHIFT + 2;

  logic [CHANNELS-1:0] notice_old;
  logic [DRAIN_W-1:0] notice_age[CHANNELS];
  logic [15:0] sync_timer[CHANNELS];
  logic [15:0] sync_period;
  logic [CHANNELS-1:0] sync_pending;
  logic [CHANNELS-1:0] sync_grant;
  logic sync_sent;
  logic [ANSWER_W-1:0] answer_limit;
  logic [ANSWER_W-1:0] answer_timer[CHANNELS];
  logic [CHANNELS-1:0] answer_wait;

  // Pick a channel that owes a sync
  lnc_rr_arb #(
      .N(CHANNELS)
  ) u_sync_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (sync_pending),
      .advance(sync_sent),
      .grant  (sync_grant)
  );

  always_comb begin
    sync_channel = '0;
    for (int i = 0; i < CHANNELS; i++) begin
      if (sync_grant[i]) begin
        sync_channel = CH_W'(i);
      end
    end
  end

  assign sync_valid  = (sync_pending != '0);
  assign sync_sent   = sync_valid && sync_ready;
  assign sync_period = (ni_timeout == '0) ? 16'd1 : ni_timeout;

  // Time the answer to a sync
  // A receiver answers every sync with a credit packet. A channel with
  // segments out that takes no credit packet for 16 NI_TIMEOUT + 2 B_DRAIN
  // after a sync has lost its return route, and it is marked as after a
  // DECERR. The sixteen sync periods let a shorter loss of credits be repaired.
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      route_lost[i] = answer_wait[i] && (answer_timer[i] >= answer_limit) && !unreachable[i] &&
          !restarting;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_limit <= '1;
      answer_wait  <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        answer_timer[i] <= '0;
      end
    end else begin
      answer_limit <= (ANSWER_W'(ni_timeout) << LOST_SYNC_SHIFT) + ANSWER_W'({drain_bound, 1'b0});
      for (int i = 0; i < CHANNELS; i++) begin
        if (credit_seen[i] || settled[i] || unreachable[i] || restarting || renewed[i]) begin
          answer_wait[i]  <= 1'b0;
          answer_timer[i] <= '0;
        end else if (answer_wait[i]) begin
          if (answer_timer[i] < answer_limit) begin
            answer_timer[i] <= answer_timer[i] + ANSWER_W'(1);
          end
        end else if (sync_sent && sync_channel == CH_W'(i)) begin
          answer_wait[i] <= 1'b1;
        end
      end
    end
  end

  // Probe the route of a marked channel
  // The probe waits for the channel's open segment, which still carries the
  // old generation, and for a notice or retry in the same cycle.
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      probe_start[i] = unreachable[i] && notice_old[i] && !restarting && !sync_pending[i] &&
          !segment_open[i] && !retried[i] && !notice_seen[i];
    end
  end

  // Update the route state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unreachable <= '0;
      probed <= '0;
      notice_old <= '0;
      sync_pending <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        notice_age[i] <= '0;
        sync_timer[i] <= '0;
      end
    end else if (restart_done) begin
      unreachable <= '0;
      probed <= '0;
      sync_pending <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        sync_timer[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CHANNELS; i++) begin
        // Channel switched or retried
        if (renewed[i]) begin
          unreachable[i]  <= 1'b0;
          probed[i]       <= 1'b0;
          sync_pending[i] <= 1'b0;
        end

        // Credit of the generation a probe started, so the route is back
        if (credit_taken[i] && probed[i]) begin
          unreachable[i] <= 1'b0;
          probed[i] <= 1'b0;
        end

        // Mark at a DECERR notice or a lost answer
        if (notice_age[i] >= drain_bound) begin
          notice_old[i] <= 1'b1;
        end else begin
          notice_age[i] <= notice_age[i] + DRAIN_W'(1);
        end
        if (notice_decerr[i] || route_lost[i]) begin
          unreachable[i]  <= 1'b1;
          notice_age[i]   <= '0;
          notice_old[i]   <= 1'b0;
          sync_pending[i] <= 1'b0;
        end

        // Send syncs, also while a message is in progress
        if ((settled[i] && !in_msg[i]) || unreachable[i] || restarting || opened[i]) begin
          sync_timer[i] <= '0;
        end else if (sync_timer[i] + 16'd1 >= sync_period) begin
          sync_timer[i]   <= '0;
          sync_pending[i] <= 1'b1;
        end else begin
          sync_timer[i] <= sync_timer[i] + 16'd1;
        end
        if ((sync_sent && sync_channel == CH_W'(i)) || restarting) begin
          sync_pending[i] <= 1'b0;
        end

        // Start probes
        // The first probe after a mark starts a new generation with full
        // credits, and later ones repeat it.
        if (probe_start[i]) begin
          notice_age[i]   <= '0;
          notice_old[i]   <= 1'b0;
          sync_pending[i] <= 1'b1;
          if (!probed[i]) begin
            probed[i] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
