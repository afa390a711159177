// SECDED testbench

module tb_lnc_secded;

  localparam int WIDTH_COUNT = 5;
  localparam int WIDTHS[WIDTH_COUNT] = '{64, 72, 279, 530, 560};
  localparam int DATA_WORDS = 3;
  localparam int RANDOM_PAIRS = 2500;
  localparam int EXHAUSTIVE_PAIRS_MAX = 80;
  localparam int WATCHDOG_CYCLES = 200000;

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

  // Count check bits of the extended Hamming code
  function automatic int check_width(int data_w);
    int hamming;
    hamming = 0;
    while ((2 ** hamming) < data_w + hamming + 1) begin
      hamming++;
    end
    return hamming + 1;
  endfunction

  for (genvar w = 0; w < WIDTH_COUNT; w++) begin : g_width
    localparam int W = WIDTHS[w];
    localparam int C = check_width(W);
    localparam int H = C - 1;
    localparam int N = W + C;

    logic [W-1:0] data;
    logic [C-1:0] check;
    logic [W-1:0] received_data;
    logic [C-1:0] received_check;
    logic [W-1:0] corrected;
    logic single_error;
    logic double_error;
    int singles = 0;
    int doubles = 0;

    lnc_secded_enc #(
        .DATA_W(W)
    ) u_enc (
        .data (data),
        .check(check)
    );

    lnc_secded_dec #(
        .DATA_W(W)
    ) u_dec (
        .data_in     (received_data),
        .check_in    (received_check),
        .data_out    (corrected),
        .single_error(single_error),
        .double_error(double_error)
    );

    // Encode by laying the word out at Hamming positions
    function automatic logic [C-1:0] reference_check(logic [W-1:0] value);
      logic [C-1:0] result;
      int position;
      int index;
      result = '0;
      position = 1;
      index = 0;
      while (index < W) begin
        if ((position & (position - 1)) != 0) begin
          for (int j = 0; j < H; j++) begin
            if (position[j]) begin
              result[j] ^= value[index];
            end
          end
          index++;
        end
        position++;
      end
      result[H] = ^{value, result[H-1:0]};
      return result;
    endfunction

    // Fill a random word
    function automatic logic [W-1:0] random_word();
      logic [W-1:0] value;
      for (int i = 0; i < W; i++) begin
        value[i] = 1'($urandom);
      end
      return value;
    endfunction

    // Flip one bit of the stored word, data first
    function automatic logic [N-1:0] flip(logic [N-1:0] word, int bit_index);
      word[bit_index] = ~word[bit_index];
      return word;
    endfunction

    // Decode a corrupted word and compare
    task automatic check_decode(logic [N-1:0] stored, int flipped, string label);
      @(negedge clk);
      {received_check, received_data} = stored;
      @(posedge clk);
      case (flipped)
        0: begin
          if (corrected !== data || single_error !== 1'b0 || double_error !== 1'b0) begin
            errors++;
            $error("width %0d %s: clean word flagged or changed", W, label);
          end
        end
        1: begin
          if (corrected !== data || single_error !== 1'b1 || double_error !== 1'b0) begin
            errors++;
            $error("width %0d %s: single error not corrected (single %b double %b)", W, label,
                   single_error, double_error);
          end
        end
        default: begin
          if (corrected !== received_data || single_error !== 1'b0 || double_error !== 1'b1) begin
            errors++;
            $error("width %0d %s: double error not flagged or data changed (single %b double %b)",
                   W, label, single_error, double_error);
          end
        end
      endcase
    endtask

    initial begin
      logic [N-1:0] stored;
      int first;
      int second;

      for (int n = 0; n < DATA_WORDS; n++) begin
        @(negedge clk);
        case (n)
          0: data = '0;
          1: data = '1;
          default: data = random_word();
        endcase

        // Check encoder against the reference
        @(posedge clk);
        if (check !== reference_check(data)) begin
          errors++;
          $error("width %0d: check bits %b, expected %b", W, check, reference_check(data));
        end
        stored = {check, data};

        // Decode the clean word
        check_decode(stored, 0, "clean");

        // Flip every single bit
        for (int i = 0; i < N; i++) begin
          check_decode(flip(stored, i), 1, "single");
          singles++;
        end

        // Flip bit pairs
        if (N <= EXHAUSTIVE_PAIRS_MAX) begin
          for (int i = 0; i < N; i++) begin
            for (int j = i + 1; j < N; j++) begin
              check_decode(flip(flip(stored, i), j), 2, "double");
              doubles++;
            end
          end
        end else begin
          for (int k = 0; k < RANDOM_PAIRS; k++) begin
            first  = $urandom_range(N - 1);
            second = (first + 1 + $urandom_range(N - 2)) % N;
            check_decode(flip(flip(stored, first), second), 2, "double");
            doubles++;
          end
        end
      end

      // Check random words without errors
      for (int n = 0; n < 200; n++) begin
        @(negedge clk);
        data = random_word();
        @(posedge clk);
        if (check !== reference_check(data)) begin
          errors++;
          $error("width %0d: check bits %b, expected %b", W, check, reference_check(data));
        end
        check_decode({check, data}, 0, "clean random");
      end

      $display("width %0d: %0d check bits, %0d single and %0d double errors checked", W, C,
               singles, doubles);
      done[w] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("finished at cycle %0d", cycle);
    $display("PASS tb_lnc_secded");
    $finish;
  end

endmodule
