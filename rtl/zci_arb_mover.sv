// Write data mover for one slice

module zci_arb_mover
  import zci_pkg::*;
#(
    parameter int MOVE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Move queue
    output logic   o_room,
    input  logic   i_reserve,
    input  logic   i_push_valid,
    input  wmove_t i_push,

    // Port write buffer read
    output logic                  o_rd_valid,
    output port_t                 o_rd_port,
    output logic  [   WBUF_W-1:0] o_rd_line,
    output beat_t                 o_rd_beat,
    input  logic                  i_rd_grant,
    input  data_t [NUM_PORTS-1:0] i_rd_data,
    input  strb_t [NUM_PORTS-1:0] i_rd_strb,

    // Line buffer write
    output logic     o_lbw_valid,
    output lbuf_wr_t o_lbw,
    input  logic     i_lbw_ready,

    // Completion and line free
    output logic               o_done_valid,
    output trk_t               o_done_trk,
    output logic               o_free_valid,
    output port_t              o_free_port,
    output logic  [WBUF_W-1:0] o_free_line,
    input  logic               i_free_taken
);

  localparam int MOVE_PTR_W = $clog2(MOVE_DEPTH);
  localparam int MOVE_CNT_W = $clog2(MOVE_DEPTH + 1);
  localparam int BEAT_DEPTH = LINE_BEATS;
  localparam int BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);

  typedef struct packed {
    lbuf_wr_t          wr;
    logic              last;
    port_t             port;
    logic [WBUF_W-1:0] line;
  } beat_entry_t;

  // Move queue state
  wmove_t      [MOVE_DEPTH-1:0] move_q_r;
  logic        [MOVE_PTR_W-1:0] move_head_r;
  logic        [MOVE_PTR_W-1:0] move_head_nxt;
  logic        [MOVE_PTR_W-1:0] move_tail_r;
  logic        [MOVE_PTR_W-1:0] move_tail_nxt;
  logic        [MOVE_CNT_W-1:0] move_cnt_r;
  logic        [MOVE_CNT_W-1:0] move_cnt_nxt;
  logic        [MOVE_CNT_W-1:0] credit_cnt_r;
  logic        [MOVE_CNT_W-1:0] credit_cnt_nxt;
  wmove_t                       move_head;
  logic                         move_pop;

  // Read issue state
  beat_t                        rd_beat_r;
  beat_t                        rd_beat_nxt;
  logic                         rd_fire;
  logic                         inflight_r;
  logic                         inflight_nxt;
  beat_entry_t                  inflight_entry_r;
  beat_entry_t                  inflight_entry_nxt;

  // Beat queue state
  beat_entry_t [BEAT_DEPTH-1:0] beat_q_r;
  logic        [BEAT_PTR_W-1:0] beat_head_r;
  logic        [BEAT_PTR_W-1:0] beat_head_nxt;
  logic        [BEAT_PTR_W-1:0] beat_tail_r;
  logic        [BEAT_PTR_W-1:0] beat_tail_nxt;
  logic        [BEAT_CNT_W-1:0] beat_cnt_r;
  logic        [BEAT_CNT_W-1:0] beat_cnt_nxt;
  beat_entry_t                  beat_head;
  beat_entry_t                  beat_arrival;
  logic                         beat_pop;

  // Completion state
  logic                         done_valid_r;
  logic                         done_valid_nxt;
  trk_t                         done_trk_r;
  trk_t                         done_trk_nxt;
  logic                         free_valid_r;
  logic                         free_valid_nxt;
  port_t                        free_port_r;
  port_t                        free_port_nxt;
  logic        [    WBUF_W-1:0] free_line_r;
  logic        [    WBUF_W-1:0] free_line_nxt;

  // Reserve a queue entry at grant, return it when the last beat read is issued
  assign o_room = credit_cnt_r < MOVE_CNT_W'(MOVE_DEPTH);

  always_comb begin
    credit_cnt_nxt = credit_cnt_r;
    if (i_reserve) credit_cnt_nxt = credit_cnt_nxt + MOVE_CNT_W'(1);
    if (move_pop) credit_cnt_nxt = credit_cnt_nxt - MOVE_CNT_W'(1);
  end

  // Queue moves at allocation
  assign move_head = move_q_r[move_head_r];

  always_comb begin
    move_head_nxt = move_head_r;
    move_tail_nxt = move_tail_r;
    move_cnt_nxt  = move_cnt_r;
    if (i_push_valid) begin
      move_tail_nxt = (move_tail_r == MOVE_PTR_W'(MOVE_DEPTH - 1)) ? '0 : move_tail_r + 1'b1;
      move_cnt_nxt  = move_cnt_nxt + MOVE_CNT_W'(1);
    end
    if (move_pop) begin
      move_head_nxt = (move_head_r == MOVE_PTR_W'(MOVE_DEPTH - 1)) ? '0 : move_head_r + 1'b1;
      move_cnt_nxt  = move_cnt_nxt - MOVE_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) move_q_r[move_tail_r] <= i_push;
  end

  // Issue one beat read per cycle while the beat queue has room for it
  assign o_rd_valid = (move_cnt_r != '0) &&
                      ((BEAT_CNT_W + 1)'(beat_cnt_r) + (BEAT_CNT_W + 1)'(inflight_r) <
                       (BEAT_CNT_W + 1)'(BEAT_DEPTH));
  assign o_rd_port = move_head.port;
  assign o_rd_line = move_head.line;
  assign o_rd_beat = rd_beat_r;
  assign rd_fire = o_rd_valid && i_rd_grant;
  assign move_pop = rd_fire && (rd_beat_r == beat_t'(LINE_BEATS - 1));
  assign rd_beat_nxt = rd_fire ? rd_beat_r + 1'b1 : rd_beat_r;

  // Track the read whose data arrives next cycle
  always_comb begin
    inflight_nxt       = rd_fire;
    inflight_entry_nxt = inflight_entry_r;
    if (rd_fire) begin
      inflight_entry_nxt.wr.trk  = move_head.trk;
      inflight_entry_nxt.wr.beat = rd_beat_r;
      inflight_entry_nxt.wr.data = '0;
      inflight_entry_nxt.wr.strb = '0;
      inflight_entry_nxt.wr.fill = 1'b0;
      inflight_entry_nxt.wr.err  = 1'b0;
      inflight_entry_nxt.last    = move_pop;
      inflight_entry_nxt.port    = move_head.port;
      inflight_entry_nxt.line    = move_head.line;
    end
  end

  // Capture the returned beat
  always_comb begin
    beat_arrival         = inflight_entry_r;
    beat_arrival.wr.data = i_rd_data[inflight_entry_r.port];
    beat_arrival.wr.strb = i_rd_strb[inflight_entry_r.port];
  end

  // Write beats into the line buffer in order
  assign beat_head = beat_q_r[beat_head_r];

  // Hold back a last beat while the previous line free still waits for its port.
  // The free register holds a single line.
  assign o_lbw_valid = (beat_cnt_r != '0) && !(beat_head.last && free_valid_r);
  assign o_lbw = beat_head.wr;
  assign beat_pop = o_lbw_valid && i_lbw_ready;

  always_comb begin
    beat_head_nxt = beat_head_r;
    beat_tail_nxt = beat_tail_r;
    beat_cnt_nxt  = beat_cnt_r;
    if (inflight_r) begin
      beat_tail_nxt = beat_tail_r + 1'b1;
      beat_cnt_nxt  = beat_cnt_nxt + BEAT_CNT_W'(1);
    end
    if (beat_pop) begin
      beat_head_nxt = beat_head_r + 1'b1;
      beat_cnt_nxt  = beat_cnt_nxt - BEAT_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) beat_q_r[beat_tail_r] <= beat_arrival;
  end

  // Signal the tracker and free the port line after the last beat
  always_comb begin
    done_valid_nxt = beat_pop && beat_head.last;
    done_trk_nxt   = done_trk_r;
    free_valid_nxt = free_valid_r && !i_free_taken;
    free_port_nxt  = free_port_r;
    free_line_nxt  = free_line_r;
    if (beat_pop && beat_head.last) begin
      done_trk_nxt   = beat_head.wr.trk;
      free_valid_nxt = 1'b1;
      free_port_nxt  = beat_head.port;
      free_line_nxt  = beat_head.line;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_trk   = done_trk_r;
  assign o_free_valid = free_valid_r;
  assign o_free_port  = free_port_r;
  assign o_free_line  = free_line_r;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_cnt_r <= '0;
      move_head_r  <= '0;
      move_tail_r  <= '0;
      move_cnt_r   <= '0;
      rd_beat_r    <= '0;
      inflight_r   <= 1'b0;
      beat_head_r  <= '0;
      beat_tail_r  <= '0;
      beat_cnt_r   <= '0;
      done_valid_r <= 1'b0;
      free_valid_r <= 1'b0;
    end else begin
      credit_cnt_r <= credit_cnt_nxt;
      move_head_r  <= move_head_nxt;
      move_tail_r  <= move_tail_nxt;
      move_cnt_r   <= move_cnt_nxt;
      rd_beat_r    <= rd_beat_nxt;
      inflight_r   <= inflight_nxt;
      beat_head_r  <= beat_head_nxt;
      beat_tail_r  <= beat_tail_nxt;
      beat_cnt_r   <= beat_cnt_nxt;
      done_valid_r <= done_valid_nxt;
      free_valid_r <= free_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    inflight_entry_r <= inflight_entry_nxt;
    done_trk_r       <= done_trk_nxt;
    free_port_r      <= free_port_nxt;
    free_line_r      <= free_line_nxt;
  end

`ifndef SYNTHESIS
  beat_t lbw_beat_r;

  // Expect each line's beats in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lbw_beat_r <= '0;
    else if (beat_pop) lbw_beat_r <= o_lbw.beat + 1'b1;
  end

  a_reserve_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_room);
  a_credit_covers_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_cnt_r <= credit_cnt_r);
  a_move_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push_valid |-> move_cnt_r < MOVE_CNT_W'(MOVE_DEPTH) || move_pop);
  a_beat_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   inflight_r |-> beat_cnt_r < BEAT_CNT_W'(BEAT_DEPTH) || beat_pop);
  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_valid);
  a_lbw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lbw_valid && !i_lbw_ready |=> o_lbw_valid && $stable(
      o_lbw
  ));
  a_lbw_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lbw_valid |-> o_lbw.beat == lbw_beat_r);
  a_last_beat_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_pop && beat_head.last |=> o_done_valid && o_free_valid);
  a_done_only_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> $past(
      beat_pop && beat_head.last
  ));
  a_free_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_taken |-> o_free_valid);
`endif

endmodule
