// ACE-Lite port

module zci_lite_port
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter int RD_SLOTS = LITE_RD_SLOTS,
    parameter int WR_SLOTS = LITE_WR_SLOTS,
    parameter int WBUF_LINES = LITE_WBUF_LINES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_arvalid,
    output logic                 o_arready,
    input  logic [LITE_ID_W-1:0] i_arid,
    input  logic [   ADDR_W-1:0] i_araddr,
    input  logic [    LEN_W-1:0] i_arlen,
    input  logic [   SIZE_W-1:0] i_arsize,
    input  logic [  BURST_W-1:0] i_arburst,
    input  logic                 i_arlock,
    // Cache attributes do not change how the fabric handles a request
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  CACHE_W-1:0] i_arcache,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [   PROT_W-1:0] i_arprot,
    input  logic [    QOS_W-1:0] i_arqos,
    input  logic [ARSNOOP_W-1:0] i_arsnoop,
    input  logic [ DOMAIN_W-1:0] i_ardomain,
    input  logic [    BAR_W-1:0] i_arbar,

    output logic                 o_rvalid,
    input  logic                 i_rready,
    output logic [LITE_ID_W-1:0] o_rid,
    output logic [   DATA_W-1:0] o_rdata,
    output logic [   RESP_W-1:0] o_rresp,
    output logic                 o_rlast,

    input  logic                 i_awvalid,
    output logic                 o_awready,
    input  logic [LITE_ID_W-1:0] i_awid,
    input  logic [   ADDR_W-1:0] i_awaddr,
    input  logic [    LEN_W-1:0] i_awlen,
    input  logic [   SIZE_W-1:0] i_awsize,
    input  logic [  BURST_W-1:0] i_awburst,
    input  logic                 i_awlock,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  CACHE_W-1:0] i_awcache,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [   PROT_W-1:0] i_awprot,
    input  logic [    QOS_W-1:0] i_awqos,
    input  logic [AWSNOOP_W-1:0] i_awsnoop,
    input  logic [ DOMAIN_W-1:0] i_awdomain,
    input  logic [    BAR_W-1:0] i_awbar,

    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [STRB_W-1:0] i_wstrb,
    // W beats are counted from AWLEN, so WLAST is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_wlast,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                 o_bvalid,
    input  logic                 i_bready,
    output logic [LITE_ID_W-1:0] o_bid,
    output logic [   RESP_W-1:0] o_bresp,

    output logic o_ar_req_valid,
    output req_t o_ar_req,
    input  logic i_ar_req_ready,
    output logic o_aw_req_valid,
    output req_t o_aw_req,
    input  logic i_aw_req_ready,

    input  logic               i_wbuf_rd_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_rd_line,
    input  beat_t              i_wbuf_rd_beat,
    output data_t              o_wbuf_rd_data,
    output strb_t              o_wbuf_rd_strb,
    input  logic               i_wbuf_free_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_free_line,

    input  logic      [NUM_SLICES-1:0]                 i_cpl_valid,
    input  cpl_t      [NUM_SLICES-1:0]                 i_cpl,
    output logic                                       o_lbr_valid,
    output lbuf_ref_t                                  o_lbr,
    input  logic                                       i_lbr_ready,
    input  logic                                       i_lbr_data_valid,
    input  data_t                                      i_lbr_data,
    input  logic                                       i_lbr_err,
    input  logic      [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note_valid,
    input  rd_note_t  [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note,

    output logic     o_rdone_valid,
    output trk_ref_t o_rdone,
    output logic     o_bdone_valid,
    output trk_ref_t o_bdone,

    input  logic     i_init_done,
    input  logic     i_enable,
    input  timeout_t i_ack_timeout,
    input  timeout_t i_resp_timeout,
    input  timeout_t i_wdata_timeout,
    input  logic     i_quar,
    input  logic     i_rd_interleave_off,
    output logic     o_drained,
    output logic     o_flt_valid,
    output flt_t     o_flt,

    output logic o_bar_ready,
    input  logic i_bar_done
);
  logic     [8:0] flt_room;
  // The late acknowledge sources stay idle, because ACE-Lite has no RACK or WACK
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [3:0] rd_flt_valid;
  flt_t     [3:0] rd_flt;
  logic     [4:0] wr_flt_valid;
  flt_t     [4:0] wr_flt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [1:0] bar_flt_valid;
  flt_t     [1:0] bar_flt;
  logic           wr_drained;
  logic           rd_drained;
  // Nothing snoops an ACE-Lite port, so the write-pending compare is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic           wpend;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           rack_valid_unused;
  trk_ref_t       rack_unused;
  logic           wack_valid_unused;
  trk_ref_t       wack_unused;
  logic           wcancel_valid_unused;
  // Only memory-update writes are reported cancelled, and an ACE-Lite port has none
  /* verilator lint_off UNUSEDSIGNAL */
  wcancel_t       wcancel_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           mu_bdone_valid_unused;
  // An ACE-Lite port has no memory-update writes
  /* verilator lint_off UNUSEDSIGNAL */
  wcancel_t       mu_bdone_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           dvm_valid_unused;
  logic           dvm_cpl_unused;
  logic           snp_hold_unused;
  // DVM is ACE only, so these stay low
  /* verilator lint_off UNUSEDSIGNAL */
  dvm_req_t       dvm_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // AR and AW input registers
  // The channels see a request one cycle after its handshake, so no path runs
  // from the AR or AW inputs through the checkers, the read split or the
  // write buffer room.
  lite_ax_t       ar_in;
  lite_ax_t       ar;
  logic           ar_valid;
  logic           ar_take;
  logic           rd_arready;
  lite_ax_t       aw_in;
  // An AW has no AxSNOOP[3]
  /* verilator lint_off UNUSEDSIGNAL */
  lite_ax_t       aw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           aw_valid;
  logic           aw_take;
  logic           wr_awready;
  // The channels never look past the request at the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic           ar_skid_valid;
  lite_ax_t       ar_skid;
  logic           aw_skid_valid;
  lite_ax_t       aw_skid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_in = '{
          id: i_arid,
          addr: i_araddr,
          len: i_arlen,
          size: i_arsize,
          burst: i_arburst,
          lock: i_arlock,
          prot: i_arprot,
          qos: i_arqos,
          snoop: i_arsnoop,
          domain: i_ardomain,
          bar: i_arbar
      };

  assign aw_in = '{
          id: i_awid,
          addr: i_awaddr,
          len: i_awlen,
          size: i_awsize,
          burst: i_awburst,
          lock: i_awlock,
          prot: i_awprot,
          qos: i_awqos,
          snoop: {1'b0, i_awsnoop},
          domain: i_awdomain,
          bar: i_awbar
      };

  zci_port_slice #(
      .WIDTH($bits(lite_ax_t))
  ) u_ar_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (i_init_done),
      .i_valid     (i_arvalid),
      .o_ready     (o_arready),
      .i_data      (ar_in),
      .o_valid     (ar_valid),
      .i_take      (ar_take),
      .o_data      (ar),
      .o_skid_valid(ar_skid_valid),
      .o_skid_data (ar_skid)
  );

  zci_port_slice #(
      .WIDTH($bits(lite_ax_t))
  ) u_aw_slice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (i_init_done),
      .i_valid     (i_awvalid),
      .o_ready     (o_awready),
      .i_data      (aw_in),
      .o_valid     (aw_valid),
      .i_take      (aw_take),
      .o_data      (aw),
      .o_skid_valid(aw_skid_valid),
      .o_skid_data (aw_skid)
  );

  assign ar_take = ar_valid && rd_arready;
  assign aw_take = aw_valid && wr_awready;

  // Read and write channels
  zci_port_core #(
      .PORT      (PORT),
      .LITE      (1'b1),
      .RD_SLOTS  (RD_SLOTS),
      .WR_SLOTS  (WR_SLOTS),
      .WBUF_LINES(WBUF_LINES)
  ) u_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (i_init_done),
      .i_enable           (i_enable),
      .i_quar             (i_quar),
      .i_rd_interleave_off(i_rd_interleave_off),
      .i_ack_timeout      (i_ack_timeout),
      .i_resp_timeout     (i_resp_timeout),
      .i_wdata_timeout    (i_wdata_timeout),
      .i_arvalid          (ar_valid),
      .o_arready          (rd_arready),
      .i_arid             (ar.id),
      .i_araddr           (ar.addr),
      .i_arlen            (ar.len),
      .i_arsize           (ar.size),
      .i_arburst          (ar.burst),
      .i_arlock           (ar.lock),
      .i_arprot           (ar.prot),
      .i_arqos            (ar.qos),
      .i_arsnoop          (ar.snoop),
      .i_ardomain         (ar.domain),
      .i_arbar            (ar.bar),
      .o_rvalid           (o_rvalid),
      .i_rready           (i_rready),
      .o_rid              (o_rid),
      .o_rdata            (o_rdata),
      .o_rresp            (o_rresp),
      .o_rlast            (o_rlast),
      .i_rack             (1'b0),
      .i_awvalid          (aw_valid),
      .o_awready          (wr_awready),
      .i_awid             (aw.id),
      .i_awaddr           (aw.addr),
      .i_awlen            (aw.len),
      .i_awsize           (aw.size),
      .i_awburst          (aw.burst),
      .i_awlock           (aw.lock),
      .i_awprot           (aw.prot),
      .i_awqos            (aw.qos),
      .i_awsnoop          (aw.snoop[AWSNOOP_W-1:0]),
      .i_awdomain         (aw.domain),
      .i_awbar            (aw.bar),
      .i_offered          ({i_awvalid, i_arvalid}),
      .i_wvalid           (i_wvalid),
      .o_wready           (o_wready),
      .i_wdata            (i_wdata),
      .i_wstrb            (i_wstrb),
      .o_bvalid           (o_bvalid),
      .i_bready           (i_bready),
      .o_bid              (o_bid),
      .o_bresp            (o_bresp),
      .i_wack             (1'b0),
      .o_ar_req_valid     (o_ar_req_valid),
      .o_ar_req           (o_ar_req),
      .i_ar_req_ready     (i_ar_req_ready),
      .o_aw_req_valid     (o_aw_req_valid),
      .o_aw_req           (o_aw_req),
      .i_aw_req_ready     (i_aw_req_ready),
      .i_wbuf_rd_valid    (i_wbuf_rd_valid),
      .i_wbuf_rd_line     (i_wbuf_rd_line),
      .i_wbuf_rd_beat     (i_wbuf_rd_beat),
      .o_wbuf_rd_data     (o_wbuf_rd_data),
      .o_wbuf_rd_strb     (o_wbuf_rd_strb),
      .i_wbuf_free_valid  (i_wbuf_free_valid),
      .i_wbuf_free_line   (i_wbuf_free_line),
      .i_cpl_valid        (i_cpl_valid),
      .i_cpl              (i_cpl),
      .o_lbr_valid        (o_lbr_valid),
      .o_lbr              (o_lbr),
      .i_lbr_ready        (i_lbr_ready),
      .i_lbr_data_valid   (i_lbr_data_valid),
      .i_lbr_data         (i_lbr_data),
      .i_lbr_err          (i_lbr_err),
      .i_note_valid       (i_note_valid),
      .i_note             (i_note),
      .o_rdone_valid      (o_rdone_valid),
      .o_rdone            (o_rdone),
      .o_bdone_valid      (o_bdone_valid),
      .o_bdone            (o_bdone),
      .o_rack_valid       (rack_valid_unused),
      .o_rack             (rack_unused),
      .o_wack_valid       (wack_valid_unused),
      .o_wack             (wack_unused),
      .o_wcancel_valid    (wcancel_valid_unused),
      .o_wcancel          (wcancel_unused),
      .o_mu_bdone_valid   (mu_bdone_valid_unused),
      .o_mu_bdone         (mu_bdone_unused),
      .o_rd_drained       (rd_drained),
      .o_wr_drained       (wr_drained),
      .o_bar_ready        (o_bar_ready),
      .i_bar_done         (i_bar_done),
      .o_dvm_valid        (dvm_valid_unused),
      .o_dvm              (dvm_unused),
      .i_dvm_ready        (1'b0),
      .i_dvm_done         (1'b0),
      .o_dvm_cpl          (dvm_cpl_unused),
      .i_snp_line         ('0),
      .i_snp_wait         (1'b0),
      .o_snp_hold         (snp_hold_unused),
      .i_open_line        ('0),
      .i_snp_open         (1'b0),
      .o_wpend            (wpend),
      .i_flt_room         (flt_room),
      .i_late_flt_room    (2'b00),
      .o_rd_flt_valid     (rd_flt_valid),
      .o_rd_flt           (rd_flt),
      .o_wr_flt_valid     (wr_flt_valid),
      .o_wr_flt           (wr_flt),
      .o_bar_flt_valid    (bar_flt_valid),
      .o_bar_flt          (bar_flt)
  );

  // Report the port drained
  // A request in either input register keeps the port from counting as
  // drained, so a request taken in quarantine never enters the fabric after
  // the release.
  assign o_drained = rd_drained && wr_drained && !ar_valid && !aw_valid;

  // Fault events
  zci_port_flt #(
      .SRCS(9)
  ) u_flt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    ({bar_flt_valid, wr_flt_valid[3:0], rd_flt_valid[2:0]}),
      .i_flt      ({bar_flt, wr_flt[3:0], rd_flt[2:0]}),
      .o_room     (flt_room),
      .o_flt_valid(o_flt_valid),
      .o_flt      (o_flt)
  );

`ifndef SYNTHESIS
  a_ready_low_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_init_done |=> !o_arready && !o_awready && !o_wready);
  a_no_ack_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !rack_valid_unused && !wack_valid_unused && !wcancel_valid_unused &&
                   !mu_bdone_valid_unused);
  a_no_dvm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dvm_valid_unused && !dvm_cpl_unused);
  a_no_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !snp_hold_unused);
  a_flt_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_flt_valid |-> o_flt.port == port_t'(PORT));
  a_ar_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arready |-> !ar_skid_valid);
  a_aw_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awready |-> !aw_skid_valid);
  a_ar_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ar_valid && !rd_arready |=> ar_valid && $stable(
      ar
  ));
  a_aw_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   aw_valid && !wr_awready |=> aw_valid && $stable(
      aw
  ));
`endif

endmodule
