// Memory latency stage

module zci_tb_mem_delay #(
    parameter int PAYLOAD_W = 8,
    parameter int DEPTH = 64
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [         15:0] i_delay,
    input  logic                 i_valid,
    output logic                 o_ready,
    input  logic [PAYLOAD_W-1:0] i_payload,
    output logic                 o_valid,
    input  logic                 i_ready,
    output logic [PAYLOAD_W-1:0] o_payload
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [PAYLOAD_W-1:0] payload_r[DEPTH];
  logic [31:0] stamp_r[DEPTH];
  logic [PTR_W:0] wr_ptr_r, wr_ptr_nxt;
  logic [PTR_W:0] rd_ptr_r, rd_ptr_nxt;
  logic [31:0] cycle_r;
  logic full, empty, push, pop;

  // Track occupancy
  assign full = (wr_ptr_r[PTR_W] != rd_ptr_r[PTR_W]) &&
      (wr_ptr_r[PTR_W-1:0] == rd_ptr_r[PTR_W-1:0]);
  assign empty = wr_ptr_r == rd_ptr_r;

  // Release the head once its delay has run out
  assign o_ready = !full && i_rst_n;
  assign o_valid = !empty && (cycle_r - stamp_r[rd_ptr_r[PTR_W-1:0]] >= {16'd0, i_delay});
  assign o_payload = payload_r[rd_ptr_r[PTR_W-1:0]];
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  assign wr_ptr_nxt = wr_ptr_r + (PTR_W + 1)'(push);
  assign rd_ptr_nxt = rd_ptr_r + (PTR_W + 1)'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      cycle_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      cycle_r  <= cycle_r + 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      payload_r[wr_ptr_r[PTR_W-1:0]] <= i_payload;
      stamp_r[wr_ptr_r[PTR_W-1:0]]   <= cycle_r;
    end
  end

`ifndef SYNTHESIS
  // Handshake and occupancy checks
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push && full));
`endif

endmodule
