// Tracker read-data notices

module zci_trk_note
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the requester fields and the type are read
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_state_t i_state[TRACKERS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [TRACKERS-1:0] i_alloc,
    input logic       [TRACKERS-1:0] i_rdone,

    input logic     [LBUF_BANKS-1:0] i_wr_valid,
    input lbuf_rd_t [LBUF_BANKS-1:0] i_wr,

    output logic     [LBUF_BANKS-1:0] o_note_valid,
    output rd_note_t [LBUF_BANKS-1:0] o_note
);

  typedef logic [TRACKERS-1:0] trk_vec_t;

  // Trackers whose requester has taken its last beat
  // A tracker stops sending notices in the cycle its port reports the last
  // beat taken. The port frees the slot at the earliest in that cycle, so
  // every later write of this tracker, such as a beat that a partial read
  // does not return, would name a slot that may already hold a new read.
  trk_vec_t quiet_r;
  trk_vec_t open_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quiet_r <= '0;
    else quiet_r <= (quiet_r | i_rdone) & ~i_alloc;
  end

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      open_vec[t] = i_state[t].valid && txn_reads_data(i_state[t].txn) && !quiet_r[t] &&
          !i_rdone[t];
    end
  end

  // Look up the requester of each written beat and register the notice
  logic     [LBUF_BANKS-1:0] note_valid_r;
  rd_note_t [LBUF_BANKS-1:0] note_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_valid_r <= '0;
    end else begin
      for (int b = 0; b < LBUF_BANKS; b++) begin
        note_valid_r[b] <= i_wr_valid[b] && open_vec[i_wr[b].trk];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      note_r[b].port <= i_state[i_wr[b].trk].port;
      note_r[b].slot <= i_state[i_wr[b].trk].slot;
      note_r[b].beat <= i_wr[b].beat;
    end
  end

  assign o_note_valid = note_valid_r;
  assign o_note = note_r;

`ifndef SYNTHESIS
  for (genvar b = 0; b < LBUF_BANKS; b++) begin : g_assert_bank
    a_write_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[b] |-> i_wr[b].beat[0] == 1'(b));
  end
  trk_vec_t valid_vec;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) valid_vec[t] = i_state[t].valid;
  end

  a_rdone_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rdone & ~valid_vec) == '0);
  a_alloc_not_rdone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc & i_rdone) == '0);
`endif

endmodule
