// ASAP7 1R1W register file macro, simulation model

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int WORDS = 64;
  localparam int BITS = 64;

  logic [BITS-1:0] memory[WORDS];

  // Write masked bits
  // A mask bit at one writes its data bit and a zero keeps the stored bit.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read registered word
  // The output is unknown after an edge without a read, so a user that relies
  // on it holding fails in simulation. A read of the word written at the same
  // edge returns the old contents.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
