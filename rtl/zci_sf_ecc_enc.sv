// Filter entry SECDED encoder

module zci_sf_ecc_enc
  import zci_pkg::*;
(
    input  sf_entry_t                i_entry,
    output logic      [SF_ECC_W-1:0] o_check
);

  localparam int HAMMING_W = SF_ECC_W - 1;

  // Leave the position functions out of coverage, because they run only at elaboration
  // to build constant masks and never in simulation.
  /* verilator coverage_off */
  // Place entry bits at the codeword positions that are not powers of two
  function automatic int data_position(int index);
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

  // Select the entry bits each check bit covers
  function automatic logic [SF_ENTRY_W-1:0] cover_mask(int check_index);
    logic [SF_ENTRY_W-1:0] mask;
    for (int i = 0; i < SF_ENTRY_W; i++) begin
      mask[i] = ((data_position(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction
  /* verilator coverage_on */

  logic [HAMMING_W-1:0] hamming;

  // Compute Hamming check bits
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_check
    localparam logic [SF_ENTRY_W-1:0] COVER = cover_mask(j);
    assign hamming[j] = ^(i_entry & COVER);
  end

  // Add overall parity
  assign o_check = {^{i_entry, hamming}, hamming};

endmodule
