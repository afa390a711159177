// SECDED decoder

module lnc_secded_dec
  import lnc_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_in,
    input  logic [CHECK_W-1:0] check_in,
    output logic [ DATA_W-1:0] data_out,
    output logic               single_error,
    output logic               double_error
);

  localparam int HAMMING_W = CHECK_W - 1;
  localparam int CODE_W = DATA_W + HAMMING_W;

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] masks_t;

  logic [HAMMING_W-1:0] syndrome;
  logic parity_error;
  logic syndrome_zero;
  logic syndrome_in_range;

  // Build the data mask of each Hamming bit
  function automatic masks_t hamming_masks();
    masks_t masks;
    int position;
    for (int j = 0; j < HAMMING_W; j++) begin
      masks[j] = '0;
    end
    for (int i = 0; i < DATA_W; i++) begin
      position = secded_data_position(i);
      for (int j = 0; j < HAMMING_W; j++) begin
        masks[j][i] = position[j];
      end
    end
    return masks;
  endfunction

  localparam masks_t HAMMING_MASKS = hamming_masks();

  // Compute syndrome and overall parity
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_syndrome
    assign syndrome[j] = check_in[j] ^ ^(data_in & HAMMING_MASKS[j]);
  end

  assign parity_error = ^data_in ^ ^check_in;

  // Classify error
  // An odd weight with a syndrome past the last position can only come from
  // three or more flipped bits, so it is reported as uncorrectable.
  assign syndrome_zero = (syndrome == '0);
  assign syndrome_in_range = (syndrome <= HAMMING_W'(CODE_W));
  assign single_error = parity_error && syndrome_in_range;
  assign double_error = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_in_range);

  // Flip the addressed data bit
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam int POSITION = secded_data_position(i);
    assign data_out[i] = data_in[i] ^ (parity_error && (syndrome == HAMMING_W'(POSITION)));
  end

endmodule
