// Filter entry SECDED check and correct

module zci_sf_ecc_dec
  import zci_pkg::*;
(
    input  logic      [SF_CODE_W-1:0] i_code,
    output sf_entry_t                 o_entry,
    output logic                      o_corrected,
    output logic                      o_uncorrectable
);

  localparam int HAMMING_W = SF_ECC_W - 1;
  localparam int LAST_POSITION = SF_ENTRY_W + HAMMING_W;

  // Leave the position functions out of coverage, because they run only at elaboration
  // to build constant masks and never in simulation.
  /* verilator coverage_off */
  // Place entry bits as the encoder does
  function automatic int entry_position(int index);
    int result;
    int count;
    result = 0;
    count  = 0;
    for (int position = 3; position < (1 << HAMMING_W); position++) begin
      if ((position & (position - 1)) != 0) begin
        if (count == index) result = position;
        count++;
      end
    end
    return result;
  endfunction
  /* verilator coverage_on */

  sf_entry_t                  data;
  logic      [  SF_ECC_W-1:0] check;
  logic      [  SF_ECC_W-1:0] expect_check;
  logic      [ HAMMING_W-1:0] syndrome;
  logic                       parity_error;
  logic      [SF_ENTRY_W-1:0] flip;

  assign data  = i_code[SF_ENTRY_W-1:0];
  assign check = i_code[SF_CODE_W-1:SF_ENTRY_W];

  // Recompute check bits
  zci_sf_ecc_enc u_enc (
      .i_entry(data),
      .o_check(expect_check)
  );

  assign syndrome     = expect_check[HAMMING_W-1:0] ^ check[HAMMING_W-1:0];

  // Fold the parity of the received word from the encoder output
  assign parity_error = expect_check[HAMMING_W] ^ check[HAMMING_W] ^ (^syndrome);

  // Flip the data bit the syndrome points at
  for (genvar i = 0; i < SF_ENTRY_W; i++) begin : g_flip
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(entry_position(i));
    assign flip[i] = parity_error && (syndrome == POSITION);
  end

  assign o_entry         = data ^ flip;

  // Classify the error
  assign o_uncorrectable = (syndrome != '0) && (!parity_error || (int'(syndrome) > LAST_POSITION));
  assign o_corrected     = parity_error && !o_uncorrectable;

endmodule
