// APB register file and syndrome log

module zci_regs
  import zci_pkg::*;
#(
    parameter int FLT_SRCS = NUM_PORTS + 1 + NUM_SLICES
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

  // Syndrome log geometry
  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_W = 4;
  localparam int LOG_CNT_W = LOG_PTR_W + 1;
  localparam int SRC_W = FLT_SRCS > 1 ? $clog2(FLT_SRCS) : 1;
  localparam int RANK_W = $clog2(FLT_SRCS + 1);
  localparam int FAULT_CNT_W = 16;

  typedef logic [APB_DATA_W-1:0] word_t;

  // APB decode
  logic                                       setup;
  logic                                       access;
  logic                                       wr_fire;
  logic     [APB_ADDR_W-1:0]                  word_addr;
  logic                                       addr_aligned;
  logic                                       port_faults_hit;
  port_t                                      port_faults_idx;
  logic                                       rd_hit;
  logic                                       wr_allowed;
  word_t                                      rd_data;
  word_t                                      wmask;

  logic                                       pready_r;
  logic                                       pslverr_r;
  word_t                                      prdata_r;
  logic                                       pslverr_nxt;
  word_t                                      prdata_nxt;

  // Control registers
  logic     [ NUM_PORTS-1:0]                  port_enable_r;
  logic     [ NUM_PORTS-1:0]                  port_enable_nxt;
  logic     [ TRK_CNT_W-1:0]                  quota_r;
  logic     [ TRK_CNT_W-1:0]                  quota_nxt;
  timeout_t                                   snoop_timeout_r;
  timeout_t                                   snoop_timeout_nxt;
  timeout_t                                   ack_timeout_r;
  timeout_t                                   ack_timeout_nxt;
  timeout_t                                   resp_timeout_r;
  timeout_t                                   resp_timeout_nxt;
  timeout_t                                   dvm_timeout_r;
  timeout_t                                   dvm_timeout_nxt;
  timeout_t                                   wdata_timeout_r;
  timeout_t                                   wdata_timeout_nxt;
  word_t                                      policy_r;
  word_t                                      policy_nxt;
  logic     [     IRQ_W-1:0]                  irq_enable_r;
  logic     [     IRQ_W-1:0]                  irq_enable_nxt;
  logic     [     IRQ_W-1:0]                  irq_sticky_r;
  logic     [     IRQ_W-1:0]                  irq_sticky_nxt;
  logic     [     IRQ_W-1:0]                  irq_status;
  logic     [     IRQ_W-1:0]                  irq_status_nxt;
  logic                                       irq_r;

  // Syndrome log
  logic     [  FLT_SRCS-1:0]                  evt_valid_r;
  flt_t     [  FLT_SRCS-1:0]                  evt_r;
  logic     [     SRC_W-1:0]                  evt_ptr_r;
  logic     [     SRC_W-1:0]                  evt_ptr_nxt;
  logic     [  FLT_SRCS-1:0][     RANK_W-1:0] evt_rank;
  logic     [  FLT_SRCS-1:0]                  evt_keep;
  logic     [    RANK_W-1:0]                  evt_count;
  logic     [ LOG_CNT_W-1:0]                  log_space;
  logic     [ LOG_CNT_W-1:0]                  log_push;
  logic                                       log_drop;
  logic                                       log_pop;
  flt_t     [ LOG_DEPTH-1:0]                  log_r;
  flt_t     [ LOG_DEPTH-1:0]                  log_nxt;
  logic     [ LOG_PTR_W-1:0]                  log_head_r;
  logic     [ LOG_PTR_W-1:0]                  log_head_nxt;
  logic     [ LOG_PTR_W-1:0]                  log_tail_r;
  logic     [ LOG_PTR_W-1:0]                  log_tail_nxt;
  logic     [ LOG_CNT_W-1:0]                  log_count_r;
  logic     [ LOG_CNT_W-1:0]                  log_count_nxt;
  flt_t                                       log_head;

  // Per-port fault counters
  logic     [ NUM_PORTS-1:0][FAULT_CNT_W-1:0] port_faults_r;
  logic     [ NUM_PORTS-1:0][FAULT_CNT_W-1:0] port_faults_nxt;
  logic     [ NUM_PORTS-1:0][     RANK_W-1:0] port_events;

  // Split the APB phases
  assign setup           = i_psel && !i_penable;
  assign access          = i_psel && i_penable;
  assign wr_fire         = access && i_pwrite && !pslverr_r;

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
        rd_data[0] = i_init_done;
        wr_allowed = 1'b0;
      end
      REG_PORT_ENABLE:       rd_data = word_t'(port_enable_r);
      REG_QUOTA:             rd_data = word_t'(quota_r);
      REG_SNOOP_TIMEOUT:     rd_data = word_t'(snoop_timeout_r);
      REG_ACK_TIMEOUT:       rd_data = word_t'(ack_timeout_r);
      REG_RESP_TIMEOUT:      rd_data = word_t'(resp_timeout_r);
      REG_DVM_TIMEOUT:       rd_data = word_t'(dvm_timeout_r);
      REG_WDATA_TIMEOUT:     rd_data = word_t'(wdata_timeout_r);
      REG_IRQ_STATUS:        rd_data = word_t'(irq_status);
      REG_IRQ_ENABLE:        rd_data = word_t'(irq_enable_r);
      REG_POLICY:            rd_data = policy_r;
      REG_QUARANTINE:        wr_allowed = 1'b0;
      REG_RELEASE:           rd_data = '0;
      REG_DEGRADED_CLEAR:    rd_data = '0;
      REG_SYN_COUNT: begin
        rd_data    = word_t'(log_count_r);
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
      REG_ECC_CORRECTED:     rd_data = '0;
      REG_ECC_UNCORRECTABLE: rd_data = '0;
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

  // Register the response in the setup phase
  always_comb begin
    pslverr_nxt = 1'b0;
    prdata_nxt  = '0;
    if (setup) begin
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
      pready_r  <= setup;
      pslverr_r <= pslverr_nxt;
      prdata_r  <= prdata_nxt;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r && access;
  assign o_prdata  = prdata_r;

  // Write the control registers
  function automatic word_t merge(word_t current, word_t wdata, word_t mask);
    return (current & ~mask) | (wdata & mask);
  endfunction

  always_comb begin
    port_enable_nxt   = port_enable_r;
    quota_nxt         = quota_r;
    snoop_timeout_nxt = snoop_timeout_r;
    ack_timeout_nxt   = ack_timeout_r;
    resp_timeout_nxt  = resp_timeout_r;
    dvm_timeout_nxt   = dvm_timeout_r;
    wdata_timeout_nxt = wdata_timeout_r;
    policy_nxt        = policy_r;
    irq_enable_nxt    = irq_enable_r;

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
        REG_POLICY: policy_nxt = merge(policy_r, i_pwdata, wmask);
        REG_IRQ_ENABLE: irq_enable_nxt = IRQ_W'(merge(word_t'(irq_enable_r), i_pwdata, wmask));
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_enable_r   <= '1;
      quota_r         <= TRK_CNT_W'(QUOTA_DEFAULT);
      snoop_timeout_r <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      ack_timeout_r   <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      resp_timeout_r  <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      dvm_timeout_r   <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      wdata_timeout_r <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      policy_r        <= POLICY_RESET;
      irq_enable_r    <= '0;
    end else begin
      port_enable_r   <= port_enable_nxt;
      quota_r         <= quota_nxt;
      snoop_timeout_r <= snoop_timeout_nxt;
      ack_timeout_r   <= ack_timeout_nxt;
      resp_timeout_r  <= resp_timeout_nxt;
      dvm_timeout_r   <= dvm_timeout_nxt;
      wdata_timeout_r <= wdata_timeout_nxt;
      policy_r        <= policy_nxt;
      irq_enable_r    <= irq_enable_nxt;
    end
  end

  assign o_port_enable   = port_enable_r;
  assign o_quota         = quota_r;
  assign o_snoop_timeout = snoop_timeout_r;
  assign o_ack_timeout   = ack_timeout_r;
  assign o_resp_timeout  = resp_timeout_r;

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

  // Source a comes before source b in the order that begins at start
  function automatic logic ahead(logic [SRC_W-1:0] a, logic [SRC_W-1:0] b, logic [SRC_W-1:0] start);
    if ((a >= start) == (b >= start)) begin
      return a < b;
    end
    return a >= start;
  endfunction

  // Rank events from the rotating start source
  always_comb begin
    evt_count = '0;
    for (int i = 0; i < FLT_SRCS; i++) begin
      evt_count   = evt_count + RANK_W'(evt_valid_r[i]);
      evt_rank[i] = '0;
      for (int j = 0; j < FLT_SRCS; j++) begin
        if (evt_valid_r[j] && ahead(SRC_W'(j), SRC_W'(i), evt_ptr_r)) begin
          evt_rank[i] = evt_rank[i] + 1'b1;
        end
      end
    end
  end

  // Keep as many events as the log has room for
  assign log_pop   = wr_fire && word_addr == REG_SYN_POP && log_count_r != '0;
  assign log_space = LOG_CNT_W'(LOG_DEPTH) - log_count_r + LOG_CNT_W'(log_pop);
  assign log_drop  = LOG_CNT_W'(evt_count) > log_space;
  assign log_push  = log_drop ? log_space : LOG_CNT_W'(evt_count);

  for (genvar i = 0; i < FLT_SRCS; i++) begin : g_keep
    assign evt_keep[i] = evt_valid_r[i] && LOG_CNT_W'(evt_rank[i]) < log_space;
  end

  // Start at the first dropped source next time
  always_comb begin
    evt_ptr_nxt = evt_ptr_r;
    for (int i = 0; i < FLT_SRCS; i++) begin
      if (log_drop && evt_valid_r[i] && LOG_CNT_W'(evt_rank[i]) == log_space) begin
        evt_ptr_nxt = SRC_W'(i);
      end
    end
  end

  // Push kept events and pop the head
  always_comb begin
    log_nxt = log_r;
    for (int i = 0; i < FLT_SRCS; i++) begin
      if (evt_keep[i]) begin
        log_nxt[LOG_PTR_W'(LOG_CNT_W'(log_tail_r)+LOG_CNT_W'(evt_rank[i]))] = evt_r[i];
      end
    end
  end

  assign log_head_nxt  = log_head_r + LOG_PTR_W'(log_pop);
  assign log_tail_nxt  = log_tail_r + LOG_PTR_W'(log_push);
  assign log_count_nxt = log_count_r - LOG_CNT_W'(log_pop) + log_push;
  assign log_head      = log_count_r != '0 ? log_r[log_head_r] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_ptr_r   <= '0;
      log_head_r  <= '0;
      log_tail_r  <= '0;
      log_count_r <= '0;
    end else begin
      evt_ptr_r   <= evt_ptr_nxt;
      log_head_r  <= log_head_nxt;
      log_tail_r  <= log_tail_nxt;
      log_count_r <= log_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    log_r <= log_nxt;
  end

  // Count faults per port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_events[p] = '0;
      for (int i = 0; i < FLT_SRCS; i++) begin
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
    irq_sticky_nxt[IRQ_SYNDROME] = 1'b0;
  end

  assign irq_status     = irq_sticky_r | IRQ_W'(log_count_r != '0);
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
  // APB responses only in the access phase
  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access);
  a_pslverr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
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

  // Log pointers agree with the count
  a_log_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count_r <= LOG_CNT_W'(LOG_DEPTH));
  a_log_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (log_tail_r - log_head_r) == log_count_r[LOG_PTR_W-1:0]);

  // Every event is either logged or flagged as lost
  a_log_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    LOG_CNT_W'(evt_count) != log_push |-> log_drop && log_count_nxt == LOG_CNT_W'(LOG_DEPTH));

  // The interrupt follows enabled status
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status & irq_enable_r));
`endif

endmodule
