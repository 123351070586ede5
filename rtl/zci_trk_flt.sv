// Tracker fault events

module zci_trk_flt
  import zci_pkg::*;
  import zci_trk_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  flt_note_t  i_lkp,
    input  flt_note_t  i_snp,
    input  logic       i_mem_rbeat_valid,
    // Only the tracker and error flag of a beat or response are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rbeat_t i_mem_rbeat,
    input  logic       i_mem_b_valid,
    input  mem_b_t     i_mem_b,
    input  trk_state_t i_state          [NUM_TRK],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_flt_valid,
    output flt_t       o_flt
);

  localparam int FLT_SRCS = 4;

  flt_note_t [FLT_SRCS-1:0] flt_in;
  logic      [FLT_SRCS-1:0] flt_held_r;
  flt_note_t [FLT_SRCS-1:0] flt_slot_r;
  flt_note_t [FLT_SRCS-1:0] flt_slot_nxt;
  logic      [FLT_SRCS-1:0] flt_pick;
  logic      [FLT_SRCS-1:0] flt_busy;
  logic                     flt_valid_r;
  flt_t                     flt_r;
  flt_t                     flt_nxt;
  logic      [        15:0] flt_drops_r;
  logic      [        15:0] flt_drops_nxt;

  always_comb begin
    flt_in[0] = i_lkp;
    flt_in[1] = i_snp;
    flt_in[2] = '0;
    flt_in[2].valid = i_mem_rbeat_valid && i_mem_rbeat.err;
    flt_in[2].code = SYN_MEM_READ_ERROR;
    flt_in[2].chan = CHAN_R;
    flt_in[2].trk = i_mem_rbeat.trk;
    flt_in[3] = '0;
    flt_in[3].valid = i_mem_b_valid && i_mem_b.err;
    flt_in[3].code = SYN_MEM_WRITE_ERROR;
    flt_in[3].chan = CHAN_B;
    flt_in[3].trk = i_mem_b.trk;
    flt_busy = flt_held_r;
  end

  zci_rr_pick #(
      .N(FLT_SRCS)
  ) u_pick_flt (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (flt_busy),
      .i_advance(1'b1),
      .o_grant  (flt_pick)
  );

  // Hold one event per source, counting the ones that find their slot taken
  always_comb begin
    flt_slot_nxt = flt_slot_r;
    for (int i = 0; i < FLT_SRCS; i++) flt_slot_nxt[i].valid = flt_held_r[i];
    flt_drops_nxt = flt_drops_r;
    flt_nxt       = flt_r;
    for (int i = 0; i < FLT_SRCS; i++) begin
      if (flt_pick[i]) begin
        flt_slot_nxt[i].valid = 1'b0;
        flt_nxt.code          = flt_slot_r[i].code;
        flt_nxt.chan          = flt_slot_r[i].chan;
        flt_nxt.port          = i_state[flt_slot_r[i].trk].port;
        flt_nxt.id            = i_state[flt_slot_r[i].trk].id;
        if (flt_slot_r[i].snooped) begin
          flt_nxt.port = flt_slot_r[i].port;
          flt_nxt.id   = '0;
        end
        flt_nxt.addr = {i_state[flt_slot_r[i].trk].line, LINE_OFS_W'(0)};
      end
      if (flt_in[i].valid) begin
        if (flt_slot_nxt[i].valid) flt_drops_nxt = flt_drops_nxt + 16'd1;
        else flt_slot_nxt[i] = flt_in[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flt_held_r  <= '0;
      flt_valid_r <= 1'b0;
      flt_drops_r <= '0;
    end else begin
      for (int i = 0; i < FLT_SRCS; i++) flt_held_r[i] <= flt_slot_nxt[i].valid;
      flt_valid_r <= |flt_pick;
      flt_drops_r <= flt_drops_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < FLT_SRCS; i++) begin
      flt_slot_r[i] <= flt_slot_nxt[i];
    end
    flt_r <= flt_nxt;
  end

  assign o_flt_valid = flt_valid_r;
  assign o_flt       = flt_r;

`ifndef SYNTHESIS
  a_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flt_pick & ~flt_held_r) == '0);
  a_pulse_from_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flt_valid |-> $past(|flt_held_r));
`endif

endmodule
