// Register block testbench, stream fields

module tb_lnc_regs_stream;
  timeunit 1ps; timeprecision 1ps;

  localparam int SEGMENT_FLITS = 4;
  localparam int CHANNEL_SEGMENTS = 6;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam logic [11:0] ADDR_STREAM_CFG = 12'h030;
  localparam logic [11:0] ADDR_STREAM_CREDITS = 12'h034;
  localparam logic [11:0] ADDR_STREAM_TIMEOUT = 12'h038;
  localparam logic [11:0] ADDR_CNT_CLEAR = 12'h120;
  localparam logic [11:0] ADDR_CNT_THRESHOLD = 12'h124;
  localparam logic [11:0] ADDR_INT_STATUS = 12'h140;
  localparam logic [11:0] ADDR_STREAM_STATUS = 12'h200;
  localparam logic [11:0] ADDR_STREAM_SKIPPED = 12'h2C0;
  localparam logic [11:0] ADDR_STREAM_DROPPED = 12'h300;
  localparam int DROPPED_BIT = 5;
  localparam int COUNTER_LIMIT_BIT = 3;

  logic clk_tile = 1'b0;
  logic clk_mesh = 1'b0;
  logic rst_tile_n = 1'b0;
  logic rst_mesh_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [4:0] segment_len;
  logic [4:0] stream_credits;
  logic [15:0] stream_timeout;
  logic [15:0][31:0] stream_status = '0;
  int tile_cycles = 0;
  int errors = 0;

  lnc_cfg_if cfg_bus ();

  assign cfg_bus.events = '0;

  // Clocks
  always #(1250) clk_tile = !clk_tile;

  initial begin
    #(137);
    forever #(938) clk_mesh = !clk_mesh;
  end

  // Watchdog
  always @(posedge clk_tile) begin
    tile_cycles++;
    if (tile_cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_lnc_regs_stream: watchdog after %0d tile cycles", tile_cycles);
      $finish;
    end
  end

  lnc_regs #(
      .STREAM          (1'b1),
      .SEGMENT_FLITS   (SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
  ) u_dut (
      .clk_tile        (clk_tile),
      .rst_tile_n      (rst_tile_n),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_paddr     (paddr),
      .s_apb_pwdata    (pwdata),
      .s_apb_prdata    (prdata),
      .s_apb_pready    (pready),
      .s_apb_pslverr   (pslverr),
      .irq             (irq),
      .clk_mesh        (clk_mesh),
      .rst_mesh_n      (rst_mesh_n),
      .tile            ('0),
      .cfg_bus         (cfg_bus),
      .ni_events       ('0),
      .fault_map       ('0),
      .router_dead     (1'b0),
      .soft_link_dead  (),
      .slot_spares_free('0),
      .slot_retired    ('0),
      .slot_port_failed('0),
      .vc_depths       ('0),
      .segment_len     (segment_len),
      .stream_credits  (stream_credits),
      .stream_timeout  (stream_timeout),
      .stream_status   (stream_status)
  );

  function automatic void fail(string text);
    $display("FAIL tb_lnc_regs_stream: %s", text);
    errors++;
  endfunction

  // One APB access
  task automatic access (bit write, logic [11:0] addr, logic [31:0] wdata,
                         output logic [31:0] rdata, output bit error);
    @(posedge clk_tile);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= addr;
    pwdata <= wdata;
    @(posedge clk_tile);
    penable <= 1'b1;
    do @(posedge clk_tile); while (!pready);
    rdata = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Value a register drives toward the NI
  function automatic logic [31:0] driven(logic [11:0] addr);
    case (addr)
      ADDR_STREAM_CFG: return 32'(segment_len);
      ADDR_STREAM_CREDITS: return 32'(stream_credits);
      default: return 32'(stream_timeout);
    endcase
  endfunction

  // Read a field and compare it with the register and the output
  task automatic expect_value(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] rdata;
    logic [31:0] output_value;
    bit error;
    access (1'b0, addr, '0, rdata, error);
    if (error || rdata != value) begin
      fail($sformatf("%s reads %h (PSLVERR %0d), expected %h", what, rdata, error, value));
    end
    repeat (4) @(posedge clk_mesh);
    output_value = driven(addr);
    if (output_value != value) begin
      fail($sformatf("%s drives %h, expected %h", what, output_value, value));
    end
  endtask

  // Write and check the PSLVERR answer
  task automatic write_checked(logic [11:0] addr, logic [31:0] wdata, bit refused, string what);
    logic [31:0] rdata;
    bit error;
    access (1'b1, addr, wdata, rdata, error);
    $display("tb_lnc_regs_stream: %s write %h, PSLVERR %0d", what, wdata, error);
    if (error != refused) begin
      fail($sformatf("%s write %h answered PSLVERR %0d, expected %0d", what, wdata, error, refused
           ));
    end
  endtask

  // Raise the drop pulse of one channel for a number of mesh cycles
  task automatic pulse_dropped(int channel, int cycles);
    @(negedge clk_mesh);
    stream_status[channel][DROPPED_BIT] = 1'b1;
    repeat (cycles) @(negedge clk_mesh);
    stream_status[channel][DROPPED_BIT] = 1'b0;
    repeat (2) @(posedge clk_mesh);
  endtask

  // Read a register and compare it, PSLVERR included
  task automatic expect_read(logic [11:0] addr, logic [31:0] value, bit refused, string what);
    logic [31:0] rdata;
    bit error;
    access (1'b0, addr, '0, rdata, error);
    if (error != refused || (!refused && rdata != value)) begin
      fail($sformatf(
           "%s at %h reads %h (PSLVERR %0d), expected %h (PSLVERR %0d)",
           what,
           addr,
           rdata,
           error,
           value,
           refused
           ));
    end
  endtask

  // Check the drop counters, their clear bit and their limit
  task automatic check_dropped();
    logic [31:0] rdata;
    bit error;
    $display("tb_lnc_regs_stream: STREAM_DROPPED counters");
    for (int c = 0; c < 16; c++) begin
      expect_read(ADDR_STREAM_DROPPED + 12'(4 * c), 0, 1'b0, "STREAM_DROPPED reset");
    end
    expect_read(ADDR_STREAM_DROPPED + 12'h040, 0, 1'b1, "address past STREAM_DROPPED15");
    expect_read(ADDR_STREAM_DROPPED + 12'h0FC, 0, 1'b1, "address past STREAM_DROPPED15");

    // Count one per mesh cycle of the pulse, and keep the bit out of the status
    stream_status[3]  = 32'h1234_1F03;
    stream_status[15] = 32'h0102_0401;
    pulse_dropped(3, 5);
    pulse_dropped(15, 2);
    stream_status[7][DROPPED_BIT] = 1'b1;
    expect_read(ADDR_STREAM_STATUS + 12'(4 * 7), 0, 1'b0, "STREAM_STATUS7 with the drop bit set");
    @(negedge clk_mesh);
    stream_status[7][DROPPED_BIT] = 1'b0;
    expect_read(ADDR_STREAM_STATUS + 12'(4 * 3), 32'h1234_1F03, 1'b0, "STREAM_STATUS3");
    expect_read(ADDR_STREAM_DROPPED + 12'(4 * 3), 5, 1'b0, "STREAM_DROPPED3");
    expect_read(ADDR_STREAM_DROPPED + 12'(4 * 15), 2, 1'b0, "STREAM_DROPPED15");
    expect_read(ADDR_STREAM_SKIPPED + 12'(4 * 3), 0, 1'b0, "STREAM_SKIPPED3");
    access (1'b0, ADDR_STREAM_DROPPED + 12'(4 * 7), '0, rdata, error);
    $display("tb_lnc_regs_stream: STREAM_DROPPED7 %0d after a held bit", rdata);
    if (error || rdata == 0) fail("STREAM_DROPPED7 did not count a held drop bit");

    // The other stream clear bits leave the drop counters alone
    write_checked(ADDR_CNT_CLEAR, 32'h0001_E000, 1'b0, "CNT_CLEAR");
    expect_read(ADDR_STREAM_DROPPED + 12'(4 * 3), 5, 1'b0, "STREAM_DROPPED3 after bits 13 to 16");
    write_checked(ADDR_CNT_CLEAR, 32'h0002_0000, 1'b0, "CNT_CLEAR");
    expect_read(ADDR_CNT_CLEAR, 0, 1'b0, "CNT_CLEAR");
    for (int c = 0; c < 16; c++) begin
      expect_read(ADDR_STREAM_DROPPED + 12'(4 * c), 0, 1'b0, "STREAM_DROPPED after bit 17");
    end

    // A drop counter raises COUNTER_LIMIT at the threshold
    write_checked(ADDR_CNT_THRESHOLD, 32'd3, 1'b0, "CNT_THRESHOLD");
    write_checked(ADDR_INT_STATUS, 32'h0000_001F, 1'b0, "INT_STATUS");
    pulse_dropped(9, 2);
    access (1'b0, ADDR_INT_STATUS, '0, rdata, error);
    if (rdata[COUNTER_LIMIT_BIT]) fail("COUNTER_LIMIT set below the threshold");
    pulse_dropped(9, 1);
    access (1'b0, ADDR_INT_STATUS, '0, rdata, error);
    if (!rdata[COUNTER_LIMIT_BIT])
      fail("STREAM_DROPPED9 at the threshold did not set COUNTER_LIMIT");
    expect_read(ADDR_STREAM_DROPPED + 12'(4 * 9), 3, 1'b0, "STREAM_DROPPED9");
    write_checked(ADDR_CNT_THRESHOLD, 32'hFFFF_FFFF, 1'b0, "CNT_THRESHOLD");
    stream_status = '0;
  endtask

  initial begin
    repeat (5) @(posedge clk_tile);
    rst_tile_n <= 1'b1;
    rst_mesh_n <= 1'b1;
    repeat (20) @(posedge clk_tile);

    // Reset values
    expect_value(ADDR_STREAM_CFG, SEGMENT_FLITS, "STREAM_CFG");
    expect_value(ADDR_STREAM_CREDITS, CHANNEL_SEGMENTS, "STREAM_CREDITS");
    expect_value(ADDR_STREAM_TIMEOUT, 0, "STREAM_TIMEOUT");

    // Credits from 1 to CHANNEL_SEGMENTS, refused outside
    write_checked(ADDR_STREAM_CREDITS, 32'd0, 1'b1, "STREAM_CREDITS");
    write_checked(ADDR_STREAM_CREDITS, 32'(CHANNEL_SEGMENTS + 1), 1'b1, "STREAM_CREDITS");
    write_checked(ADDR_STREAM_CREDITS, 32'h0000_001F, 1'b1, "STREAM_CREDITS");
    expect_value(ADDR_STREAM_CREDITS, CHANNEL_SEGMENTS, "STREAM_CREDITS");
    for (int value = 1; value <= CHANNEL_SEGMENTS; value++) begin
      write_checked(ADDR_STREAM_CREDITS, 32'hFFFF_FFE0 | 32'(value), 1'b0, "STREAM_CREDITS");
      expect_value(ADDR_STREAM_CREDITS, value, "STREAM_CREDITS");
    end

    // Timeout takes 16 bits, reserved bits read 0
    write_checked(ADDR_STREAM_TIMEOUT, 32'hABCD_1234, 1'b0, "STREAM_TIMEOUT");
    expect_value(ADDR_STREAM_TIMEOUT, 32'h0000_1234, "STREAM_TIMEOUT");
    write_checked(ADDR_STREAM_TIMEOUT, 32'h0000_FFFF, 1'b0, "STREAM_TIMEOUT");
    expect_value(ADDR_STREAM_TIMEOUT, 32'h0000_FFFF, "STREAM_TIMEOUT");

    // The other stream field is untouched
    expect_value(ADDR_STREAM_CFG, SEGMENT_FLITS, "STREAM_CFG");

    check_dropped();

    // A tile reset keeps the values, a mesh reset restores them
    rst_tile_n <= 1'b0;
    repeat (5) @(posedge clk_tile);
    rst_tile_n <= 1'b1;
    repeat (20) @(posedge clk_tile);
    expect_value(ADDR_STREAM_CREDITS, CHANNEL_SEGMENTS, "STREAM_CREDITS");
    expect_value(ADDR_STREAM_TIMEOUT, 32'h0000_FFFF, "STREAM_TIMEOUT");
    rst_mesh_n <= 1'b0;
    repeat (5) @(posedge clk_mesh);
    rst_mesh_n <= 1'b1;
    repeat (40) @(posedge clk_tile);
    expect_value(ADDR_STREAM_CREDITS, CHANNEL_SEGMENTS, "STREAM_CREDITS");
    expect_value(ADDR_STREAM_TIMEOUT, 0, "STREAM_TIMEOUT");

    if (errors == 0) $display("PASS tb_lnc_regs_stream");
    else $display("FAIL tb_lnc_regs_stream: %0d errors", errors);
    $finish;
  end

endmodule
