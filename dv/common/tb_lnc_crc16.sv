// CRC-16 testbench

module tb_lnc_crc16;

  localparam int WIDTH_COUNT = 7;
  localparam int WIDTHS[WIDTH_COUNT] = '{8, 16, 72, 256, 279, 530, 700};
  localparam int RANDOM_WORDS = 300;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic [WIDTH_COUNT-1:0] done = '0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  for (genvar w = 0; w < WIDTH_COUNT; w++) begin : g_width
    localparam int W = WIDTHS[w];

    logic [W-1:0] data;
    logic [ 15:0] crc;

    lnc_crc16 #(
        .DATA_W(W)
    ) u_dut (
        .data(data),
        .crc (crc)
    );

    // Compute CRC one bit at a time
    function automatic logic [15:0] reference_crc(logic [W-1:0] value);
      logic [15:0] state;
      logic feedback;
      state = 16'hFFFF;
      for (int i = W - 1; i >= 0; i--) begin
        feedback = state[15] ^ value[i];
        state = {state[14:0], 1'b0};
        if (feedback) begin
          state ^= 16'h1021;
        end
      end
      return state;
    endfunction

    // Apply one word and compare
    task automatic check_word(logic [W-1:0] value, logic [15:0] expected, string label);
      @(negedge clk);
      data = value;
      @(posedge clk);
      if (crc !== expected) begin
        errors++;
        $error("width %0d %s: data %h gave %h, expected %h", W, label, value, crc, expected);
      end
    endtask

    initial begin
      logic [W-1:0] value;

      // Check fixed patterns
      check_word('0, reference_crc('0), "zeros");
      check_word('1, reference_crc('1), "ones");
      for (int i = 0; i < W; i++) begin
        value = '0;
        value[i] = 1'b1;
        check_word(value, reference_crc(value), "one-hot");
      end

      // Check random words
      for (int n = 0; n < RANDOM_WORDS; n++) begin
        for (int i = 0; i < W; i += 32) begin
          for (int b = 0; b < 32 && i + b < W; b++) begin
            value[i+b] = 1'($urandom >> b);
          end
        end
        check_word(value, reference_crc(value), "random");
      end
      $display("width %0d: %0d words checked", W, W + 2 + RANDOM_WORDS);
      done[w] = 1'b1;
    end
  end

  // Check published vectors
  initial begin
    @(posedge clk);
    wait (done[2]);
    g_width[2].check_word("123456789", 16'h29B1, "ASCII 123456789");
    $display("published vector checked");
    wait (done[0]);
    g_width[0].check_word("A", 16'hB915, "ASCII A");
    wait (&done);
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("finished at cycle %0d", cycle);
    $display("PASS tb_lnc_crc16");
    $finish;
  end

endmodule
