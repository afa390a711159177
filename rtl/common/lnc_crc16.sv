// CRC-16-CCITT over one word

module lnc_crc16 #(
    parameter int DATA_W = 64
) (
    input  logic [DATA_W-1:0] data,
    output logic [      15:0] crc
);

  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] POLY = 16'h1021;
  localparam logic [CRC_W-1:0] INIT = 16'hFFFF;

  typedef logic [CRC_W-1:0][DATA_W-1:0] masks_t;

  // Build the data mask of each CRC bit
  // The register is stepped once per data bit, MSB first, on masks instead of
  // values. Every CRC bit then becomes one balanced XOR tree.
  function automatic masks_t data_masks();
    masks_t state;
    logic [DATA_W-1:0] feedback;
    for (int j = 0; j < CRC_W; j++) begin
      state[j] = '0;
    end
    for (int i = DATA_W - 1; i >= 0; i--) begin
      feedback = state[CRC_W-1];
      feedback[i] = ~feedback[i];
      for (int j = CRC_W - 1; j > 0; j--) begin
        state[j] = POLY[j] ? state[j-1] ^ feedback : state[j-1];
      end
      state[0] = feedback;
    end
    return state;
  endfunction

  // Run the initial value through an all-zero word
  function automatic logic [CRC_W-1:0] init_term();
    logic [CRC_W-1:0] state;
    state = INIT;
    for (int i = 0; i < DATA_W; i++) begin
      state = state[CRC_W-1] ? {state[CRC_W-2:0], 1'b0} ^ POLY : {state[CRC_W-2:0], 1'b0};
    end
    return state;
  endfunction

  localparam masks_t DATA_MASKS = data_masks();
  localparam logic [CRC_W-1:0] INIT_TERM = init_term();

  // Reduce each CRC bit
  for (genvar j = 0; j < CRC_W; j++) begin : g_bit
    assign crc[j] = ^(data & DATA_MASKS[j]) ^ INIT_TERM[j];
  end

endmodule
