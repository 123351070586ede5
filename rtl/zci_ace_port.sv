// ACE port

module zci_ace_port
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter int RD_SLOTS = ACE_RD_SLOTS,
    parameter int WR_SLOTS = ACE_WR_SLOTS,
    parameter int WBUF_LINES = ACE_WBUF_LINES,
    parameter int CPL_SLOTS = DVM_CPL_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_arvalid,
    output logic                 o_arready,
    input  logic [ ACE_ID_W-1:0] i_arid,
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

    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic [   ACE_ID_W-1:0] o_rid,
    output logic [     DATA_W-1:0] o_rdata,
    output logic [RRESP_ACE_W-1:0] o_rresp,
    output logic                   o_rlast,
    input  logic                   i_rack,

    input  logic                 i_awvalid,
    output logic                 o_awready,
    input  logic [ ACE_ID_W-1:0] i_awid,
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

    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [ACE_ID_W-1:0] o_bid,
    output logic [  RESP_W-1:0] o_bresp,
    input  logic                i_wack,

    output logic                 o_acvalid,
    input  logic                 i_acready,
    output logic [   ADDR_W-1:0] o_acaddr,
    output logic [ACSNOOP_W-1:0] o_acsnoop,
    output logic [   PROT_W-1:0] o_acprot,
    input  logic                 i_crvalid,
    output logic                 o_crready,
    input  logic [ CRRESP_W-1:0] i_crresp,
    input  logic                 i_cdvalid,
    output logic                 o_cdready,
    input  logic [   DATA_W-1:0] i_cddata,
    input  logic                 i_cdlast,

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
    output logic     o_rack_valid,
    output trk_ref_t o_rack,
    output logic     o_wack_valid,
    output trk_ref_t o_wack,

    input  logic i_snp_valid,
    input  ac_t  i_snp,
    output logic o_snp_ready,
    input  logic i_snp_timed_out,
    output logic o_ac_taken,
    output logic o_line_taken,
    output logic o_cr_valid,
    output cr_t  o_cr,
    output logic o_cd_valid,
    output cd_t  o_cd,
    input  logic i_cd_ready,

    input  logic     i_init_done,
    input  logic     i_enable,
    input  timeout_t i_snoop_timeout,
    input  timeout_t i_ack_timeout,
    input  timeout_t i_resp_timeout,
    input  timeout_t i_wdata_timeout,
    input  logic     i_quar,
    input  logic     i_rd_interleave_off,
    output logic     o_drained,
    output logic     o_wcancel_valid,
    output wcancel_t o_wcancel,
    output logic     o_mu_bdone_valid,
    output wcancel_t o_mu_bdone,
    output logic     o_flt_valid,
    output flt_t     o_flt,

    output logic     o_bar_ready,
    input  logic     i_bar_done,
    output logic     o_dvm_valid,
    output dvm_req_t o_dvm,
    input  logic     i_dvm_ready,
    input  logic     i_dvm_done,
    output logic     o_dvm_cpl,
    output logic     o_ar_wait
);
  logic       [8:0] flt_room;
  logic       [1:0] snp_flt_room;
  logic       [1:0] late_flt_room;

  logic       [3:0] rd_flt_valid;
  flt_t       [3:0] rd_flt;
  logic       [4:0] wr_flt_valid;
  flt_t       [4:0] wr_flt;
  logic       [1:0] bar_flt_valid;
  flt_t       [1:0] bar_flt;
  logic             wr_drained;
  logic             rd_drained;
  line_addr_t       snp_line;
  logic             snp_open;
  logic             wpend;
  logic             snp_idle;
  logic       [1:0] snp_flt_valid;
  flt_t       [1:0] snp_flt;
  logic             drained_r;
  logic             snp_hold;
  logic             snp_unit_ready;
  logic             snp_valid;
  logic             snp_wait_r;

  // AR input register
  // The read channel sees the AR one cycle after its handshake, so no path
  // runs from the AR inputs through the checker.
  ace_ax_t          ar_in;
  ace_ax_t          ar;
  logic             ar_valid;
  logic             ar_take;
  logic             rd_arready;
  // The read channel never looks past the AR at the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic             ar_skid_valid;
  ace_ax_t          ar_skid;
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

  zci_port_slice #(
      .WIDTH($bits(ace_ax_t))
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

  assign ar_take = ar_valid && rd_arready;

  // Flag an AR that waits at the head of the register
  // A DVM Complete may be waiting behind it or on the AR wires, so the barrier
  // and DVM unit does not count the cycle against the port's DVM Complete.
  logic ar_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_wait_r <= 1'b0;
    else ar_wait_r <= ar_valid && !rd_arready;
  end

  assign o_ar_wait = ar_wait_r;

  // Read and write channels
  zci_port_core #(
      .PORT      (PORT),
      .LITE      (1'b0),
      .RD_SLOTS  (RD_SLOTS),
      .WR_SLOTS  (WR_SLOTS),
      .WBUF_LINES(WBUF_LINES),
      .CPL_SLOTS (CPL_SLOTS)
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
      .i_rack             (i_rack),
      .i_awvalid          (i_awvalid),
      .o_awready          (o_awready),
      .i_awid             (i_awid),
      .i_awaddr           (i_awaddr),
      .i_awlen            (i_awlen),
      .i_awsize           (i_awsize),
      .i_awburst          (i_awburst),
      .i_awlock           (i_awlock),
      .i_awprot           (i_awprot),
      .i_awqos            (i_awqos),
      .i_awsnoop          (i_awsnoop),
      .i_awdomain         (i_awdomain),
      .i_awbar            (i_awbar),
      .i_offered          ({i_awvalid, i_arvalid}),
      .i_wvalid           (i_wvalid),
      .o_wready           (o_wready),
      .i_wdata            (i_wdata),
      .i_wstrb            (i_wstrb),
      .o_bvalid           (o_bvalid),
      .i_bready           (i_bready),
      .o_bid              (o_bid),
      .o_bresp            (o_bresp),
      .i_wack             (i_wack),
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
      .o_rack_valid       (o_rack_valid),
      .o_rack             (o_rack),
      .o_wack_valid       (o_wack_valid),
      .o_wack             (o_wack),
      .o_wcancel_valid    (o_wcancel_valid),
      .o_wcancel          (o_wcancel),
      .o_mu_bdone_valid   (o_mu_bdone_valid),
      .o_mu_bdone         (o_mu_bdone),
      .o_rd_drained       (rd_drained),
      .o_wr_drained       (wr_drained),
      .o_bar_ready        (o_bar_ready),
      .i_bar_done         (i_bar_done),
      .o_dvm_valid        (o_dvm_valid),
      .o_dvm              (o_dvm),
      .i_dvm_ready        (i_dvm_ready),
      .i_dvm_done         (i_dvm_done),
      .o_dvm_cpl          (o_dvm_cpl),
      .i_snp_line         (i_snp.addr[ADDR_W-1:LINE_OFS_W]),
      .i_snp_wait         (snp_wait_r),
      .o_snp_hold         (snp_hold),
      .i_open_line        (snp_line),
      .i_snp_open         (snp_open),
      .o_wpend            (wpend),
      .i_flt_room         (flt_room),
      .i_late_flt_room    (late_flt_room),
      .o_rd_flt_valid     (rd_flt_valid),
      .o_rd_flt           (rd_flt),
      .o_wr_flt_valid     (wr_flt_valid),
      .o_wr_flt           (wr_flt),
      .o_bar_flt_valid    (bar_flt_valid),
      .o_bar_flt          (bar_flt)
  );

  // Snoop channels
  // A snoop of a line that a local read answer still covers waits for its RACK
  assign snp_valid   = i_snp_valid && !snp_hold;
  assign o_snp_ready = snp_unit_ready && !snp_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) snp_wait_r <= 1'b0;
    else snp_wait_r <= i_snp_valid && !o_snp_ready;
  end

  zci_ace_snoop #(
      .PORT(PORT)
  ) u_snoop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_quar         (i_quar),
      .i_snoop_timeout(i_snoop_timeout),
      .i_timed_out    (i_snp_timed_out),
      .i_snp_valid    (snp_valid),
      .i_snp          (i_snp),
      .o_snp_ready    (snp_unit_ready),
      .o_acvalid      (o_acvalid),
      .i_acready      (i_acready),
      .o_acaddr       (o_acaddr),
      .o_acsnoop      (o_acsnoop),
      .o_acprot       (o_acprot),
      .o_ac_taken     (o_ac_taken),
      .o_line_taken   (o_line_taken),
      .i_crvalid      (i_crvalid),
      .o_crready      (o_crready),
      .i_crresp       (i_crresp),
      .i_cdvalid      (i_cdvalid),
      .o_cdready      (o_cdready),
      .i_cddata       (i_cddata),
      .i_cdlast       (i_cdlast),
      .o_cr_valid     (o_cr_valid),
      .o_cr           (o_cr),
      .o_cd_valid     (o_cd_valid),
      .o_cd           (o_cd),
      .i_cd_ready     (i_cd_ready),
      .o_snp_line     (snp_line),
      .o_snp_open     (snp_open),
      .o_idle         (snp_idle),
      .i_wpend        (wpend),
      .o_flt_valid    (snp_flt_valid),
      .o_flt          (snp_flt),
      .i_flt_room     (snp_flt_room)
  );

  // Report the port drained
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drained_r <= 1'b0;
    else drained_r <= rd_drained && !ar_valid && wr_drained && snp_idle;
  end

  assign o_drained = drained_r;

  // Fault events, the late acknowledges on sources of their own
  zci_port_flt #(
      .SRCS(13)
  ) u_flt (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({
        wr_flt_valid[4],
        rd_flt_valid[3],
        snp_flt_valid,
        bar_flt_valid,
        wr_flt_valid[3:0],
        rd_flt_valid[2:0]
      }),
      .i_flt({wr_flt[4], rd_flt[3], snp_flt, bar_flt, wr_flt[3:0], rd_flt[2:0]}),
      .o_room({late_flt_room, snp_flt_room, flt_room}),
      .o_flt_valid(o_flt_valid),
      .o_flt(o_flt)
  );

`ifndef SYNTHESIS
  a_ready_low_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_init_done |=> !o_arready && !o_awready && !o_wready && !o_crready &&
                   !o_cdready && !o_snp_ready);
  a_snp_hold_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_hold |-> !o_snp_ready);
  a_snp_wait_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_wait_r && i_snp_valid |-> $stable(
      i_snp
  ));
  a_flt_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_flt_valid |-> o_flt.port == port_t'(PORT));
`endif

endmodule
