// ACE port snoop channels

module zci_ace_snoop
  import zci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_quar,

    input  logic i_snp_valid,
    input  ac_t  i_snp,
    output logic o_snp_ready,

    output logic                 o_acvalid,
    input  logic                 i_acready,
    output logic [   ADDR_W-1:0] o_acaddr,
    output logic [ACSNOOP_W-1:0] o_acsnoop,
    output logic [   PROT_W-1:0] o_acprot,

    input  logic                i_crvalid,
    output logic                o_crready,
    input  logic [CRRESP_W-1:0] i_crresp,

    input  logic  i_cdvalid,
    output logic  o_cdready,
    input  data_t i_cddata,
    input  logic  i_cdlast,

    output logic o_cr_valid,
    output cr_t  o_cr,
    output logic o_cd_valid,
    output cd_t  o_cd,
    input  logic i_cd_ready,

    output line_addr_t o_snp_line,
    output logic       o_snp_open,
    output logic       o_idle,
    input  logic       i_wpend
);

  localparam int CD_DEPTH = LINE_BEATS;
  localparam int CD_CNT_W = $clog2(CD_DEPTH + 1);

  logic                busy_r;
  logic                busy_nxt;
  logic                snp_ready_r;
  logic                snp_hs;
  logic                acvalid_r;
  ac_t                 ac_r;
  logic                ac_hs;
  logic                cr_wait_r;
  logic                cr_wait_nxt;
  logic                crready_r;
  logic                cr_hs;
  logic                cr_done_r;
  logic                data_r;
  logic                cd_open_r;
  logic                cd_open_nxt;
  logic                cdready_r;
  logic                cd_hs;
  logic                cd_push;
  logic                cd_pop;
  logic                cd_fwd;
  logic                cd_valid;
  logic [CD_CNT_W-1:0] cd_count;
  cd_t                 cd_head;
  logic                finish;
  logic                cr_valid_r;
  cr_t                 cr_r;
  logic                wpend_ac_r;
  logic                quar_r;

  // Take a snoop only when the previous one has fully finished
  assign snp_hs = i_snp_valid && snp_ready_r;
  assign ac_hs = acvalid_r && i_acready;
  assign cr_hs = i_crvalid && crready_r;
  assign cd_hs = i_cdvalid && cdready_r;

  // The snoop ends at its CR, or at its last CD beat passed on when it moves
  // data. Stray CD beats of a snoop without data are flushed before the next one.
  // A quarantined port drops its open snoop and every CR and CD it sends, but
  // keeps an offered AC until its handshake, because AXI forbids withdrawing it.
  assign finish = cr_done_r && (data_r ? cd_fwd && cd_head.last : !cd_valid);
  assign busy_nxt = (!i_quar && (snp_hs || (busy_r && !finish))) || (acvalid_r && !ac_hs);
  assign cr_wait_nxt = !i_quar && (ac_hs || (cr_wait_r && !cr_hs));
  assign cd_open_nxt = !i_quar &&
                       (ac_hs || (cd_open_r && !(cd_hs && i_cdlast) && !(cr_hs && !i_crresp[0])));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      snp_ready_r <= 1'b0;
      acvalid_r   <= 1'b0;
      cr_wait_r   <= 1'b0;
      crready_r   <= 1'b0;
      cr_done_r   <= 1'b0;
      cd_open_r   <= 1'b0;
      cdready_r   <= 1'b0;
      cr_valid_r  <= 1'b0;
      quar_r      <= 1'b0;
    end else begin
      busy_r      <= busy_nxt;
      snp_ready_r <= i_init_done && !busy_nxt;
      if (i_quar) snp_ready_r <= 1'b0;
      if (snp_hs) acvalid_r <= 1'b1;
      else if (ac_hs) acvalid_r <= 1'b0;
      cr_wait_r <= cr_wait_nxt;
      crready_r <= i_init_done && (cr_wait_nxt || i_quar);
      if (snp_hs || i_quar) cr_done_r <= 1'b0;
      else if (cr_hs) cr_done_r <= 1'b1;
      cd_open_r <= cd_open_nxt;
      cdready_r <= i_init_done && (i_quar || (cd_open_nxt &&
                   (cd_count + CD_CNT_W'(cd_push) - CD_CNT_W'(cd_pop)) < CD_CNT_W'(CD_DEPTH)));
      cr_valid_r <= cr_hs && cr_wait_r && !i_quar;
      quar_r <= i_quar;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_hs) ac_r <= i_snp;

    // Keep the write-pending state seen when the master took the snoop, because
    // the write's B may be handshaken before the CR that answers it
    if (ac_hs) wpend_ac_r <= i_wpend;
    if (cr_hs) begin
      data_r     <= i_crresp[CR_DATA_TRANSFER];
      cr_r.resp  <= i_crresp;
      cr_r.wpend <= i_wpend || wpend_ac_r;
    end
  end

  assign o_snp_ready = snp_ready_r;
  assign o_acvalid   = acvalid_r;
  assign o_acaddr    = ac_r.addr;
  assign o_acsnoop   = ac_r.snoop;
  assign o_acprot    = ac_r.prot;
  assign o_crready   = crready_r;
  assign o_cdready   = cdready_r;
  assign o_cr_valid  = cr_valid_r;
  assign o_cr        = cr_r;
  assign o_snp_line  = ac_r.addr[ADDR_W-1:LINE_OFS_W];
  // An AC held over a quarantine holds back no B, because the port's answers are dropped
  assign o_snp_open  = (acvalid_r || cr_wait_r) && !i_quar;
  assign o_idle      = !busy_r && !cd_valid;

  // Buffer a whole line of CD so that data sent ahead of CR never stalls
  assign cd_push     = cd_hs && cd_open_r && !i_quar;

  zci_fifo #(
      .WIDTH($bits(cd_t)),
      .DEPTH(CD_DEPTH)
  ) u_cd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cd_push),
      .i_data ({i_cddata, i_cdlast}),
      .i_pop  (cd_pop),
      .o_valid(cd_valid),
      .o_data (cd_head),
      .o_count(cd_count)
  );

  // Pass CD on after the CR pulse, and drop it when CR moved no data
  assign o_cd_valid = cd_valid && cr_done_r && data_r && !i_quar;
  assign o_cd = cd_head;
  assign cd_fwd = o_cd_valid && i_cd_ready;
  assign cd_pop = cd_fwd || (cd_valid && ((cr_done_r && !data_r) || i_quar || quar_r));

`ifndef SYNTHESIS
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_hs |-> !busy_r);
  a_ac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_acvalid && !i_acready |=> o_acvalid && $stable(
      {o_acaddr, o_acsnoop, o_acprot}
  ));
  a_no_snoop_under_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_hs |-> !acvalid_r);
  a_cr_after_ac :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_crready |-> (busy_r && !acvalid_r) || quar_r);
  a_cd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cd_valid && !i_cd_ready |=> (o_cd_valid && $stable(
      o_cd
  )) || i_quar);
  a_cr_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cr_valid |=> !o_cr_valid);
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_init_done |=> !o_snp_ready && !o_crready && !o_cdready);
`endif

endmodule
