// Tracker exclusive monitors

module zci_trk_mon
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Check of the lookup at the second filter stage
    // Only the requester and line of a lookup are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lkp_info_t i_chk,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_chk_pass,

    // Set and clear of the lookup decided at the third stage
    // Only the requester and line of a lookup are read here, apart from the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input lkp_info_t i_lkp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_set,
    input logic      i_clr,

    // Clears of bypassing writes
    input  logic       [TRACKERS-1:0] i_req_clr,
    input  line_addr_t [TRACKERS-1:0] i_lines,
    output logic       [TRACKERS-1:0] o_grant_clr
);

  // The check is made one cycle before the decision, and a set or clear reaches the monitors
  // one cycle after its decision. Both are safe because the next tracker of the same line
  // starts only after this one has released it, and its lookup then takes at least seven
  // cycles to reach the decision. Against other lines a set or clear lands up to two cycles
  // late, which is still before any response of that decision reaches its port.
  logic                      mon_set_r;
  port_t                     mon_set_port_r;
  id_t                       mon_set_id_r;
  line_addr_t                mon_set_line_r;
  logic                      mon_clr_r;
  line_addr_t                mon_clr_line_r;
  logic                      bypass_clr_r;
  line_addr_t                bypass_clr_line_r;
  logic       [TRACKERS-1:0] pick_clr;
  logic       [TRACKERS-1:0] grant_clr_r;
  logic       [TRACKERS-1:0] clr_open;
  line_addr_t                clr_line;

  zci_excl u_excl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_chk_port        (i_chk.port),
      .i_chk_id          (i_chk.id),
      .i_chk_line        (i_chk.line),
      .o_chk_pass        (o_chk_pass),
      .i_set_valid       (mon_set_r),
      .i_set_port        (mon_set_port_r),
      .i_set_id          (mon_set_id_r),
      .i_set_line        (mon_set_line_r),
      .i_clr_valid       (mon_clr_r),
      .i_clr_line        (mon_clr_line_r),
      .i_bypass_clr_valid(bypass_clr_r),
      .i_bypass_clr_line (bypass_clr_line_r)
  );

  // Take the clear of one bypassing write in every cycle, on a clear port of its own, so
  // that decision clears in every cycle cannot hold it. The waiting tracker does not see
  // the write end before the clear is taken, so the line is not released to a later
  // exclusive write while its monitors still stand.
  // The pick loads the monitors' clear register directly, and its grant reaches the tracker
  // one cycle later from a register, so the tracker still requests in that cycle and is left
  // out of the pick to avoid a second clear.
  assign clr_open = i_req_clr & ~grant_clr_r;

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_clr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (clr_open),
      .i_advance(1'b1),
      .o_grant  (pick_clr)
  );

  assign o_grant_clr = grant_clr_r;

  // Select the line of the picked tracker, one OR tree per address bit
  always_comb begin
    logic [TRACKERS-1:0] has_bit;
    for (int b = 0; b < LINE_ADDR_W; b++) begin
      for (int t = 0; t < TRACKERS; t++) has_bit[t] = i_lines[t][b];
      clr_line[b] = |(pick_clr & has_bit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_set_r    <= 1'b0;
      mon_clr_r    <= 1'b0;
      bypass_clr_r <= 1'b0;
      grant_clr_r  <= '0;
    end else begin
      mon_set_r    <= i_set;
      mon_clr_r    <= i_clr;
      bypass_clr_r <= pick_clr != '0;
      grant_clr_r  <= pick_clr;
    end
  end

  always_ff @(posedge i_clk) begin
    mon_set_port_r    <= i_lkp.port;
    mon_set_id_r      <= i_lkp.id;
    mon_set_line_r    <= i_lkp.line;
    mon_clr_line_r    <= i_lkp.line;
    bypass_clr_line_r <= clr_line;
  end

`ifndef SYNTHESIS
  // A bypassing write's monitor clear is taken within this many cycles of its request,
  // because the round-robin pick grants one waiting clear in every cycle. The clear is
  // taken when the pick loads the monitors' clear register.
  localparam int CLEAR_WAIT_LIMIT = NUM_TRK;

  logic [NUM_TRK-1:0][$clog2(CLEAR_WAIT_LIMIT+1)-1:0] clr_wait_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!i_rst_n || !clr_open[t] || pick_clr[t]) clr_wait_r[t] <= '0;
      else if (clr_wait_r[t] != '1) clr_wait_r[t] <= clr_wait_r[t] + 1'b1;
    end
  end

  a_monitor_set_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_set |-> i_lkp.excl && i_lkp.txn inside {TXN_READ_NO_SNOOP, TXN_READ_ONCE});
  for (genvar t = 0; t < NUM_TRK; t++) begin : g_clear_wait
    a_monitor_clear_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     int'(clr_wait_r[t]) < CLEAR_WAIT_LIMIT);
  end
  a_clear_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_clr_r & ~i_req_clr) == '0);
  a_clear_pick_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_clr & grant_clr_r) == '0);
  a_clear_grant_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bypass_clr_r |-> bypass_clr_line_r == i_lines[trk_index(
      grant_clr_r
  )]);
`endif

endmodule
