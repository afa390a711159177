// Event counts of the probe unit

module lnc_probe_events #(
    parameter int unsigned NCTX = 4
) (
    input logic clk,
    input logic rst_n,

    // Outcome of the step in stage 4
    input logic fire,
    input logic launched,
    input logic nack,
    input logic kill,

    // Notice and drop pulses of every switch context
    input logic [lnc_pkg::NUM_PORTS-1:0][NCTX-1:0] context_noticed,
    input logic [lnc_pkg::NUM_PORTS-1:0][NCTX-1:0] context_dropped,

    output lnc_pkg::probe_events_t events
);
  import lnc_pkg::*;

  localparam int DROPS_W = $clog2(NUM_PORTS * NCTX + 1);
  localparam int DROPS_MAX = (1 << EVENT_COUNT_W) - 1;

  logic [NUM_PORTS-1:0] noticed_q;
  logic [NUM_PORTS-1:0][NCTX-1:0] dropped_q;
  logic [EVENT_COUNT_W-1:0] notice_count;
  logic [DROPS_W-1:0] drops;
  logic [EVENT_COUNT_W-1:0] drop_count;

  // Register the notice and drop pulses of every context
  // The notice pulse follows the allocator's late grant, so the counts are
  // taken a cycle later from registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noticed_q <= '0;
      dropped_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        noticed_q[p] <= context_noticed[p] != '0;
      end
      dropped_q <= context_dropped;
    end
  end

  // Count notices and drops of every context
  // A port sends at most one notice a cycle. Drops saturate at the count's
  // largest value, which needs more dropping contexts in one cycle than a
  // link death can end.
  always_comb begin
    notice_count = '0;
    drops = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      notice_count += EVENT_COUNT_W'(noticed_q[p]);
      for (int k = 0; k < NCTX; k++) begin
        drops += DROPS_W'(dropped_q[p][k]);
      end
    end
    drop_count = (drops > DROPS_W'(DROPS_MAX)) ? '1 : EVENT_COUNT_W'(drops);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.launched <= fire && launched;
      events.nack <= fire && nack;
      events.kill <= fire && kill;
      events.decerr_notice <= notice_count;
      events.class1_dropped <= drop_count;
    end
  end

endmodule
