// Tile and channel counters

module lnc_regs_counters
  import lnc_regs_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 14,
    parameter bit STREAM = 1'b0,
    localparam int unsigned CHANNELS = 16,
    localparam int unsigned CHANNEL_COUNTERS = 4,
    localparam int unsigned BLOCK_W = 3
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  counter_t                                         threshold,
    input  logic     [    NUM_COUNTERS-1:0][INCREMENT_W-1:0] increment,
    input  logic     [    NUM_COUNTERS-1:0]                  clear,
    output counter_t [    NUM_COUNTERS-1:0]                  count,
    input  logic     [        CHANNELS-1:0][           31:0] channel_status,
    input  logic     [        CHANNELS-1:0]                  channel_sent,
    input  logic     [        CHANNELS-1:0]                  channel_notice,
    input  logic     [        CHANNELS-1:0]                  channel_skipped,
    input  logic     [        CHANNELS-1:0]                  channel_dropped,
    input  logic     [CHANNEL_COUNTERS-1:0]                  channel_clear,
    input  logic     [         BLOCK_W-1:0]                  read_block,
    input  logic     [                 3:0]                  read_channel,
    output logic     [                31:0]                  read_word,
    output logic                                             limit
);

  localparam int unsigned BLOCKS = CHANNEL_COUNTERS + 1;

  // Channel register blocks, sixteen channels each
  typedef enum int unsigned {
    BLOCK_STATUS  = 0,
    BLOCK_SENT    = 1,
    BLOCK_NOTICE  = 2,
    BLOCK_SKIPPED = 3,
    BLOCK_DROPPED = 4
  } block_e;

  counter_t [NUM_COUNTERS-1:0] count_q;
  counter_t [NUM_COUNTERS-1:0] count_next;
  logic [NUM_COUNTERS-1:0] upper_full_q;
  logic [NUM_COUNTERS-1:0] upper_full_next;
  counter_t threshold_prev_q;
  logic [NUM_COUNTERS-1:0] below_q;
  logic [NUM_COUNTERS-1:0] limit_reached;
  logic [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_event;
  counter_t [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_count;
  logic channel_limit;
  logic [(1 << BLOCK_W)-1:0][CHANNELS-1:0][31:0] channel_view;

  // Step the saturating counters
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_state_t stepped;
      stepped = count_step('{upper_full: upper_full_q[i], value: count_q[i]}, increment[i]);
      if (clear[i]) begin
        count_next[i] = '0;
        upper_full_next[i] = 1'b0;
      end else begin
        count_next[i] = stepped.value;
        upper_full_next[i] = stepped.upper_full;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      upper_full_q <= '0;
    end else begin
      count_q <= count_next;
      upper_full_q <= upper_full_next;
    end
  end

  assign count = count_q;

  // Find limit crossings one cycle after the step
  // A counter crosses when it was below the threshold before the step and is
  // at or above that same threshold after it, so a threshold written below a
  // count already reached raises nothing. Both compares take registers only,
  // to keep the increment and the clear decode off the path to irq. A cleared
  // counter is 0, which is never at or above a threshold it was below.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_prev_q <= '1;
      below_q <= '0;
    end else begin
      threshold_prev_q <= threshold;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        below_q[i] <= count_q[i] < threshold;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      limit_reached[i] = below_q[i] && (count_q[i] >= threshold_prev_q);
    end
  end

  assign limit = |limit_reached || channel_limit;

  // Count channel events
  assign channel_event[BLOCK_SENT-1] = channel_sent;
  assign channel_event[BLOCK_NOTICE-1] = channel_notice;
  assign channel_event[BLOCK_SKIPPED-1] = channel_skipped;
  assign channel_event[BLOCK_DROPPED-1] = channel_dropped;

  if (STREAM) begin : g_channel_counters
    counter_t [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_q;
    counter_t [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_next;
    logic [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_full_q;
    logic [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_full_next;
    logic [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] reached;
    logic [CHANNEL_COUNTERS-1:0][CHANNELS-1:0] channel_below_q;

    // Step the saturating channel counters
    always_comb begin
      for (int k = 0; k < CHANNEL_COUNTERS; k++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          count_state_t stepped;
          stepped = count_step(
            '{upper_full: channel_full_q[k][c], value: channel_q[k][c]},
            INCREMENT_W'(channel_event[k][c])
          );
          if (channel_clear[k]) begin
            channel_next[k][c] = '0;
            channel_full_next[k][c] = 1'b0;
          end else begin
            channel_next[k][c] = stepped.value;
            channel_full_next[k][c] = stepped.upper_full;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        channel_q <= '0;
        channel_full_q <= '0;
      end else begin
        channel_q <= channel_next;
        channel_full_q <= channel_full_next;
      end
    end

    // Find limit crossings one cycle after the step, as for the tile counters
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        channel_below_q <= '0;
      end else begin
        for (int k = 0; k < CHANNEL_COUNTERS; k++) begin
          for (int c = 0; c < CHANNELS; c++) begin
            channel_below_q[k][c] <= channel_q[k][c] < threshold;
          end
        end
      end
    end

    always_comb begin
      for (int k = 0; k < CHANNEL_COUNTERS; k++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          reached[k][c] = channel_below_q[k][c] && (channel_q[k][c] >= threshold_prev_q);
        end
      end
    end

    assign channel_count = channel_q;
    assign channel_limit = |reached;
  end else begin : g_no_channel_counters
    logic unused_channel;
    assign unused_channel = ^{channel_event, channel_clear};
    assign channel_count  = '0;
    assign channel_limit  = 1'b0;
  end

  // Arrange channel registers in blocks
  assign channel_view[BLOCK_STATUS] = channel_status;
  assign channel_view[BLOCK_SENT] = channel_count[BLOCK_SENT-1];
  assign channel_view[BLOCK_NOTICE] = channel_count[BLOCK_NOTICE-1];
  assign channel_view[BLOCK_SKIPPED] = channel_count[BLOCK_SKIPPED-1];
  assign channel_view[BLOCK_DROPPED] = channel_count[BLOCK_DROPPED-1];

  // Read blocks past the last as zero
  for (genvar b = BLOCKS; b < (1 << BLOCK_W); b++) begin : g_channel_spare
    assign channel_view[b] = '0;
  end

  assign read_word = channel_view[read_block][read_channel];

endmodule
