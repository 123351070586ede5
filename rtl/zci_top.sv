// Zander-CI top level

module zci_top
  import zci_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // ACE ports, AR
  input  logic [NUM_ACE-1:0]                      i_ace_arvalid,
  output logic [NUM_ACE-1:0]                      o_ace_arready,
  input  logic [NUM_ACE-1:0][ACE_ID_W-1:0]        i_ace_arid,
  input  logic [NUM_ACE-1:0][ADDR_W-1:0]          i_ace_araddr,
  input  logic [NUM_ACE-1:0][LEN_W-1:0]           i_ace_arlen,
  input  logic [NUM_ACE-1:0][SIZE_W-1:0]          i_ace_arsize,
  input  logic [NUM_ACE-1:0][BURST_W-1:0]         i_ace_arburst,
  input  logic [NUM_ACE-1:0]                      i_ace_arlock,
  input  logic [NUM_ACE-1:0][CACHE_W-1:0]         i_ace_arcache,
  input  logic [NUM_ACE-1:0][PROT_W-1:0]          i_ace_arprot,
  input  logic [NUM_ACE-1:0][QOS_W-1:0]           i_ace_arqos,
  input  logic [NUM_ACE-1:0][ARSNOOP_W-1:0]       i_ace_arsnoop,
  input  logic [NUM_ACE-1:0][DOMAIN_W-1:0]        i_ace_ardomain,
  input  logic [NUM_ACE-1:0][BAR_W-1:0]           i_ace_arbar,

  // ACE ports, R and RACK
  output logic [NUM_ACE-1:0]                      o_ace_rvalid,
  input  logic [NUM_ACE-1:0]                      i_ace_rready,
  output logic [NUM_ACE-1:0][ACE_ID_W-1:0]        o_ace_rid,
  output logic [NUM_ACE-1:0][DATA_W-1:0]          o_ace_rdata,
  output logic [NUM_ACE-1:0][RRESP_ACE_W-1:0]     o_ace_rresp,
  output logic [NUM_ACE-1:0]                      o_ace_rlast,
  input  logic [NUM_ACE-1:0]                      i_ace_rack,

  // ACE ports, AW
  input  logic [NUM_ACE-1:0]                      i_ace_awvalid,
  output logic [NUM_ACE-1:0]                      o_ace_awready,
  input  logic [NUM_ACE-1:0][ACE_ID_W-1:0]        i_ace_awid,
  input  logic [NUM_ACE-1:0][ADDR_W-1:0]          i_ace_awaddr,
  input  logic [NUM_ACE-1:0][LEN_W-1:0]           i_ace_awlen,
  input  logic [NUM_ACE-1:0][SIZE_W-1:0]          i_ace_awsize,
  input  logic [NUM_ACE-1:0][BURST_W-1:0]         i_ace_awburst,
  input  logic [NUM_ACE-1:0]                      i_ace_awlock,
  input  logic [NUM_ACE-1:0][CACHE_W-1:0]         i_ace_awcache,
  input  logic [NUM_ACE-1:0][PROT_W-1:0]          i_ace_awprot,
  input  logic [NUM_ACE-1:0][QOS_W-1:0]           i_ace_awqos,
  input  logic [NUM_ACE-1:0][AWSNOOP_W-1:0]       i_ace_awsnoop,
  input  logic [NUM_ACE-1:0][DOMAIN_W-1:0]        i_ace_awdomain,
  input  logic [NUM_ACE-1:0][BAR_W-1:0]           i_ace_awbar,

  // ACE ports, W
  input  logic [NUM_ACE-1:0]                      i_ace_wvalid,
  output logic [NUM_ACE-1:0]                      o_ace_wready,
  input  logic [NUM_ACE-1:0][DATA_W-1:0]          i_ace_wdata,
  input  logic [NUM_ACE-1:0][STRB_W-1:0]          i_ace_wstrb,
  input  logic [NUM_ACE-1:0]                      i_ace_wlast,

  // ACE ports, B and WACK
  output logic [NUM_ACE-1:0]                      o_ace_bvalid,
  input  logic [NUM_ACE-1:0]                      i_ace_bready,
  output logic [NUM_ACE-1:0][ACE_ID_W-1:0]        o_ace_bid,
  output logic [NUM_ACE-1:0][RESP_W-1:0]          o_ace_bresp,
  input  logic [NUM_ACE-1:0]                      i_ace_wack,

  // ACE ports, AC, CR and CD
  output logic [NUM_ACE-1:0]                      o_ace_acvalid,
  input  logic [NUM_ACE-1:0]                      i_ace_acready,
  output logic [NUM_ACE-1:0][ADDR_W-1:0]          o_ace_acaddr,
  output logic [NUM_ACE-1:0][ACSNOOP_W-1:0]       o_ace_acsnoop,
  output logic [NUM_ACE-1:0][PROT_W-1:0]          o_ace_acprot,
  input  logic [NUM_ACE-1:0]                      i_ace_crvalid,
  output logic [NUM_ACE-1:0]                      o_ace_crready,
  input  logic [NUM_ACE-1:0][CRRESP_W-1:0]        i_ace_crresp,
  input  logic [NUM_ACE-1:0]                      i_ace_cdvalid,
  output logic [NUM_ACE-1:0]                      o_ace_cdready,
  input  logic [NUM_ACE-1:0][DATA_W-1:0]          i_ace_cddata,
  input  logic [NUM_ACE-1:0]                      i_ace_cdlast,

  // ACE-Lite ports, AR
  input  logic [NUM_LITE-1:0]                     i_lite_arvalid,
  output logic [NUM_LITE-1:0]                     o_lite_arready,
  input  logic [NUM_LITE-1:0][LITE_ID_W-1:0]      i_lite_arid,
  input  logic [NUM_LITE-1:0][ADDR_W-1:0]         i_lite_araddr,
  input  logic [NUM_LITE-1:0][LEN_W-1:0]          i_lite_arlen,
  input  logic [NUM_LITE-1:0][SIZE_W-1:0]         i_lite_arsize,
  input  logic [NUM_LITE-1:0][BURST_W-1:0]        i_lite_arburst,
  input  logic [NUM_LITE-1:0]                     i_lite_arlock,
  input  logic [NUM_LITE-1:0][CACHE_W-1:0]        i_lite_arcache,
  input  logic [NUM_LITE-1:0][PROT_W-1:0]         i_lite_arprot,
  input  logic [NUM_LITE-1:0][QOS_W-1:0]          i_lite_arqos,
  input  logic [NUM_LITE-1:0][ARSNOOP_W-1:0]      i_lite_arsnoop,
  input  logic [NUM_LITE-1:0][DOMAIN_W-1:0]       i_lite_ardomain,
  input  logic [NUM_LITE-1:0][BAR_W-1:0]          i_lite_arbar,

  // ACE-Lite ports, R
  output logic [NUM_LITE-1:0]                     o_lite_rvalid,
  input  logic [NUM_LITE-1:0]                     i_lite_rready,
  output logic [NUM_LITE-1:0][LITE_ID_W-1:0]      o_lite_rid,
  output logic [NUM_LITE-1:0][DATA_W-1:0]         o_lite_rdata,
  output logic [NUM_LITE-1:0][RESP_W-1:0]         o_lite_rresp,
  output logic [NUM_LITE-1:0]                     o_lite_rlast,

  // ACE-Lite ports, AW
  input  logic [NUM_LITE-1:0]                     i_lite_awvalid,
  output logic [NUM_LITE-1:0]                     o_lite_awready,
  input  logic [NUM_LITE-1:0][LITE_ID_W-1:0]      i_lite_awid,
  input  logic [NUM_LITE-1:0][ADDR_W-1:0]         i_lite_awaddr,
  input  logic [NUM_LITE-1:0][LEN_W-1:0]          i_lite_awlen,
  input  logic [NUM_LITE-1:0][SIZE_W-1:0]         i_lite_awsize,
  input  logic [NUM_LITE-1:0][BURST_W-1:0]        i_lite_awburst,
  input  logic [NUM_LITE-1:0]                     i_lite_awlock,
  input  logic [NUM_LITE-1:0][CACHE_W-1:0]        i_lite_awcache,
  input  logic [NUM_LITE-1:0][PROT_W-1:0]         i_lite_awprot,
  input  logic [NUM_LITE-1:0][QOS_W-1:0]          i_lite_awqos,
  input  logic [NUM_LITE-1:0][AWSNOOP_W-1:0]      i_lite_awsnoop,
  input  logic [NUM_LITE-1:0][DOMAIN_W-1:0]       i_lite_awdomain,
  input  logic [NUM_LITE-1:0][BAR_W-1:0]          i_lite_awbar,

  // ACE-Lite ports, W
  input  logic [NUM_LITE-1:0]                     i_lite_wvalid,
  output logic [NUM_LITE-1:0]                     o_lite_wready,
  input  logic [NUM_LITE-1:0][DATA_W-1:0]         i_lite_wdata,
  input  logic [NUM_LITE-1:0][STRB_W-1:0]         i_lite_wstrb,
  input  logic [NUM_LITE-1:0]                     i_lite_wlast,

  // ACE-Lite ports, B
  output logic [NUM_LITE-1:0]                     o_lite_bvalid,
  input  logic [NUM_LITE-1:0]                     i_lite_bready,
  output logic [NUM_LITE-1:0][LITE_ID_W-1:0]      o_lite_bid,
  output logic [NUM_LITE-1:0][RESP_W-1:0]         o_lite_bresp,

  // Memory ports, AR and R
  output logic [NUM_SLICES-1:0]                   o_mem_arvalid,
  input  logic [NUM_SLICES-1:0]                   i_mem_arready,
  output logic [NUM_SLICES-1:0][MEM_ID_W-1:0]     o_mem_arid,
  output logic [NUM_SLICES-1:0][ADDR_W-1:0]       o_mem_araddr,
  output logic [NUM_SLICES-1:0][LEN_W-1:0]        o_mem_arlen,
  output logic [NUM_SLICES-1:0][SIZE_W-1:0]       o_mem_arsize,
  output logic [NUM_SLICES-1:0][BURST_W-1:0]      o_mem_arburst,
  output logic [NUM_SLICES-1:0]                   o_mem_arlock,
  output logic [NUM_SLICES-1:0][CACHE_W-1:0]      o_mem_arcache,
  output logic [NUM_SLICES-1:0][PROT_W-1:0]       o_mem_arprot,
  output logic [NUM_SLICES-1:0][QOS_W-1:0]        o_mem_arqos,
  input  logic [NUM_SLICES-1:0]                   i_mem_rvalid,
  output logic [NUM_SLICES-1:0]                   o_mem_rready,
  input  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]     i_mem_rid,
  input  logic [NUM_SLICES-1:0][DATA_W-1:0]       i_mem_rdata,
  input  logic [NUM_SLICES-1:0][RESP_W-1:0]       i_mem_rresp,
  input  logic [NUM_SLICES-1:0]                   i_mem_rlast,

  // Memory ports, AW, W and B
  output logic [NUM_SLICES-1:0]                   o_mem_awvalid,
  input  logic [NUM_SLICES-1:0]                   i_mem_awready,
  output logic [NUM_SLICES-1:0][MEM_ID_W-1:0]     o_mem_awid,
  output logic [NUM_SLICES-1:0][ADDR_W-1:0]       o_mem_awaddr,
  output logic [NUM_SLICES-1:0][LEN_W-1:0]        o_mem_awlen,
  output logic [NUM_SLICES-1:0][SIZE_W-1:0]       o_mem_awsize,
  output logic [NUM_SLICES-1:0][BURST_W-1:0]      o_mem_awburst,
  output logic [NUM_SLICES-1:0]                   o_mem_awlock,
  output logic [NUM_SLICES-1:0][CACHE_W-1:0]      o_mem_awcache,
  output logic [NUM_SLICES-1:0][PROT_W-1:0]       o_mem_awprot,
  output logic [NUM_SLICES-1:0][QOS_W-1:0]        o_mem_awqos,
  output logic [NUM_SLICES-1:0]                   o_mem_wvalid,
  input  logic [NUM_SLICES-1:0]                   i_mem_wready,
  output logic [NUM_SLICES-1:0][DATA_W-1:0]       o_mem_wdata,
  output logic [NUM_SLICES-1:0][STRB_W-1:0]       o_mem_wstrb,
  output logic [NUM_SLICES-1:0]                   o_mem_wlast,
  input  logic [NUM_SLICES-1:0]                   i_mem_bvalid,
  output logic [NUM_SLICES-1:0]                   o_mem_bready,
  input  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]     i_mem_bid,
  input  logic [NUM_SLICES-1:0][RESP_W-1:0]       i_mem_bresp,

  // APB registers
  input  logic                                    i_apb_psel,
  input  logic                                    i_apb_penable,
  input  logic                                    i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]                   i_apb_paddr,
  input  logic [APB_DATA_W-1:0]                   i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]                 i_apb_pstrb,
  input  logic [PROT_W-1:0]                       i_apb_pprot,
  output logic [APB_DATA_W-1:0]                   o_apb_prdata,
  output logic                                    o_apb_pready,
  output logic                                    o_apb_pslverr,

  // Interrupt
  output logic                                    o_irq
);

  // Fault sources: ports, snoop engine, trackers, barrier and DVM unit, filters
  // The register unit takes the last NUM_SLICES sources as filter events.
  localparam int FLT_SRCS = NUM_PORTS + 1 + 2 * NUM_SLICES + 1;
  localparam int FLT_DVM = NUM_PORTS + 1 + NUM_SLICES;
  localparam int FLT_SF = FLT_DVM + 1;

  // Port requests
  logic [NUM_PORTS-1:0]                 ar_req_valid;
  req_t [NUM_PORTS-1:0]                 ar_req;
  logic [NUM_PORTS-1:0]                 ar_req_ready;
  logic [NUM_PORTS-1:0]                 aw_req_valid;
  req_t [NUM_PORTS-1:0]                 aw_req;
  logic [NUM_PORTS-1:0]                 aw_req_ready;

  // Write buffer moves
  logic [NUM_PORTS-1:0]                 wbuf_rd_valid;
  logic [NUM_PORTS-1:0][WBUF_W-1:0]     wbuf_rd_line;
  beat_t [NUM_PORTS-1:0]                wbuf_rd_beat;
  data_t [NUM_PORTS-1:0]                wbuf_rd_data;
  strb_t [NUM_PORTS-1:0]                wbuf_rd_strb;
  logic [NUM_PORTS-1:0]                 wbuf_free_valid;
  logic [NUM_PORTS-1:0][WBUF_W-1:0]     wbuf_free_line;

  // Completions and response beats
  logic [NUM_SLICES-1:0]                trk_cpl_valid;
  cpl_t [NUM_SLICES-1:0]                trk_cpl;
  logic [NUM_SLICES-1:0]                trk_cpl_ready;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_cpl_valid;
  cpl_t [NUM_SLICES-1:0]                port_cpl;
  logic [NUM_PORTS-1:0]                 port_lbr_valid;
  lbuf_ref_t [NUM_PORTS-1:0]            port_lbr;
  logic [NUM_PORTS-1:0]                 port_lbr_ready;
  logic [NUM_PORTS-1:0]                 port_lbr_data_valid;
  data_t [NUM_PORTS-1:0]                port_lbr_data;
  logic [NUM_PORTS-1:0]                 port_lbr_err;

  // Port events to the trackers
  logic [NUM_PORTS-1:0]                 rdone_valid;
  trk_ref_t [NUM_PORTS-1:0]             rdone;
  logic [NUM_PORTS-1:0]                 bdone_valid;
  trk_ref_t [NUM_PORTS-1:0]             bdone;
  logic [NUM_ACE-1:0]                   rack_valid;
  trk_ref_t [NUM_ACE-1:0]               rack;
  logic [NUM_ACE-1:0]                   wack_valid;
  trk_ref_t [NUM_ACE-1:0]               wack;

  // Snoops at the ACE ports
  logic [NUM_ACE-1:0]                   ac_valid;
  ac_t [NUM_ACE-1:0]                    ac;
  logic [NUM_ACE-1:0]                   ac_ready;
  logic [NUM_ACE-1:0]                   ac_taken;
  logic [NUM_ACE-1:0]                   line_taken;
  logic [NUM_ACE-1:0]                   cr_valid;
  cr_t [NUM_ACE-1:0]                    cr;
  logic [NUM_ACE-1:0]                   cd_valid;
  cd_t [NUM_ACE-1:0]                    cd;
  logic [NUM_ACE-1:0]                   cd_ready;
  logic [NUM_ACE-1:0]                   snp_timed_out;

  // Arbiter to trackers
  logic [NUM_SLICES-1:0]                alloc_valid;
  req_t [NUM_SLICES-1:0]                alloc_req;
  trk_t [NUM_SLICES-1:0]                alloc_idx;
  logic [NUM_SLICES-1:0][ALLOC_KINDS-1:0] can_alloc_normal;
  logic [NUM_SLICES-1:0][ALLOC_KINDS-1:0] can_alloc_mu;
  logic [NUM_SLICES-1:0][  NUM_PORTS-1:0] port_ok;
  logic [NUM_SLICES-1:0][  NUM_PORTS-1:0] port_next_ok;
  logic [NUM_SLICES-1:0]                wdata_done_valid;
  trk_t [NUM_SLICES-1:0]                wdata_done_trk;

  // Snoop requests and results
  logic [NUM_SLICES-1:0]                snp_req_valid;
  snp_req_t [NUM_SLICES-1:0]            snp_req;
  logic [NUM_SLICES-1:0]                snp_req_ready;
  logic [NUM_SLICES-1:0]                snp_rsp_valid;
  snp_rsp_t [NUM_SLICES-1:0]            snp_rsp;

  // Filter accesses
  logic [NUM_SLICES-1:0]                lkp_valid;
  sf_lkp_req_t [NUM_SLICES-1:0]         lkp;
  logic [NUM_SLICES-1:0]                lkp_ready;
  logic [NUM_SLICES-1:0]                lkp_rsp_valid;
  sf_lkp_rsp_t [NUM_SLICES-1:0]         lkp_rsp;
  logic [NUM_SLICES-1:0]                upd_valid;
  sf_upd_t [NUM_SLICES-1:0]             upd;
  logic [NUM_SLICES-1:0]                upd_ready;
  logic [NUM_SLICES-1:0]                sf_init_done;

  // Memory requests
  logic [NUM_SLICES-1:0]                mem_rd_valid;
  mem_req_t [NUM_SLICES-1:0]            mem_rd;
  logic [NUM_SLICES-1:0]                mem_rd_ready;
  logic [NUM_SLICES-1:0]                mem_wr_valid;
  mem_req_t [NUM_SLICES-1:0]            mem_wr;
  logic [NUM_SLICES-1:0]                mem_wr_ready;
  logic [NUM_SLICES-1:0]                mem_rbeat_valid;
  mem_rbeat_t [NUM_SLICES-1:0]          mem_rbeat;
  logic [NUM_SLICES-1:0]                mem_b_valid;
  mem_b_t [NUM_SLICES-1:0]              mem_b;

  // Line buffer ports
  logic [NUM_SLICES-1:0]                lb_mem_wr_valid;
  lbuf_wr_t [NUM_SLICES-1:0]            lb_mem_wr;
  logic [NUM_SLICES-1:0]                lb_mem_wr_ready;
  logic [NUM_SLICES-1:0]                lb_snp_wr_valid;
  lbuf_wr_t [NUM_SLICES-1:0]            lb_snp_wr;
  logic [NUM_SLICES-1:0]                lb_snp_wr_ready;
  logic [NUM_SLICES-1:0]                lb_mov_wr_valid;
  lbuf_wr_t [NUM_SLICES-1:0]            lb_mov_wr;
  logic [NUM_SLICES-1:0]                lb_mov_wr_ready;
  logic [NUM_SLICES-1:0][LBUF_BANKS-1:0]     lb_rsp_rd_valid;
  lbuf_rd_t [NUM_SLICES-1:0][LBUF_BANKS-1:0] lb_rsp_rd;
  logic [NUM_SLICES-1:0][LBUF_BANKS-1:0]     lb_rsp_rd_ready;
  data_t [NUM_SLICES-1:0][LBUF_BANKS-1:0]    lb_rsp_rd_data;
  logic [NUM_SLICES-1:0][LBUF_BANKS-1:0]     lb_rsp_rd_err;
  logic [NUM_SLICES-1:0]                lb_mem_rd_valid;
  lbuf_rd_t [NUM_SLICES-1:0]            lb_mem_rd;
  logic [NUM_SLICES-1:0]                lb_mem_rd_ready;
  data_t [NUM_SLICES-1:0]               lb_mem_rd_data;
  strb_t [NUM_SLICES-1:0]               lb_mem_rd_strb;
  logic [NUM_SLICES-1:0][LBUF_BANKS-1:0]     lb_wr_valid;
  lbuf_rd_t [NUM_SLICES-1:0][LBUF_BANKS-1:0] lb_wr;

  // Read-data notices, two lanes per slice, to every port
  logic [NUM_SLICES-1:0][LBUF_BANKS-1:0]     note_valid;
  rd_note_t [NUM_SLICES-1:0][LBUF_BANKS-1:0] note;
  logic [NUM_SLICES-1:0]                lb_clear_valid;
  trk_t [NUM_SLICES-1:0]                lb_clear_trk;

  // Registers and faults
  logic [NUM_PORTS-1:0]                 port_enable;
  timeout_t                             snoop_timeout;
  timeout_t                             ack_timeout;
  timeout_t                             resp_timeout;
  logic [TRK_CNT_W-1:0]                 quota;
  logic                                 init_done;
  logic [FLT_SRCS-1:0]                  flt_valid;
  flt_t [FLT_SRCS-1:0]                  flt;

  // Containment and arbitration controls
  logic [NUM_PORTS-1:0]                 quar;
  logic [NUM_PORTS-1:0]                 port_drained;
  logic [NUM_SLICES-1:0]                sf_walk_busy;
  logic [NUM_SLICES-1:0]                sf_degraded;
  logic                                 degraded_clear;
  timeout_t                             wdata_timeout;
  logic [NUM_PORTS-1:0]                 rd_interleave_off;
  logic [NUM_PORTS-1:0][QOS_WEIGHT_W-1:0] qos_weight;
  logic [QOS_AGE_W-1:0]                 qos_age;
  logic [NUM_ACE-1:0]                   wcancel_valid;
  wcancel_t [NUM_ACE-1:0]               wcancel;

  // Barriers and DVM
  logic [NUM_PORTS-1:0]                 bar_ready;
  logic [NUM_PORTS-1:0]                 bar_done;
  logic [NUM_ACE-1:0]                   dvm_valid;
  dvm_req_t [NUM_ACE-1:0]               dvm;
  logic [NUM_ACE-1:0]                   dvm_ready;
  logic [NUM_ACE-1:0]                   dvm_done;
  logic [NUM_ACE-1:0]                   dvm_cpl;
  logic [NUM_ACE-1:0]                   ar_wait;
  logic [NUM_ACE-1:0]                   mu_bdone_valid;
  wcancel_t [NUM_ACE-1:0]               mu_bdone;
  logic                                 dvm_snp_valid;
  dvm_snp_t                             dvm_snp;
  logic                                 dvm_snp_ready;
  logic                                 dvm_snp_done;
  ace_mask_t                            dvm_snp_lost;
  logic [NUM_SLICES-1:0][NUM_ACE-1:0]   slice_port_wait;
  logic [NUM_ACE-1:0]                   port_wait;
  timeout_t                             dvm_timeout;

  assign init_done = &sf_init_done;
  assign port_wait = slice_port_wait[0] | slice_port_wait[1];

  // ACE ports
  for (genvar p = 0; p < NUM_ACE; p++) begin : g_ace
    zci_ace_port #(
      .PORT(p)
    ) u_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_arvalid          (i_ace_arvalid[p]),
      .o_arready          (o_ace_arready[p]),
      .i_arid             (i_ace_arid[p]),
      .i_araddr           (i_ace_araddr[p]),
      .i_arlen            (i_ace_arlen[p]),
      .i_arsize           (i_ace_arsize[p]),
      .i_arburst          (i_ace_arburst[p]),
      .i_arlock           (i_ace_arlock[p]),
      .i_arcache          (i_ace_arcache[p]),
      .i_arprot           (i_ace_arprot[p]),
      .i_arqos            (i_ace_arqos[p]),
      .i_arsnoop          (i_ace_arsnoop[p]),
      .i_ardomain         (i_ace_ardomain[p]),
      .i_arbar            (i_ace_arbar[p]),
      .o_rvalid           (o_ace_rvalid[p]),
      .i_rready           (i_ace_rready[p]),
      .o_rid              (o_ace_rid[p]),
      .o_rdata            (o_ace_rdata[p]),
      .o_rresp            (o_ace_rresp[p]),
      .o_rlast            (o_ace_rlast[p]),
      .i_rack             (i_ace_rack[p]),
      .i_awvalid          (i_ace_awvalid[p]),
      .o_awready          (o_ace_awready[p]),
      .i_awid             (i_ace_awid[p]),
      .i_awaddr           (i_ace_awaddr[p]),
      .i_awlen            (i_ace_awlen[p]),
      .i_awsize           (i_ace_awsize[p]),
      .i_awburst          (i_ace_awburst[p]),
      .i_awlock           (i_ace_awlock[p]),
      .i_awcache          (i_ace_awcache[p]),
      .i_awprot           (i_ace_awprot[p]),
      .i_awqos            (i_ace_awqos[p]),
      .i_awsnoop          (i_ace_awsnoop[p]),
      .i_awdomain         (i_ace_awdomain[p]),
      .i_awbar            (i_ace_awbar[p]),
      .i_wvalid           (i_ace_wvalid[p]),
      .o_wready           (o_ace_wready[p]),
      .i_wdata            (i_ace_wdata[p]),
      .i_wstrb            (i_ace_wstrb[p]),
      .i_wlast            (i_ace_wlast[p]),
      .o_bvalid           (o_ace_bvalid[p]),
      .i_bready           (i_ace_bready[p]),
      .o_bid              (o_ace_bid[p]),
      .o_bresp            (o_ace_bresp[p]),
      .i_wack             (i_ace_wack[p]),
      .o_acvalid          (o_ace_acvalid[p]),
      .i_acready          (i_ace_acready[p]),
      .o_acaddr           (o_ace_acaddr[p]),
      .o_acsnoop          (o_ace_acsnoop[p]),
      .o_acprot           (o_ace_acprot[p]),
      .i_crvalid          (i_ace_crvalid[p]),
      .o_crready          (o_ace_crready[p]),
      .i_crresp           (i_ace_crresp[p]),
      .i_cdvalid          (i_ace_cdvalid[p]),
      .o_cdready          (o_ace_cdready[p]),
      .i_cddata           (i_ace_cddata[p]),
      .i_cdlast           (i_ace_cdlast[p]),
      .o_ar_req_valid     (ar_req_valid[p]),
      .o_ar_req           (ar_req[p]),
      .i_ar_req_ready     (ar_req_ready[p]),
      .o_aw_req_valid     (aw_req_valid[p]),
      .o_aw_req           (aw_req[p]),
      .i_aw_req_ready     (aw_req_ready[p]),
      .i_wbuf_rd_valid    (wbuf_rd_valid[p]),
      .i_wbuf_rd_line     (wbuf_rd_line[p]),
      .i_wbuf_rd_beat     (wbuf_rd_beat[p]),
      .o_wbuf_rd_data     (wbuf_rd_data[p]),
      .o_wbuf_rd_strb     (wbuf_rd_strb[p]),
      .i_wbuf_free_valid  (wbuf_free_valid[p]),
      .i_wbuf_free_line   (wbuf_free_line[p]),
      .i_cpl_valid        (port_cpl_valid[p]),
      .i_cpl              (port_cpl),
      .o_lbr_valid        (port_lbr_valid[p]),
      .o_lbr              (port_lbr[p]),
      .i_lbr_ready        (port_lbr_ready[p]),
      .i_lbr_data_valid   (port_lbr_data_valid[p]),
      .i_lbr_data         (port_lbr_data[p]),
      .i_lbr_err          (port_lbr_err[p]),
      .i_note_valid       (note_valid),
      .i_note             (note),
      .i_rd_interleave_off(rd_interleave_off[p]),
      .o_rdone_valid      (rdone_valid[p]),
      .o_rdone            (rdone[p]),
      .o_bdone_valid      (bdone_valid[p]),
      .o_bdone            (bdone[p]),
      .o_rack_valid       (rack_valid[p]),
      .o_rack             (rack[p]),
      .o_wack_valid       (wack_valid[p]),
      .o_wack             (wack[p]),
      .i_snp_valid        (ac_valid[p]),
      .i_snp              (ac[p]),
      .o_snp_ready        (ac_ready[p]),
      .i_snp_timed_out    (snp_timed_out[p]),
      .o_ac_taken         (ac_taken[p]),
      .o_line_taken       (line_taken[p]),
      .o_cr_valid         (cr_valid[p]),
      .o_cr               (cr[p]),
      .o_cd_valid         (cd_valid[p]),
      .o_cd               (cd[p]),
      .i_cd_ready         (cd_ready[p]),
      .i_init_done        (init_done),
      .i_enable           (port_enable[p]),
      .i_snoop_timeout    (snoop_timeout),
      .i_ack_timeout      (ack_timeout),
      .i_resp_timeout     (resp_timeout),
      .i_wdata_timeout    (wdata_timeout),
      .i_quar             (quar[p]),
      .o_drained          (port_drained[p]),
      .o_wcancel_valid    (wcancel_valid[p]),
      .o_wcancel          (wcancel[p]),
      .o_bar_ready        (bar_ready[p]),
      .i_bar_done         (bar_done[p]),
      .o_dvm_valid        (dvm_valid[p]),
      .o_dvm              (dvm[p]),
      .i_dvm_ready        (dvm_ready[p]),
      .i_dvm_done         (dvm_done[p]),
      .o_dvm_cpl          (dvm_cpl[p]),
      .o_ar_wait          (ar_wait[p]),
      .o_mu_bdone_valid   (mu_bdone_valid[p]),
      .o_mu_bdone         (mu_bdone[p]),
      .o_flt_valid        (flt_valid[p]),
      .o_flt              (flt[p])
    );
  end

  // ACE-Lite ports
  for (genvar l = 0; l < NUM_LITE; l++) begin : g_lite
    localparam int P = NUM_ACE + l;

    zci_lite_port #(
      .PORT(P)
    ) u_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_arvalid          (i_lite_arvalid[l]),
      .o_arready          (o_lite_arready[l]),
      .i_arid             (i_lite_arid[l]),
      .i_araddr           (i_lite_araddr[l]),
      .i_arlen            (i_lite_arlen[l]),
      .i_arsize           (i_lite_arsize[l]),
      .i_arburst          (i_lite_arburst[l]),
      .i_arlock           (i_lite_arlock[l]),
      .i_arcache          (i_lite_arcache[l]),
      .i_arprot           (i_lite_arprot[l]),
      .i_arqos            (i_lite_arqos[l]),
      .i_arsnoop          (i_lite_arsnoop[l]),
      .i_ardomain         (i_lite_ardomain[l]),
      .i_arbar            (i_lite_arbar[l]),
      .o_rvalid           (o_lite_rvalid[l]),
      .i_rready           (i_lite_rready[l]),
      .o_rid              (o_lite_rid[l]),
      .o_rdata            (o_lite_rdata[l]),
      .o_rresp            (o_lite_rresp[l]),
      .o_rlast            (o_lite_rlast[l]),
      .i_awvalid          (i_lite_awvalid[l]),
      .o_awready          (o_lite_awready[l]),
      .i_awid             (i_lite_awid[l]),
      .i_awaddr           (i_lite_awaddr[l]),
      .i_awlen            (i_lite_awlen[l]),
      .i_awsize           (i_lite_awsize[l]),
      .i_awburst          (i_lite_awburst[l]),
      .i_awlock           (i_lite_awlock[l]),
      .i_awcache          (i_lite_awcache[l]),
      .i_awprot           (i_lite_awprot[l]),
      .i_awqos            (i_lite_awqos[l]),
      .i_awsnoop          (i_lite_awsnoop[l]),
      .i_awdomain         (i_lite_awdomain[l]),
      .i_awbar            (i_lite_awbar[l]),
      .i_wvalid           (i_lite_wvalid[l]),
      .o_wready           (o_lite_wready[l]),
      .i_wdata            (i_lite_wdata[l]),
      .i_wstrb            (i_lite_wstrb[l]),
      .i_wlast            (i_lite_wlast[l]),
      .o_bvalid           (o_lite_bvalid[l]),
      .i_bready           (i_lite_bready[l]),
      .o_bid              (o_lite_bid[l]),
      .o_bresp            (o_lite_bresp[l]),
      .o_ar_req_valid     (ar_req_valid[P]),
      .o_ar_req           (ar_req[P]),
      .i_ar_req_ready     (ar_req_ready[P]),
      .o_aw_req_valid     (aw_req_valid[P]),
      .o_aw_req           (aw_req[P]),
      .i_aw_req_ready     (aw_req_ready[P]),
      .i_wbuf_rd_valid    (wbuf_rd_valid[P]),
      .i_wbuf_rd_line     (wbuf_rd_line[P]),
      .i_wbuf_rd_beat     (wbuf_rd_beat[P]),
      .o_wbuf_rd_data     (wbuf_rd_data[P]),
      .o_wbuf_rd_strb     (wbuf_rd_strb[P]),
      .i_wbuf_free_valid  (wbuf_free_valid[P]),
      .i_wbuf_free_line   (wbuf_free_line[P]),
      .i_cpl_valid        (port_cpl_valid[P]),
      .i_cpl              (port_cpl),
      .o_lbr_valid        (port_lbr_valid[P]),
      .o_lbr              (port_lbr[P]),
      .i_lbr_ready        (port_lbr_ready[P]),
      .i_lbr_data_valid   (port_lbr_data_valid[P]),
      .i_lbr_data         (port_lbr_data[P]),
      .i_lbr_err          (port_lbr_err[P]),
      .i_note_valid       (note_valid),
      .i_note             (note),
      .i_rd_interleave_off(rd_interleave_off[P]),
      .o_rdone_valid      (rdone_valid[P]),
      .o_rdone            (rdone[P]),
      .o_bdone_valid      (bdone_valid[P]),
      .o_bdone            (bdone[P]),
      .i_init_done        (init_done),
      .i_enable           (port_enable[P]),
      .i_ack_timeout      (ack_timeout),
      .i_resp_timeout     (resp_timeout),
      .i_wdata_timeout    (wdata_timeout),
      .i_quar             (quar[P]),
      .o_drained          (port_drained[P]),
      .o_flt_valid        (flt_valid[P]),
      .o_flt              (flt[P]),
      .o_bar_ready        (bar_ready[P]),
      .i_bar_done         (bar_done[P])
    );
  end

  // Arbiter, router and write data movers
  zci_arb u_arb (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_ar_valid           (ar_req_valid),
    .i_ar_req             (ar_req),
    .o_ar_ready           (ar_req_ready),
    .i_aw_valid           (aw_req_valid),
    .i_aw_req             (aw_req),
    .o_aw_ready           (aw_req_ready),
    .o_alloc_valid        (alloc_valid),
    .o_alloc_req          (alloc_req),
    .i_alloc_idx          (alloc_idx),
    .i_can_alloc_normal   (can_alloc_normal),
    .i_can_alloc_mu       (can_alloc_mu),
    .i_port_ok            (port_ok),
    .i_port_next_ok       (port_next_ok),
    .i_qos_weight         (qos_weight),
    .i_qos_age            (qos_age),
    .o_wbuf_rd_valid      (wbuf_rd_valid),
    .o_wbuf_rd_line       (wbuf_rd_line),
    .o_wbuf_rd_beat       (wbuf_rd_beat),
    .i_wbuf_rd_data       (wbuf_rd_data),
    .i_wbuf_rd_strb       (wbuf_rd_strb),
    .o_wbuf_free_valid    (wbuf_free_valid),
    .o_wbuf_free_line     (wbuf_free_line),
    .o_lbw_valid          (lb_mov_wr_valid),
    .o_lbw                (lb_mov_wr),
    .i_lbw_ready          (lb_mov_wr_ready),
    .o_wdata_done_valid   (wdata_done_valid),
    .o_wdata_done_trk     (wdata_done_trk)
  );

  // PoC slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    zci_trk #(
      .SLICE(s)
    ) u_trk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (alloc_valid[s]),
      .i_alloc_req        (alloc_req[s]),
      .o_alloc_idx        (alloc_idx[s]),
      .o_can_alloc_normal (can_alloc_normal[s]),
      .o_can_alloc_mu     (can_alloc_mu[s]),
      .o_port_ok          (port_ok[s]),
      .o_port_next_ok     (port_next_ok[s]),
      .i_quota            (quota),
      .i_wdata_done_valid (wdata_done_valid[s]),
      .i_wdata_done_trk   (wdata_done_trk[s]),
      .o_lkp_valid        (lkp_valid[s]),
      .o_lkp              (lkp[s]),
      .i_lkp_ready        (lkp_ready[s]),
      .i_lkp_rsp_valid    (lkp_rsp_valid[s]),
      .i_lkp_rsp          (lkp_rsp[s]),
      .o_upd_valid        (upd_valid[s]),
      .o_upd              (upd[s]),
      .i_upd_ready        (upd_ready[s]),
      .o_snp_valid        (snp_req_valid[s]),
      .o_snp              (snp_req[s]),
      .i_snp_ready        (snp_req_ready[s]),
      .i_snp_rsp_valid    (snp_rsp_valid[s]),
      .i_snp_rsp          (snp_rsp[s]),
      .o_mem_rd_valid     (mem_rd_valid[s]),
      .o_mem_rd           (mem_rd[s]),
      .i_mem_rd_ready     (mem_rd_ready[s]),
      .o_mem_wr_valid     (mem_wr_valid[s]),
      .o_mem_wr           (mem_wr[s]),
      .i_mem_wr_ready     (mem_wr_ready[s]),
      .i_mem_rbeat_valid  (mem_rbeat_valid[s]),
      .i_mem_rbeat        (mem_rbeat[s]),
      .i_mem_b_valid      (mem_b_valid[s]),
      .i_mem_b            (mem_b[s]),
      .o_cpl_valid        (trk_cpl_valid[s]),
      .o_cpl              (trk_cpl[s]),
      .i_cpl_ready        (trk_cpl_ready[s]),
      .i_rdone_valid      (rdone_valid),
      .i_rdone            (rdone),
      .i_bdone_valid      (bdone_valid),
      .i_bdone            (bdone),
      .i_rack_valid       (rack_valid),
      .i_rack             (rack),
      .i_wack_valid       (wack_valid),
      .i_wack             (wack),
      .i_wcancel_valid    (wcancel_valid),
      .i_wcancel          (wcancel),
      .o_lbuf_clear_valid (lb_clear_valid[s]),
      .o_lbuf_clear_trk   (lb_clear_trk[s]),
      .i_lbuf_wr_valid    (lb_wr_valid[s]),
      .i_lbuf_wr          (lb_wr[s]),
      .o_note_valid       (note_valid[s]),
      .o_note             (note[s]),
      .o_port_wait        (slice_port_wait[s]),
      .i_mu_bdone_valid   (mu_bdone_valid),
      .i_mu_bdone         (mu_bdone),
      .o_flt_valid        (flt_valid[NUM_PORTS+1+s]),
      .o_flt              (flt[NUM_PORTS+1+s])
    );

    zci_sf #(
      .SLICE(s)
    ) u_sf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (sf_init_done[s]),
      .i_lkp_valid        (lkp_valid[s]),
      .i_lkp              (lkp[s]),
      .o_lkp_ready        (lkp_ready[s]),
      .o_lkp_rsp_valid    (lkp_rsp_valid[s]),
      .o_lkp_rsp          (lkp_rsp[s]),
      .i_upd_valid        (upd_valid[s]),
      .i_upd              (upd[s]),
      .o_upd_ready        (upd_ready[s]),
      .i_quar             (quar[NUM_ACE-1:0]),
      .i_degraded_clear   (degraded_clear),
      .o_walk_busy        (sf_walk_busy[s]),
      .o_degraded         (sf_degraded[s]),
      .o_flt_valid        (flt_valid[FLT_SF+s]),
      .o_flt              (flt[FLT_SF+s])
    );

    zci_lbuf u_lbuf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mem_wr_valid     (lb_mem_wr_valid[s]),
      .i_mem_wr           (lb_mem_wr[s]),
      .o_mem_wr_ready     (lb_mem_wr_ready[s]),
      .i_snp_wr_valid     (lb_snp_wr_valid[s]),
      .i_snp_wr           (lb_snp_wr[s]),
      .o_snp_wr_ready     (lb_snp_wr_ready[s]),
      .i_mov_wr_valid     (lb_mov_wr_valid[s]),
      .i_mov_wr           (lb_mov_wr[s]),
      .o_mov_wr_ready     (lb_mov_wr_ready[s]),
      .i_rsp_rd_valid     (lb_rsp_rd_valid[s]),
      .i_rsp_rd           (lb_rsp_rd[s]),
      .o_rsp_rd_ready     (lb_rsp_rd_ready[s]),
      .o_rsp_rd_data      (lb_rsp_rd_data[s]),
      .o_rsp_rd_err       (lb_rsp_rd_err[s]),
      .i_mem_rd_valid     (lb_mem_rd_valid[s]),
      .i_mem_rd           (lb_mem_rd[s]),
      .o_mem_rd_ready     (lb_mem_rd_ready[s]),
      .o_mem_rd_data      (lb_mem_rd_data[s]),
      .o_mem_rd_strb      (lb_mem_rd_strb[s]),
      .o_wr_valid         (lb_wr_valid[s]),
      .o_wr               (lb_wr[s]),
      .i_clear_valid      (lb_clear_valid[s]),
      .i_clear_trk        (lb_clear_trk[s])
    );

    zci_mem_if u_mem (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rd_valid         (mem_rd_valid[s]),
      .i_rd               (mem_rd[s]),
      .o_rd_ready         (mem_rd_ready[s]),
      .i_wr_valid         (mem_wr_valid[s]),
      .i_wr               (mem_wr[s]),
      .o_wr_ready         (mem_wr_ready[s]),
      .o_rbeat_valid      (mem_rbeat_valid[s]),
      .o_rbeat            (mem_rbeat[s]),
      .o_b_valid          (mem_b_valid[s]),
      .o_b                (mem_b[s]),
      .o_lbw_valid        (lb_mem_wr_valid[s]),
      .o_lbw              (lb_mem_wr[s]),
      .i_lbw_ready        (lb_mem_wr_ready[s]),
      .o_lbr_valid        (lb_mem_rd_valid[s]),
      .o_lbr              (lb_mem_rd[s]),
      .i_lbr_ready        (lb_mem_rd_ready[s]),
      .i_lbr_data         (lb_mem_rd_data[s]),
      .i_lbr_strb         (lb_mem_rd_strb[s]),
      .o_arvalid          (o_mem_arvalid[s]),
      .i_arready          (i_mem_arready[s]),
      .o_arid             (o_mem_arid[s]),
      .o_araddr           (o_mem_araddr[s]),
      .o_arlen            (o_mem_arlen[s]),
      .o_arsize           (o_mem_arsize[s]),
      .o_arburst          (o_mem_arburst[s]),
      .o_arlock           (o_mem_arlock[s]),
      .o_arcache          (o_mem_arcache[s]),
      .o_arprot           (o_mem_arprot[s]),
      .o_arqos            (o_mem_arqos[s]),
      .i_rvalid           (i_mem_rvalid[s]),
      .o_rready           (o_mem_rready[s]),
      .i_rid              (i_mem_rid[s]),
      .i_rdata            (i_mem_rdata[s]),
      .i_rresp            (i_mem_rresp[s]),
      .i_rlast            (i_mem_rlast[s]),
      .o_awvalid          (o_mem_awvalid[s]),
      .i_awready          (i_mem_awready[s]),
      .o_awid             (o_mem_awid[s]),
      .o_awaddr           (o_mem_awaddr[s]),
      .o_awlen            (o_mem_awlen[s]),
      .o_awsize           (o_mem_awsize[s]),
      .o_awburst          (o_mem_awburst[s]),
      .o_awlock           (o_mem_awlock[s]),
      .o_awcache          (o_mem_awcache[s]),
      .o_awprot           (o_mem_awprot[s]),
      .o_awqos            (o_mem_awqos[s]),
      .o_wvalid           (o_mem_wvalid[s]),
      .i_wready           (i_mem_wready[s]),
      .o_wdata            (o_mem_wdata[s]),
      .o_wstrb            (o_mem_wstrb[s]),
      .o_wlast            (o_mem_wlast[s]),
      .i_bvalid           (i_mem_bvalid[s]),
      .o_bready           (o_mem_bready[s]),
      .i_bid              (i_mem_bid[s]),
      .i_bresp            (i_mem_bresp[s])
    );
  end

  // Snoop engine
  zci_snp u_snp (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_req_valid          (snp_req_valid),
    .i_req                (snp_req),
    .o_req_ready          (snp_req_ready),
    .o_rsp_valid          (snp_rsp_valid),
    .o_rsp                (snp_rsp),
    .o_ac_valid           (ac_valid),
    .o_ac                 (ac),
    .i_ac_ready           (ac_ready),
    .i_ac_taken           (ac_taken),
    .i_line_taken         (line_taken),
    .i_cr_valid           (cr_valid),
    .i_cr                 (cr),
    .i_cd_valid           (cd_valid),
    .i_cd                 (cd),
    .o_cd_ready           (cd_ready),
    .o_timed_out          (snp_timed_out),
    .o_lbw_valid          (lb_snp_wr_valid),
    .o_lbw                (lb_snp_wr),
    .i_lbw_ready          (lb_snp_wr_ready),
    .i_quar               (quar[NUM_ACE-1:0]),
    .i_snoop_timeout      (snoop_timeout),
    .i_dvm_valid          (dvm_snp_valid),
    .i_dvm                (dvm_snp),
    .o_dvm_ready          (dvm_snp_ready),
    .o_dvm_done           (dvm_snp_done),
    .o_dvm_lost           (dvm_snp_lost),
    .o_flt_valid          (flt_valid[NUM_PORTS]),
    .o_flt                (flt[NUM_PORTS])
  );

  // Barrier and DVM unit
  zci_bar_dvm u_bar_dvm (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_bar_ready          (bar_ready),
    .o_bar_done           (bar_done),
    .i_dvm_valid          (dvm_valid),
    .i_dvm                (dvm),
    .o_dvm_ready          (dvm_ready),
    .o_dvm_done           (dvm_done),
    .i_dvm_cpl            (dvm_cpl),
    .o_snp_valid          (dvm_snp_valid),
    .o_snp                (dvm_snp),
    .i_snp_ready          (dvm_snp_ready),
    .i_snp_done           (dvm_snp_done),
    .i_snp_lost           (dvm_snp_lost),
    .i_quar               (quar[NUM_ACE-1:0]),
    .i_port_wait          (port_wait),
    .i_ar_wait            (ar_wait),
    .i_dvm_timeout        (dvm_timeout),
    .i_snoop_timeout      (snoop_timeout),
    .o_flt_valid          (flt_valid[FLT_DVM]),
    .o_flt                (flt[FLT_DVM])
  );

  // Response return
  zci_resp u_resp (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_cpl_valid          (trk_cpl_valid),
    .i_cpl                (trk_cpl),
    .o_cpl_ready          (trk_cpl_ready),
    .o_port_cpl_valid     (port_cpl_valid),
    .o_port_cpl           (port_cpl),
    .i_lbr_valid          (port_lbr_valid),
    .i_lbr                (port_lbr),
    .o_lbr_ready          (port_lbr_ready),
    .o_lbr_data_valid     (port_lbr_data_valid),
    .o_lbr_data           (port_lbr_data),
    .o_lbr_err            (port_lbr_err),
    .o_lb_rd_valid        (lb_rsp_rd_valid),
    .o_lb_rd              (lb_rsp_rd),
    .i_lb_rd_ready        (lb_rsp_rd_ready),
    .i_lb_rd_data         (lb_rsp_rd_data),
    .i_lb_rd_err          (lb_rsp_rd_err)
  );

  // Registers
  zci_regs #(
    .FLT_SRCS(FLT_SRCS)
  ) u_regs (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_psel               (i_apb_psel),
    .i_penable            (i_apb_penable),
    .i_pwrite             (i_apb_pwrite),
    .i_paddr              (i_apb_paddr),
    .i_pwdata             (i_apb_pwdata),
    .i_pstrb              (i_apb_pstrb),
    .i_pprot              (i_apb_pprot),
    .o_prdata             (o_apb_prdata),
    .o_pready             (o_apb_pready),
    .o_pslverr            (o_apb_pslverr),
    .i_init_done          (init_done),
    .o_port_enable        (port_enable),
    .o_snoop_timeout      (snoop_timeout),
    .o_ack_timeout        (ack_timeout),
    .o_resp_timeout       (resp_timeout),
    .o_quota              (quota),
    .o_wdata_timeout      (wdata_timeout),
    .o_dvm_timeout        (dvm_timeout),
    .o_rd_interleave_off  (rd_interleave_off),
    .o_qos_weight         (qos_weight),
    .o_qos_age            (qos_age),
    .o_quar               (quar),
    .i_port_drained       (port_drained),
    .i_walk_busy          (sf_walk_busy),
    .i_degraded           (sf_degraded),
    .o_degraded_clear     (degraded_clear),
    .i_flt_valid          (flt_valid),
    .i_flt                (flt),
    .o_irq                (o_irq)
  );

endmodule
