// SECDED encoder

module lnc_secded_enc
  import lnc_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  localparam int HAMMING_W = CHECK_W - 1;

  typedef logic [CHECK_W-1:0][DATA_W-1:0] masks_t;

  // Build the data mask of each check bit
  // The overall parity covers the data bits whose position has even weight,
  // which folds the Hamming bits into its own XOR tree.
  function automatic masks_t check_masks();
    masks_t masks;
    int position;
    for (int j = 0; j < CHECK_W; j++) begin
      masks[j] = '0;
    end
    for (int i = 0; i < DATA_W; i++) begin
      position = secded_data_position(i);
      for (int j = 0; j < HAMMING_W; j++) begin
        masks[j][i] = position[j];
      end
      masks[HAMMING_W][i] = ~(^position[HAMMING_W-1:0]);
    end
    return masks;
  endfunction

  localparam masks_t CHECK_MASKS = check_masks();

  // Reduce each check bit
  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    assign check[j] = ^(data & CHECK_MASKS[j]);
  end

endmodule
