// Two-port RAM wrapper

module lnc_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Read data is valid only in the cycle after rd_en, and a read of the word
  // written at the same edge returns the old word. Users that need the new
  // word bypass it themselves.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int MACRO_WORDS = 64;
  localparam int MACRO_BITS = 64;
  localparam int MACRO_ADDR_W = 6;
  localparam int SLICES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int BANKS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int WORD_ADDR_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
  localparam int BANK_W = (BANKS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int BANK_SLOTS = 1 << BANK_W;
  localparam int PADDED_W = SLICES * MACRO_BITS;

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];
    logic unused_rst_n;

    // Keep the reset port for the checker and the macro build
    assign unused_rst_n = rst_n;

    // Write word
    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    // Read word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= memory[rd_addr];
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [BANK_W-1:0] wr_bank;
    logic [BANK_W-1:0] rd_bank;
    logic [BANK_W-1:0] rd_bank_q;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [PADDED_W-1:0] bank_data[BANK_SLOTS];

    // Split addresses
    assign wr_word = MACRO_ADDR_W'(wr_addr[WORD_ADDR_W-1:0]);
    assign rd_word = MACRO_ADDR_W'(rd_addr[WORD_ADDR_W-1:0]);
    assign wr_data_padded = PADDED_W'(wr_data);

    if (BANKS > 1) begin : g_bank_select
      assign wr_bank = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_bank = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_bank
      assign wr_bank = '0;
      assign rd_bank = '0;
    end

    // Place macro array
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en && (wr_bank == BANK_W'(bank))),
            .waddr_in (wr_word),
            .wdata_in (wr_data_padded[slice*MACRO_BITS+:MACRO_BITS]),
            .wmask_in ({MACRO_BITS{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en && (rd_bank == BANK_W'(bank))),
            .raddr_in (rd_word),
            .rdata_out(bank_data[bank][slice*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Fill the select range past the last bank
    // An address there is out of range, so the value is free. Zero keeps the
    // multiplexer fully specified for synthesis.
    for (genvar bank = BANKS; bank < BANK_SLOTS; bank++) begin : g_empty_bank
      assign bank_data[bank] = '0;
    end

    // Register read bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_bank_q <= '0;
      end else if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    // Select read bank
    assign rd_data = bank_data[rd_bank_q][WIDTH-1:0];

  end

endmodule
