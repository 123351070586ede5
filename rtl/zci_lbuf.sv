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

    // Response reads, one per bank
    input  logic     [LBUF_BANKS-1:0] i_rsp_rd_valid,
    input  lbuf_rd_t [LBUF_BANKS-1:0] i_rsp_rd,
    output logic     [LBUF_BANKS-1:0] o_rsp_rd_ready,
    output data_t    [LBUF_BANKS-1:0] o_rsp_rd_data,
    output logic     [LBUF_BANKS-1:0] o_rsp_rd_err,

    // Memory write staging read
    input  logic     i_mem_rd_valid,
    input  lbuf_rd_t i_mem_rd,
    output logic     o_mem_rd_ready,
    output data_t    o_mem_rd_data,
    output strb_t    o_mem_rd_strb,

    // Beat writes, one per bank, for the read-data notices
    output logic     [LBUF_BANKS-1:0] o_wr_valid,
    output lbuf_rd_t [LBUF_BANKS-1:0] o_wr,

    // Line clear at tracker retirement
    input logic i_clear_valid,
    input trk_t i_clear_trk
);

  localparam int BEATS = NUM_TRK * LINE_BEATS;
  localparam int BANK_DEPTH = BEATS / LBUF_BANKS;
  localparam int BANK_ADDR_W = LBUF_ADDR_W - 1;
  localparam int WR_SRCS = 3;

  // Source order in the write pickers
  localparam int WR_MEM = 0;
  localparam int WR_SNP = 1;
  localparam int WR_MOV = 2;

  lbuf_wr_t [   WR_SRCS-1:0]                  wr_src;
  logic     [   WR_SRCS-1:0]                  wr_src_valid;
  logic     [LBUF_BANKS-1:0][    WR_SRCS-1:0] wr_req;
  logic     [LBUF_BANKS-1:0][    WR_SRCS-1:0] wr_grant;
  lbuf_wr_t [LBUF_BANKS-1:0]                  wr_sel;
  logic     [LBUF_BANKS-1:0]                  wr_fire;
  logic     [LBUF_BANKS-1:0][LBUF_ADDR_W-1:0] wr_addr;
  strb_t    [LBUF_BANKS-1:0]                  wr_keep;
  logic     [LBUF_BANKS-1:0][     DATA_W-1:0] wr_mask;

  logic     [LBUF_BANKS-1:0]                  mem_rd_bank;
  logic     [LBUF_BANKS-1:0]                  mem_turn_r;
  logic     [LBUF_BANKS-1:0]                  mem_turn_nxt;
  logic     [LBUF_BANKS-1:0]                  mem_grant;
  logic     [LBUF_BANKS-1:0]                  rsp_grant;
  logic     [LBUF_BANKS-1:0]                  rd_fire;
  logic     [LBUF_BANKS-1:0][LBUF_ADDR_W-1:0] rd_addr;
  logic                                       mem_bank_r;
  strb_t                                      mem_strb_r;
  logic     [LBUF_BANKS-1:0]                  rsp_err_r;
  data_t    [LBUF_BANKS-1:0]                  ram_rdata;

  logic     [     BEATS-1:0]                  err_r;
  logic     [     BEATS-1:0]                  err_nxt;
  strb_t    [     BEATS-1:0]                  strb_r;
  strb_t    [     BEATS-1:0]                  strb_nxt;

  // Sort writes into the bank of their beat
  assign wr_src       = {i_mov_wr, i_snp_wr, i_mem_wr};
  assign wr_src_valid = {i_mov_wr_valid, i_snp_wr_valid, i_mem_wr_valid};

  always_comb begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      for (int src = 0; src < WR_SRCS; src++) begin
        wr_req[b][src] = wr_src_valid[src] && wr_src[src].beat[0] == 1'(b);
      end
    end
  end

  // Pick one write per bank, round robin from the source after the last grant
  // The snoop source is told whether it would win the bank of its beat, which
  // does not depend on its own valid, so that the snoop unit's line buffer write
  // and its ready do not form one path through both units.
  logic [LBUF_BANKS-1:0][WR_SRCS-1:0] pick_mask_r;
  logic [LBUF_BANKS-1:0][WR_SRCS-1:0] pick_mask_nxt;
  logic [LBUF_BANKS-1:0]              snp_win;

  function automatic logic [WR_SRCS-1:0] rr_first(logic [WR_SRCS-1:0] req, logic [WR_SRCS-1:0] mask);
    logic [WR_SRCS-1:0] pool;
    pool = (req & mask) != '0 ? req & mask : req;
    return pool & ~(pool - WR_SRCS'(1));
  endfunction

  always_comb begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      wr_grant[b]      = rr_first(wr_req[b], pick_mask_r[b]);
      snp_win[b]       = rr_first(wr_req[b] | WR_SRCS'(1 << WR_SNP), pick_mask_r[b])[WR_SNP];
      pick_mask_nxt[b] = pick_mask_r[b];
      if (wr_grant[b] != '0) pick_mask_nxt[b] = ~(wr_grant[b] | (wr_grant[b] - WR_SRCS'(1)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_mask_r <= '1;
    else pick_mask_r <= pick_mask_nxt;
  end

  assign o_mem_wr_ready = wr_grant[0][WR_MEM] || wr_grant[1][WR_MEM];
  assign o_snp_wr_ready = snp_win[i_snp_wr.beat[0]];
  assign o_mov_wr_ready = wr_grant[0][WR_MOV] || wr_grant[1][WR_MOV];

  // Fill writes skip bytes already written, unless the line is cleared in this cycle
  // A bank only writes beats of its own parity, so its keep read looks at those
  // beats alone.
  always_comb begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      wr_sel[b] = wr_src[WR_MEM];
      if (wr_grant[b][WR_SNP]) wr_sel[b] = wr_src[WR_SNP];
      if (wr_grant[b][WR_MOV]) wr_sel[b] = wr_src[WR_MOV];
      wr_fire[b] = |wr_grant[b];
      wr_addr[b] = {wr_sel[b].trk, wr_sel[b].beat};
      wr_keep[b] = '0;
      if (wr_sel[b].fill && !(i_clear_valid && i_clear_trk == wr_sel[b].trk)) begin
        wr_keep[b] = strb_r[{wr_addr[b][LBUF_ADDR_W-1:1], 1'(b)}];
      end
      for (int byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
        wr_mask[b][byte_idx*8+:8] = {8{wr_sel[b].strb[byte_idx] && !wr_keep[b][byte_idx]}};
      end
    end
  end

  // Share each bank between response and memory reads
  // The response side sees a ready that does not depend on its own valid, so
  // that the port pick in response return stays short. Memory wins a bank
  // after it has waited one cycle.
  always_comb begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      mem_rd_bank[b] = i_mem_rd_valid && i_mem_rd.beat[0] == 1'(b);
    end
  end

  assign o_rsp_rd_ready = ~(mem_rd_bank & mem_turn_r);

  always_comb begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      rsp_grant[b] = i_rsp_rd_valid[b] && o_rsp_rd_ready[b];
      mem_grant[b] = mem_rd_bank[b] && !rsp_grant[b];
      rd_fire[b] = rsp_grant[b] || mem_grant[b];
      rd_addr[b]      = rsp_grant[b] ? {i_rsp_rd[b].trk, i_rsp_rd[b].beat} :
                                       {i_mem_rd.trk, i_mem_rd.beat};
      mem_turn_nxt[b] = mem_rd_bank[b] && !mem_grant[b];
    end
  end

  assign o_mem_rd_ready = |mem_grant;

  // Data banks, one per beat parity
  for (genvar b = 0; b < LBUF_BANKS; b++) begin : g_bank
    zci_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ren  (rd_fire[b]),
        .i_raddr(BANK_ADDR_W'(rd_addr[b] >> 1)),
        .o_rdata(ram_rdata[b]),
        .i_wen  (wr_fire[b]),
        .i_waddr(BANK_ADDR_W'(wr_addr[b] >> 1)),
        .i_wdata(wr_sel[b].data),
        .i_wmask(wr_mask[b])
    );
  end

  // Update strobes and error flags
  // A clear and a write to one line in the same cycle leave the write in place.
  // Each beat decodes its own clear and writes, so that no write reads the
  // flags through a mux over every beat.
  always_comb begin
    for (int index = 0; index < BEATS; index++) begin
      strb_nxt[index] = strb_r[index];
      err_nxt[index]  = err_r[index];

      if (i_clear_valid && i_clear_trk == TRK_W'(index / LINE_BEATS)) begin
        strb_nxt[index] = '0;
        err_nxt[index]  = 1'b0;
      end

      for (int b = 0; b < LBUF_BANKS; b++) begin
        if (wr_fire[b] && wr_addr[b] == LBUF_ADDR_W'(index)) begin
          strb_nxt[index] = strb_nxt[index] | wr_sel[b].strb;
          err_nxt[index]  = err_nxt[index] | wr_sel[b].err;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strb_r     <= '0;
      err_r      <= '0;
      mem_turn_r <= '0;
    end else begin
      strb_r     <= strb_nxt;
      err_r      <= err_nxt;
      mem_turn_r <= mem_turn_nxt;
    end
  end

  // Report every beat write to the trackers, which turn it into a notice
  always_comb begin
    for (int b = 0; b < LBUF_BANKS; b++) begin
      o_wr_valid[b] = wr_fire[b];
      o_wr[b].trk   = wr_sel[b].trk;
      o_wr[b].beat  = wr_sel[b].beat;
    end
  end

  // Capture read strobes and error flags
  // A read and a write of one beat in the same cycle return the beat as it was
  // before the write, data and strobes alike, because the RAM reads old data.
  always_ff @(posedge i_clk) begin
    if (o_mem_rd_ready) begin
      mem_bank_r <= i_mem_rd.beat[0];
      mem_strb_r <= strb_r[{i_mem_rd.trk, i_mem_rd.beat}];
    end
    for (int b = 0; b < LBUF_BANKS; b++) begin
      if (rsp_grant[b]) begin
        rsp_err_r[b] <= err_r[rd_addr[b]];
      end
    end
  end

  assign o_rsp_rd_data = ram_rdata;
  assign o_rsp_rd_err  = rsp_err_r;
  assign o_mem_rd_data = ram_rdata[mem_bank_r];
  assign o_mem_rd_strb = mem_strb_r;

`ifndef SYNTHESIS
  // Sources hold a request until it is taken
  a_mem_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_wr_valid && !o_mem_wr_ready |=> i_mem_wr_valid && $stable(
      i_mem_wr
  ));
  a_snp_ready_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_wr_valid |-> o_snp_wr_ready == wr_grant[i_snp_wr.beat[0]][WR_SNP]);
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
  a_mem_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rd_valid && !o_mem_rd_ready |=> i_mem_rd_valid && $stable(
      i_mem_rd
  ));

  for (genvar b = 0; b < LBUF_BANKS; b++) begin : g_assert_bank
    a_rsp_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_rd_valid[b] && !o_rsp_rd_ready[b] |=> i_rsp_rd_valid[b] && $stable(
        i_rsp_rd[b]
    ));
    a_rsp_rd_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_rd_valid[b] |-> i_rsp_rd[b].beat[0] == 1'(b));
    a_wr_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_grant[b]));
    a_rd_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rsp_grant[b] && mem_grant[b]));

    // A response read waits at most one cycle for memory
    a_rsp_rd_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_rd_valid[b] && !o_rsp_rd_ready[b] |=> o_rsp_rd_ready[b]);
  end

  // A source is never granted in both banks
  a_wr_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_grant[0] & wr_grant[1]) == '0);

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
  a_mem_rd_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rd_valid && !o_mem_rd_ready |=> o_mem_rd_ready);

  // Keep beat valid bits for the checks below only, because the ports learn
  // of written beats from notices
  logic [BEATS-1:0] beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
    end else begin
      if (i_clear_valid) begin
        for (int beat = 0; beat < LINE_BEATS; beat++) begin
          beat_valid_r[{i_clear_trk, BEAT_W'(beat)}] <= 1'b0;
        end
      end
      for (int b = 0; b < LBUF_BANKS; b++) begin
        if (wr_fire[b]) beat_valid_r[wr_addr[b]] <= 1'b1;
      end
    end
  end

  // Strobes and error flags are only set on a written beat
  logic [BEATS-1:0] strb_any;

  for (genvar i = 0; i < BEATS; i++) begin : g_strb_any
    assign strb_any[i] = |strb_r[i];
  end

  a_strb_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (strb_any & ~beat_valid_r) == '0);
  a_err_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_r & ~beat_valid_r) == '0);
`endif

endmodule
