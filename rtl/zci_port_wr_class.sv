// Port write classification

module zci_port_wr_class
  import zci_pkg::*;
#(
    parameter  bit LITE    = 1'b0,
    localparam int PAGE_W  = 12,
    localparam int LIDX_W  = PAGE_W - LINE_OFS_W,
    localparam int PIECE_W = 7,
    localparam int PROM_W  = 3
) (
    input logic i_enable,
    input logic i_quar,

    // AW at the head of the input register
    input logic                 i_was_pending,
    input logic [   PAGE_W-1:0] i_page_offset,
    input logic [    LEN_W-1:0] i_len,
    input logic [   SIZE_W-1:0] i_size,
    input logic [  BURST_W-1:0] i_burst,
    input logic                 i_lock,
    input logic [AWSNOOP_W-1:0] i_snoop,
    input logic [ DOMAIN_W-1:0] i_domain,
    input logic [    BAR_W-1:0] i_bar,

    // Checker results
    output txn_e               o_txn,
    output logic               o_chk_local,
    output syn_e               o_syn,
    output logic               o_no_wdata,
    output logic [PIECE_W-1:0] o_pieces,

    // What the write channel does with the AW
    output logic              o_local,
    output logic [RESP_W-1:0] o_resp,
    output logic              o_event,
    output logic              o_mu,
    output logic              o_mu_quar,
    output logic              o_bar,
    output logic              o_revisit,
    output logic [PROM_W-1:0] o_lines,
    output logic [LIDX_W-1:0] o_lidx0
);

  logic [RESP_W-1:0] chk_resp;
  // Writes answer with one B whatever the type
  /* verilator lint_off UNUSEDSIGNAL */
  logic              chk_one_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  zci_port_check #(
      .LITE (LITE),
      .WRITE(1'b1)
  ) u_check (
      .i_enable  (i_enable),
      .i_snoop   ({1'b0, i_snoop}),
      .i_domain  (i_domain),
      .i_bar     (i_bar),
      .i_lock    (i_lock),
      .i_offset  (i_page_offset[LINE_OFS_W-1:0]),
      .i_line    (i_page_offset[PAGE_W-1:LINE_OFS_W]),
      .i_len     (i_len),
      .i_size    (i_size),
      .i_burst   (i_burst),
      .o_txn     (o_txn),
      .o_local   (o_chk_local),
      .o_resp    (chk_resp),
      .o_syn     (o_syn),
      .o_one_beat(chk_one_beat),
      .o_no_wdata(o_no_wdata),
      .o_pieces  (o_pieces)
  );

  // Answer everything with SLVERR in quarantine
  assign o_local = o_chk_local || i_quar;
  assign o_resp = i_quar ? RESP_SLVERR : chk_resp;
  assign o_event = o_chk_local && !i_quar;
  assign o_mu = !LITE && txn_is_mem_update(o_txn) && !o_local;

  // Cancel a memory-update write that the quarantine caught in the AW register.
  // It counted as write-pending there, so a tracker may wait for it and needs
  // the cancel notice that a write with incomplete data gets.
  assign o_mu_quar = !LITE && i_was_pending && i_quar && txn_is_mem_update(o_txn) && !o_chk_local;
  assign o_bar = o_txn == TXN_WRITE_BARRIER && !o_local;

  // Count the buffer lines and find the first one
  assign o_revisit = i_burst == BURST_WRAP && o_pieces > PIECE_W'(1) &&
                     i_page_offset[LINE_OFS_W-1:0] != '0;
  assign o_lines = o_local || o_no_wdata ? '0 :
                   LITE ? (o_revisit ? PROM_W'(2) : PROM_W'(1)) : PROM_W'(o_pieces);
  assign o_lidx0 = i_burst == BURST_WRAP ?
      i_page_offset[PAGE_W-1:LINE_OFS_W] & ~(LIDX_W'(o_pieces) - LIDX_W'(1)) :
      i_page_offset[PAGE_W-1:LINE_OFS_W];

endmodule
