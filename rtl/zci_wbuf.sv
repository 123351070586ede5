// Port write buffer

module zci_wbuf
  import zci_pkg::*;
#(
    parameter int LINES   = ACE_WBUF_LINES,
    parameter int RESERVE = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_alloc,
    input  logic               i_alloc_mu,
    output logic  [WBUF_W-1:0] o_alloc_line,
    output logic               o_can_alloc_normal,
    output logic               o_can_alloc_mu,
    output logic               o_can_normal_next,
    output logic               o_can_mu_next,
    input  logic               i_wr_valid,
    input  logic  [WBUF_W-1:0] i_wr_line,
    input  beat_t              i_wr_beat,
    input  data_t              i_wr_data,
    input  strb_t              i_wr_strb,
    input  logic               i_rd_valid,
    input  logic  [WBUF_W-1:0] i_rd_line,
    input  beat_t              i_rd_beat,
    output data_t              o_rd_data,
    output strb_t              o_rd_strb,
    input  logic               i_free_valid,
    input  logic  [WBUF_W-1:0] i_free_line,
    output logic  [ LINES-1:0] o_line_full
);

  localparam int CNT_W = $clog2(LINES + 1);

  logic  [LINES-1:0] busy_r;
  logic  [LINES-1:0] busy_nxt;
  logic  [LINES-1:0] mu_r;
  logic  [CNT_W-1:0] normal_r;
  logic  [CNT_W-1:0] normal_nxt;
  data_t             data_r      [LINES][LINE_BEATS];
  strb_t             strb_r      [LINES][LINE_BEATS];
  data_t             rd_data_r;
  strb_t             rd_strb_r;
  logic              free_normal;

  // Choose the lowest free line
  always_comb begin
    o_alloc_line = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (!busy_r[i]) o_alloc_line = WBUF_W'(i);
    end
  end

  // Normal writes leave the reserved lines to memory-update writes
  assign o_can_alloc_mu = !(&busy_r);
  assign o_can_alloc_normal = o_can_alloc_mu && normal_r < CNT_W'(LINES - RESERVE);

  // Track line ownership
  assign free_normal = i_free_valid && !mu_r[i_free_line];
  assign normal_nxt = normal_r + CNT_W'(i_alloc && !i_alloc_mu) - CNT_W'(free_normal);

  // Room after this cycle's allocation and free, for a registered AWREADY
  always_comb begin
    busy_nxt = busy_r;
    if (i_free_valid) busy_nxt[i_free_line] = 1'b0;
    if (i_alloc) busy_nxt[o_alloc_line] = 1'b1;
  end

  assign o_can_mu_next = !(&busy_nxt);
  assign o_can_normal_next = o_can_mu_next && normal_nxt < CNT_W'(LINES - RESERVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      normal_r <= '0;
    end else begin
      busy_r   <= busy_nxt;
      normal_r <= normal_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) mu_r[o_alloc_line] <= i_alloc_mu;
  end

  // Merge write beats byte by byte and clear strobes on allocation
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LINES; l++) begin
      for (int b = 0; b < LINE_BEATS; b++) begin
        if (i_alloc && o_alloc_line == WBUF_W'(l)) begin
          strb_r[l][b] <= '0;
        end else if (i_wr_valid && i_wr_line == WBUF_W'(l) && i_wr_beat == BEAT_W'(b)) begin
          strb_r[l][b] <= strb_r[l][b] | i_wr_strb;
          for (int i = 0; i < STRB_W; i++) begin
            if (i_wr_strb[i]) data_r[l][b][8*i+:8] <= i_wr_data[8*i+:8];
          end
        end
      end
    end
  end

  // Read one beat for the mover
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_data_r <= data_r[i_rd_line][i_rd_beat];
      rd_strb_r <= strb_r[i_rd_line][i_rd_beat];
    end
  end

  assign o_rd_data = rd_data_r;
  assign o_rd_strb = rd_strb_r;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      o_line_full[l] = &{strb_r[l][0], strb_r[l][1], strb_r[l][2], strb_r[l][3]};
    end
  end

`ifndef SYNTHESIS
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc |-> (i_alloc_mu ? o_can_alloc_mu : o_can_alloc_normal));
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> busy_r[i_free_line]);
  a_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> busy_r[i_wr_line]);
  a_read_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> busy_r[i_rd_line]);
  a_normal_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal_r <= CNT_W'(LINES - RESERVE));
`endif

endmodule
