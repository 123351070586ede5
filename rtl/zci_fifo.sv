// Shift-register FIFO

module zci_fifo
  import zci_pkg::*;
#(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // The head always sits in entry 0, so o_data comes straight from a flop.
  logic [WIDTH-1:0] data_r[DEPTH];
  logic [WIDTH-1:0] data_nxt[DEPTH];
  logic [DEPTH:0] at_count;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // Shift on pop and write the new entry behind the last one kept. The pop
  // selects last between the two outcomes, because a request queue pops on
  // the arbiter's ready, which comes late in the cycle.
  always_comb begin
    for (int i = 0; i <= DEPTH; i++) at_count[i] = COUNT_W'(i) == count_r;
    for (int i = 0; i < DEPTH - 1; i++) begin
      if (i_pop) data_nxt[i] = i_push && at_count[i+1] ? i_data : data_r[i+1];
      else data_nxt[i] = i_push && at_count[i] ? i_data : data_r[i];
    end
    data_nxt[DEPTH-1] = data_r[DEPTH-1];
    if (i_push && (i_pop ? at_count[DEPTH] : at_count[DEPTH-1])) data_nxt[DEPTH-1] = i_data;
    if (i_pop) count_nxt = i_push ? count_r : count_r - COUNT_W'(1);
    else count_nxt = i_push ? count_r + COUNT_W'(1) : count_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_nxt;
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) data_r[i] <= data_nxt[i];
  end

  assign o_valid = count_r != '0;
  assign o_data  = data_r[0];
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push && !i_pop |-> count_r < COUNT_W'(DEPTH));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
`endif

endmodule
