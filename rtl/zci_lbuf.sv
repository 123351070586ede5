// Slice line buffer

module zci_lbuf
  import zci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write sources
    input  logic     i_mem_wr_valid,
    input  lbuf_wr_t i_mem_wr,
    output logic     o_mem_wr_ready,
    input  logic     i_snp_wr_valid,
    input  lbuf_wr_t i_snp_wr,
    output logic     o_snp_wr_ready,
    input  logic     i_mov_wr_valid,
    input  lbuf_wr_t i_mov_wr,
    output logic     o_mov_wr_ready,

    // Read sources
    input  logic     i_rsp_rd_valid,
    input  lbuf_rd_t i_rsp_rd,
    output logic     o_rsp_rd_ready,
    output data_t    o_rsp_rd_data,
    input  logic     i_mem_rd_valid,
    input  lbuf_rd_t i_mem_rd,
    output logic     o_mem_rd_ready,
    output data_t    o_mem_rd_data,
    output strb_t    o_mem_rd_strb,

    // Beat state
    output logic [NUM_TRK*LINE_BEATS-1:0] o_beat_valid,
    input  logic                          i_clear_valid,
    input  trk_t                          i_clear_trk
);

  localparam int BEATS = NUM_TRK * LINE_BEATS;
  localparam int WR_SRCS = 3;
  localparam int RD_SRCS = 2;

  // Source order in the pickers
  localparam int WR_MEM = 0;
  localparam int WR_SNP = 1;
  localparam int WR_MOV = 2;
  localparam int RD_RSP = 0;
  localparam int RD_MEM = 1;

  logic     [    WR_SRCS-1:0] wr_req;
  logic     [    WR_SRCS-1:0] wr_grant;
  lbuf_wr_t                   wr_sel;
  logic                       wr_fire;
  logic     [LBUF_ADDR_W-1:0] wr_addr;
  logic     [     DATA_W-1:0] wr_mask;

  logic     [    RD_SRCS-1:0] rd_req;
  logic     [    RD_SRCS-1:0] rd_grant;
  lbuf_rd_t                   rd_sel;
  logic                       rd_fire;
  logic     [LBUF_ADDR_W-1:0] rd_addr;

  logic     [      BEATS-1:0] beat_valid_r;
  logic     [      BEATS-1:0] beat_valid_nxt;
  strb_t    [      BEATS-1:0] strb_r;
  strb_t    [      BEATS-1:0] strb_nxt;
  strb_t                      rd_strb_r;
  data_t                      ram_rdata;

  // Pick one write per cycle
  assign wr_req = {i_mov_wr_valid, i_snp_wr_valid, i_mem_wr_valid};

  zci_rr_pick #(
      .N(WR_SRCS)
  ) u_wr_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (wr_req),
      .i_advance(1'b1),
      .o_grant  (wr_grant)
  );

  assign o_mem_wr_ready = wr_grant[WR_MEM];
  assign o_snp_wr_ready = wr_grant[WR_SNP];
  assign o_mov_wr_ready = wr_grant[WR_MOV];

  always_comb begin
    wr_sel = i_mem_wr;
    if (wr_grant[WR_SNP]) wr_sel = i_snp_wr;
    if (wr_grant[WR_MOV]) wr_sel = i_mov_wr;
  end

  assign wr_fire = |wr_grant;
  assign wr_addr = {wr_sel.trk, wr_sel.beat};

  // Expand byte strobes to the bit mask
  for (genvar b = 0; b < STRB_W; b++) begin : g_mask
    assign wr_mask[b*8+:8] = {8{wr_sel.strb[b]}};
  end

  // Pick one read per cycle
  assign rd_req = {i_mem_rd_valid, i_rsp_rd_valid};

  zci_rr_pick #(
      .N(RD_SRCS)
  ) u_rd_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_req),
      .i_advance(1'b1),
      .o_grant  (rd_grant)
  );

  assign o_rsp_rd_ready = rd_grant[RD_RSP];
  assign o_mem_rd_ready = rd_grant[RD_MEM];

  assign rd_sel = rd_grant[RD_MEM] ? i_mem_rd : i_rsp_rd;
  assign rd_fire = |rd_grant;
  assign rd_addr = {rd_sel.trk, rd_sel.beat};

  // Data array
  zci_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ren  (rd_fire),
      .i_raddr(rd_addr),
      .o_rdata(ram_rdata),
      .i_wen  (wr_fire),
      .i_waddr(wr_addr),
      .i_wdata(wr_sel.data),
      .i_wmask(wr_mask)
  );

  // Update beat valid bits and strobes
  // A clear and a write to one line in the same cycle leave the write in place.
  always_comb begin
    beat_valid_nxt = beat_valid_r;
    strb_nxt       = strb_r;

    if (i_clear_valid) begin
      for (int beat = 0; beat < LINE_BEATS; beat++) begin
        beat_valid_nxt[{i_clear_trk, BEAT_W'(beat)}] = 1'b0;
        strb_nxt[{i_clear_trk, BEAT_W'(beat)}]       = '0;
      end
    end

    if (wr_fire) begin
      beat_valid_nxt[wr_addr] = 1'b1;
      strb_nxt[wr_addr]       = strb_nxt[wr_addr] | wr_sel.strb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
      strb_r       <= '0;
    end else begin
      beat_valid_r <= beat_valid_nxt;
      strb_r       <= strb_nxt;
    end
  end

  // Capture read strobes
  // A read and a write of one beat in the same cycle return the beat as it was
  // before the write, data and strobes alike, because the RAM reads old data.
  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      rd_strb_r <= strb_r[rd_addr];
    end
  end

  assign o_rsp_rd_data = ram_rdata;
  assign o_mem_rd_data = ram_rdata;
  assign o_mem_rd_strb = rd_strb_r;
  assign o_beat_valid  = beat_valid_r;

`ifndef SYNTHESIS
  // Sources hold a request until it is taken
  a_mem_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_wr_valid && !o_mem_wr_ready |=> i_mem_wr_valid && $stable(
      i_mem_wr
  ));
  a_snp_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_wr_valid && !o_snp_wr_ready |=> i_snp_wr_valid && $stable(
      i_snp_wr
  ));
  a_mov_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mov_wr_valid && !o_mov_wr_ready |=> i_mov_wr_valid && $stable(
      i_mov_wr
  ));
  a_rsp_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_rd_valid && !o_rsp_rd_ready |=> i_rsp_rd_valid && $stable(
      i_rsp_rd
  ));
  a_mem_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rd_valid && !o_mem_rd_ready |=> i_mem_rd_valid && $stable(
      i_mem_rd
  ));

  // At most one access of each kind per cycle
  a_wr_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_grant));
  a_rd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant));

  // No source waits more than two cycles for a write or one for a read
  a_mem_wr_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_wr_valid && !o_mem_wr_ready ##1 !o_mem_wr_ready |=> o_mem_wr_ready);
  a_snp_wr_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_wr_valid && !o_snp_wr_ready ##1 !o_snp_wr_ready |=> o_snp_wr_ready);
  a_mov_wr_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mov_wr_valid && !o_mov_wr_ready ##1 !o_mov_wr_ready |=> o_mov_wr_ready);
  a_rsp_rd_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_rd_valid && !o_rsp_rd_ready |=> o_rsp_rd_ready);
  a_mem_rd_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rd_valid && !o_mem_rd_ready |=> o_mem_rd_ready);

  // Strobes are only set on a written beat
  logic [BEATS-1:0] strb_any;

  for (genvar i = 0; i < BEATS; i++) begin : g_strb_any
    assign strb_any[i] = |strb_r[i];
  end

  a_strb_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (strb_any & ~beat_valid_r) == '0);
`endif

endmodule
