// Exclusive monitors

module zci_excl
  import zci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Check of an exclusive write, combinational on the current state
    input  port_t      i_chk_port,
    input  id_t        i_chk_id,
    input  line_addr_t i_chk_line,
    output logic       o_chk_pass,

    // Set by an exclusive read, applied at the clock edge
    input logic       i_set_valid,
    input port_t      i_set_port,
    input id_t        i_set_id,
    input line_addr_t i_set_line,

    // Clear every monitor of a line, applied at the clock edge before a set of the same cycle
    input logic       i_clr_valid,
    input line_addr_t i_clr_line,

    // Clear of a bypassing write, applied like the clear above and in the same cycle
    input logic       i_bypass_clr_valid,
    input line_addr_t i_bypass_clr_line
);

  localparam int MON_W = $clog2(MON_PER_PORT);

  typedef logic [MON_PER_PORT-1:0] mon_vec_t;
  typedef logic [MON_W-1:0] age_t;

  mon_vec_t   [NUM_PORTS-1:0]                   valid_r;
  mon_vec_t   [NUM_PORTS-1:0]                   valid_nxt;
  id_t        [NUM_PORTS-1:0][MON_PER_PORT-1:0] id_r;
  line_addr_t [NUM_PORTS-1:0][MON_PER_PORT-1:0] line_r;
  age_t       [NUM_PORTS-1:0][MON_PER_PORT-1:0] age_r;
  age_t       [NUM_PORTS-1:0][MON_PER_PORT-1:0] age_nxt;
  mon_vec_t   [NUM_PORTS-1:0]                   clr_hit;
  mon_vec_t                                     chk_hit;
  mon_vec_t                                     set_same;
  mon_vec_t                                     set_free;
  mon_vec_t                                     set_slot;
  mon_vec_t                                     set_oldest;
  age_t                                         set_age;

  // Check the requester's own monitors only
  always_comb begin
    for (int m = 0; m < MON_PER_PORT; m++) begin
      chk_hit[m] = valid_r[i_chk_port][m] && id_r[i_chk_port][m] == i_chk_id &&
          line_r[i_chk_port][m] == i_chk_line;
    end
  end

  assign o_chk_pass = |chk_hit;

  // Clear every monitor of the line
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int m = 0; m < MON_PER_PORT; m++) begin
        clr_hit[p][m] = valid_r[p][m] && (i_clr_valid && line_r[p][m] == i_clr_line ||
            i_bypass_clr_valid && line_r[p][m] == i_bypass_clr_line);
      end
    end
  end

  // Pick the set slot from what is left after the clear
  always_comb begin
    mon_vec_t left;
    left     = valid_r[i_set_port] & ~clr_hit[i_set_port];
    set_free = '0;
    for (int m = 0; m < MON_PER_PORT; m++) begin
      set_same[m] = left[m] && id_r[i_set_port][m] == i_set_id &&
          line_r[i_set_port][m] == i_set_line;
      set_oldest[m] = age_r[i_set_port][m] == '0;
    end
    for (int m = MON_PER_PORT - 1; m >= 0; m--) begin
      if (!left[m]) set_free = mon_vec_t'(1) << m;
    end
    if (set_same != '0) set_slot = set_same;
    else if (set_free != '0) set_slot = set_free;
    else set_slot = set_oldest;
  end

  always_comb begin
    set_age = '0;
    for (int m = 0; m < MON_PER_PORT; m++) begin
      if (set_slot[m]) set_age = age_r[i_set_port][m];
    end
  end

  // Keep the port's monitors in the order they were set, age 0 the oldest. A set, a reuse
  // included, moves its monitor to the top. A clear leaves the order alone, because a freed
  // monitor is taken ahead of any replacement and becomes the newest when it is set again.
  always_comb begin
    valid_nxt = valid_r;
    age_nxt   = age_r;
    for (int p = 0; p < NUM_PORTS; p++) valid_nxt[p] = valid_r[p] & ~clr_hit[p];
    if (i_set_valid) begin
      valid_nxt[i_set_port] = valid_nxt[i_set_port] | set_slot;
      for (int m = 0; m < MON_PER_PORT; m++) begin
        if (set_slot[m]) age_nxt[i_set_port][m] = age_t'(MON_PER_PORT - 1);
        else if (age_r[i_set_port][m] > set_age)
          age_nxt[i_set_port][m] = age_r[i_set_port][m] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int m = 0; m < MON_PER_PORT; m++) age_r[p][m] <= age_t'(m);
      end
    end else begin
      valid_r <= valid_nxt;
      age_r   <= age_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < MON_PER_PORT; m++) begin
      if (i_set_valid && set_slot[m]) begin
        id_r[i_set_port][m]   <= i_set_id;
        line_r[i_set_port][m] <= i_set_line;
      end
    end
  end

`ifndef SYNTHESIS
  a_set_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_valid |-> $onehot(set_slot));
  a_check_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chk_hit));
  a_set_valid_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_valid |=> monitor_set(
      $past(i_set_port), $past(i_set_id), $past(i_set_line)
  ));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unique
    for (genvar m = 0; m < MON_PER_PORT; m++) begin : g_order
      for (genvar n = m + 1; n < MON_PER_PORT; n++) begin : g_other
        a_age_distinct :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[p][m] != age_r[p][n]);
      end
    end
    for (genvar m = 0; m < MON_PER_PORT; m++) begin : g_pair
      for (genvar n = m + 1; n < MON_PER_PORT; n++) begin : g_other
        a_no_twin :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         !(valid_r[p][m] && valid_r[p][n] && id_r[p][m] == id_r[p][n] &&
                           line_r[p][m] == line_r[p][n]));
      end
    end
  end
  a_clear_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_clr_valid && !(i_set_valid && i_set_line == i_clr_line) |=>
                   !line_held(
      $past(i_clr_line)
  ));
  a_bypass_clear_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bypass_clr_valid && !(i_set_valid && i_set_line == i_bypass_clr_line) |=>
                   !line_held(
      $past(i_bypass_clr_line)
  ));

  function automatic logic monitor_set(port_t port, id_t id, line_addr_t line);
    logic hit;
    hit = 1'b0;
    for (int m = 0; m < MON_PER_PORT; m++) begin
      if (valid_r[port][m] && id_r[port][m] == id && line_r[port][m] == line) hit = 1'b1;
    end
    return hit;
  endfunction

  function automatic logic line_held(line_addr_t line);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int m = 0; m < MON_PER_PORT; m++) begin
        if (valid_r[p][m] && line_r[p][m] == line) hit = 1'b1;
      end
    end
    return hit;
  endfunction
`endif

endmodule
