// APB register file and syndrome log

module zci_regs
  import zci_pkg::*;
#(
    parameter int FLT_SRCS = NUM_PORTS + 1 + 2 * NUM_SLICES + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    // Every register is open to every access type, so PPROT is not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      PROT_W-1:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // Control
    input  logic                     i_init_done,
    output logic     [NUM_PORTS-1:0] o_port_enable,
    output timeout_t                 o_snoop_timeout,
    output timeout_t                 o_ack_timeout,
    output timeout_t                 o_resp_timeout,
    output logic     [TRK_CNT_W-1:0] o_quota,
    output timeout_t                 o_wdata_timeout,
    output timeout_t                 o_dvm_timeout,
    output logic     [NUM_PORTS-1:0] o_rd_interleave_off,

    // QoS
    output logic [NUM_PORTS-1:0][QOS_WEIGHT_W-1:0] o_qos_weight,
    output logic [QOS_AGE_W-1:0]                   o_qos_age,

    // Quarantine and filter state
    output logic [ NUM_PORTS-1:0] o_quar,
    input  logic [ NUM_PORTS-1:0] i_port_drained,
    input  logic [NUM_SLICES-1:0] i_walk_busy,
    input  logic [NUM_SLICES-1:0] i_degraded,
    output logic                  o_degraded_clear,

    // Faults
    input  logic [FLT_SRCS-1:0] i_flt_valid,
    input  flt_t [FLT_SRCS-1:0] i_flt,
    output logic                o_irq
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_ENABLE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_QUOTA = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_SNOOP_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ACK_TIMEOUT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RESP_TIMEOUT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DVM_TIMEOUT = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_WDATA_TIMEOUT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RD_INTERLEAVE_OFF = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_QOS_AGE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_QOS_WEIGHT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_POLICY = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_QUARANTINE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_RELEASE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_DEGRADED_CLEAR = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_SYN_COUNT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SYN_INFO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SYN_ADDR_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_SYN_ADDR_HI = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] REG_SYN_POP = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_FAULTS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CORRECTED = 12'h0a0;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_UNCORRECTABLE = 12'h0a4;

  localparam logic [APB_DATA_W-1:0] POLICY_RESET = 32'h0047_3800;

  // Interrupt bits
  localparam int IRQ_W = 4;
  localparam int IRQ_SYNDROME = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_QUARANTINE = 2;
  localparam int IRQ_ECC_UNCORRECTABLE = 3;

  // Filter sources come last
  localparam int SF_SRC = FLT_SRCS - NUM_SLICES;

  // Syndrome log and counter geometry
  localparam int LOG_DEPTH = 16;
  localparam int LOG_CNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int RANK_W = $clog2(FLT_SRCS + 1);
  localparam int FAULT_CNT_W = 16;
  localparam int ECC_CNT_W = 16;
  localparam int SF_CNT_W = $clog2(NUM_SLICES + 1);

  typedef logic [APB_DATA_W-1:0] word_t;

  // APB decode
  logic                                        access;
  logic                                        first;
  logic                                        wr_fire;
  logic     [APB_ADDR_W-1:0]                   word_addr;
  logic                                        addr_aligned;
  logic                                        port_faults_hit;
  port_t                                       port_faults_idx;
  logic                                        rd_hit;
  logic                                        wr_allowed;
  word_t                                       rd_data;
  word_t                                       wmask;

  logic                                        pready_r;
  logic                                        pslverr_r;
  word_t                                       prdata_r;
  logic                                        pready_nxt;
  logic                                        pslverr_nxt;
  word_t                                       prdata_nxt;

  // Control registers
  logic     [ NUM_PORTS-1:0]                   port_enable_r;
  logic     [ NUM_PORTS-1:0]                   port_enable_nxt;
  logic     [ TRK_CNT_W-1:0]                   quota_r;
  logic     [ TRK_CNT_W-1:0]                   quota_nxt;
  timeout_t                                    snoop_timeout_r;
  timeout_t                                    snoop_timeout_nxt;
  timeout_t                                    ack_timeout_r;
  timeout_t                                    ack_timeout_nxt;
  timeout_t                                    resp_timeout_r;
  timeout_t                                    resp_timeout_nxt;
  timeout_t                                    dvm_timeout_r;
  timeout_t                                    dvm_timeout_nxt;
  timeout_t                                    wdata_timeout_r;
  timeout_t                                    wdata_timeout_nxt;
  logic     [ NUM_PORTS-1:0]                   rd_interleave_off_r;
  logic     [ NUM_PORTS-1:0]                   rd_interleave_off_nxt;
  logic     [ NUM_PORTS-1:0][QOS_WEIGHT_W-1:0] qos_weight_r;
  logic     [ NUM_PORTS-1:0][QOS_WEIGHT_W-1:0] qos_weight_nxt;
  logic     [ QOS_AGE_W-1:0]                   qos_age_r;
  logic     [ QOS_AGE_W-1:0]                   qos_age_nxt;
  word_t                                       policy_r;
  word_t                                       policy_nxt;
  logic     [     IRQ_W-1:0]                   irq_enable_r;
  logic     [     IRQ_W-1:0]                   irq_enable_nxt;
  logic     [     IRQ_W-1:0]                   irq_sticky_r;
  logic     [     IRQ_W-1:0]                   irq_sticky_nxt;
  logic     [     IRQ_W-1:0]                   irq_status;
  logic     [     IRQ_W-1:0]                   irq_status_nxt;
  logic                                        irq_r;

  // Quarantine and release
  logic     [ NUM_PORTS-1:0]                   quar_r;
  logic     [ NUM_PORTS-1:0]                   quar_nxt;
  logic     [ NUM_PORTS-1:0]                   quar_d1_r;
  logic     [ NUM_PORTS-1:0]                   quar_d2_r;
  logic     [ NUM_PORTS-1:0]                   policy_hit;
  logic     [ NUM_PORTS-1:0]                   sw_quar;
  logic     [ NUM_PORTS-1:0]                   release_req;
  logic     [ NUM_PORTS-1:0]                   release_pend_r;
  logic     [ NUM_PORTS-1:0]                   release_pend_nxt;
  logic     [ NUM_PORTS-1:0]                   release_now;
  logic                                        walk_idle;
  logic                                        degraded_clear_r;

  // Filter error counters
  logic     [ ECC_CNT_W-1:0]                   ecc_corr_r;
  logic     [ ECC_CNT_W-1:0]                   ecc_corr_nxt;
  logic     [ ECC_CNT_W-1:0]                   ecc_uncorr_r;
  logic     [ ECC_CNT_W-1:0]                   ecc_uncorr_nxt;
  logic     [  SF_CNT_W-1:0]                   ecc_corr_events;
  logic     [  SF_CNT_W-1:0]                   ecc_uncorr_events;

  // Fault events and the syndrome log
  logic     [  FLT_SRCS-1:0]                   evt_valid_r;
  flt_t     [  FLT_SRCS-1:0]                   evt_r;
  logic                                        log_drop;
  logic     [ LOG_CNT_W-1:0]                   log_count;
  logic     [ LOG_CNT_W-1:0]                   log_count_nxt;
  flt_t                                        log_head;

  // Per-port fault counters
  logic     [ NUM_PORTS-1:0][ FAULT_CNT_W-1:0] port_faults_r;
  logic     [ NUM_PORTS-1:0][ FAULT_CNT_W-1:0] port_faults_nxt;
  logic     [ NUM_PORTS-1:0][      RANK_W-1:0] port_events;

  // Split the APB phases
  assign access          = i_psel && i_penable;
  assign first           = access && !pready_r;
  assign wr_fire         = access && pready_r && i_pwrite && !pslverr_r;

  assign addr_aligned    = i_paddr[1:0] == 2'b00;
  assign word_addr       = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign port_faults_hit = (word_addr & ~12'h01c) == REG_PORT_FAULTS;
  assign port_faults_idx = i_paddr[4:2];

  // Expand byte strobes
  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_wmask
    assign wmask[b*8+:8] = {8{i_pstrb[b]}};
  end

  // Read mux and access rules
  always_comb begin
    rd_data    = '0;
    rd_hit     = addr_aligned;
    wr_allowed = addr_aligned;

    case (word_addr)
      REG_VERSION: begin
        rd_data    = VERSION;
        wr_allowed = 1'b0;
      end
      REG_STATUS: begin
        rd_data[0]    = i_init_done;
        rd_data[1]    = |i_degraded;
        rd_data[15:8] = quar_r;
        wr_allowed    = 1'b0;
      end
      REG_PORT_ENABLE:       rd_data = word_t'(port_enable_r);
      REG_QUOTA:             rd_data = word_t'(quota_r);
      REG_SNOOP_TIMEOUT:     rd_data = word_t'(snoop_timeout_r);
      REG_ACK_TIMEOUT:       rd_data = word_t'(ack_timeout_r);
      REG_RESP_TIMEOUT:      rd_data = word_t'(resp_timeout_r);
      REG_DVM_TIMEOUT:       rd_data = word_t'(dvm_timeout_r);
      REG_WDATA_TIMEOUT:     rd_data = word_t'(wdata_timeout_r);
      REG_RD_INTERLEAVE_OFF: rd_data = word_t'(rd_interleave_off_r);
      REG_QOS_AGE:           rd_data = word_t'(qos_age_r);
      REG_QOS_WEIGHT:        rd_data = word_t'(qos_weight_r);
      REG_IRQ_STATUS:        rd_data = word_t'(irq_status);
      REG_IRQ_ENABLE:        rd_data = word_t'(irq_enable_r);
      REG_POLICY:            rd_data = policy_r;
      REG_QUARANTINE:        rd_data = word_t'(quar_r);
      REG_RELEASE:           rd_data = word_t'(release_pend_r);
      REG_DEGRADED_CLEAR:    rd_data = '0;
      REG_SYN_COUNT: begin
        rd_data    = word_t'(log_count);
        wr_allowed = 1'b0;
      end
      REG_SYN_INFO: begin
        rd_data[4:0]   = log_head.code;
        rd_data[10:8]  = log_head.port;
        rd_data[14:12] = log_head.chan;
        rd_data[23:16] = log_head.id;
        wr_allowed     = 1'b0;
      end
      REG_SYN_ADDR_LO: begin
        rd_data    = log_head.addr[31:0];
        wr_allowed = 1'b0;
      end
      REG_SYN_ADDR_HI: begin
        rd_data[ADDR_W-33:0] = log_head.addr[ADDR_W-1:32];
        wr_allowed           = 1'b0;
      end
      REG_SYN_POP:           rd_data = '0;
      REG_ECC_CORRECTED:     rd_data = word_t'(ecc_corr_r);
      REG_ECC_UNCORRECTABLE: rd_data = word_t'(ecc_uncorr_r);
      default: begin
        if (port_faults_hit) begin
          rd_data = word_t'(port_faults_r[port_faults_idx]);
        end else begin
          rd_hit     = 1'b0;
          wr_allowed = 1'b0;
        end
      end
    endcase
  end

  // Register the response in the first access cycle. PREADY waits a cycle so
  // that no APB input reaches an output, and a write takes effect with PREADY.
  always_comb begin
    pready_nxt  = first;
    pslverr_nxt = 1'b0;
    prdata_nxt  = '0;
    if (first) begin
      pslverr_nxt = i_pwrite ? !wr_allowed : !rd_hit;
      prdata_nxt  = i_pwrite ? '0 : rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
      prdata_r  <= prdata_nxt;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // Write the control registers
  function automatic word_t merge(word_t current, word_t wdata, word_t mask);
    return (current & ~mask) | (wdata & mask);
  endfunction

  always_comb begin
    port_enable_nxt       = port_enable_r;
    quota_nxt             = quota_r;
    snoop_timeout_nxt     = snoop_timeout_r;
    ack_timeout_nxt       = ack_timeout_r;
    resp_timeout_nxt      = resp_timeout_r;
    dvm_timeout_nxt       = dvm_timeout_r;
    wdata_timeout_nxt     = wdata_timeout_r;
    rd_interleave_off_nxt = rd_interleave_off_r;
    qos_weight_nxt        = qos_weight_r;
    qos_age_nxt           = qos_age_r;
    policy_nxt            = policy_r;
    irq_enable_nxt        = irq_enable_r;

    if (wr_fire) begin
      case (word_addr)
        REG_PORT_ENABLE:
        port_enable_nxt = NUM_PORTS'(merge(word_t'(port_enable_r), i_pwdata, wmask));
        REG_QUOTA: quota_nxt = TRK_CNT_W'(merge(word_t'(quota_r), i_pwdata, wmask));
        REG_SNOOP_TIMEOUT:
        snoop_timeout_nxt = TIMEOUT_W'(merge(word_t'(snoop_timeout_r), i_pwdata, wmask));
        REG_ACK_TIMEOUT:
        ack_timeout_nxt = TIMEOUT_W'(merge(word_t'(ack_timeout_r), i_pwdata, wmask));
        REG_RESP_TIMEOUT:
        resp_timeout_nxt = TIMEOUT_W'(merge(word_t'(resp_timeout_r), i_pwdata, wmask));
        REG_DVM_TIMEOUT:
        dvm_timeout_nxt = TIMEOUT_W'(merge(word_t'(dvm_timeout_r), i_pwdata, wmask));
        REG_WDATA_TIMEOUT:
        wdata_timeout_nxt = TIMEOUT_W'(merge(word_t'(wdata_timeout_r), i_pwdata, wmask));
        REG_RD_INTERLEAVE_OFF:
        rd_interleave_off_nxt = NUM_PORTS'(merge(word_t'(rd_interleave_off_r), i_pwdata, wmask));
        REG_QOS_WEIGHT:
        qos_weight_nxt = (NUM_PORTS * QOS_WEIGHT_W)'(merge(word_t'(qos_weight_r), i_pwdata, wmask));
        REG_QOS_AGE: qos_age_nxt = QOS_AGE_W'(merge(word_t'(qos_age_r), i_pwdata, wmask));
        REG_POLICY: policy_nxt = merge(policy_r, i_pwdata, wmask);
        REG_IRQ_ENABLE: irq_enable_nxt = IRQ_W'(merge(word_t'(irq_enable_r), i_pwdata, wmask));
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_enable_r       <= '1;
      quota_r             <= TRK_CNT_W'(QUOTA_DEFAULT);
      snoop_timeout_r     <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      ack_timeout_r       <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      resp_timeout_r      <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      dvm_timeout_r       <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      wdata_timeout_r     <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      rd_interleave_off_r <= '0;
      qos_weight_r        <= {NUM_PORTS{QOS_WEIGHT_W'(QOS_WEIGHT_DEFAULT)}};
      qos_age_r           <= QOS_AGE_W'(QOS_AGE_DEFAULT);
      policy_r            <= POLICY_RESET;
      irq_enable_r        <= '0;
    end else begin
      port_enable_r       <= port_enable_nxt;
      quota_r             <= quota_nxt;
      snoop_timeout_r     <= snoop_timeout_nxt;
      ack_timeout_r       <= ack_timeout_nxt;
      resp_timeout_r      <= resp_timeout_nxt;
      dvm_timeout_r       <= dvm_timeout_nxt;
      wdata_timeout_r     <= wdata_timeout_nxt;
      rd_interleave_off_r <= rd_interleave_off_nxt;
      qos_weight_r        <= qos_weight_nxt;
      qos_age_r           <= qos_age_nxt;
      policy_r            <= policy_nxt;
      irq_enable_r        <= irq_enable_nxt;
    end
  end

  assign o_port_enable       = port_enable_r;
  assign o_quota             = quota_r;
  assign o_snoop_timeout     = snoop_timeout_r;
  assign o_ack_timeout       = ack_timeout_r;
  assign o_resp_timeout      = resp_timeout_r;
  assign o_wdata_timeout     = wdata_timeout_r;
  assign o_dvm_timeout       = dvm_timeout_r;
  assign o_rd_interleave_off = rd_interleave_off_r;
  assign o_qos_weight        = qos_weight_r;
  assign o_qos_age           = qos_age_r;

  // Quarantine by policy from the event cycle
  always_comb begin
    policy_hit = '0;
    for (int i = 0; i < SF_SRC; i++) begin
      if (i_flt_valid[i] && policy_r[i_flt[i].code]) begin
        policy_hit[i_flt[i].port] = 1'b1;
      end
    end
  end

  // Decode the write-one-to-set registers
  assign sw_quar = wr_fire && word_addr == REG_QUARANTINE ? NUM_PORTS'(i_pwdata & wmask) : '0;
  assign release_req = wr_fire && word_addr == REG_RELEASE ? NUM_PORTS'(i_pwdata & wmask) : '0;

  // Release a drained port once no walk runs. quar_d2_r holds the release off
  // for two cycles after the quarantine, until the filters report the new walk.
  assign walk_idle = !(|i_walk_busy);
  assign release_now = release_pend_r & quar_r & quar_d2_r & i_port_drained
                     & {NUM_PORTS{walk_idle}} & ~policy_hit & ~sw_quar;
  assign quar_nxt = (quar_r | policy_hit | sw_quar) & ~release_now;
  assign release_pend_nxt = (release_pend_r | (release_req & quar_r)) & ~release_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quar_r           <= '0;
      quar_d1_r        <= '0;
      quar_d2_r        <= '0;
      release_pend_r   <= '0;
      degraded_clear_r <= 1'b0;
    end else begin
      quar_r           <= quar_nxt;
      quar_d1_r        <= quar_r;
      quar_d2_r        <= quar_r & quar_d1_r;
      release_pend_r   <= release_pend_nxt;
      degraded_clear_r <= wr_fire && word_addr == REG_DEGRADED_CLEAR && i_pwdata[0] && i_pstrb[0];
    end
  end

  assign o_quar           = quar_r;
  assign o_degraded_clear = degraded_clear_r;

  // Register fault events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= '0;
    end else begin
      evt_valid_r <= i_flt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    evt_r <= i_flt;
  end

  // Syndrome log
  zci_regs_log #(
      .FLT_SRCS (FLT_SRCS),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_evt_valid(evt_valid_r),
      .i_evt      (evt_r),
      .i_pop      (wr_fire && word_addr == REG_SYN_POP),
      .o_count    (log_count),
      .o_count_nxt(log_count_nxt),
      .o_head     (log_head),
      .o_drop     (log_drop)
  );

  // Count faults per port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_events[p] = '0;
      for (int i = 0; i < SF_SRC; i++) begin
        if (evt_valid_r[i] && evt_r[i].port == PORT_W'(p)) begin
          port_events[p] = port_events[p] + 1'b1;
        end
      end
    end
  end

  // A clear and an event in the same cycle leave the event counted.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [FAULT_CNT_W:0] sum;
      sum = {1'b0, port_faults_r[p]} + (FAULT_CNT_W + 1)'(port_events[p]);
      if (wr_fire && port_faults_hit && port_faults_idx == PORT_W'(p)) begin
        sum = (FAULT_CNT_W + 1)'(port_events[p]);
      end
      port_faults_nxt[p] = sum[FAULT_CNT_W] ? '1 : sum[FAULT_CNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_faults_r <= '0;
    end else begin
      port_faults_r <= port_faults_nxt;
    end
  end

  // Count filter errors
  always_comb begin
    ecc_corr_events   = '0;
    ecc_uncorr_events = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (evt_valid_r[SF_SRC+s] && evt_r[SF_SRC+s].code == SYN_ECC_CORRECTED) begin
        ecc_corr_events = ecc_corr_events + 1'b1;
      end
      if (evt_valid_r[SF_SRC+s] && evt_r[SF_SRC+s].code == SYN_ECC_UNCORRECTABLE) begin
        ecc_uncorr_events = ecc_uncorr_events + 1'b1;
      end
    end
  end

  function automatic logic [ECC_CNT_W-1:0] ecc_count(logic [ECC_CNT_W-1:0] current,
                                                     logic [SF_CNT_W-1:0] events, logic clear);
    logic [ECC_CNT_W:0] sum;
    sum = clear ? (ECC_CNT_W + 1)'(events) : {1'b0, current} + (ECC_CNT_W + 1)'(events);
    return sum[ECC_CNT_W] ? '1 : sum[ECC_CNT_W-1:0];
  endfunction

  assign ecc_corr_nxt = ecc_count(
      ecc_corr_r, ecc_corr_events, wr_fire && word_addr == REG_ECC_CORRECTED
  );
  assign ecc_uncorr_nxt = ecc_count(
      ecc_uncorr_r, ecc_uncorr_events, wr_fire && word_addr == REG_ECC_UNCORRECTABLE
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_r   <= '0;
      ecc_uncorr_r <= '0;
    end else begin
      ecc_corr_r   <= ecc_corr_nxt;
      ecc_uncorr_r <= ecc_uncorr_nxt;
    end
  end

  // Interrupts
  // The syndrome bit follows the log level, so only a pop clears it.
  always_comb begin
    irq_sticky_nxt = irq_sticky_r;
    if (wr_fire && word_addr == REG_IRQ_STATUS) begin
      irq_sticky_nxt = irq_sticky_r & ~IRQ_W'(i_pwdata & wmask);
    end
    if (log_drop) begin
      irq_sticky_nxt[IRQ_OVERFLOW] = 1'b1;
    end
    if (|(quar_nxt & ~quar_r)) begin
      irq_sticky_nxt[IRQ_QUARANTINE] = 1'b1;
    end
    if (ecc_uncorr_events != '0) begin
      irq_sticky_nxt[IRQ_ECC_UNCORRECTABLE] = 1'b1;
    end
    irq_sticky_nxt[IRQ_SYNDROME] = 1'b0;
  end

  assign irq_status     = irq_sticky_r | IRQ_W'(log_count != '0);
  assign irq_status_nxt = irq_sticky_nxt | IRQ_W'(log_count_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_sticky_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_sticky_r <= irq_sticky_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

`ifndef SYNTHESIS
  logic setup;

  assign setup = i_psel && !i_penable;

  // APB responses only in the access phase
  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access);
  a_pslverr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_prdata_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prdata != '0 |-> o_pready);
  a_pready_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> !o_pready ##1 o_pready);
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_apb_setup_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access);
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ));

  // Quarantine holds until its release
  a_quar_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (quar_r & ~quar_nxt & ~(release_pend_r & i_port_drained & quar_d2_r)) == '0);
  a_release_walk_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |release_now |-> walk_idle);
  a_release_quarantined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_pend_r & ~quar_r) == '0);

  // The interrupt follows enabled status
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status & irq_enable_r));
`endif

endmodule
