// Asynchronous FIFO testbench

module tb_lnc_cdc_fifo;

  localparam int WIDTH = 32;
  localparam int DEPTH = 8;
  localparam int PHASES = 14;
  localparam int PHASE_WR_CYCLES = 15000;
  localparam int DRAIN_CYCLES_MAX = 2000;
  localparam int RESET_SEEN_CYCLES = 60;
  localparam int SYNC_CYCLES = 3;
  localparam int WATCHDOG_CYCLES = 1000000;

  typedef struct {
    logic [WIDTH-1:0] data;
    int epoch;
  } entry_t;

  // Clock half periods in picoseconds for each phase
  int wr_halves[PHASES] = '{938, 1250, 938, 500, 3500, 1100, 938, 2000, 1250, 0, 0, 0, 0, 0};
  int rd_halves[PHASES] = '{1250, 938, 938, 3500, 500, 1300, 1001, 2000, 1250, 0, 0, 0, 0, 0};

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic wr_side_up;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [WIDTH-1:0] rd_data;
  logic rd_side_up;

  int wr_half = 938;
  int rd_half = 1250;
  int wr_cycle = 0;
  int rd_cycle = 0;
  int errors = 0;

  // Traffic and reset settings, changed per phase
  int write_percent = 70;
  int read_percent = 70;
  bit resets_on = 1'b0;
  bit wr_resets_on = 1'b1;
  bit rd_resets_on = 1'b1;

  // Scoreboard
  entry_t expected[$];
  realtime epoch_end[$];
  int wr_epoch = 0;
  logic [WIDTH-1:0] next_data = '0;
  bit wr_up_last = 1'b0;
  bit rd_up_last = 1'b0;
  int written = 0;
  int read_count = 0;
  int purged = 0;
  int wr_resets = 0;
  int rd_resets = 0;
  realtime wr_reset_time = -1;
  realtime rd_reset_time = -1;
  realtime wr_reset_since = -1;
  realtime rd_reset_since = -1;
  realtime rd_seen_down = -1;
  realtime wr_seen_down = -1;
  int first_cycle_writes = 0;
  int first_cycle_reads = 0;

  lnc_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk    (wr_clk),
      .wr_rst_n  (wr_rst_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_side_up(wr_side_up),
      .rd_clk    (rd_clk),
      .rd_rst_n  (rd_rst_n),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd_data   (rd_data),
      .rd_side_up(rd_side_up)
  );

  lnc_vr_chk #(
      .WIDTH(WIDTH)
  ) u_rd_vr_chk (
      .clk  (rd_clk),
      .rst_n(rd_rst_n && rd_side_up),
      .valid(rd_valid),
      .ready(rd_ready),
      .data (rd_data)
  );

  // Generate clocks
  /* verilator lint_off ZERODLY */
  always begin
    #(wr_half);
    wr_clk = ~wr_clk;
  end

  always begin
    #(rd_half);
    rd_clk = ~rd_clk;
  end
  /* verilator lint_on ZERODLY */

  // Stop a hung run
  always @(posedge wr_clk) begin
    wr_cycle++;
    if (wr_cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d write clock cycles", wr_cycle);
    end
  end

  always @(posedge rd_clk) begin
    rd_cycle++;
  end

  // Record writes and retire the epoch when the write side goes down
  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      expected.push_back('{data: wr_data, epoch: wr_epoch});
      written++;
      if (!wr_up_last) begin
        first_cycle_writes++;
      end
    end
    if (wr_up_last && !wr_side_up) begin
      epoch_end.push_back($realtime);
      wr_epoch++;
    end
    wr_up_last = wr_side_up;

    // Check the write side is down during a reset of either side
    if (wr_ready && (!wr_rst_n || (!rd_rst_n && rd_reset_since >= 0 &&
        $realtime - rd_reset_since > crossing_time(
            rd_half, wr_half
        )))) begin
      errors++;
      $error("write ready while a side is in reset");
    end

    // Check a read side reset reaches this side
    if (!wr_side_up && rd_reset_time >= 0 && $realtime > rd_reset_time + 2 * rd_half + 4 * wr_half) begin
      wr_seen_down = $realtime;
    end
    if (rd_reset_time >= 0 && wr_seen_down < rd_reset_time &&
        $realtime - rd_reset_time > RESET_SEEN_CYCLES * 2 * (wr_half + rd_half)) begin
      errors++;
      $error("read side reset at %0t never took the write side down", rd_reset_time);
      rd_reset_time = -1;
    end

    // Offer the next word, holding an offer that waits
    if (!(wr_valid && !wr_ready && wr_side_up)) begin
      if (wr_valid && wr_ready) begin
        next_data <= next_data + 1'b1;
        wr_data   <= next_data + 1'b1;
      end else begin
        wr_data <= next_data;
      end
      wr_valid <= ($urandom_range(99) < write_percent);
    end
  end

  // Drop words that a reset has made stale and that were not read
  function automatic void drop_stale(logic [WIDTH-1:0] data);
    while (expected.size() > 0 && expected[0].epoch < wr_epoch && expected[0].data !== data) begin
      void'(expected.pop_front());
      purged++;
    end
  endfunction

  // Check reads against the oldest word still owed
  // A word written before a write side reset may still be read until the
  // reset has crossed, which takes at most the synchronizer delay after the
  // write side went down. A stale word read any later is an error.
  always @(posedge rd_clk) begin
    entry_t head;
    if (rd_valid && rd_ready) begin
      read_count++;
      if (!rd_up_last) begin
        first_cycle_reads++;
      end
      drop_stale(rd_data);
      if (expected.size() == 0) begin
        errors++;
        $error("read %h with nothing owed", rd_data);
      end else begin
        head = expected.pop_front();
        if (rd_data !== head.data) begin
          errors++;
          $error("read %h, expected %h (epoch %0d, current %0d)", rd_data, head.data, head.epoch,
                 wr_epoch);
        end else if (head.epoch < wr_epoch && $realtime > epoch_end[head.epoch] + 2 * SYNC_CYCLES * rd_half) begin
          errors++;
          $error("read %h from before the write side reset at %0t", rd_data, epoch_end[head.epoch]);
        end
      end
    end
    rd_up_last = rd_side_up;

    // Check the read side is down during a reset of either side
    if (rd_valid && (!rd_rst_n || (!wr_rst_n && wr_reset_since >= 0 &&
        $realtime - wr_reset_since > crossing_time(
            wr_half, rd_half
        )))) begin
      errors++;
      $error("read valid while a side is in reset");
    end

    // Check a write side reset reaches this side
    if (!rd_side_up && wr_reset_time >= 0 && $realtime > wr_reset_time + 2 * wr_half + 4 * rd_half) begin
      rd_seen_down = $realtime;
    end
    if (wr_reset_time >= 0 && rd_seen_down < wr_reset_time &&
        $realtime - wr_reset_time > RESET_SEEN_CYCLES * 2 * (wr_half + rd_half)) begin
      errors++;
      $error("write side reset at %0t never took the read side down", wr_reset_time);
      wr_reset_time = -1;
    end

    rd_ready <= ($urandom_range(99) < read_percent);
  end

  // Bound the time a reset takes to reach the other side
  // The reset is sampled one source cycle after it is driven. The
  // synchronizer, which may resolve one cycle late, and the masking of ready or
  // valid take one destination cycle more than its length.
  function automatic realtime crossing_time(int source_half, int destination_half);
    return 2 * source_half + 2 * (SYNC_CYCLES + 1) * destination_half;
  endfunction

  // Pulse the write side reset
  task automatic pulse_wr_reset(int cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    wr_reset_time  = $realtime;
    wr_reset_since = $realtime;
    wr_resets++;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    wr_reset_since = -1;
  endtask

  // Pulse the read side reset
  task automatic pulse_rd_reset(int cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    rd_reset_time  = $realtime;
    rd_reset_since = $realtime;
    rd_resets++;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    rd_reset_since = -1;
  endtask

  // Pick a reset length, mostly single cycles
  function automatic int reset_length();
    case ($urandom_range(
        3
    ))
      0, 1: return 1;
      2: return $urandom_range(2, 4);
      default: return $urandom_range(5, 40);
    endcase
  endfunction

  // Draw random resets on the write side
  initial begin
    forever begin
      @(posedge wr_clk);
      if (resets_on && wr_resets_on && $urandom_range(399) == 0) begin
        pulse_wr_reset(reset_length());
        // Hit the handshake again while it runs
        if ($urandom_range(2) == 0) begin
          repeat ($urandom_range(1, 12)) @(posedge wr_clk);
          pulse_wr_reset(1);
        end
      end
    end
  end

  // Draw random resets on the read side
  initial begin
    forever begin
      @(posedge rd_clk);
      if (resets_on && rd_resets_on && $urandom_range(399) == 0) begin
        pulse_rd_reset(reset_length());
        if ($urandom_range(2) == 0) begin
          repeat ($urandom_range(1, 12)) @(posedge rd_clk);
          pulse_rd_reset(1);
        end
      end
    end
  end

  // Wait until both sides are up and every owed word has been read
  task automatic drain(string label);
    int cycles;
    resets_on = 1'b0;
    write_percent = 0;
    read_percent = 100;
    cycles = 0;
    while (!(wr_side_up && rd_side_up && !rd_valid && !wr_valid)) begin
      @(posedge rd_clk);
      cycles++;
      if (cycles > DRAIN_CYCLES_MAX) begin
        $fatal(1, "%s: no drain after %0d cycles, %0d words owed, sides up %b %b", label, cycles,
               expected.size(), wr_side_up, rd_side_up);
      end
    end
    repeat (20) @(posedge rd_clk);
    drop_stale('x);
    if (expected.size() != 0 || rd_valid) begin
      errors++;
      $error("%s: %0d words left after drain", label, expected.size());
    end
  endtask

  // Run one clock setting with random traffic
  task automatic run_phase(int phase);
    int target;
    if (wr_halves[phase] == 0) begin
      wr_half = $urandom_range(400, 4000);
      rd_half = $urandom_range(400, 4000);
    end else begin
      wr_half = wr_halves[phase];
      rd_half = rd_halves[phase];
    end
    write_percent = $urandom_range(20, 100);
    read_percent = $urandom_range(20, 100);
    wr_resets_on = (phase % 3 != 1);
    rd_resets_on = (phase % 3 != 2);
    resets_on = 1'b1;
    $display("phase %0d: write period %0d ps, read period %0d ps, write %0d%%, read %0d%%", phase,
             2 * wr_half, 2 * rd_half, write_percent, read_percent);
    target = wr_cycle + PHASE_WR_CYCLES;
    while (wr_cycle < target) begin
      @(posedge wr_clk);
    end
    drain($sformatf("phase %0d", phase));
    $display("phase %0d done: %0d written, %0d read, %0d dropped by reset, %0d/%0d resets", phase,
             written, read_count, purged, wr_resets, rd_resets);
  endtask

  initial begin
    // Start both sides in reset
    repeat (4) @(posedge wr_clk);
    repeat (4) @(posedge rd_clk);
    fork
      begin
        @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end
      begin
        @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
    join
    drain("start");

    // Run traffic without resets
    write_percent = 80;
    read_percent  = 60;
    $display("traffic without resets");
    repeat (3000) @(posedge wr_clk);
    drain("no resets");
    if (purged != 0 || written != read_count) begin
      errors++;
      $error("%0d written, %0d read without resets", written, read_count);
    end

    // Reset both sides at once and overlapped
    $display("overlapping resets");
    write_percent = 90;
    read_percent  = 50;
    repeat (200) @(posedge wr_clk);
    fork
      pulse_wr_reset(1);
      pulse_rd_reset(1);
    join
    repeat (200) @(posedge wr_clk);
    fork
      pulse_wr_reset(30);
      begin
        repeat (5) @(posedge rd_clk);
        pulse_rd_reset(3);
      end
    join
    repeat (200) @(posedge wr_clk);
    fork
      pulse_rd_reset(50);
      begin
        repeat (10) @(posedge wr_clk);
        pulse_wr_reset(1);
      end
    join
    drain("overlapping resets");

    // Run random phases
    for (int phase = 0; phase < PHASES; phase++) begin
      run_phase(phase);
    end

    if (wr_resets == 0 || rd_resets == 0 || first_cycle_writes == 0 || first_cycle_reads == 0) begin
      errors++;
      $error("coverage hole: %0d/%0d resets, %0d/%0d first-cycle writes/reads", wr_resets,
             rd_resets, first_cycle_writes, first_cycle_reads);
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d written, %0d read, %0d dropped by %0d write and %0d read resets", written,
             read_count, purged, wr_resets, rd_resets);
    $display("%0d writes and %0d reads in the first cycle after coming up", first_cycle_writes,
             first_cycle_reads);
    $display("PASS tb_lnc_cdc_fifo");
    $finish;
  end

endmodule
