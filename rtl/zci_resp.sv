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
    output logic      [NUM_PORTS-1:0] o_lbr_err,

    // Line buffer reads, one per slice and bank
    output logic     [NUM_SLICES-1:0][LBUF_BANKS-1:0] o_lb_rd_valid,
    output lbuf_rd_t [NUM_SLICES-1:0][LBUF_BANKS-1:0] o_lb_rd,
    input  logic     [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_lb_rd_ready,
    input  data_t    [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_lb_rd_data,
    input  logic     [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_lb_rd_err
);

  localparam int READERS = NUM_SLICES * LBUF_BANKS;
  localparam int READER_W = $clog2(READERS);

  // Completion registers
  logic     [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_cpl_valid_r;
  logic     [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_cpl_valid_nxt;
  cpl_t     [NUM_SLICES-1:0]                 port_cpl_r;

  // Beat read selection, one picker per slice and bank
  logic     [   READERS-1:0][ NUM_PORTS-1:0] port_req;
  logic     [   READERS-1:0][ NUM_PORTS-1:0] rr_grant;
  logic     [   READERS-1:0][ NUM_PORTS-1:0] pick;
  logic     [   READERS-1:0]                 rd_accept;
  logic     [   READERS-1:0]                 rd_ready;
  logic     [   READERS-1:0]                 hold_valid_r;
  logic     [   READERS-1:0]                 hold_valid_nxt;
  logic     [   READERS-1:0][ NUM_PORTS-1:0] hold_pick_r;
  logic     [   READERS-1:0][ NUM_PORTS-1:0] hold_pick_nxt;
  lbuf_rd_t [   READERS-1:0]                 rd_sel;

  // Data return
  logic     [ NUM_PORTS-1:0]                 data_valid_r;
  logic     [ NUM_PORTS-1:0][  READER_W-1:0] data_src_r;
  logic     [ NUM_PORTS-1:0][  READER_W-1:0] data_src_nxt;
  data_t    [   READERS-1:0]                 rd_data;
  logic     [   READERS-1:0]                 rd_err;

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

  // Sort the registered port requests by slice and bank
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_req[r][p] = i_lbr_valid[p] && {i_lbr[p].slice, i_lbr[p].beat[0]} == READER_W'(r);
      end
    end
  end

  assign rd_ready = i_lb_rd_ready;
  assign rd_data  = i_lb_rd_data;
  assign rd_err   = i_lb_rd_err;

  for (genvar r = 0; r < READERS; r++) begin : g_pick
    zci_rr_pick #(
        .N(NUM_PORTS)
    ) u_pick (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (port_req[r]),
        .i_advance(rd_accept[r]),
        .o_grant  (rr_grant[r])
    );
  end

  // Keep a refused read on the same port until the line buffer takes it
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      pick[r]   = hold_valid_r[r] ? (hold_pick_r[r] & port_req[r]) : rr_grant[r];
      rd_sel[r] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick[r][p]) begin
          rd_sel[r].trk  = rd_sel[r].trk | i_lbr[p].trk;
          rd_sel[r].beat = rd_sel[r].beat | i_lbr[p].beat;
        end
      end
      o_lb_rd_valid[r/LBUF_BANKS][r%LBUF_BANKS] = |pick[r];
      o_lb_rd[r/LBUF_BANKS][r%LBUF_BANKS]       = rd_sel[r];
      hold_pick_nxt[r]                          = pick[r];
    end
  end

  // Grant the ports whose read the line buffer takes
  always_comb begin
    o_lbr_ready = '0;
    for (int r = 0; r < READERS; r++) begin
      rd_accept[r]      = |pick[r] && rd_ready[r];
      hold_valid_nxt[r] = |pick[r] && !rd_ready[r];
      if (rd_ready[r]) o_lbr_ready = o_lbr_ready | pick[r];
    end
  end

  // Return the line buffer data to the port that asked for it
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      data_src_nxt[p] = o_lbr_ready[p] ? {i_lbr[p].slice, i_lbr[p].beat[0]} : data_src_r[p];
      o_lbr_data[p]   = rd_data[data_src_r[p]];
      o_lbr_err[p]    = rd_err[data_src_r[p]];
    end
  end

  assign o_lbr_data_valid = data_valid_r;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_cpl_valid_r <= '0;
      hold_valid_r     <= '0;
      data_valid_r     <= '0;
      data_src_r       <= '0;
    end else begin
      port_cpl_valid_r <= port_cpl_valid_nxt;
      hold_valid_r     <= hold_valid_nxt;
      data_valid_r     <= o_lbr_ready;
      data_src_r       <= data_src_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    port_cpl_r  <= i_cpl;
    hold_pick_r <= hold_pick_nxt;
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < READERS; r++) begin : g_assert_reader
    a_one_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick[r]));
    a_read_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     |pick[r] && !rd_ready[r] |=> |pick[r] && $stable(
        rd_sel[r]
    ));
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_assert_slice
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
    a_data_after_accept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lbr_data_valid[p] |-> $past(
        o_lbr_ready[p]
    ));
    a_data_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lbr_ready[p] |=> data_src_r[p] == $past(
        {i_lbr[p].slice, i_lbr[p].beat[0]}
    ));
  end
`endif

endmodule
