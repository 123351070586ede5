// Zander-CI memory interface

module zci_mem_if
  import zci_pkg::*;
#(
    parameter int STAGE_LINES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tracker requests and responses
    input  logic       i_rd_valid,
    input  mem_req_t   i_rd,
    output logic       o_rd_ready,
    input  logic       i_wr_valid,
    input  mem_req_t   i_wr,
    output logic       o_wr_ready,
    output logic       o_rbeat_valid,
    output mem_rbeat_t o_rbeat,
    output logic       o_b_valid,
    output mem_b_t     o_b,

    // Line buffer
    output logic     o_lbw_valid,
    output lbuf_wr_t o_lbw,
    input  logic     i_lbw_ready,
    output logic     o_lbr_valid,
    output lbuf_rd_t o_lbr,
    input  logic     i_lbr_ready,
    input  data_t    i_lbr_data,
    input  strb_t    i_lbr_strb,

    // AXI4 read
    output logic                o_arvalid,
    input  logic                i_arready,
    output logic [MEM_ID_W-1:0] o_arid,
    output logic [  ADDR_W-1:0] o_araddr,
    output logic [   LEN_W-1:0] o_arlen,
    output logic [  SIZE_W-1:0] o_arsize,
    output logic [ BURST_W-1:0] o_arburst,
    output logic                o_arlock,
    output logic [ CACHE_W-1:0] o_arcache,
    output logic [  PROT_W-1:0] o_arprot,
    output logic [   QOS_W-1:0] o_arqos,
    input  logic                i_rvalid,
    output logic                o_rready,
    input  logic [MEM_ID_W-1:0] i_rid,
    input  logic [  DATA_W-1:0] i_rdata,
    // Only RRESP[1] and BRESP[1] matter, because no exclusive access is issued
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  RESP_W-1:0] i_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_rlast,

    // AXI4 write
    output logic                o_awvalid,
    input  logic                i_awready,
    output logic [MEM_ID_W-1:0] o_awid,
    output logic [  ADDR_W-1:0] o_awaddr,
    output logic [   LEN_W-1:0] o_awlen,
    output logic [  SIZE_W-1:0] o_awsize,
    output logic [ BURST_W-1:0] o_awburst,
    output logic                o_awlock,
    output logic [ CACHE_W-1:0] o_awcache,
    output logic [  PROT_W-1:0] o_awprot,
    output logic [   QOS_W-1:0] o_awqos,
    output logic                o_wvalid,
    input  logic                i_wready,
    output logic [  DATA_W-1:0] o_wdata,
    output logic [  STRB_W-1:0] o_wstrb,
    output logic                o_wlast,
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [MEM_ID_W-1:0] i_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  RESP_W-1:0] i_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NUM_IDS = 1 << MEM_ID_W;
  localparam int STAGE_W = $clog2(STAGE_LINES);
  localparam int PTR_W = STAGE_W + 1;
  localparam int CNT_W = BEAT_W + 1;
  localparam logic [LEN_W-1:0] BURST_LEN = LEN_W'(LINE_BEATS - 1);
  localparam logic [SIZE_W-1:0] BURST_SIZE = SIZE_W'($clog2(STRB_W));
  localparam logic [CACHE_W-1:0] MEM_CACHE = 4'b0011;
  localparam logic [BEAT_W-1:0] LAST_BEAT = '1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [STAGE_W-1:0] stage_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // Read address
  logic                                         ar_valid_r;
  mem_req_t                                     ar_r;
  logic                                         ar_skid_valid_r;
  mem_req_t                                     ar_skid_r;
  logic                                         ar_free;
  logic                                         rd_accept;

  // Read data
  logic                                         rready_r;
  logic       [            1:0]                 r_cnt_r;
  logic       [            1:0]                 r_cnt_nxt;
  logic                                         r_wr_ptr_r;
  logic                                         r_rd_ptr_r;
  mem_rbeat_t [            1:0]                 r_beat_r;
  data_t      [            1:0]                 r_data_r;
  beat_t      [    NUM_IDS-1:0]                 beat_cnt_r;
  logic                                         r_push;
  logic                                         r_pop;

  // Write staging
  ptr_t                                         alloc_ptr_r;
  ptr_t                                         fetch_ptr_r;
  ptr_t                                         aw_ptr_r;
  ptr_t                                         w_ptr_r;
  beat_t                                        fetch_beat_r;
  beat_t                                        w_beat_r;
  mem_req_t   [STAGE_LINES-1:0]                 stage_req_r;
  cnt_t       [STAGE_LINES-1:0]                 stage_cnt_r;
  data_t      [STAGE_LINES-1:0][LINE_BEATS-1:0] stage_data_r;
  strb_t      [STAGE_LINES-1:0][LINE_BEATS-1:0] stage_strb_r;
  logic                                         fill_valid_r;
  stage_t                                       fill_line_r;
  beat_t                                        fill_beat_r;
  logic                                         wr_accept;
  logic                                         fetch_active;
  logic                                         fetch_go;
  stage_t                                       fetch_line;
  stage_t                                       aw_line;
  stage_t                                       w_line;
  logic                                         aw_load;
  logic                                         w_load;

  // Write address, data and response
  logic                                         aw_valid_r;
  mem_req_t                                     aw_r;
  logic                                         w_valid_r;
  data_t                                        w_data_r;
  strb_t                                        w_strb_r;
  logic                                         w_last_r;
  logic                                         bready_r;
  logic                                         b_valid_r;
  mem_b_t                                       b_r;

  // Take a read while the skid register is empty
  assign o_rd_ready = !ar_skid_valid_r;
  assign rd_accept  = i_rd_valid && o_rd_ready;
  assign ar_free    = !ar_valid_r || i_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r      <= 1'b0;
      ar_skid_valid_r <= 1'b0;
    end else begin
      ar_valid_r      <= !ar_free || ar_skid_valid_r || rd_accept;
      ar_skid_valid_r <= (ar_skid_valid_r && !ar_free) || (rd_accept && !ar_free);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_free) begin
      ar_r <= ar_skid_valid_r ? ar_skid_r : i_rd;
    end
    if (rd_accept && !ar_free) begin
      ar_skid_r <= i_rd;
    end
  end

  assign o_arvalid = ar_valid_r;
  assign o_arid    = ar_r.trk;
  assign o_araddr  = {ar_r.line, LINE_OFS_W'(0)};
  assign o_arlen   = BURST_LEN;
  assign o_arsize  = BURST_SIZE;
  assign o_arburst = BURST_INCR;
  assign o_arlock  = 1'b0;
  assign o_arcache = MEM_CACHE;
  assign o_arprot  = ar_r.prot;
  assign o_arqos   = '0;

  // Register R beats in a two-entry FIFO, numbering them per ID
  // RLAST restarts the count, so a burst of the wrong length cannot shift the next one
  assign r_push    = i_rvalid && o_rready;
  assign r_pop     = (r_cnt_r != 2'd0) && i_lbw_ready;
  assign r_cnt_nxt = r_cnt_r + 2'(r_push) - 2'(r_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r   <= 1'b0;
      r_cnt_r    <= '0;
      r_wr_ptr_r <= 1'b0;
      r_rd_ptr_r <= 1'b0;
      beat_cnt_r <= '0;
    end else begin
      rready_r <= (r_cnt_nxt != 2'd2);
      r_cnt_r  <= r_cnt_nxt;
      if (r_push) begin
        r_wr_ptr_r        <= !r_wr_ptr_r;
        beat_cnt_r[i_rid] <= i_rlast ? '0 : beat_cnt_r[i_rid] + beat_t'(1);
      end
      if (r_pop) begin
        r_rd_ptr_r <= !r_rd_ptr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_push) begin
      r_beat_r[r_wr_ptr_r] <= '{
          trk: trk_t'(i_rid),
          beat: beat_cnt_r[i_rid],
          last: beat_cnt_r[i_rid] == LAST_BEAT,
          err: i_rresp[1]
      };
      r_data_r[r_wr_ptr_r] <= i_rdata;
    end
  end

  assign o_rready = rready_r;
  assign o_lbw_valid = (r_cnt_r != 2'd0);
  assign o_lbw.trk = r_beat_r[r_rd_ptr_r].trk;
  assign o_lbw.beat = r_beat_r[r_rd_ptr_r].beat;
  assign o_lbw.data = r_data_r[r_rd_ptr_r];
  assign o_lbw.strb = '1;
  assign o_lbw.fill = 1'b0;
  assign o_lbw.err = r_beat_r[r_rd_ptr_r].err;
  assign o_rbeat_valid = r_pop;
  assign o_rbeat = r_beat_r[r_rd_ptr_r];

  // Stage each write line, oldest first
  assign o_wr_ready = (alloc_ptr_r - w_ptr_r) != ptr_t'(STAGE_LINES);
  assign wr_accept = i_wr_valid && o_wr_ready;
  assign fetch_line = fetch_ptr_r[STAGE_W-1:0];
  assign aw_line = aw_ptr_r[STAGE_W-1:0];
  assign w_line = w_ptr_r[STAGE_W-1:0];
  assign fetch_active = (fetch_ptr_r != alloc_ptr_r);
  assign fetch_go = fetch_active && i_lbr_ready;
  assign aw_load = (aw_ptr_r != alloc_ptr_r) && (!aw_valid_r || i_awready);

  // Send a W beat once its line has an AW and the beat is staged
  assign w_load = (w_ptr_r != aw_ptr_r) && (cnt_t'(w_beat_r) < stage_cnt_r[w_line]) &&
      (!w_valid_r || i_wready);

  assign o_lbr_valid = fetch_active;
  assign o_lbr.trk = stage_req_r[fetch_line].trk;
  assign o_lbr.beat = fetch_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r  <= '0;
      fetch_ptr_r  <= '0;
      aw_ptr_r     <= '0;
      w_ptr_r      <= '0;
      fetch_beat_r <= '0;
      w_beat_r     <= '0;
      fill_valid_r <= 1'b0;
      fill_line_r  <= '0;
      fill_beat_r  <= '0;
      stage_cnt_r  <= '0;
    end else begin
      if (wr_accept) begin
        alloc_ptr_r <= alloc_ptr_r + ptr_t'(1);
      end
      if (fetch_go) begin
        fetch_beat_r <= fetch_beat_r + beat_t'(1);
        if (fetch_beat_r == LAST_BEAT) begin
          fetch_ptr_r <= fetch_ptr_r + ptr_t'(1);
        end
      end
      if (aw_load) begin
        aw_ptr_r <= aw_ptr_r + ptr_t'(1);
      end
      if (w_load) begin
        w_beat_r <= w_beat_r + beat_t'(1);
        if (w_beat_r == LAST_BEAT) begin
          w_ptr_r <= w_ptr_r + ptr_t'(1);
        end
      end
      fill_valid_r <= fetch_go;
      fill_line_r  <= fetch_line;
      fill_beat_r  <= fetch_beat_r;

      // A line is reused only after its last fill has been counted, so these two updates never meet
      if (wr_accept) begin
        stage_cnt_r[alloc_ptr_r[STAGE_W-1:0]] <= '0;
      end
      if (fill_valid_r) begin
        stage_cnt_r[fill_line_r] <= stage_cnt_r[fill_line_r] + cnt_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_accept) begin
      stage_req_r[alloc_ptr_r[STAGE_W-1:0]] <= i_wr;
    end
    if (fill_valid_r) begin
      stage_data_r[fill_line_r][fill_beat_r] <= i_lbr_data;
      stage_strb_r[fill_line_r][fill_beat_r] <= i_lbr_strb;
    end
  end

  // Write address and data registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      aw_valid_r <= aw_load || (aw_valid_r && !i_awready);
      w_valid_r  <= w_load || (w_valid_r && !i_wready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_r <= stage_req_r[aw_line];
    end
    if (w_load) begin
      w_data_r <= stage_data_r[w_line][w_beat_r];
      w_strb_r <= stage_strb_r[w_line][w_beat_r];
      w_last_r <= (w_beat_r == LAST_BEAT);
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awid    = aw_r.trk;
  assign o_awaddr  = {aw_r.line, LINE_OFS_W'(0)};
  assign o_awlen   = BURST_LEN;
  assign o_awsize  = BURST_SIZE;
  assign o_awburst = BURST_INCR;
  assign o_awlock  = 1'b0;
  assign o_awcache = MEM_CACHE;
  assign o_awprot  = aw_r.prot;
  assign o_awqos   = '0;
  assign o_wvalid  = w_valid_r;
  assign o_wdata   = w_data_r;
  assign o_wstrb   = w_strb_r;
  assign o_wlast   = w_last_r;

  // Register B and pass it on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= 1'b1;
      b_valid_r <= i_bvalid && bready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && bready_r) begin
      b_r <= '{trk: trk_t'(i_bid), err: i_bresp[1]};
    end
  end

  assign o_bready  = bready_r;
  assign o_b_valid = b_valid_r;
  assign o_b       = b_r;

`ifndef SYNTHESIS
  logic [NUM_IDS-1:0] rd_open_r;
  logic [NUM_IDS-1:0] wr_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r <= '0;
      wr_open_r <= '0;
    end else begin
      if (o_arvalid && i_arready) begin
        rd_open_r[o_arid] <= 1'b1;
      end
      if (r_push && i_rlast) begin
        rd_open_r[i_rid] <= 1'b0;
      end
      if (o_awvalid && i_awready) begin
        wr_open_r[o_awid] <= 1'b1;
      end
      if (i_bvalid && o_bready) begin
        wr_open_r[i_bid] <= 1'b0;
      end
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr, o_arprot}
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awid, o_awaddr, o_awprot}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  ));
  a_lbw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lbw_valid && !i_lbw_ready |=> o_lbw_valid && $stable(
      o_lbw
  ));
  a_lbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lbr_valid && !i_lbr_ready |=> o_lbr_valid && $stable(
      o_lbr
  ));
  a_one_read_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && i_arready |-> !rd_open_r[o_arid]);
  a_one_write_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && i_awready |-> !wr_open_r[o_awid]);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> rd_open_r[i_rid]);
  a_four_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_push |-> i_rlast == (beat_cnt_r[i_rid] == LAST_BEAT));
  a_one_b_per_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bvalid && o_bready |-> wr_open_r[i_bid]);
  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (alloc_ptr_r - w_ptr_r) <= ptr_t'(STAGE_LINES));
  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_ptr_r - w_ptr_r) <= (alloc_ptr_r - w_ptr_r) &&
      (aw_ptr_r - w_ptr_r) <= (alloc_ptr_r - w_ptr_r));
`endif

endmodule
