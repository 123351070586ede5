// Syndrome log

module zci_regs_log
  import zci_pkg::*;
#(
    parameter  int FLT_SRCS  = NUM_PORTS + 1 + 2 * NUM_SLICES + 1,
    parameter  int LOG_DEPTH = 16,
    localparam int LOG_PTR_W = $clog2(LOG_DEPTH),
    localparam int LOG_CNT_W = LOG_PTR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registered fault events, filter sources last
    input logic [FLT_SRCS-1:0] i_evt_valid,
    input flt_t [FLT_SRCS-1:0] i_evt,

    // Software pop and the log state
    input  logic                 i_pop,
    output logic [LOG_CNT_W-1:0] o_count,
    output logic [LOG_CNT_W-1:0] o_count_nxt,
    output flt_t                 o_head,
    output logic                 o_drop
);

  localparam int SF_SRC = FLT_SRCS - NUM_SLICES;
  localparam int SRC_W = FLT_SRCS > 1 ? $clog2(FLT_SRCS) : 1;
  localparam int RANK_W = $clog2(FLT_SRCS + 1);

  if (LOG_DEPTH != (1 << LOG_PTR_W)) begin : g_depth_check
    $error("LOG_DEPTH must be a power of two");
  end

  // Event ranking
  logic [ FLT_SRCS-1:0]             evt_log;
  logic [    SRC_W-1:0]             evt_ptr_r;
  logic [    SRC_W-1:0]             evt_ptr_nxt;
  logic [ FLT_SRCS-1:0][RANK_W-1:0] evt_rank;
  logic [ FLT_SRCS-1:0]             evt_keep;
  logic [   RANK_W-1:0]             evt_count;

  // Log storage
  logic [LOG_CNT_W-1:0]             log_space;
  logic [LOG_CNT_W-1:0]             log_push;
  logic                             log_drop;
  logic                             log_pop;
  flt_t [LOG_DEPTH-1:0]             log_r;
  flt_t [LOG_DEPTH-1:0]             log_nxt;
  logic [LOG_PTR_W-1:0]             log_head_r;
  logic [LOG_PTR_W-1:0]             log_head_nxt;
  logic [LOG_PTR_W-1:0]             log_tail_r;
  logic [LOG_PTR_W-1:0]             log_tail_nxt;
  logic [LOG_CNT_W-1:0]             log_count_r;
  logic [LOG_CNT_W-1:0]             log_count_nxt;
  flt_t                             log_head;

  // Source a comes before source b in the order that begins at start
  function automatic logic ahead(logic [SRC_W-1:0] a, logic [SRC_W-1:0] b, logic [SRC_W-1:0] start);
    if ((a >= start) == (b >= start)) begin
      return a < b;
    end
    return a >= start;
  endfunction

  // Log every event except a corrected filter error, which is only counted
  for (genvar i = 0; i < FLT_SRCS; i++) begin : g_log
    if (i >= SF_SRC) begin : g_sf
      assign evt_log[i] = i_evt_valid[i] && i_evt[i].code != SYN_ECC_CORRECTED;
    end else begin : g_port
      assign evt_log[i] = i_evt_valid[i];
    end
  end

  // Rank events from the rotating start source
  always_comb begin
    evt_count = '0;
    for (int i = 0; i < FLT_SRCS; i++) begin
      evt_count   = evt_count + RANK_W'(evt_log[i]);
      evt_rank[i] = '0;
      for (int j = 0; j < FLT_SRCS; j++) begin
        if (evt_log[j] && ahead(SRC_W'(j), SRC_W'(i), evt_ptr_r)) begin
          evt_rank[i] = evt_rank[i] + 1'b1;
        end
      end
    end
  end

  // Keep as many events as the log has room for
  assign log_pop   = i_pop && log_count_r != '0;
  assign log_space = LOG_CNT_W'(LOG_DEPTH) - log_count_r + LOG_CNT_W'(log_pop);
  assign log_drop  = LOG_CNT_W'(evt_count) > log_space;
  assign log_push  = log_drop ? log_space : LOG_CNT_W'(evt_count);

  for (genvar i = 0; i < FLT_SRCS; i++) begin : g_keep
    assign evt_keep[i] = evt_log[i] && LOG_CNT_W'(evt_rank[i]) < log_space;
  end

  // Start at the first dropped source next time
  always_comb begin
    evt_ptr_nxt = evt_ptr_r;
    for (int i = 0; i < FLT_SRCS; i++) begin
      if (log_drop && evt_log[i] && LOG_CNT_W'(evt_rank[i]) == log_space) begin
        evt_ptr_nxt = SRC_W'(i);
      end
    end
  end

  // Push kept events and pop the head
  always_comb begin
    log_nxt = log_r;
    for (int i = 0; i < FLT_SRCS; i++) begin
      if (evt_keep[i]) begin
        log_nxt[LOG_PTR_W'(LOG_CNT_W'(log_tail_r)+LOG_CNT_W'(evt_rank[i]))] = i_evt[i];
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

  assign o_count     = log_count_r;
  assign o_count_nxt = log_count_nxt;
  assign o_head      = log_head;
  assign o_drop      = log_drop;

`ifndef SYNTHESIS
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
`endif

endmodule
