// Response return

module zci_resp
  import zci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Completions from the trackers
    input  logic [NUM_SLICES-1:0]                 i_cpl_valid,
    input  cpl_t [NUM_SLICES-1:0]                 i_cpl,
    output logic [NUM_SLICES-1:0]                 o_cpl_ready,
    output logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] o_port_cpl_valid,
    output cpl_t [NUM_SLICES-1:0]                 o_port_cpl,

    // Port beat reads
    input  logic      [NUM_PORTS-1:0] i_lbr_valid,
    input  lbuf_ref_t [NUM_PORTS-1:0] i_lbr,
    output logic      [NUM_PORTS-1:0] o_lbr_ready,
    output logic      [NUM_PORTS-1:0] o_lbr_data_valid,
    output data_t     [NUM_PORTS-1:0] o_lbr_data,

    // Line buffer read
    output logic     [NUM_SLICES-1:0]                         o_lb_rd_valid,
    output lbuf_rd_t [NUM_SLICES-1:0]                         o_lb_rd,
    input  logic     [NUM_SLICES-1:0]                         i_lb_rd_ready,
    input  data_t    [NUM_SLICES-1:0]                         i_lb_rd_data,
    input  logic     [NUM_SLICES-1:0][NUM_TRK*LINE_BEATS-1:0] i_lb_beat_valid
);

  // Completion registers
  logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_cpl_valid_r;
  logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_cpl_valid_nxt;
  cpl_t [NUM_SLICES-1:0]                 port_cpl_r;

  // Beat read selection
  logic [NUM_SLICES-1:0][ NUM_PORTS-1:0] beat_ready;
  logic [NUM_SLICES-1:0][ NUM_PORTS-1:0] rr_grant;
  logic [NUM_SLICES-1:0][ NUM_PORTS-1:0] pick;
  logic [NUM_SLICES-1:0]                 rd_accept;
  logic [NUM_SLICES-1:0]                 hold_valid_r;
  logic [NUM_SLICES-1:0]                 hold_valid_nxt;
  logic [NUM_SLICES-1:0][ NUM_PORTS-1:0] hold_pick_r;
  logic [NUM_SLICES-1:0][ NUM_PORTS-1:0] hold_pick_nxt;

  // Data return
  logic [ NUM_PORTS-1:0]                 data_valid_r;
  logic [ NUM_PORTS-1:0]                 data_valid_nxt;
  logic [ NUM_PORTS-1:0]                 data_slice_r;
  logic [ NUM_PORTS-1:0]                 data_slice_nxt;

  // Route completions to their port one cycle later
  assign o_cpl_ready = '1;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        port_cpl_valid_nxt[p][s] = i_cpl_valid[s] && i_cpl[s].port == port_t'(p);
      end
    end
  end

  assign o_port_cpl_valid = port_cpl_valid_r;
  assign o_port_cpl       = port_cpl_r;

  // Find ports whose requested beat is present in the line buffer
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        beat_ready[s][p] = i_lbr_valid[p] && i_lbr[p].slice == 1'(s) &&
                           i_lb_beat_valid[s][{i_lbr[p].trk, i_lbr[p].beat}];
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_pick
    zci_rr_pick #(
        .N(NUM_PORTS)
    ) u_pick (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (beat_ready[s]),
        .i_advance(rd_accept[s]),
        .o_grant  (rr_grant[s])
    );
  end

  // Keep a refused read on the same port until the line buffer takes it
  always_comb begin
    o_lb_rd     = '0;
    o_lbr_ready = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      pick[s]          = hold_valid_r[s] ? (hold_pick_r[s] & beat_ready[s]) : rr_grant[s];
      o_lb_rd_valid[s] = |pick[s];
      rd_accept[s]     = o_lb_rd_valid[s] && i_lb_rd_ready[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick[s][p]) begin
          o_lb_rd[s].trk  = o_lb_rd[s].trk | i_lbr[p].trk;
          o_lb_rd[s].beat = o_lb_rd[s].beat | i_lbr[p].beat;
        end
      end
      hold_valid_nxt[s] = o_lb_rd_valid[s] && !i_lb_rd_ready[s];
      hold_pick_nxt[s]  = pick[s];
      if (i_lb_rd_ready[s]) o_lbr_ready = o_lbr_ready | pick[s];
    end
  end

  // Return the line buffer data to the port that asked for it
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      data_valid_nxt[p] = o_lbr_ready[p];
      data_slice_nxt[p] = o_lbr_ready[p] ? i_lbr[p].slice : data_slice_r[p];
      o_lbr_data[p]     = i_lb_rd_data[data_slice_r[p]];
    end
  end

  assign o_lbr_data_valid = data_valid_r;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_cpl_valid_r <= '0;
      hold_valid_r     <= '0;
      data_valid_r     <= '0;
      data_slice_r     <= '0;
    end else begin
      port_cpl_valid_r <= port_cpl_valid_nxt;
      hold_valid_r     <= hold_valid_nxt;
      data_valid_r     <= data_valid_nxt;
      data_slice_r     <= data_slice_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    port_cpl_r  <= i_cpl;
    hold_pick_r <= hold_pick_nxt;
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_assert_slice
    a_one_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick[s]));
    a_read_valid_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lb_rd_valid[s] |-> i_lb_beat_valid[s][{
      o_lb_rd[s].trk, o_lb_rd[s].beat
    }]);
    a_read_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lb_rd_valid[s] && !i_lb_rd_ready[s] |=> o_lb_rd_valid[s] &&
                     $stable(
        o_lb_rd[s]
    ));
    a_cpl_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_cpl_valid[s] |=> o_port_cpl_valid[$past(
        i_cpl[s].port
    )][s] && o_port_cpl[s] == $past(
        i_cpl[s]
    ));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_port
    a_lbr_ready_needs_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lbr_ready[p] |-> i_lbr_valid[p]);
    a_data_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lbr_ready[p] |=> o_lbr_data_valid[p] &&
                     data_slice_r[p] == $past(
        i_lbr[p].slice
    ));
    a_data_after_accept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lbr_data_valid[p] |-> $past(
        o_lbr_ready[p]
    ));
  end

  a_port_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick[0] & pick[1]) == '0);
`endif

endmodule
