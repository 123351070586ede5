// Port write data steering and buffer lines

module zci_port_wdata
  import zci_pkg::*;
#(
    parameter bit LITE = 1'b0,
    parameter int SLOTS = ACE_WR_SLOTS,
    parameter int LINES = ACE_WBUF_LINES,
    parameter int RESERVE = 1,
    localparam int SW = $clog2(SLOTS),
    localparam int PAGE_W = 12,
    localparam int LIDX_W = PAGE_W - LINE_OFS_W,
    localparam int PIECE_W = 7,
    localparam int PROM_W = 3
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_quar,
    input timeout_t i_wdata_timeout,
    input logic     i_flt_room,

    input  logic                 i_alloc,
    input  logic                 i_push,
    input  logic [       SW-1:0] i_slot,
    input  logic                 i_drain,
    input  logic                 i_mu,
    input  logic [   PAGE_W-1:0] i_off,
    input  logic [   SIZE_W-1:0] i_size,
    input  logic [  BURST_W-1:0] i_burst,
    input  logic [    LEN_W-1:0] i_len,
    input  logic [   PROM_W-1:0] i_lines,
    input  logic                 i_revisit,
    output logic                 o_room_worst,
    output logic                 o_room_offered,
    output logic [2**PROM_W-1:0] o_fits_used,
    output logic [2**PROM_W-1:0] o_fits_normal,

    input  logic  i_wvalid,
    output logic  o_wready,
    input  data_t i_wdata,
    input  strb_t i_wstrb,

    input  logic               i_rd_valid,
    input  logic  [WBUF_W-1:0] i_rd_line,
    input  beat_t              i_rd_beat,
    output data_t              o_rd_data,
    output strb_t              o_rd_strb,
    input  logic               i_free_valid,
    input  logic  [WBUF_W-1:0] i_free_line,
    input  logic               i_sent_valid,
    input  logic  [WBUF_W-1:0] i_sent_line,

    output logic [LINES-1:0]             o_own,
    output logic [LINES-1:0][    SW-1:0] o_owner,
    output logic [LINES-1:0][LIDX_W-1:0] o_lidx,
    output logic [LINES-1:0]             o_start,
    output logic [LINES-1:0]             o_closed,
    output logic [LINES-1:0]             o_sent,
    output logic [LINES-1:0]             o_full,

    output logic               o_pop,
    output logic               o_cancel,
    output logic               o_wto,
    output logic [     SW-1:0] o_head_slot,
    output logic               o_head_drain,
    output logic               o_head_mu,
    output logic [PIECE_W-1:0] o_closed_cnt
);

  localparam int PCNT_W = $clog2(SLOTS + 1);
  localparam int CNT_W = $clog2(LINES + 1) + 2;
  localparam int WORST_LINES = LITE ? 2 : 4;
  localparam int NORMAL_LINES = LINES - RESERVE;

  typedef struct packed {
    logic [SW-1:0]      slot;
    logic               drain;
    logic               mu;
    logic [PAGE_W-1:0]  off;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    logic [LEN_W-1:0]   len;
    logic [PROM_W-1:0]  promise;
    logic               revisit;
  } steer_t;

  localparam int STEER_W = $bits(steer_t);

  timeout_t limit_r;
  timeout_t limit_less_r;
  logic     wroom_r;

  // Register the W data timeout limit and the fault queue room for its event.
  // The limit comes from the registers unit, and taking it from a local flop
  // keeps that path off the cancel and buffer room logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r      <= '0;
      limit_less_r <= '0;
      wroom_r      <= 1'b0;
    end else begin
      limit_r      <= i_wdata_timeout;
      limit_less_r <= i_wdata_timeout - timeout_t'(1);
      wroom_r      <= i_flt_room;
    end
  end

  // W steering in AW order
  steer_t              steer_in;
  steer_t              steer_head;
  logic                steer_valid;
  logic                steer_push;
  logic                steer_pop;
  logic   [PCNT_W-1:0] steer_count;
  logic   [PCNT_W-1:0] steer_count_nxt;

  assign steer_push = i_push;
  assign steer_in = '{
          slot: i_slot,
          drain: i_drain,
          mu: i_mu,
          off: i_off,
          size: i_size,
          burst: i_burst,
          len: i_len,
          promise: i_lines,
          revisit: i_revisit
      };

  zci_fifo #(
      .WIDTH(STEER_W),
      .DEPTH(SLOTS)
  ) u_steer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (steer_push),
      .i_data (steer_in),
      .i_pop  (steer_pop),
      .o_valid(steer_valid),
      .o_data (steer_head),
      .o_count(steer_count)
  );

  assign steer_count_nxt = steer_count + PCNT_W'(steer_push) - PCNT_W'(steer_pop);

  // Line records of the write buffer
  logic     [  LINES-1:0] own;
  logic     [     SW-1:0] owner_r       [LINES];
  logic     [ LIDX_W-1:0] line_lidx_r   [LINES];
  logic     [  LINES-1:0] line_start_r;
  logic     [  LINES-1:0] line_mu_r;
  logic     [  LINES-1:0] closed_r;
  logic     [  LINES-1:0] lsent_r;
  logic     [  LINES-1:0] line_full;
  logic     [  LINES-1:0] drop;
  logic     [ WBUF_W-1:0] take_line;
  logic                   take;

  // Head burst state
  logic                   wready_r;
  logic                   wready_nxt;
  logic                   w_hs;
  logic                   w_data;
  logic                   w_last;
  logic     [  LEN_W-1:0] w_cnt_r;
  logic     [ PAGE_W-1:0] w_off_r;
  logic     [ PAGE_W-1:0] cur_off;
  logic     [ PAGE_W-1:0] size_mask;
  logic     [ PAGE_W-1:0] wrap_mask;
  logic     [ PAGE_W-1:0] next_off;
  logic     [ LIDX_W-1:0] lidx;
  logic     [ LIDX_W-1:0] next_lidx;
  logic     [ LIDX_W-1:0] first_lidx;
  logic     [ LIDX_W-1:0] cur_lidx_r;
  logic     [ WBUF_W-1:0] cur_line_r;
  logic     [ WBUF_W-1:0] first_line_r;
  logic     [ WBUF_W-1:0] wr_line;
  logic     [ PROM_W-1:0] taken_r;
  logic     [PIECE_W-1:0] closed_cnt_r;
  logic                   at_first;
  logic                   to_first;
  logic                   need_take;
  logic                   promised;
  logic                   close;
  logic                   extra;
  logic                   next_need;
  logic                   next_promised;
  logic                   next_extra;
  logic                   cancel;
  logic                   wto_fire;
  logic                   wto_due;
  timeout_t               wto_count_r;
  logic     [ PROM_W-1:0] returned;
  logic     [     SW-1:0] head_slot;

  assign head_slot = steer_head.slot;
  assign w_hs = i_wvalid && wready_r;
  assign w_last = w_cnt_r == steer_head.len;
  assign w_data = w_hs && steer_valid && !steer_head.drain && !cancel;
  assign steer_pop = (w_hs && steer_valid && w_last) || cancel;

  // Walk the burst through the 4 KB page
  assign at_first = w_cnt_r == '0;
  assign cur_off = at_first ? steer_head.off : w_off_r;
  assign size_mask = (PAGE_W'(1) << steer_head.size) - PAGE_W'(1);
  assign wrap_mask = steer_head.burst == BURST_WRAP ?
      PAGE_W'(((13'(steer_head.len) + 13'd1) << steer_head.size) - 13'd1) : '1;
  assign next_off = (cur_off & ~wrap_mask) |
                    (((cur_off & ~size_mask) + (size_mask + PAGE_W'(1))) & wrap_mask);
  assign lidx = cur_off[PAGE_W-1:LINE_OFS_W];
  assign next_lidx = next_off[PAGE_W-1:LINE_OFS_W];
  assign first_lidx = steer_head.off[PAGE_W-1:LINE_OFS_W];

  // A WRAP burst that starts inside a line comes back to that line last, so
  // that line stays open while the others fill and close in turn.
  assign to_first = steer_head.revisit && !at_first && lidx == first_lidx;
  assign need_take = at_first || (!to_first && lidx != cur_lidx_r);
  assign promised = taken_r < steer_head.promise;
  assign wr_line = need_take ? take_line : to_first ? first_line_r : cur_line_r;
  assign close = w_last || (next_lidx != lidx && !(steer_head.revisit && lidx == first_lidx));
  assign take = w_data && need_take;
  assign extra = take && !promised;

  // Decide whether the next beat can be taken at once
  always_comb begin
    if (w_data) begin
      next_need = next_lidx != lidx && !(steer_head.revisit && next_lidx == first_lidx);
      next_promised = taken_r + PROM_W'(need_take && promised) < steer_head.promise;
    end else begin
      next_need = need_take;
      next_promised = promised;
    end
  end

  assign next_extra = steer_valid && !steer_head.drain && !steer_pop && next_need && !next_promised;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_cnt_r      <= '0;
      taken_r      <= '0;
      closed_cnt_r <= '0;
      wready_r     <= 1'b0;
    end else begin
      if (steer_pop) begin
        w_cnt_r      <= '0;
        taken_r      <= '0;
        closed_cnt_r <= '0;
      end else if (w_hs && steer_valid) begin
        w_cnt_r <= w_cnt_r + LEN_W'(1);
        if (take) taken_r <= taken_r + PROM_W'(promised);
        if (w_data && close) closed_cnt_r <= closed_cnt_r + PIECE_W'(1);
      end
      wready_r <= wready_nxt;
    end
  end

  assign o_wready = wready_r;

  always_ff @(posedge i_clk) begin
    if (w_hs) w_off_r <= next_off;
    if (w_data) begin
      cur_line_r <= wr_line;
      cur_lidx_r <= lidx;
      if (at_first) first_line_r <= take_line;
    end
  end

  // Count the head write's cycles with WREADY high, from the cycle it becomes
  // the head. This cycle counts only when WREADY is high in it, so both limits
  // are compared and WREADY picks one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wto_count_r <= '0;
    else if (steer_pop || !steer_valid) wto_count_r <= '0;
    else if (wto_count_r != '1) wto_count_r <= wto_count_r + timeout_t'(wready_r);
  end

  assign wto_due = wready_r ? wto_count_r >= limit_less_r : wto_count_r >= limit_r;
  assign wto_fire = steer_valid && !i_quar && limit_r != '0 && wto_due && !(w_hs && w_last) &&
                    wroom_r;
  assign cancel = wto_fire || (i_quar && steer_valid);
  assign returned = steer_head.drain ? '0 : steer_head.promise - taken_r;

  // Free the open lines of a cancelled write. An ACE write never entered, so
  // all its lines go; an ACE-Lite write keeps its closed pieces.
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      drop[l] = cancel && !steer_head.drain && own[l] && owner_r[l] == head_slot &&
                (!LITE || !closed_r[l]);
    end
  end

  // Write buffer
  zci_wbuf #(
      .LINES(LINES)
  ) u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take      (take),
      .o_take_line (take_line),
      .i_wr_valid  (w_data),
      .i_wr_line   (wr_line),
      .i_wr_beat   (cur_off[LINE_OFS_W-1-:BEAT_W]),
      .i_wr_data   (i_wdata),
      .i_wr_strb   (i_wstrb),
      .i_rd_valid  (i_rd_valid),
      .i_rd_line   (i_rd_line),
      .i_rd_beat   (i_rd_beat),
      .o_rd_data   (o_rd_data),
      .o_rd_strb   (o_rd_strb),
      .i_free_valid(i_free_valid),
      .i_free_line (i_free_line),
      .i_drop      (drop),
      .o_busy      (own),
      .o_line_full (line_full)
  );

  // Count lines in use or promised to accepted AWs
  localparam int AMOUNTS = 2 ** PROM_W;

  logic [CNT_W-1:0] used_r;
  logic [CNT_W-1:0] used_nxt;
  logic [CNT_W-1:0] normal_r;
  logic [CNT_W-1:0] normal_nxt;
  logic [CNT_W-1:0] used_base;
  logic [CNT_W-1:0] normal_base;
  logic [CNT_W-1:0] drop_all;
  logic [CNT_W-1:0] drop_normal;
  logic [PROM_W-1:0] add_used;
  logic [PROM_W-1:0] add_normal;
  logic [AMOUNTS-1:0] full_after;
  logic [AMOUNTS-1:0] used_fits_worst[2];
  logic [AMOUNTS-1:0] normal_fits_worst[2];
  logic [AMOUNTS-1:0] used_fits_offered;
  logic [AMOUNTS-1:0] normal_fits_offered;
  logic next_beat;
  logic next_beat_idle;
  logic room_worst;
  logic room_offered;

  always_comb begin
    drop_all = '0;
    drop_normal = '0;
    for (int l = 0; l < LINES; l++) begin
      drop_all = drop_all + CNT_W'(drop[l]);
      drop_normal = drop_normal + CNT_W'(drop[l] && !line_mu_r[l]);
    end
  end

  // Count without the AW of this cycle, whose lines are added last
  always_comb begin
    used_base = used_r + CNT_W'(extra) - CNT_W'(i_free_valid) - drop_all -
                CNT_W'(cancel ? returned : '0);
    normal_base = normal_r + CNT_W'(extra) - CNT_W'(i_free_valid && !line_mu_r[i_free_line]) -
                  drop_normal - CNT_W'(cancel && !steer_head.mu ? returned : '0);
    add_used = i_alloc ? i_lines : '0;
    add_normal = i_alloc && !i_mu ? i_lines : '0;
    used_nxt = used_base + CNT_W'(add_used);
    normal_nxt = normal_base + CNT_W'(add_normal);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r   <= '0;
      normal_r <= '0;
    end else begin
      used_r   <= used_nxt;
      normal_r <= normal_nxt;
    end
  end

  // Compare the counts with the room for every line count an AW can add.
  // The AW's own decode then only selects among the results, because it
  // arrives late from the port inputs through the checker.
  always_comb begin
    for (int k = 0; k < AMOUNTS; k++) begin
      full_after[k] = used_base + CNT_W'(k) >= CNT_W'(LINES);
      for (int b = 0; b < 2; b++) begin
        used_fits_worst[b][k] = used_base + CNT_W'(k + b + WORST_LINES) <= CNT_W'(LINES);
        normal_fits_worst[b][k] = normal_base + CNT_W'(k + b + WORST_LINES) <= CNT_W'(NORMAL_LINES);
      end
    end
  end

  // A beat that needs a line beyond its write's promise waits for a free one
  assign wready_nxt = i_init_done &&
                      (i_quar || (steer_count_nxt != '0 && !(next_extra && full_after[add_used])));
  assign next_beat = next_extra && wready_nxt;

  // Take an AW only when its slot and buffer room are certain. After a
  // handshake the next AW is unknown, so room for the largest one is needed;
  // otherwise the AW being offered is held by AXI and its own room decides.
  assign room_worst = used_fits_worst[next_beat][add_used] &&
                      normal_fits_worst[next_beat][add_normal];

  // The offered AW matters only without a handshake, so no lines are added
  assign next_beat_idle = next_extra && i_init_done &&
                          (i_quar || (steer_count_nxt != '0 && !full_after[0]));
  always_comb begin
    for (int k = 0; k < AMOUNTS; k++) begin
      used_fits_offered[k] = used_base + CNT_W'(next_beat_idle) + CNT_W'(k) <= CNT_W'(LINES);
      normal_fits_offered[k] = normal_base + CNT_W'(next_beat_idle) + CNT_W'(k) <=
          CNT_W'(NORMAL_LINES);
    end
  end

  assign room_offered = i_mu ? used_fits_offered[1] :
                        used_fits_offered[i_lines] && normal_fits_offered[i_lines];
  assign o_room_worst = room_worst;
  assign o_room_offered = room_offered;

  // Register the room for every line count for the next cycle's AW
  // The compares see only this cycle's count without the AW, and the AW's own
  // lines then shift the results, so the checker output only drives a shifter.
  logic [2*AMOUNTS-1:0] used_fits_base;
  logic [2*AMOUNTS-1:0] normal_fits_base;
  logic [  AMOUNTS-1:0] used_fits_r;
  logic [  AMOUNTS-1:0] normal_fits_r;

  always_comb begin
    for (int k = 0; k < 2 * AMOUNTS; k++) begin
      used_fits_base[k]   = used_base + CNT_W'(k) <= CNT_W'(LINES);
      normal_fits_base[k] = normal_base + CNT_W'(k) <= CNT_W'(NORMAL_LINES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_fits_r   <= '0;
      normal_fits_r <= '0;
    end else begin
      used_fits_r   <= AMOUNTS'(used_fits_base >> add_used);
      normal_fits_r <= AMOUNTS'(normal_fits_base >> add_normal);
    end
  end

  assign o_fits_used   = used_fits_r;
  assign o_fits_normal = normal_fits_r;

  // Record the pieces as their lines are taken and filled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= '0;
      lsent_r  <= '0;
    end else begin
      if (take) begin
        closed_r[take_line] <= 1'b0;
        lsent_r[take_line]  <= 1'b0;
      end
      if (w_data && close) closed_r[wr_line] <= 1'b1;
      if (i_sent_valid) lsent_r[i_sent_line] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      owner_r[take_line]      <= head_slot;
      line_lidx_r[take_line]  <= lidx;
      line_start_r[take_line] <= lidx == first_lidx;
      line_mu_r[take_line]    <= steer_head.mu;
    end
  end


  // Line records and head state for presentation and the slot table
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      o_owner[l] = owner_r[l];
      o_lidx[l]  = line_lidx_r[l];
    end
  end

  assign o_own = own;
  assign o_start = line_start_r;
  assign o_closed = closed_r;
  assign o_sent = lsent_r;
  assign o_full = line_full;
  assign o_pop = steer_pop;
  assign o_cancel = cancel;
  assign o_wto = wto_fire;
  assign o_head_slot = head_slot;
  assign o_head_drain = steer_head.drain;
  assign o_head_mu = steer_head.mu;
  assign o_closed_cnt = closed_cnt_r;

`ifndef SYNTHESIS
  // An ACE write is promised every line it touches
  if (!LITE) begin : g_ace_check
    a_no_extra :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !extra);
  end

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   used_r <= CNT_W'(LINES) && normal_r <= CNT_W'(NORMAL_LINES) &&
                   normal_r <= used_r);
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !(&own));
  a_w_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> steer_valid || i_quar || $past(
      i_quar
  ));
  a_steer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steer_count <= PCNT_W'(SLOTS));
  a_take_promised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && at_first |-> promised);
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |=> !o_wready);
  a_wto_not_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   steer_valid && limit_r != '0 && wto_due && !wready_r && $stable(
      limit_r
  ) |-> $past(
      wto_due
  ));
`endif

endmodule
