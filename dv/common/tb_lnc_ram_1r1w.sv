// RAM wrapper testbench

module tb_lnc_ram_1r1w;

  localparam int CONFIG_COUNT = 4;
  localparam int WIDTHS[CONFIG_COUNT] = '{40, 150, 300, 64};
  localparam int DEPTHS[CONFIG_COUNT] = '{64, 100, 20, 192};
  localparam int ACCESS_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CONFIG_COUNT-1:0] done = '0;
  int cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  for (genvar k = 0; k < CONFIG_COUNT; k++) begin : g_config
    localparam int W = WIDTHS[k];
    localparam int D = DEPTHS[k];
    localparam int A = (D > 1) ? $clog2(D) : 1;

    logic wr_en;
    logic [A-1:0] wr_addr;
    logic [W-1:0] wr_data;
    logic rd_en;
    logic [A-1:0] rd_addr;
    logic [W-1:0] rd_data;
    logic [W-1:0] model[D];
    logic written[D];
    int reads = 0;
    int same_address = 0;

    lnc_ram_1r1w #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // Fill a random word
    function automatic logic [W-1:0] random_word();
      logic [W-1:0] value;
      for (int i = 0; i < W; i++) begin
        value[i] = 1'($urandom);
      end
      return value;
    endfunction

    initial begin
      logic expect_valid;
      logic [W-1:0] expected;
      int expected_address;

      wr_en   = 1'b0;
      rd_en   = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;
      for (int i = 0; i < D; i++) begin
        written[i] = 1'b0;
      end
      expect_valid = 1'b0;
      wait (rst_n);

      for (int n = 0; n < ACCESS_CYCLES; n++) begin
        // Drive random accesses, often to one address
        @(negedge clk);
        wr_en   = ($urandom_range(2) != 0);
        rd_en   = ($urandom_range(2) != 0);
        wr_addr = A'($urandom_range(D - 1));
        rd_addr = ($urandom_range(4) == 0) ? wr_addr : A'($urandom_range(D - 1));
        wr_data = random_word();

        // Check the read of the last cycle after the new address has settled
        #1;
        if (expect_valid) begin
          reads++;
          if (rd_data !== expected) begin
            errors++;
            $error("config %0dx%0d: address %0d read %h, expected %h", W, D, expected_address,
                   rd_data, expected);
          end
        end

        // Model the edge, old data on a colliding read
        @(posedge clk);
        expect_valid = rd_en && written[rd_addr];
        expected = model[rd_addr];
        expected_address = int'(rd_addr);
        if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) begin
          same_address++;
        end
        if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end
      end
      $display("config %0dx%0d: %0d reads checked, %0d read the address being written", W, D,
               reads, same_address);
      done[k] = 1'b1;
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("finished at cycle %0d", cycle);
    $display("PASS tb_lnc_ram_1r1w");
    $finish;
  end

endmodule
