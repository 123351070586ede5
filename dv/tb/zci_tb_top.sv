// Zander-CI top-level testbench wrapper

module zci_tb_top
  import zci_pkg::*;
#(
    parameter int LITE_AR_USER_W  = BAR_W + DOMAIN_W + ARSNOOP_W,
    parameter int LITE_AW_USER_W  = BAR_W + DOMAIN_W + AWSNOOP_W,
    parameter int MEM_DELAY_DEPTH = 64
) (
    input logic          clk,
    input logic          rst_n,
    input logic [16-1:0] mem_delay,

    // ACE port 0, AR
    input  logic                 ace0_arvalid,
    output logic                 ace0_arready,
    input  logic [ ACE_ID_W-1:0] ace0_arid,
    input  logic [   ADDR_W-1:0] ace0_araddr,
    input  logic [    LEN_W-1:0] ace0_arlen,
    input  logic [   SIZE_W-1:0] ace0_arsize,
    input  logic [  BURST_W-1:0] ace0_arburst,
    input  logic                 ace0_arlock,
    input  logic [  CACHE_W-1:0] ace0_arcache,
    input  logic [   PROT_W-1:0] ace0_arprot,
    input  logic [    QOS_W-1:0] ace0_arqos,
    input  logic [ARSNOOP_W-1:0] ace0_arsnoop,
    input  logic [ DOMAIN_W-1:0] ace0_ardomain,
    input  logic [    BAR_W-1:0] ace0_arbar,

    // ACE port 0, R and RACK
    output logic                   ace0_rvalid,
    input  logic                   ace0_rready,
    output logic [   ACE_ID_W-1:0] ace0_rid,
    output logic [     DATA_W-1:0] ace0_rdata,
    output logic [RRESP_ACE_W-1:0] ace0_rresp,
    output logic                   ace0_rlast,
    input  logic                   ace0_rack,

    // ACE port 0, AW
    input  logic                 ace0_awvalid,
    output logic                 ace0_awready,
    input  logic [ ACE_ID_W-1:0] ace0_awid,
    input  logic [   ADDR_W-1:0] ace0_awaddr,
    input  logic [    LEN_W-1:0] ace0_awlen,
    input  logic [   SIZE_W-1:0] ace0_awsize,
    input  logic [  BURST_W-1:0] ace0_awburst,
    input  logic                 ace0_awlock,
    input  logic [  CACHE_W-1:0] ace0_awcache,
    input  logic [   PROT_W-1:0] ace0_awprot,
    input  logic [    QOS_W-1:0] ace0_awqos,
    input  logic [AWSNOOP_W-1:0] ace0_awsnoop,
    input  logic [ DOMAIN_W-1:0] ace0_awdomain,
    input  logic [    BAR_W-1:0] ace0_awbar,

    // ACE port 0, W
    input  logic              ace0_wvalid,
    output logic              ace0_wready,
    input  logic [DATA_W-1:0] ace0_wdata,
    input  logic [STRB_W-1:0] ace0_wstrb,
    input  logic              ace0_wlast,

    // ACE port 0, B and WACK
    output logic                ace0_bvalid,
    input  logic                ace0_bready,
    output logic [ACE_ID_W-1:0] ace0_bid,
    output logic [  RESP_W-1:0] ace0_bresp,
    input  logic                ace0_wack,

    // ACE port 0, AC, CR and CD
    output logic                 ace0_acvalid,
    input  logic                 ace0_acready,
    output logic [   ADDR_W-1:0] ace0_acaddr,
    output logic [ACSNOOP_W-1:0] ace0_acsnoop,
    output logic [   PROT_W-1:0] ace0_acprot,
    input  logic                 ace0_crvalid,
    output logic                 ace0_crready,
    input  logic [ CRRESP_W-1:0] ace0_crresp,
    input  logic                 ace0_cdvalid,
    output logic                 ace0_cdready,
    input  logic [   DATA_W-1:0] ace0_cddata,
    input  logic                 ace0_cdlast,

    // ACE port 1, AR
    input  logic                 ace1_arvalid,
    output logic                 ace1_arready,
    input  logic [ ACE_ID_W-1:0] ace1_arid,
    input  logic [   ADDR_W-1:0] ace1_araddr,
    input  logic [    LEN_W-1:0] ace1_arlen,
    input  logic [   SIZE_W-1:0] ace1_arsize,
    input  logic [  BURST_W-1:0] ace1_arburst,
    input  logic                 ace1_arlock,
    input  logic [  CACHE_W-1:0] ace1_arcache,
    input  logic [   PROT_W-1:0] ace1_arprot,
    input  logic [    QOS_W-1:0] ace1_arqos,
    input  logic [ARSNOOP_W-1:0] ace1_arsnoop,
    input  logic [ DOMAIN_W-1:0] ace1_ardomain,
    input  logic [    BAR_W-1:0] ace1_arbar,

    // ACE port 1, R and RACK
    output logic                   ace1_rvalid,
    input  logic                   ace1_rready,
    output logic [   ACE_ID_W-1:0] ace1_rid,
    output logic [     DATA_W-1:0] ace1_rdata,
    output logic [RRESP_ACE_W-1:0] ace1_rresp,
    output logic                   ace1_rlast,
    input  logic                   ace1_rack,

    // ACE port 1, AW
    input  logic                 ace1_awvalid,
    output logic                 ace1_awready,
    input  logic [ ACE_ID_W-1:0] ace1_awid,
    input  logic [   ADDR_W-1:0] ace1_awaddr,
    input  logic [    LEN_W-1:0] ace1_awlen,
    input  logic [   SIZE_W-1:0] ace1_awsize,
    input  logic [  BURST_W-1:0] ace1_awburst,
    input  logic                 ace1_awlock,
    input  logic [  CACHE_W-1:0] ace1_awcache,
    input  logic [   PROT_W-1:0] ace1_awprot,
    input  logic [    QOS_W-1:0] ace1_awqos,
    input  logic [AWSNOOP_W-1:0] ace1_awsnoop,
    input  logic [ DOMAIN_W-1:0] ace1_awdomain,
    input  logic [    BAR_W-1:0] ace1_awbar,

    // ACE port 1, W
    input  logic              ace1_wvalid,
    output logic              ace1_wready,
    input  logic [DATA_W-1:0] ace1_wdata,
    input  logic [STRB_W-1:0] ace1_wstrb,
    input  logic              ace1_wlast,

    // ACE port 1, B and WACK
    output logic                ace1_bvalid,
    input  logic                ace1_bready,
    output logic [ACE_ID_W-1:0] ace1_bid,
    output logic [  RESP_W-1:0] ace1_bresp,
    input  logic                ace1_wack,

    // ACE port 1, AC, CR and CD
    output logic                 ace1_acvalid,
    input  logic                 ace1_acready,
    output logic [   ADDR_W-1:0] ace1_acaddr,
    output logic [ACSNOOP_W-1:0] ace1_acsnoop,
    output logic [   PROT_W-1:0] ace1_acprot,
    input  logic                 ace1_crvalid,
    output logic                 ace1_crready,
    input  logic [ CRRESP_W-1:0] ace1_crresp,
    input  logic                 ace1_cdvalid,
    output logic                 ace1_cdready,
    input  logic [   DATA_W-1:0] ace1_cddata,
    input  logic                 ace1_cdlast,

    // ACE port 2, AR
    input  logic                 ace2_arvalid,
    output logic                 ace2_arready,
    input  logic [ ACE_ID_W-1:0] ace2_arid,
    input  logic [   ADDR_W-1:0] ace2_araddr,
    input  logic [    LEN_W-1:0] ace2_arlen,
    input  logic [   SIZE_W-1:0] ace2_arsize,
    input  logic [  BURST_W-1:0] ace2_arburst,
    input  logic                 ace2_arlock,
    input  logic [  CACHE_W-1:0] ace2_arcache,
    input  logic [   PROT_W-1:0] ace2_arprot,
    input  logic [    QOS_W-1:0] ace2_arqos,
    input  logic [ARSNOOP_W-1:0] ace2_arsnoop,
    input  logic [ DOMAIN_W-1:0] ace2_ardomain,
    input  logic [    BAR_W-1:0] ace2_arbar,

    // ACE port 2, R and RACK
    output logic                   ace2_rvalid,
    input  logic                   ace2_rready,
    output logic [   ACE_ID_W-1:0] ace2_rid,
    output logic [     DATA_W-1:0] ace2_rdata,
    output logic [RRESP_ACE_W-1:0] ace2_rresp,
    output logic                   ace2_rlast,
    input  logic                   ace2_rack,

    // ACE port 2, AW
    input  logic                 ace2_awvalid,
    output logic                 ace2_awready,
    input  logic [ ACE_ID_W-1:0] ace2_awid,
    input  logic [   ADDR_W-1:0] ace2_awaddr,
    input  logic [    LEN_W-1:0] ace2_awlen,
    input  logic [   SIZE_W-1:0] ace2_awsize,
    input  logic [  BURST_W-1:0] ace2_awburst,
    input  logic                 ace2_awlock,
    input  logic [  CACHE_W-1:0] ace2_awcache,
    input  logic [   PROT_W-1:0] ace2_awprot,
    input  logic [    QOS_W-1:0] ace2_awqos,
    input  logic [AWSNOOP_W-1:0] ace2_awsnoop,
    input  logic [ DOMAIN_W-1:0] ace2_awdomain,
    input  logic [    BAR_W-1:0] ace2_awbar,

    // ACE port 2, W
    input  logic              ace2_wvalid,
    output logic              ace2_wready,
    input  logic [DATA_W-1:0] ace2_wdata,
    input  logic [STRB_W-1:0] ace2_wstrb,
    input  logic              ace2_wlast,

    // ACE port 2, B and WACK
    output logic                ace2_bvalid,
    input  logic                ace2_bready,
    output logic [ACE_ID_W-1:0] ace2_bid,
    output logic [  RESP_W-1:0] ace2_bresp,
    input  logic                ace2_wack,

    // ACE port 2, AC, CR and CD
    output logic                 ace2_acvalid,
    input  logic                 ace2_acready,
    output logic [   ADDR_W-1:0] ace2_acaddr,
    output logic [ACSNOOP_W-1:0] ace2_acsnoop,
    output logic [   PROT_W-1:0] ace2_acprot,
    input  logic                 ace2_crvalid,
    output logic                 ace2_crready,
    input  logic [ CRRESP_W-1:0] ace2_crresp,
    input  logic                 ace2_cdvalid,
    output logic                 ace2_cdready,
    input  logic [   DATA_W-1:0] ace2_cddata,
    input  logic                 ace2_cdlast,

    // ACE port 3, AR
    input  logic                 ace3_arvalid,
    output logic                 ace3_arready,
    input  logic [ ACE_ID_W-1:0] ace3_arid,
    input  logic [   ADDR_W-1:0] ace3_araddr,
    input  logic [    LEN_W-1:0] ace3_arlen,
    input  logic [   SIZE_W-1:0] ace3_arsize,
    input  logic [  BURST_W-1:0] ace3_arburst,
    input  logic                 ace3_arlock,
    input  logic [  CACHE_W-1:0] ace3_arcache,
    input  logic [   PROT_W-1:0] ace3_arprot,
    input  logic [    QOS_W-1:0] ace3_arqos,
    input  logic [ARSNOOP_W-1:0] ace3_arsnoop,
    input  logic [ DOMAIN_W-1:0] ace3_ardomain,
    input  logic [    BAR_W-1:0] ace3_arbar,

    // ACE port 3, R and RACK
    output logic                   ace3_rvalid,
    input  logic                   ace3_rready,
    output logic [   ACE_ID_W-1:0] ace3_rid,
    output logic [     DATA_W-1:0] ace3_rdata,
    output logic [RRESP_ACE_W-1:0] ace3_rresp,
    output logic                   ace3_rlast,
    input  logic                   ace3_rack,

    // ACE port 3, AW
    input  logic                 ace3_awvalid,
    output logic                 ace3_awready,
    input  logic [ ACE_ID_W-1:0] ace3_awid,
    input  logic [   ADDR_W-1:0] ace3_awaddr,
    input  logic [    LEN_W-1:0] ace3_awlen,
    input  logic [   SIZE_W-1:0] ace3_awsize,
    input  logic [  BURST_W-1:0] ace3_awburst,
    input  logic                 ace3_awlock,
    input  logic [  CACHE_W-1:0] ace3_awcache,
    input  logic [   PROT_W-1:0] ace3_awprot,
    input  logic [    QOS_W-1:0] ace3_awqos,
    input  logic [AWSNOOP_W-1:0] ace3_awsnoop,
    input  logic [ DOMAIN_W-1:0] ace3_awdomain,
    input  logic [    BAR_W-1:0] ace3_awbar,

    // ACE port 3, W
    input  logic              ace3_wvalid,
    output logic              ace3_wready,
    input  logic [DATA_W-1:0] ace3_wdata,
    input  logic [STRB_W-1:0] ace3_wstrb,
    input  logic              ace3_wlast,

    // ACE port 3, B and WACK
    output logic                ace3_bvalid,
    input  logic                ace3_bready,
    output logic [ACE_ID_W-1:0] ace3_bid,
    output logic [  RESP_W-1:0] ace3_bresp,
    input  logic                ace3_wack,

    // ACE port 3, AC, CR and CD
    output logic                 ace3_acvalid,
    input  logic                 ace3_acready,
    output logic [   ADDR_W-1:0] ace3_acaddr,
    output logic [ACSNOOP_W-1:0] ace3_acsnoop,
    output logic [   PROT_W-1:0] ace3_acprot,
    input  logic                 ace3_crvalid,
    output logic                 ace3_crready,
    input  logic [ CRRESP_W-1:0] ace3_crresp,
    input  logic                 ace3_cdvalid,
    output logic                 ace3_cdready,
    input  logic [   DATA_W-1:0] ace3_cddata,
    input  logic                 ace3_cdlast,

    // ACE-Lite port 4, AR
    input  logic                      lite0_arvalid,
    output logic                      lite0_arready,
    input  logic [     LITE_ID_W-1:0] lite0_arid,
    input  logic [        ADDR_W-1:0] lite0_araddr,
    input  logic [         LEN_W-1:0] lite0_arlen,
    input  logic [        SIZE_W-1:0] lite0_arsize,
    input  logic [       BURST_W-1:0] lite0_arburst,
    input  logic                      lite0_arlock,
    input  logic [       CACHE_W-1:0] lite0_arcache,
    input  logic [        PROT_W-1:0] lite0_arprot,
    input  logic [         QOS_W-1:0] lite0_arqos,
    input  logic [LITE_AR_USER_W-1:0] lite0_aruser,

    // ACE-Lite port 4, R
    output logic                 lite0_rvalid,
    input  logic                 lite0_rready,
    output logic [LITE_ID_W-1:0] lite0_rid,
    output logic [   DATA_W-1:0] lite0_rdata,
    output logic [   RESP_W-1:0] lite0_rresp,
    output logic                 lite0_rlast,

    // ACE-Lite port 4, AW
    input  logic                      lite0_awvalid,
    output logic                      lite0_awready,
    input  logic [     LITE_ID_W-1:0] lite0_awid,
    input  logic [        ADDR_W-1:0] lite0_awaddr,
    input  logic [         LEN_W-1:0] lite0_awlen,
    input  logic [        SIZE_W-1:0] lite0_awsize,
    input  logic [       BURST_W-1:0] lite0_awburst,
    input  logic                      lite0_awlock,
    input  logic [       CACHE_W-1:0] lite0_awcache,
    input  logic [        PROT_W-1:0] lite0_awprot,
    input  logic [         QOS_W-1:0] lite0_awqos,
    input  logic [LITE_AW_USER_W-1:0] lite0_awuser,

    // ACE-Lite port 4, W
    input  logic              lite0_wvalid,
    output logic              lite0_wready,
    input  logic [DATA_W-1:0] lite0_wdata,
    input  logic [STRB_W-1:0] lite0_wstrb,
    input  logic              lite0_wlast,

    // ACE-Lite port 4, B
    output logic                 lite0_bvalid,
    input  logic                 lite0_bready,
    output logic [LITE_ID_W-1:0] lite0_bid,
    output logic [   RESP_W-1:0] lite0_bresp,

    // ACE-Lite port 5, AR
    input  logic                      lite1_arvalid,
    output logic                      lite1_arready,
    input  logic [     LITE_ID_W-1:0] lite1_arid,
    input  logic [        ADDR_W-1:0] lite1_araddr,
    input  logic [         LEN_W-1:0] lite1_arlen,
    input  logic [        SIZE_W-1:0] lite1_arsize,
    input  logic [       BURST_W-1:0] lite1_arburst,
    input  logic                      lite1_arlock,
    input  logic [       CACHE_W-1:0] lite1_arcache,
    input  logic [        PROT_W-1:0] lite1_arprot,
    input  logic [         QOS_W-1:0] lite1_arqos,
    input  logic [LITE_AR_USER_W-1:0] lite1_aruser,

    // ACE-Lite port 5, R
    output logic                 lite1_rvalid,
    input  logic                 lite1_rready,
    output logic [LITE_ID_W-1:0] lite1_rid,
    output logic [   DATA_W-1:0] lite1_rdata,
    output logic [   RESP_W-1:0] lite1_rresp,
    output logic                 lite1_rlast,

    // ACE-Lite port 5, AW
    input  logic                      lite1_awvalid,
    output logic                      lite1_awready,
    input  logic [     LITE_ID_W-1:0] lite1_awid,
    input  logic [        ADDR_W-1:0] lite1_awaddr,
    input  logic [         LEN_W-1:0] lite1_awlen,
    input  logic [        SIZE_W-1:0] lite1_awsize,
    input  logic [       BURST_W-1:0] lite1_awburst,
    input  logic                      lite1_awlock,
    input  logic [       CACHE_W-1:0] lite1_awcache,
    input  logic [        PROT_W-1:0] lite1_awprot,
    input  logic [         QOS_W-1:0] lite1_awqos,
    input  logic [LITE_AW_USER_W-1:0] lite1_awuser,

    // ACE-Lite port 5, W
    input  logic              lite1_wvalid,
    output logic              lite1_wready,
    input  logic [DATA_W-1:0] lite1_wdata,
    input  logic [STRB_W-1:0] lite1_wstrb,
    input  logic              lite1_wlast,

    // ACE-Lite port 5, B
    output logic                 lite1_bvalid,
    input  logic                 lite1_bready,
    output logic [LITE_ID_W-1:0] lite1_bid,
    output logic [   RESP_W-1:0] lite1_bresp,

    // ACE-Lite port 6, AR
    input  logic                      lite2_arvalid,
    output logic                      lite2_arready,
    input  logic [     LITE_ID_W-1:0] lite2_arid,
    input  logic [        ADDR_W-1:0] lite2_araddr,
    input  logic [         LEN_W-1:0] lite2_arlen,
    input  logic [        SIZE_W-1:0] lite2_arsize,
    input  logic [       BURST_W-1:0] lite2_arburst,
    input  logic                      lite2_arlock,
    input  logic [       CACHE_W-1:0] lite2_arcache,
    input  logic [        PROT_W-1:0] lite2_arprot,
    input  logic [         QOS_W-1:0] lite2_arqos,
    input  logic [LITE_AR_USER_W-1:0] lite2_aruser,

    // ACE-Lite port 6, R
    output logic                 lite2_rvalid,
    input  logic                 lite2_rready,
    output logic [LITE_ID_W-1:0] lite2_rid,
    output logic [   DATA_W-1:0] lite2_rdata,
    output logic [   RESP_W-1:0] lite2_rresp,
    output logic                 lite2_rlast,

    // ACE-Lite port 6, AW
    input  logic                      lite2_awvalid,
    output logic                      lite2_awready,
    input  logic [     LITE_ID_W-1:0] lite2_awid,
    input  logic [        ADDR_W-1:0] lite2_awaddr,
    input  logic [         LEN_W-1:0] lite2_awlen,
    input  logic [        SIZE_W-1:0] lite2_awsize,
    input  logic [       BURST_W-1:0] lite2_awburst,
    input  logic                      lite2_awlock,
    input  logic [       CACHE_W-1:0] lite2_awcache,
    input  logic [        PROT_W-1:0] lite2_awprot,
    input  logic [         QOS_W-1:0] lite2_awqos,
    input  logic [LITE_AW_USER_W-1:0] lite2_awuser,

    // ACE-Lite port 6, W
    input  logic              lite2_wvalid,
    output logic              lite2_wready,
    input  logic [DATA_W-1:0] lite2_wdata,
    input  logic [STRB_W-1:0] lite2_wstrb,
    input  logic              lite2_wlast,

    // ACE-Lite port 6, B
    output logic                 lite2_bvalid,
    input  logic                 lite2_bready,
    output logic [LITE_ID_W-1:0] lite2_bid,
    output logic [   RESP_W-1:0] lite2_bresp,

    // ACE-Lite port 7, AR
    input  logic                      lite3_arvalid,
    output logic                      lite3_arready,
    input  logic [     LITE_ID_W-1:0] lite3_arid,
    input  logic [        ADDR_W-1:0] lite3_araddr,
    input  logic [         LEN_W-1:0] lite3_arlen,
    input  logic [        SIZE_W-1:0] lite3_arsize,
    input  logic [       BURST_W-1:0] lite3_arburst,
    input  logic                      lite3_arlock,
    input  logic [       CACHE_W-1:0] lite3_arcache,
    input  logic [        PROT_W-1:0] lite3_arprot,
    input  logic [         QOS_W-1:0] lite3_arqos,
    input  logic [LITE_AR_USER_W-1:0] lite3_aruser,

    // ACE-Lite port 7, R
    output logic                 lite3_rvalid,
    input  logic                 lite3_rready,
    output logic [LITE_ID_W-1:0] lite3_rid,
    output logic [   DATA_W-1:0] lite3_rdata,
    output logic [   RESP_W-1:0] lite3_rresp,
    output logic                 lite3_rlast,

    // ACE-Lite port 7, AW
    input  logic                      lite3_awvalid,
    output logic                      lite3_awready,
    input  logic [     LITE_ID_W-1:0] lite3_awid,
    input  logic [        ADDR_W-1:0] lite3_awaddr,
    input  logic [         LEN_W-1:0] lite3_awlen,
    input  logic [        SIZE_W-1:0] lite3_awsize,
    input  logic [       BURST_W-1:0] lite3_awburst,
    input  logic                      lite3_awlock,
    input  logic [       CACHE_W-1:0] lite3_awcache,
    input  logic [        PROT_W-1:0] lite3_awprot,
    input  logic [         QOS_W-1:0] lite3_awqos,
    input  logic [LITE_AW_USER_W-1:0] lite3_awuser,

    // ACE-Lite port 7, W
    input  logic              lite3_wvalid,
    output logic              lite3_wready,
    input  logic [DATA_W-1:0] lite3_wdata,
    input  logic [STRB_W-1:0] lite3_wstrb,
    input  logic              lite3_wlast,

    // ACE-Lite port 7, B
    output logic                 lite3_bvalid,
    input  logic                 lite3_bready,
    output logic [LITE_ID_W-1:0] lite3_bid,
    output logic [   RESP_W-1:0] lite3_bresp,

    // Memory model 0
    output logic                mem0_arvalid,
    input  logic                mem0_arready,
    output logic [MEM_ID_W-1:0] mem0_arid,
    output logic [  ADDR_W-1:0] mem0_araddr,
    output logic [   LEN_W-1:0] mem0_arlen,
    output logic [  SIZE_W-1:0] mem0_arsize,
    output logic [ BURST_W-1:0] mem0_arburst,
    output logic                mem0_arlock,
    output logic [ CACHE_W-1:0] mem0_arcache,
    output logic [  PROT_W-1:0] mem0_arprot,
    output logic [   QOS_W-1:0] mem0_arqos,
    input  logic                mem0_rvalid,
    output logic                mem0_rready,
    input  logic [MEM_ID_W-1:0] mem0_rid,
    input  logic [  DATA_W-1:0] mem0_rdata,
    input  logic [  RESP_W-1:0] mem0_rresp,
    input  logic                mem0_rlast,
    output logic                mem0_awvalid,
    input  logic                mem0_awready,
    output logic [MEM_ID_W-1:0] mem0_awid,
    output logic [  ADDR_W-1:0] mem0_awaddr,
    output logic [   LEN_W-1:0] mem0_awlen,
    output logic [  SIZE_W-1:0] mem0_awsize,
    output logic [ BURST_W-1:0] mem0_awburst,
    output logic                mem0_awlock,
    output logic [ CACHE_W-1:0] mem0_awcache,
    output logic [  PROT_W-1:0] mem0_awprot,
    output logic [   QOS_W-1:0] mem0_awqos,
    output logic                mem0_wvalid,
    input  logic                mem0_wready,
    output logic [  DATA_W-1:0] mem0_wdata,
    output logic [  STRB_W-1:0] mem0_wstrb,
    output logic                mem0_wlast,
    input  logic                mem0_bvalid,
    output logic                mem0_bready,
    input  logic [MEM_ID_W-1:0] mem0_bid,
    input  logic [  RESP_W-1:0] mem0_bresp,
    input  logic                mem0_hold_write,

    // Memory model 1
    output logic                mem1_arvalid,
    input  logic                mem1_arready,
    output logic [MEM_ID_W-1:0] mem1_arid,
    output logic [  ADDR_W-1:0] mem1_araddr,
    output logic [   LEN_W-1:0] mem1_arlen,
    output logic [  SIZE_W-1:0] mem1_arsize,
    output logic [ BURST_W-1:0] mem1_arburst,
    output logic                mem1_arlock,
    output logic [ CACHE_W-1:0] mem1_arcache,
    output logic [  PROT_W-1:0] mem1_arprot,
    output logic [   QOS_W-1:0] mem1_arqos,
    input  logic                mem1_rvalid,
    output logic                mem1_rready,
    input  logic [MEM_ID_W-1:0] mem1_rid,
    input  logic [  DATA_W-1:0] mem1_rdata,
    input  logic [  RESP_W-1:0] mem1_rresp,
    input  logic                mem1_rlast,
    output logic                mem1_awvalid,
    input  logic                mem1_awready,
    output logic [MEM_ID_W-1:0] mem1_awid,
    output logic [  ADDR_W-1:0] mem1_awaddr,
    output logic [   LEN_W-1:0] mem1_awlen,
    output logic [  SIZE_W-1:0] mem1_awsize,
    output logic [ BURST_W-1:0] mem1_awburst,
    output logic                mem1_awlock,
    output logic [ CACHE_W-1:0] mem1_awcache,
    output logic [  PROT_W-1:0] mem1_awprot,
    output logic [   QOS_W-1:0] mem1_awqos,
    output logic                mem1_wvalid,
    input  logic                mem1_wready,
    output logic [  DATA_W-1:0] mem1_wdata,
    output logic [  STRB_W-1:0] mem1_wstrb,
    output logic                mem1_wlast,
    input  logic                mem1_bvalid,
    output logic                mem1_bready,
    input  logic [MEM_ID_W-1:0] mem1_bid,
    input  logic [  RESP_W-1:0] mem1_bresp,
    input  logic                mem1_hold_write,

    // APB
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [      PROT_W-1:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Interrupt
    output logic irq
);

  // DUT-side port arrays
  logic [NUM_ACE-1:0] ace_arvalid;
  logic [NUM_ACE-1:0] ace_arready;
  logic [NUM_ACE-1:0][ACE_ID_W-1:0] ace_arid;
  logic [NUM_ACE-1:0][ADDR_W-1:0] ace_araddr;
  logic [NUM_ACE-1:0][LEN_W-1:0] ace_arlen;
  logic [NUM_ACE-1:0][SIZE_W-1:0] ace_arsize;
  logic [NUM_ACE-1:0][BURST_W-1:0] ace_arburst;
  logic [NUM_ACE-1:0] ace_arlock;
  logic [NUM_ACE-1:0][CACHE_W-1:0] ace_arcache;
  logic [NUM_ACE-1:0][PROT_W-1:0] ace_arprot;
  logic [NUM_ACE-1:0][QOS_W-1:0] ace_arqos;
  logic [NUM_ACE-1:0][ARSNOOP_W-1:0] ace_arsnoop;
  logic [NUM_ACE-1:0][DOMAIN_W-1:0] ace_ardomain;
  logic [NUM_ACE-1:0][BAR_W-1:0] ace_arbar;
  logic [NUM_ACE-1:0] ace_rvalid;
  logic [NUM_ACE-1:0] ace_rready;
  logic [NUM_ACE-1:0][ACE_ID_W-1:0] ace_rid;
  logic [NUM_ACE-1:0][DATA_W-1:0] ace_rdata;
  logic [NUM_ACE-1:0][RRESP_ACE_W-1:0] ace_rresp;
  logic [NUM_ACE-1:0] ace_rlast;
  logic [NUM_ACE-1:0] ace_rack;
  logic [NUM_ACE-1:0] ace_awvalid;
  logic [NUM_ACE-1:0] ace_awready;
  logic [NUM_ACE-1:0][ACE_ID_W-1:0] ace_awid;
  logic [NUM_ACE-1:0][ADDR_W-1:0] ace_awaddr;
  logic [NUM_ACE-1:0][LEN_W-1:0] ace_awlen;
  logic [NUM_ACE-1:0][SIZE_W-1:0] ace_awsize;
  logic [NUM_ACE-1:0][BURST_W-1:0] ace_awburst;
  logic [NUM_ACE-1:0] ace_awlock;
  logic [NUM_ACE-1:0][CACHE_W-1:0] ace_awcache;
  logic [NUM_ACE-1:0][PROT_W-1:0] ace_awprot;
  logic [NUM_ACE-1:0][QOS_W-1:0] ace_awqos;
  logic [NUM_ACE-1:0][AWSNOOP_W-1:0] ace_awsnoop;
  logic [NUM_ACE-1:0][DOMAIN_W-1:0] ace_awdomain;
  logic [NUM_ACE-1:0][BAR_W-1:0] ace_awbar;
  logic [NUM_ACE-1:0] ace_wvalid;
  logic [NUM_ACE-1:0] ace_wready;
  logic [NUM_ACE-1:0][DATA_W-1:0] ace_wdata;
  logic [NUM_ACE-1:0][STRB_W-1:0] ace_wstrb;
  logic [NUM_ACE-1:0] ace_wlast;
  logic [NUM_ACE-1:0] ace_bvalid;
  logic [NUM_ACE-1:0] ace_bready;
  logic [NUM_ACE-1:0][ACE_ID_W-1:0] ace_bid;
  logic [NUM_ACE-1:0][RESP_W-1:0] ace_bresp;
  logic [NUM_ACE-1:0] ace_wack;
  logic [NUM_ACE-1:0] ace_acvalid;
  logic [NUM_ACE-1:0] ace_acready;
  logic [NUM_ACE-1:0][ADDR_W-1:0] ace_acaddr;
  logic [NUM_ACE-1:0][ACSNOOP_W-1:0] ace_acsnoop;
  logic [NUM_ACE-1:0][PROT_W-1:0] ace_acprot;
  logic [NUM_ACE-1:0] ace_crvalid;
  logic [NUM_ACE-1:0] ace_crready;
  logic [NUM_ACE-1:0][CRRESP_W-1:0] ace_crresp;
  logic [NUM_ACE-1:0] ace_cdvalid;
  logic [NUM_ACE-1:0] ace_cdready;
  logic [NUM_ACE-1:0][DATA_W-1:0] ace_cddata;
  logic [NUM_ACE-1:0] ace_cdlast;
  logic [NUM_LITE-1:0] lite_arvalid;
  logic [NUM_LITE-1:0] lite_arready;
  logic [NUM_LITE-1:0][LITE_ID_W-1:0] lite_arid;
  logic [NUM_LITE-1:0][ADDR_W-1:0] lite_araddr;
  logic [NUM_LITE-1:0][LEN_W-1:0] lite_arlen;
  logic [NUM_LITE-1:0][SIZE_W-1:0] lite_arsize;
  logic [NUM_LITE-1:0][BURST_W-1:0] lite_arburst;
  logic [NUM_LITE-1:0] lite_arlock;
  logic [NUM_LITE-1:0][CACHE_W-1:0] lite_arcache;
  logic [NUM_LITE-1:0][PROT_W-1:0] lite_arprot;
  logic [NUM_LITE-1:0][QOS_W-1:0] lite_arqos;
  logic [NUM_LITE-1:0] lite_rvalid;
  logic [NUM_LITE-1:0] lite_rready;
  logic [NUM_LITE-1:0][LITE_ID_W-1:0] lite_rid;
  logic [NUM_LITE-1:0][DATA_W-1:0] lite_rdata;
  logic [NUM_LITE-1:0][RESP_W-1:0] lite_rresp;
  logic [NUM_LITE-1:0] lite_rlast;
  logic [NUM_LITE-1:0] lite_awvalid;
  logic [NUM_LITE-1:0] lite_awready;
  logic [NUM_LITE-1:0][LITE_ID_W-1:0] lite_awid;
  logic [NUM_LITE-1:0][ADDR_W-1:0] lite_awaddr;
  logic [NUM_LITE-1:0][LEN_W-1:0] lite_awlen;
  logic [NUM_LITE-1:0][SIZE_W-1:0] lite_awsize;
  logic [NUM_LITE-1:0][BURST_W-1:0] lite_awburst;
  logic [NUM_LITE-1:0] lite_awlock;
  logic [NUM_LITE-1:0][CACHE_W-1:0] lite_awcache;
  logic [NUM_LITE-1:0][PROT_W-1:0] lite_awprot;
  logic [NUM_LITE-1:0][QOS_W-1:0] lite_awqos;
  logic [NUM_LITE-1:0] lite_wvalid;
  logic [NUM_LITE-1:0] lite_wready;
  logic [NUM_LITE-1:0][DATA_W-1:0] lite_wdata;
  logic [NUM_LITE-1:0][STRB_W-1:0] lite_wstrb;
  logic [NUM_LITE-1:0] lite_wlast;
  logic [NUM_LITE-1:0] lite_bvalid;
  logic [NUM_LITE-1:0] lite_bready;
  logic [NUM_LITE-1:0][LITE_ID_W-1:0] lite_bid;
  logic [NUM_LITE-1:0][RESP_W-1:0] lite_bresp;
  logic [NUM_LITE-1:0][ARSNOOP_W-1:0] lite_arsnoop;
  logic [NUM_LITE-1:0][DOMAIN_W-1:0] lite_ardomain;
  logic [NUM_LITE-1:0][BAR_W-1:0] lite_arbar;
  logic [NUM_LITE-1:0][AWSNOOP_W-1:0] lite_awsnoop;
  logic [NUM_LITE-1:0][DOMAIN_W-1:0] lite_awdomain;
  logic [NUM_LITE-1:0][BAR_W-1:0] lite_awbar;
  logic [NUM_SLICES-1:0] mem_arvalid;
  logic [NUM_SLICES-1:0] mem_arready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0] mem_arid;
  logic [NUM_SLICES-1:0][ADDR_W-1:0] mem_araddr;
  logic [NUM_SLICES-1:0][LEN_W-1:0] mem_arlen;
  logic [NUM_SLICES-1:0][SIZE_W-1:0] mem_arsize;
  logic [NUM_SLICES-1:0][BURST_W-1:0] mem_arburst;
  logic [NUM_SLICES-1:0] mem_arlock;
  logic [NUM_SLICES-1:0][CACHE_W-1:0] mem_arcache;
  logic [NUM_SLICES-1:0][PROT_W-1:0] mem_arprot;
  logic [NUM_SLICES-1:0][QOS_W-1:0] mem_arqos;
  logic [NUM_SLICES-1:0] mem_rvalid;
  logic [NUM_SLICES-1:0] mem_rready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0] mem_rid;
  logic [NUM_SLICES-1:0][DATA_W-1:0] mem_rdata;
  logic [NUM_SLICES-1:0][RESP_W-1:0] mem_rresp;
  logic [NUM_SLICES-1:0] mem_rlast;
  logic [NUM_SLICES-1:0] mem_awvalid;
  logic [NUM_SLICES-1:0] mem_awready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0] mem_awid;
  logic [NUM_SLICES-1:0][ADDR_W-1:0] mem_awaddr;
  logic [NUM_SLICES-1:0][LEN_W-1:0] mem_awlen;
  logic [NUM_SLICES-1:0][SIZE_W-1:0] mem_awsize;
  logic [NUM_SLICES-1:0][BURST_W-1:0] mem_awburst;
  logic [NUM_SLICES-1:0] mem_awlock;
  logic [NUM_SLICES-1:0][CACHE_W-1:0] mem_awcache;
  logic [NUM_SLICES-1:0][PROT_W-1:0] mem_awprot;
  logic [NUM_SLICES-1:0][QOS_W-1:0] mem_awqos;
  logic [NUM_SLICES-1:0] mem_wvalid;
  logic [NUM_SLICES-1:0] mem_wready;
  logic [NUM_SLICES-1:0][DATA_W-1:0] mem_wdata;
  logic [NUM_SLICES-1:0][STRB_W-1:0] mem_wstrb;
  logic [NUM_SLICES-1:0] mem_wlast;
  logic [NUM_SLICES-1:0] mem_bvalid;
  logic [NUM_SLICES-1:0] mem_bready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0] mem_bid;
  logic [NUM_SLICES-1:0][RESP_W-1:0] mem_bresp;
  // Read by the testbench through VPI only
  /* verilator lint_off UNUSEDSIGNAL */
  logic port_ready_any;
  logic port_valid_any;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int MEM_AR_W = MEM_ID_W + ADDR_W + LEN_W + SIZE_W + BURST_W + 1 + CACHE_W +
      PROT_W + QOS_W;

  // Split the ACE ports
  assign ace_arvalid[0] = ace0_arvalid;
  assign ace0_arready = ace_arready[0];
  assign ace_arid[0] = ace0_arid;
  assign ace_araddr[0] = ace0_araddr;
  assign ace_arlen[0] = ace0_arlen;
  assign ace_arsize[0] = ace0_arsize;
  assign ace_arburst[0] = ace0_arburst;
  assign ace_arlock[0] = ace0_arlock;
  assign ace_arcache[0] = ace0_arcache;
  assign ace_arprot[0] = ace0_arprot;
  assign ace_arqos[0] = ace0_arqos;
  assign ace_arsnoop[0] = ace0_arsnoop;
  assign ace_ardomain[0] = ace0_ardomain;
  assign ace_arbar[0] = ace0_arbar;
  assign ace0_rvalid = ace_rvalid[0];
  assign ace_rready[0] = ace0_rready;
  assign ace0_rid = ace_rid[0];
  assign ace0_rdata = ace_rdata[0];
  assign ace0_rresp = ace_rresp[0];
  assign ace0_rlast = ace_rlast[0];
  assign ace_rack[0] = ace0_rack;
  assign ace_awvalid[0] = ace0_awvalid;
  assign ace0_awready = ace_awready[0];
  assign ace_awid[0] = ace0_awid;
  assign ace_awaddr[0] = ace0_awaddr;
  assign ace_awlen[0] = ace0_awlen;
  assign ace_awsize[0] = ace0_awsize;
  assign ace_awburst[0] = ace0_awburst;
  assign ace_awlock[0] = ace0_awlock;
  assign ace_awcache[0] = ace0_awcache;
  assign ace_awprot[0] = ace0_awprot;
  assign ace_awqos[0] = ace0_awqos;
  assign ace_awsnoop[0] = ace0_awsnoop;
  assign ace_awdomain[0] = ace0_awdomain;
  assign ace_awbar[0] = ace0_awbar;
  assign ace_wvalid[0] = ace0_wvalid;
  assign ace0_wready = ace_wready[0];
  assign ace_wdata[0] = ace0_wdata;
  assign ace_wstrb[0] = ace0_wstrb;
  assign ace_wlast[0] = ace0_wlast;
  assign ace0_bvalid = ace_bvalid[0];
  assign ace_bready[0] = ace0_bready;
  assign ace0_bid = ace_bid[0];
  assign ace0_bresp = ace_bresp[0];
  assign ace_wack[0] = ace0_wack;
  assign ace0_acvalid = ace_acvalid[0];
  assign ace_acready[0] = ace0_acready;
  assign ace0_acaddr = ace_acaddr[0];
  assign ace0_acsnoop = ace_acsnoop[0];
  assign ace0_acprot = ace_acprot[0];
  assign ace_crvalid[0] = ace0_crvalid;
  assign ace0_crready = ace_crready[0];
  assign ace_crresp[0] = ace0_crresp;
  assign ace_cdvalid[0] = ace0_cdvalid;
  assign ace0_cdready = ace_cdready[0];
  assign ace_cddata[0] = ace0_cddata;
  assign ace_cdlast[0] = ace0_cdlast;

  assign ace_arvalid[1] = ace1_arvalid;
  assign ace1_arready = ace_arready[1];
  assign ace_arid[1] = ace1_arid;
  assign ace_araddr[1] = ace1_araddr;
  assign ace_arlen[1] = ace1_arlen;
  assign ace_arsize[1] = ace1_arsize;
  assign ace_arburst[1] = ace1_arburst;
  assign ace_arlock[1] = ace1_arlock;
  assign ace_arcache[1] = ace1_arcache;
  assign ace_arprot[1] = ace1_arprot;
  assign ace_arqos[1] = ace1_arqos;
  assign ace_arsnoop[1] = ace1_arsnoop;
  assign ace_ardomain[1] = ace1_ardomain;
  assign ace_arbar[1] = ace1_arbar;
  assign ace1_rvalid = ace_rvalid[1];
  assign ace_rready[1] = ace1_rready;
  assign ace1_rid = ace_rid[1];
  assign ace1_rdata = ace_rdata[1];
  assign ace1_rresp = ace_rresp[1];
  assign ace1_rlast = ace_rlast[1];
  assign ace_rack[1] = ace1_rack;
  assign ace_awvalid[1] = ace1_awvalid;
  assign ace1_awready = ace_awready[1];
  assign ace_awid[1] = ace1_awid;
  assign ace_awaddr[1] = ace1_awaddr;
  assign ace_awlen[1] = ace1_awlen;
  assign ace_awsize[1] = ace1_awsize;
  assign ace_awburst[1] = ace1_awburst;
  assign ace_awlock[1] = ace1_awlock;
  assign ace_awcache[1] = ace1_awcache;
  assign ace_awprot[1] = ace1_awprot;
  assign ace_awqos[1] = ace1_awqos;
  assign ace_awsnoop[1] = ace1_awsnoop;
  assign ace_awdomain[1] = ace1_awdomain;
  assign ace_awbar[1] = ace1_awbar;
  assign ace_wvalid[1] = ace1_wvalid;
  assign ace1_wready = ace_wready[1];
  assign ace_wdata[1] = ace1_wdata;
  assign ace_wstrb[1] = ace1_wstrb;
  assign ace_wlast[1] = ace1_wlast;
  assign ace1_bvalid = ace_bvalid[1];
  assign ace_bready[1] = ace1_bready;
  assign ace1_bid = ace_bid[1];
  assign ace1_bresp = ace_bresp[1];
  assign ace_wack[1] = ace1_wack;
  assign ace1_acvalid = ace_acvalid[1];
  assign ace_acready[1] = ace1_acready;
  assign ace1_acaddr = ace_acaddr[1];
  assign ace1_acsnoop = ace_acsnoop[1];
  assign ace1_acprot = ace_acprot[1];
  assign ace_crvalid[1] = ace1_crvalid;
  assign ace1_crready = ace_crready[1];
  assign ace_crresp[1] = ace1_crresp;
  assign ace_cdvalid[1] = ace1_cdvalid;
  assign ace1_cdready = ace_cdready[1];
  assign ace_cddata[1] = ace1_cddata;
  assign ace_cdlast[1] = ace1_cdlast;

  assign ace_arvalid[2] = ace2_arvalid;
  assign ace2_arready = ace_arready[2];
  assign ace_arid[2] = ace2_arid;
  assign ace_araddr[2] = ace2_araddr;
  assign ace_arlen[2] = ace2_arlen;
  assign ace_arsize[2] = ace2_arsize;
  assign ace_arburst[2] = ace2_arburst;
  assign ace_arlock[2] = ace2_arlock;
  assign ace_arcache[2] = ace2_arcache;
  assign ace_arprot[2] = ace2_arprot;
  assign ace_arqos[2] = ace2_arqos;
  assign ace_arsnoop[2] = ace2_arsnoop;
  assign ace_ardomain[2] = ace2_ardomain;
  assign ace_arbar[2] = ace2_arbar;
  assign ace2_rvalid = ace_rvalid[2];
  assign ace_rready[2] = ace2_rready;
  assign ace2_rid = ace_rid[2];
  assign ace2_rdata = ace_rdata[2];
  assign ace2_rresp = ace_rresp[2];
  assign ace2_rlast = ace_rlast[2];
  assign ace_rack[2] = ace2_rack;
  assign ace_awvalid[2] = ace2_awvalid;
  assign ace2_awready = ace_awready[2];
  assign ace_awid[2] = ace2_awid;
  assign ace_awaddr[2] = ace2_awaddr;
  assign ace_awlen[2] = ace2_awlen;
  assign ace_awsize[2] = ace2_awsize;
  assign ace_awburst[2] = ace2_awburst;
  assign ace_awlock[2] = ace2_awlock;
  assign ace_awcache[2] = ace2_awcache;
  assign ace_awprot[2] = ace2_awprot;
  assign ace_awqos[2] = ace2_awqos;
  assign ace_awsnoop[2] = ace2_awsnoop;
  assign ace_awdomain[2] = ace2_awdomain;
  assign ace_awbar[2] = ace2_awbar;
  assign ace_wvalid[2] = ace2_wvalid;
  assign ace2_wready = ace_wready[2];
  assign ace_wdata[2] = ace2_wdata;
  assign ace_wstrb[2] = ace2_wstrb;
  assign ace_wlast[2] = ace2_wlast;
  assign ace2_bvalid = ace_bvalid[2];
  assign ace_bready[2] = ace2_bready;
  assign ace2_bid = ace_bid[2];
  assign ace2_bresp = ace_bresp[2];
  assign ace_wack[2] = ace2_wack;
  assign ace2_acvalid = ace_acvalid[2];
  assign ace_acready[2] = ace2_acready;
  assign ace2_acaddr = ace_acaddr[2];
  assign ace2_acsnoop = ace_acsnoop[2];
  assign ace2_acprot = ace_acprot[2];
  assign ace_crvalid[2] = ace2_crvalid;
  assign ace2_crready = ace_crready[2];
  assign ace_crresp[2] = ace2_crresp;
  assign ace_cdvalid[2] = ace2_cdvalid;
  assign ace2_cdready = ace_cdready[2];
  assign ace_cddata[2] = ace2_cddata;
  assign ace_cdlast[2] = ace2_cdlast;

  assign ace_arvalid[3] = ace3_arvalid;
  assign ace3_arready = ace_arready[3];
  assign ace_arid[3] = ace3_arid;
  assign ace_araddr[3] = ace3_araddr;
  assign ace_arlen[3] = ace3_arlen;
  assign ace_arsize[3] = ace3_arsize;
  assign ace_arburst[3] = ace3_arburst;
  assign ace_arlock[3] = ace3_arlock;
  assign ace_arcache[3] = ace3_arcache;
  assign ace_arprot[3] = ace3_arprot;
  assign ace_arqos[3] = ace3_arqos;
  assign ace_arsnoop[3] = ace3_arsnoop;
  assign ace_ardomain[3] = ace3_ardomain;
  assign ace_arbar[3] = ace3_arbar;
  assign ace3_rvalid = ace_rvalid[3];
  assign ace_rready[3] = ace3_rready;
  assign ace3_rid = ace_rid[3];
  assign ace3_rdata = ace_rdata[3];
  assign ace3_rresp = ace_rresp[3];
  assign ace3_rlast = ace_rlast[3];
  assign ace_rack[3] = ace3_rack;
  assign ace_awvalid[3] = ace3_awvalid;
  assign ace3_awready = ace_awready[3];
  assign ace_awid[3] = ace3_awid;
  assign ace_awaddr[3] = ace3_awaddr;
  assign ace_awlen[3] = ace3_awlen;
  assign ace_awsize[3] = ace3_awsize;
  assign ace_awburst[3] = ace3_awburst;
  assign ace_awlock[3] = ace3_awlock;
  assign ace_awcache[3] = ace3_awcache;
  assign ace_awprot[3] = ace3_awprot;
  assign ace_awqos[3] = ace3_awqos;
  assign ace_awsnoop[3] = ace3_awsnoop;
  assign ace_awdomain[3] = ace3_awdomain;
  assign ace_awbar[3] = ace3_awbar;
  assign ace_wvalid[3] = ace3_wvalid;
  assign ace3_wready = ace_wready[3];
  assign ace_wdata[3] = ace3_wdata;
  assign ace_wstrb[3] = ace3_wstrb;
  assign ace_wlast[3] = ace3_wlast;
  assign ace3_bvalid = ace_bvalid[3];
  assign ace_bready[3] = ace3_bready;
  assign ace3_bid = ace_bid[3];
  assign ace3_bresp = ace_bresp[3];
  assign ace_wack[3] = ace3_wack;
  assign ace3_acvalid = ace_acvalid[3];
  assign ace_acready[3] = ace3_acready;
  assign ace3_acaddr = ace_acaddr[3];
  assign ace3_acsnoop = ace_acsnoop[3];
  assign ace3_acprot = ace_acprot[3];
  assign ace_crvalid[3] = ace3_crvalid;
  assign ace3_crready = ace_crready[3];
  assign ace_crresp[3] = ace3_crresp;
  assign ace_cdvalid[3] = ace3_cdvalid;
  assign ace3_cdready = ace_cdready[3];
  assign ace_cddata[3] = ace3_cddata;
  assign ace_cdlast[3] = ace3_cdlast;

  // Split the ACE-Lite ports, sideband fields ride on AxUSER
  assign lite_arvalid[0] = lite0_arvalid;
  assign lite0_arready = lite_arready[0];
  assign lite_arid[0] = lite0_arid;
  assign lite_araddr[0] = lite0_araddr;
  assign lite_arlen[0] = lite0_arlen;
  assign lite_arsize[0] = lite0_arsize;
  assign lite_arburst[0] = lite0_arburst;
  assign lite_arlock[0] = lite0_arlock;
  assign lite_arcache[0] = lite0_arcache;
  assign lite_arprot[0] = lite0_arprot;
  assign lite_arqos[0] = lite0_arqos;
  assign lite0_rvalid = lite_rvalid[0];
  assign lite_rready[0] = lite0_rready;
  assign lite0_rid = lite_rid[0];
  assign lite0_rdata = lite_rdata[0];
  assign lite0_rresp = lite_rresp[0];
  assign lite0_rlast = lite_rlast[0];
  assign lite_awvalid[0] = lite0_awvalid;
  assign lite0_awready = lite_awready[0];
  assign lite_awid[0] = lite0_awid;
  assign lite_awaddr[0] = lite0_awaddr;
  assign lite_awlen[0] = lite0_awlen;
  assign lite_awsize[0] = lite0_awsize;
  assign lite_awburst[0] = lite0_awburst;
  assign lite_awlock[0] = lite0_awlock;
  assign lite_awcache[0] = lite0_awcache;
  assign lite_awprot[0] = lite0_awprot;
  assign lite_awqos[0] = lite0_awqos;
  assign lite_wvalid[0] = lite0_wvalid;
  assign lite0_wready = lite_wready[0];
  assign lite_wdata[0] = lite0_wdata;
  assign lite_wstrb[0] = lite0_wstrb;
  assign lite_wlast[0] = lite0_wlast;
  assign lite0_bvalid = lite_bvalid[0];
  assign lite_bready[0] = lite0_bready;
  assign lite0_bid = lite_bid[0];
  assign lite0_bresp = lite_bresp[0];
  assign {lite_arbar[0], lite_ardomain[0], lite_arsnoop[0]} = lite0_aruser;
  assign {lite_awbar[0], lite_awdomain[0], lite_awsnoop[0]} = lite0_awuser;

  assign lite_arvalid[1] = lite1_arvalid;
  assign lite1_arready = lite_arready[1];
  assign lite_arid[1] = lite1_arid;
  assign lite_araddr[1] = lite1_araddr;
  assign lite_arlen[1] = lite1_arlen;
  assign lite_arsize[1] = lite1_arsize;
  assign lite_arburst[1] = lite1_arburst;
  assign lite_arlock[1] = lite1_arlock;
  assign lite_arcache[1] = lite1_arcache;
  assign lite_arprot[1] = lite1_arprot;
  assign lite_arqos[1] = lite1_arqos;
  assign lite1_rvalid = lite_rvalid[1];
  assign lite_rready[1] = lite1_rready;
  assign lite1_rid = lite_rid[1];
  assign lite1_rdata = lite_rdata[1];
  assign lite1_rresp = lite_rresp[1];
  assign lite1_rlast = lite_rlast[1];
  assign lite_awvalid[1] = lite1_awvalid;
  assign lite1_awready = lite_awready[1];
  assign lite_awid[1] = lite1_awid;
  assign lite_awaddr[1] = lite1_awaddr;
  assign lite_awlen[1] = lite1_awlen;
  assign lite_awsize[1] = lite1_awsize;
  assign lite_awburst[1] = lite1_awburst;
  assign lite_awlock[1] = lite1_awlock;
  assign lite_awcache[1] = lite1_awcache;
  assign lite_awprot[1] = lite1_awprot;
  assign lite_awqos[1] = lite1_awqos;
  assign lite_wvalid[1] = lite1_wvalid;
  assign lite1_wready = lite_wready[1];
  assign lite_wdata[1] = lite1_wdata;
  assign lite_wstrb[1] = lite1_wstrb;
  assign lite_wlast[1] = lite1_wlast;
  assign lite1_bvalid = lite_bvalid[1];
  assign lite_bready[1] = lite1_bready;
  assign lite1_bid = lite_bid[1];
  assign lite1_bresp = lite_bresp[1];
  assign {lite_arbar[1], lite_ardomain[1], lite_arsnoop[1]} = lite1_aruser;
  assign {lite_awbar[1], lite_awdomain[1], lite_awsnoop[1]} = lite1_awuser;

  assign lite_arvalid[2] = lite2_arvalid;
  assign lite2_arready = lite_arready[2];
  assign lite_arid[2] = lite2_arid;
  assign lite_araddr[2] = lite2_araddr;
  assign lite_arlen[2] = lite2_arlen;
  assign lite_arsize[2] = lite2_arsize;
  assign lite_arburst[2] = lite2_arburst;
  assign lite_arlock[2] = lite2_arlock;
  assign lite_arcache[2] = lite2_arcache;
  assign lite_arprot[2] = lite2_arprot;
  assign lite_arqos[2] = lite2_arqos;
  assign lite2_rvalid = lite_rvalid[2];
  assign lite_rready[2] = lite2_rready;
  assign lite2_rid = lite_rid[2];
  assign lite2_rdata = lite_rdata[2];
  assign lite2_rresp = lite_rresp[2];
  assign lite2_rlast = lite_rlast[2];
  assign lite_awvalid[2] = lite2_awvalid;
  assign lite2_awready = lite_awready[2];
  assign lite_awid[2] = lite2_awid;
  assign lite_awaddr[2] = lite2_awaddr;
  assign lite_awlen[2] = lite2_awlen;
  assign lite_awsize[2] = lite2_awsize;
  assign lite_awburst[2] = lite2_awburst;
  assign lite_awlock[2] = lite2_awlock;
  assign lite_awcache[2] = lite2_awcache;
  assign lite_awprot[2] = lite2_awprot;
  assign lite_awqos[2] = lite2_awqos;
  assign lite_wvalid[2] = lite2_wvalid;
  assign lite2_wready = lite_wready[2];
  assign lite_wdata[2] = lite2_wdata;
  assign lite_wstrb[2] = lite2_wstrb;
  assign lite_wlast[2] = lite2_wlast;
  assign lite2_bvalid = lite_bvalid[2];
  assign lite_bready[2] = lite2_bready;
  assign lite2_bid = lite_bid[2];
  assign lite2_bresp = lite_bresp[2];
  assign {lite_arbar[2], lite_ardomain[2], lite_arsnoop[2]} = lite2_aruser;
  assign {lite_awbar[2], lite_awdomain[2], lite_awsnoop[2]} = lite2_awuser;

  assign lite_arvalid[3] = lite3_arvalid;
  assign lite3_arready = lite_arready[3];
  assign lite_arid[3] = lite3_arid;
  assign lite_araddr[3] = lite3_araddr;
  assign lite_arlen[3] = lite3_arlen;
  assign lite_arsize[3] = lite3_arsize;
  assign lite_arburst[3] = lite3_arburst;
  assign lite_arlock[3] = lite3_arlock;
  assign lite_arcache[3] = lite3_arcache;
  assign lite_arprot[3] = lite3_arprot;
  assign lite_arqos[3] = lite3_arqos;
  assign lite3_rvalid = lite_rvalid[3];
  assign lite_rready[3] = lite3_rready;
  assign lite3_rid = lite_rid[3];
  assign lite3_rdata = lite_rdata[3];
  assign lite3_rresp = lite_rresp[3];
  assign lite3_rlast = lite_rlast[3];
  assign lite_awvalid[3] = lite3_awvalid;
  assign lite3_awready = lite_awready[3];
  assign lite_awid[3] = lite3_awid;
  assign lite_awaddr[3] = lite3_awaddr;
  assign lite_awlen[3] = lite3_awlen;
  assign lite_awsize[3] = lite3_awsize;
  assign lite_awburst[3] = lite3_awburst;
  assign lite_awlock[3] = lite3_awlock;
  assign lite_awcache[3] = lite3_awcache;
  assign lite_awprot[3] = lite3_awprot;
  assign lite_awqos[3] = lite3_awqos;
  assign lite_wvalid[3] = lite3_wvalid;
  assign lite3_wready = lite_wready[3];
  assign lite_wdata[3] = lite3_wdata;
  assign lite_wstrb[3] = lite3_wstrb;
  assign lite_wlast[3] = lite3_wlast;
  assign lite3_bvalid = lite_bvalid[3];
  assign lite_bready[3] = lite3_bready;
  assign lite3_bid = lite_bid[3];
  assign lite3_bresp = lite_bresp[3];
  assign {lite_arbar[3], lite_ardomain[3], lite_arsnoop[3]} = lite3_aruser;
  assign {lite_awbar[3], lite_awdomain[3], lite_awsnoop[3]} = lite3_awuser;

  // Fabric
  zci_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ace_arvalid(ace_arvalid),
      .o_ace_arready(ace_arready),
      .i_ace_arid(ace_arid),
      .i_ace_araddr(ace_araddr),
      .i_ace_arlen(ace_arlen),
      .i_ace_arsize(ace_arsize),
      .i_ace_arburst(ace_arburst),
      .i_ace_arlock(ace_arlock),
      .i_ace_arcache(ace_arcache),
      .i_ace_arprot(ace_arprot),
      .i_ace_arqos(ace_arqos),
      .i_ace_arsnoop(ace_arsnoop),
      .i_ace_ardomain(ace_ardomain),
      .i_ace_arbar(ace_arbar),
      .o_ace_rvalid(ace_rvalid),
      .i_ace_rready(ace_rready),
      .o_ace_rid(ace_rid),
      .o_ace_rdata(ace_rdata),
      .o_ace_rresp(ace_rresp),
      .o_ace_rlast(ace_rlast),
      .i_ace_rack(ace_rack),
      .i_ace_awvalid(ace_awvalid),
      .o_ace_awready(ace_awready),
      .i_ace_awid(ace_awid),
      .i_ace_awaddr(ace_awaddr),
      .i_ace_awlen(ace_awlen),
      .i_ace_awsize(ace_awsize),
      .i_ace_awburst(ace_awburst),
      .i_ace_awlock(ace_awlock),
      .i_ace_awcache(ace_awcache),
      .i_ace_awprot(ace_awprot),
      .i_ace_awqos(ace_awqos),
      .i_ace_awsnoop(ace_awsnoop),
      .i_ace_awdomain(ace_awdomain),
      .i_ace_awbar(ace_awbar),
      .i_ace_wvalid(ace_wvalid),
      .o_ace_wready(ace_wready),
      .i_ace_wdata(ace_wdata),
      .i_ace_wstrb(ace_wstrb),
      .i_ace_wlast(ace_wlast),
      .o_ace_bvalid(ace_bvalid),
      .i_ace_bready(ace_bready),
      .o_ace_bid(ace_bid),
      .o_ace_bresp(ace_bresp),
      .i_ace_wack(ace_wack),
      .o_ace_acvalid(ace_acvalid),
      .i_ace_acready(ace_acready),
      .o_ace_acaddr(ace_acaddr),
      .o_ace_acsnoop(ace_acsnoop),
      .o_ace_acprot(ace_acprot),
      .i_ace_crvalid(ace_crvalid),
      .o_ace_crready(ace_crready),
      .i_ace_crresp(ace_crresp),
      .i_ace_cdvalid(ace_cdvalid),
      .o_ace_cdready(ace_cdready),
      .i_ace_cddata(ace_cddata),
      .i_ace_cdlast(ace_cdlast),
      .i_lite_arvalid(lite_arvalid),
      .o_lite_arready(lite_arready),
      .i_lite_arid(lite_arid),
      .i_lite_araddr(lite_araddr),
      .i_lite_arlen(lite_arlen),
      .i_lite_arsize(lite_arsize),
      .i_lite_arburst(lite_arburst),
      .i_lite_arlock(lite_arlock),
      .i_lite_arcache(lite_arcache),
      .i_lite_arprot(lite_arprot),
      .i_lite_arqos(lite_arqos),
      .i_lite_arsnoop(lite_arsnoop),
      .i_lite_ardomain(lite_ardomain),
      .i_lite_arbar(lite_arbar),
      .o_lite_rvalid(lite_rvalid),
      .i_lite_rready(lite_rready),
      .o_lite_rid(lite_rid),
      .o_lite_rdata(lite_rdata),
      .o_lite_rresp(lite_rresp),
      .o_lite_rlast(lite_rlast),
      .i_lite_awvalid(lite_awvalid),
      .o_lite_awready(lite_awready),
      .i_lite_awid(lite_awid),
      .i_lite_awaddr(lite_awaddr),
      .i_lite_awlen(lite_awlen),
      .i_lite_awsize(lite_awsize),
      .i_lite_awburst(lite_awburst),
      .i_lite_awlock(lite_awlock),
      .i_lite_awcache(lite_awcache),
      .i_lite_awprot(lite_awprot),
      .i_lite_awqos(lite_awqos),
      .i_lite_awsnoop(lite_awsnoop),
      .i_lite_awdomain(lite_awdomain),
      .i_lite_awbar(lite_awbar),
      .i_lite_wvalid(lite_wvalid),
      .o_lite_wready(lite_wready),
      .i_lite_wdata(lite_wdata),
      .i_lite_wstrb(lite_wstrb),
      .i_lite_wlast(lite_wlast),
      .o_lite_bvalid(lite_bvalid),
      .i_lite_bready(lite_bready),
      .o_lite_bid(lite_bid),
      .o_lite_bresp(lite_bresp),
      .o_mem_arvalid(mem_arvalid),
      .i_mem_arready(mem_arready),
      .o_mem_arid(mem_arid),
      .o_mem_araddr(mem_araddr),
      .o_mem_arlen(mem_arlen),
      .o_mem_arsize(mem_arsize),
      .o_mem_arburst(mem_arburst),
      .o_mem_arlock(mem_arlock),
      .o_mem_arcache(mem_arcache),
      .o_mem_arprot(mem_arprot),
      .o_mem_arqos(mem_arqos),
      .i_mem_rvalid(mem_rvalid),
      .o_mem_rready(mem_rready),
      .i_mem_rid(mem_rid),
      .i_mem_rdata(mem_rdata),
      .i_mem_rresp(mem_rresp),
      .i_mem_rlast(mem_rlast),
      .o_mem_awvalid(mem_awvalid),
      .i_mem_awready(mem_awready),
      .o_mem_awid(mem_awid),
      .o_mem_awaddr(mem_awaddr),
      .o_mem_awlen(mem_awlen),
      .o_mem_awsize(mem_awsize),
      .o_mem_awburst(mem_awburst),
      .o_mem_awlock(mem_awlock),
      .o_mem_awcache(mem_awcache),
      .o_mem_awprot(mem_awprot),
      .o_mem_awqos(mem_awqos),
      .o_mem_wvalid(mem_wvalid),
      .i_mem_wready(mem_wready),
      .o_mem_wdata(mem_wdata),
      .o_mem_wstrb(mem_wstrb),
      .o_mem_wlast(mem_wlast),
      .i_mem_bvalid(mem_bvalid),
      .o_mem_bready(mem_bready),
      .i_mem_bid(mem_bid),
      .i_mem_bresp(mem_bresp),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq)
  );

  // Memory 0: delayed AR, held writes
  zci_tb_mem_delay #(
      .PAYLOAD_W(MEM_AR_W),
      .DEPTH(MEM_DELAY_DEPTH)
  ) u_mem0_delay (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_delay(mem_delay),
      .i_valid(mem_arvalid[0]),
      .o_ready(mem_arready[0]),
      .i_payload({
        mem_arid[0],
        mem_araddr[0],
        mem_arlen[0],
        mem_arsize[0],
        mem_arburst[0],
        mem_arlock[0],
        mem_arcache[0],
        mem_arprot[0],
        mem_arqos[0]
      }),
      .o_valid(mem0_arvalid),
      .i_ready(mem0_arready),
      .o_payload({
        mem0_arid,
        mem0_araddr,
        mem0_arlen,
        mem0_arsize,
        mem0_arburst,
        mem0_arlock,
        mem0_arcache,
        mem0_arprot,
        mem0_arqos
      })
  );

  assign mem_rvalid[0] = mem0_rvalid;
  assign mem0_rready = mem_rready[0];
  assign mem_rid[0] = mem0_rid;
  assign mem_rdata[0] = mem0_rdata;
  assign mem_rresp[0] = mem0_rresp;
  assign mem_rlast[0] = mem0_rlast;
  assign mem_bvalid[0] = mem0_bvalid;
  assign mem0_bready = mem_bready[0];
  assign mem_bid[0] = mem0_bid;
  assign mem_bresp[0] = mem0_bresp;
  assign mem0_awvalid = mem_awvalid[0] & ~mem0_hold_write;
  assign mem_awready[0] = mem0_awready & ~mem0_hold_write;
  assign mem0_awid = mem_awid[0];
  assign mem0_awaddr = mem_awaddr[0];
  assign mem0_awlen = mem_awlen[0];
  assign mem0_awsize = mem_awsize[0];
  assign mem0_awburst = mem_awburst[0];
  assign mem0_awlock = mem_awlock[0];
  assign mem0_awcache = mem_awcache[0];
  assign mem0_awprot = mem_awprot[0];
  assign mem0_awqos = mem_awqos[0];
  assign mem0_wvalid = mem_wvalid[0] & ~mem0_hold_write;
  assign mem_wready[0] = mem0_wready & ~mem0_hold_write;
  assign mem0_wdata = mem_wdata[0];
  assign mem0_wstrb = mem_wstrb[0];
  assign mem0_wlast = mem_wlast[0];

  // Memory 1: delayed AR, held writes
  zci_tb_mem_delay #(
      .PAYLOAD_W(MEM_AR_W),
      .DEPTH(MEM_DELAY_DEPTH)
  ) u_mem1_delay (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_delay(mem_delay),
      .i_valid(mem_arvalid[1]),
      .o_ready(mem_arready[1]),
      .i_payload({
        mem_arid[1],
        mem_araddr[1],
        mem_arlen[1],
        mem_arsize[1],
        mem_arburst[1],
        mem_arlock[1],
        mem_arcache[1],
        mem_arprot[1],
        mem_arqos[1]
      }),
      .o_valid(mem1_arvalid),
      .i_ready(mem1_arready),
      .o_payload({
        mem1_arid,
        mem1_araddr,
        mem1_arlen,
        mem1_arsize,
        mem1_arburst,
        mem1_arlock,
        mem1_arcache,
        mem1_arprot,
        mem1_arqos
      })
  );

  assign mem_rvalid[1] = mem1_rvalid;
  assign mem1_rready = mem_rready[1];
  assign mem_rid[1] = mem1_rid;
  assign mem_rdata[1] = mem1_rdata;
  assign mem_rresp[1] = mem1_rresp;
  assign mem_rlast[1] = mem1_rlast;
  assign mem_bvalid[1] = mem1_bvalid;
  assign mem1_bready = mem_bready[1];
  assign mem_bid[1] = mem1_bid;
  assign mem_bresp[1] = mem1_bresp;
  assign mem1_awvalid = mem_awvalid[1] & ~mem1_hold_write;
  assign mem_awready[1] = mem1_awready & ~mem1_hold_write;
  assign mem1_awid = mem_awid[1];
  assign mem1_awaddr = mem_awaddr[1];
  assign mem1_awlen = mem_awlen[1];
  assign mem1_awsize = mem_awsize[1];
  assign mem1_awburst = mem_awburst[1];
  assign mem1_awlock = mem_awlock[1];
  assign mem1_awcache = mem_awcache[1];
  assign mem1_awprot = mem_awprot[1];
  assign mem1_awqos = mem_awqos[1];
  assign mem1_wvalid = mem_wvalid[1] & ~mem1_hold_write;
  assign mem_wready[1] = mem1_wready & ~mem1_hold_write;
  assign mem1_wdata = mem_wdata[1];
  assign mem1_wstrb = mem_wstrb[1];
  assign mem1_wlast = mem_wlast[1];

  // Any ready of an upstream port, for the reset and init checks
  assign port_ready_any = (|ace_arready) | (|ace_awready) | (|ace_wready) | (|ace_crready) |
      (|ace_cdready) | (|lite_arready) | (|lite_awready) | (|lite_wready);

  // Any valid driven by the fabric, for the reset check
  assign port_valid_any = (|ace_rvalid) | (|ace_bvalid) | (|ace_acvalid) | (|lite_rvalid) |
      (|lite_bvalid) | (|mem_arvalid) | (|mem_awvalid) | (|mem_wvalid);

endmodule
