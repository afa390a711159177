// Arbiter testbench

module tb_lnc_arb;

  localparam int N = 5;
  localparam int PRIO_N = 6;
  localparam int CLASS_W = 2;
  localparam int CLASSES = 1 << CLASS_W;
  localparam int RANDOM_CYCLES = 20000;
  localparam int FAIR_CYCLES = 1000;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [PRIO_N-1:0] prio_req;
  logic [PRIO_N-1:0][CLASS_W-1:0] prio_class;
  logic prio_advance;
  logic [PRIO_N-1:0] prio_grant;
  int cycle = 0;
  int errors = 0;
  int last;
  int prio_last[CLASSES];
  int grant_count[PRIO_N];

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  lnc_rr_arb #(
      .N(N)
  ) u_rr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  lnc_prio_rr_arb #(
      .N      (PRIO_N),
      .CLASS_W(CLASS_W)
  ) u_prio_rr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (prio_req),
      .req_class(prio_class),
      .advance  (prio_advance),
      .grant    (prio_grant)
  );

  // Scan requests after the last winner
  function automatic int model_winner(logic [PRIO_N-1:0] requests, int count, int previous);
    int index;
    for (int k = 1; k <= count; k++) begin
      index = (previous + k) % count;
      if (requests[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Keep only requests of the highest class present
  function automatic logic [PRIO_N-1:0] top_requests(logic [PRIO_N-1:0] requests,
                                                     logic [PRIO_N-1:0][CLASS_W-1:0] classes);
    int top;
    logic [PRIO_N-1:0] result;
    top = -1;
    for (int i = 0; i < PRIO_N; i++) begin
      if (requests[i] && int'(classes[i]) > top) begin
        top = int'(classes[i]);
      end
    end
    for (int i = 0; i < PRIO_N; i++) begin
      result[i] = requests[i] && (int'(classes[i]) == top);
    end
    return result;
  endfunction

  // Compare both arbiters with the model, then step it
  task automatic step_and_check();
    int winner;
    int top;
    logic [PRIO_N-1:0] top_req;
    #1;
    winner = model_winner(PRIO_N'(req), N, last);
    if (grant !== ((winner < 0) ? '0 : N'(1) << winner)) begin
      errors++;
      $error("cycle %0d: round-robin grant %b for request %b, expected input %0d", cycle, grant,
             req, winner);
    end
    top_req = top_requests(prio_req, prio_class);
    top = -1;
    for (int i = 0; i < PRIO_N; i++) begin
      if (top_req[i]) begin
        top = int'(prio_class[i]);
      end
    end
    winner = (top < 0) ? -1 : model_winner(top_req, PRIO_N, prio_last[top]);
    if (prio_grant !== ((winner < 0) ? '0 : PRIO_N'(1) << winner)) begin
      errors++;
      $error("cycle %0d: priority grant %b for request %b, expected input %0d", cycle, prio_grant,
             prio_req, winner);
    end
    @(posedge clk);
    if (advance && grant != '0) begin
      last = $clog2(grant);
    end
    if (prio_advance && winner >= 0) begin
      prio_last[top] = winner;
      grant_count[winner]++;
    end
  endtask

  // Reset both arbiters and the model
  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    prio_req = '0;
    prio_class = '0;
    prio_advance = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last  = N - 1;
    for (int c = 0; c < CLASSES; c++) begin
      prio_last[c] = PRIO_N - 1;
    end
  endtask

  // Clear grant counters
  task automatic clear_counts();
    for (int i = 0; i < PRIO_N; i++) begin
      grant_count[i] = 0;
    end
  endtask

  initial begin
    int expected_share;

    reset_all();

    // Run random requests against the model
    $display("random requests, %0d cycles", RANDOM_CYCLES);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      @(negedge clk);
      req = N'($urandom);
      advance = ($urandom_range(3) != 0);
      prio_req = PRIO_N'($urandom);
      for (int i = 0; i < PRIO_N; i++) begin
        prio_class[i] = CLASS_W'($urandom);
      end
      prio_advance = ($urandom_range(3) != 0);
      step_and_check();
      if (n == RANDOM_CYCLES / 2) begin
        $display("reset in mid-run");
        reset_all();
      end
    end

    // Share grants among constant requests of one class
    $display("fairness with every input requesting");
    clear_counts();
    for (int n = 0; n < FAIR_CYCLES; n++) begin
      @(negedge clk);
      req = '1;
      advance = 1'b1;
      prio_req = '1;
      prio_class = '0;
      prio_advance = 1'b1;
      step_and_check();
    end
    expected_share = FAIR_CYCLES / PRIO_N;
    for (int i = 0; i < PRIO_N; i++) begin
      if (grant_count[i] < expected_share || grant_count[i] > expected_share + 1) begin
        errors++;
        $error("input %0d got %0d of %0d grants", i, grant_count[i], FAIR_CYCLES);
      end
    end

    // Share grants within a class while a higher class comes and goes
    $display("fairness within a class under a busy higher class");
    clear_counts();
    for (int n = 0; n < FAIR_CYCLES; n++) begin
      @(negedge clk);
      prio_req = '1;
      prio_class = '0;
      prio_class[0] = 2'd1;
      prio_class[2] = 2'd1;
      prio_class[4] = 2'd1;
      prio_class[1] = (n % 2 == 0) ? 2'd3 : 2'd0;
      prio_advance = 1'b1;
      step_and_check();
    end
    for (int i = 0; i < PRIO_N; i += 2) begin
      if (grant_count[i] < FAIR_CYCLES / 6 || grant_count[i] > FAIR_CYCLES / 6 + 1) begin
        errors++;
        $error("class 1 input %0d got %0d grants, expected %0d", i, grant_count[i],
               FAIR_CYCLES / 6);
      end
    end
    if (grant_count[1] != FAIR_CYCLES / 2) begin
      errors++;
      $error("class 3 input got %0d grants, expected %0d", grant_count[1], FAIR_CYCLES / 2);
    end
    if (grant_count[3] != 0 || grant_count[5] != 0) begin
      errors++;
      $error("class 0 inputs were granted under higher classes");
    end

    // Hold the pointer while advance is low
    $display("pointer held without advance");
    for (int n = 0; n < 100; n++) begin
      @(negedge clk);
      req = N'($urandom);
      advance = 1'b0;
      prio_req = PRIO_N'($urandom);
      prio_advance = 1'b0;
      step_and_check();
    end

    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("finished at cycle %0d", cycle);
    $display("PASS tb_lnc_arb");
    $finish;
  end

endmodule
