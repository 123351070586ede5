// Request arbiter and router

module zci_arb
  import zci_pkg::*;
#(
    parameter int MOVE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Port requests
    input  logic [NUM_PORTS-1:0] i_ar_valid,
    input  req_t [NUM_PORTS-1:0] i_ar_req,
    output logic [NUM_PORTS-1:0] o_ar_ready,
    input  logic [NUM_PORTS-1:0] i_aw_valid,
    input  req_t [NUM_PORTS-1:0] i_aw_req,
    output logic [NUM_PORTS-1:0] o_aw_ready,

    // Tracker allocation
    output logic [NUM_SLICES-1:0]                  o_alloc_valid,
    output req_t [NUM_SLICES-1:0]                  o_alloc_req,
    input  trk_t [NUM_SLICES-1:0]                  i_alloc_idx,
    input  logic [NUM_SLICES-1:0][ALLOC_KINDS-1:0] i_can_alloc_normal,
    input  logic [NUM_SLICES-1:0][ALLOC_KINDS-1:0] i_can_alloc_mu,
    input  logic [NUM_SLICES-1:0][  NUM_PORTS-1:0] i_port_ok,
    input  logic [NUM_SLICES-1:0][  NUM_PORTS-1:0] i_port_next_ok,

    // QoS settings
    input logic [NUM_PORTS-1:0][QOS_WEIGHT_W-1:0] i_qos_weight,
    input logic [QOS_AGE_W-1:0]                   i_qos_age,

    // Port write buffer read and free
    output logic  [NUM_PORTS-1:0]             o_wbuf_rd_valid,
    output logic  [NUM_PORTS-1:0][WBUF_W-1:0] o_wbuf_rd_line,
    output beat_t [NUM_PORTS-1:0]             o_wbuf_rd_beat,
    input  data_t [NUM_PORTS-1:0]             i_wbuf_rd_data,
    input  strb_t [NUM_PORTS-1:0]             i_wbuf_rd_strb,
    output logic  [NUM_PORTS-1:0]             o_wbuf_free_valid,
    output logic  [NUM_PORTS-1:0][WBUF_W-1:0] o_wbuf_free_line,

    // Line buffer write and tracker notice
    output logic     [NUM_SLICES-1:0] o_lbw_valid,
    output lbuf_wr_t [NUM_SLICES-1:0] o_lbw,
    input  logic     [NUM_SLICES-1:0] i_lbw_ready,
    output logic     [NUM_SLICES-1:0] o_wdata_done_valid,
    output trk_t     [NUM_SLICES-1:0] o_wdata_done_trk
);

  localparam int NUM_SOURCES = 2 * NUM_PORTS;
  localparam int QOS_CLASSES = 4;
  localparam int QOS_CLASS_W = $clog2(QOS_CLASSES);

  typedef logic [QOS_AGE_W-1:0] age_t;

  // Source views, AR of port p at 2p and AW at 2p+1
  logic   [NUM_SOURCES-1:0]                   src_valid;
  req_t   [NUM_SOURCES-1:0]                   src_req;
  logic   [NUM_SOURCES-1:0]                   src_moves;
  logic   [NUM_SOURCES-1:0]                   src_mu;
  logic   [NUM_SOURCES-1:0][  NUM_SLICES-1:0] src_class_ok;
  logic   [NUM_SOURCES-1:0][  NUM_SLICES-1:0] src_quota_ok;
  logic   [NUM_SOURCES-1:0][ QOS_CLASS_W-1:0] src_class;
  logic   [NUM_SOURCES-1:0][QOS_WEIGHT_W-1:0] src_weight;

  // Request age
  age_t   [NUM_SOURCES-1:0]                   wait_r;
  age_t   [NUM_SOURCES-1:0]                   wait_nxt;
  logic   [NUM_SOURCES-1:0]                   aged_r;
  logic   [NUM_SOURCES-1:0]                   aged_nxt;
  logic   [NUM_SOURCES-1:0][ NUM_SOURCES-1:0] older_r;
  logic   [NUM_SOURCES-1:0][ NUM_SOURCES-1:0] older_nxt;
  logic   [NUM_SOURCES-1:0]                   renewed;

  // Arbitration
  logic   [ NUM_SLICES-1:0][ NUM_SOURCES-1:0] present;
  logic   [ NUM_SLICES-1:0][ NUM_SOURCES-1:0] early;
  logic   [ NUM_SLICES-1:0][ NUM_SOURCES-1:0] late;
  logic   [ NUM_SLICES-1:0][ NUM_SOURCES-1:0] grant;
  logic   [NUM_SOURCES-1:0]                   granted;
  req_t   [ NUM_SLICES-1:0]                   grant_req;
  logic   [ NUM_SLICES-1:0]                   grant_moves;

  // Allocation registers
  logic   [ NUM_SLICES-1:0]                   alloc_valid_r;
  logic   [ NUM_SLICES-1:0]                   alloc_valid_nxt;
  req_t   [ NUM_SLICES-1:0]                   alloc_req_r;
  req_t   [ NUM_SLICES-1:0]                   alloc_req_nxt;
  logic   [ NUM_SLICES-1:0]                   alloc_moves_r;
  logic   [ NUM_SLICES-1:0]                   alloc_moves_nxt;

  // Kind of the allocation in flight, kept apart from the request register
  logic   [ NUM_SLICES-1:0]                   alloc_mu_r;
  logic   [ NUM_SLICES-1:0]                   alloc_mu_nxt;
  logic   [ NUM_SLICES-1:0][   NUM_PORTS-1:0] alloc_normal_r;
  logic   [ NUM_SLICES-1:0][   NUM_PORTS-1:0] alloc_normal_nxt;
  logic   [ NUM_SLICES-1:0]                   can_normal;
  logic   [ NUM_SLICES-1:0]                   can_mu;
  logic   [ NUM_SLICES-1:0][   NUM_PORTS-1:0] port_ok;

  // Movers
  logic   [ NUM_SLICES-1:0]                   move_room;
  wmove_t [ NUM_SLICES-1:0]                   move_push;
  logic   [ NUM_SLICES-1:0]                   rd_valid;
  port_t  [ NUM_SLICES-1:0]                   rd_port;
  logic   [ NUM_SLICES-1:0][      WBUF_W-1:0] rd_line;
  beat_t  [ NUM_SLICES-1:0]                   rd_beat;
  logic   [ NUM_SLICES-1:0]                   rd_grant;
  logic   [ NUM_SLICES-1:0]                   free_valid;
  port_t  [ NUM_SLICES-1:0]                   free_port;
  logic   [ NUM_SLICES-1:0][      WBUF_W-1:0] free_line;
  logic   [ NUM_SLICES-1:0]                   free_taken;

  // Port read and free sharing
  logic   [  NUM_PORTS-1:0]                   rd_prio_r;
  logic   [  NUM_PORTS-1:0]                   rd_prio_nxt;
  logic   [  NUM_PORTS-1:0]                   wbuf_free_valid_r;
  logic   [  NUM_PORTS-1:0]                   wbuf_free_valid_nxt;
  logic   [  NUM_PORTS-1:0][      WBUF_W-1:0] wbuf_free_line_r;
  logic   [  NUM_PORTS-1:0][      WBUF_W-1:0] wbuf_free_line_nxt;

  // Write types that carry W data (a write barrier carries none)
  function automatic logic txn_moves_data(txn_e txn);
    return txn_is_write(txn) && !(txn inside {TXN_EVICT, TXN_WRITE_BARRIER});
  endfunction

  // Classify every source
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      src_valid[2*p]    = i_ar_valid[p];
      src_req[2*p]      = i_ar_req[p];
      src_moves[2*p]    = 1'b0;
      src_weight[2*p]   = i_qos_weight[p];
      src_valid[2*p+1]  = i_aw_valid[p];
      src_req[2*p+1]    = i_aw_req[p];
      src_moves[2*p+1]  = txn_moves_data(i_aw_req[p].txn);
      src_weight[2*p+1] = i_qos_weight[p];
    end
    for (int i = 0; i < NUM_SOURCES; i++) begin
      src_class[i] = src_req[i].qos[QOS_W-1-:QOS_CLASS_W];
      src_mu[i]    = txn_is_mem_update(src_req[i].txn) && (i / 2) < NUM_ACE;
    end
    for (int i = 0; i < NUM_SOURCES; i++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        // Let memory-update writes past a full quota, so the reserved trackers stay reachable
        if (src_mu[i]) begin
          src_class_ok[i][s] = can_mu[s];
          src_quota_ok[i][s] = 1'b1;
        end else begin
          src_class_ok[i][s] = can_normal[s];
          src_quota_ok[i][s] = port_ok[s][i/2];
        end
      end
    end
  end

  // Select the tracker checks by the allocation in flight
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (alloc_mu_r[s]) begin
        can_normal[s] = i_can_alloc_normal[s][ALLOC_MU];
        can_mu[s]     = i_can_alloc_mu[s][ALLOC_MU];
      end else if (|alloc_normal_r[s]) begin
        can_normal[s] = i_can_alloc_normal[s][ALLOC_NORMAL];
        can_mu[s]     = i_can_alloc_mu[s][ALLOC_NORMAL];
      end else begin
        can_normal[s] = i_can_alloc_normal[s][ALLOC_NONE];
        can_mu[s]     = i_can_alloc_mu[s][ALLOC_NONE];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_ok[s][p] = alloc_normal_r[s][p] ? i_port_next_ok[s][p] : i_port_ok[s][p];
      end
    end
  end

  // Mask sources per slice by address and mover room, and apart by class and quota
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < NUM_SOURCES; i++) begin
        present[s][i] = src_valid[i] && (addr_slice(src_req[i].addr) == 1'(s));
        early[s][i]   = present[s][i] && (!src_moves[i] || move_room[s]);
        late[s][i]    = src_class_ok[i][s] && src_quota_ok[i][s];
      end
    end
  end

  // Age every waiting request; the compare is registered so the pick sees a flag
  always_comb begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      age_t waited;

      waited = (wait_r[i] == '1) ? wait_r[i] : wait_r[i] + 1'b1;
      if (src_valid[i] && !granted[i]) begin
        wait_nxt[i] = waited;
        aged_nxt[i] = waited >= i_qos_age;
      end else begin
        wait_nxt[i] = '0;
        aged_nxt[i] = i_qos_age == '0;
      end
    end
  end

  // Order the waiting requests by arrival. Row i marks the sources whose requests
  // came before that of source i. A source that is granted or idle is placed behind
  // every waiting request, and two that arrive together are ordered by index.
  always_comb begin
    renewed = ~src_valid | granted;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      for (int j = 0; j < NUM_SOURCES; j++) begin
        if (i == j) older_nxt[i][j] = 1'b0;
        else if (renewed[i] && renewed[j]) older_nxt[i][j] = j < i;
        else if (renewed[i] || renewed[j]) older_nxt[i][j] = renewed[i];
        else older_nxt[i][j] = older_r[i][j];
      end
    end
  end

  // Pick one source per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_pick
    zci_arb_qos #(
        .N      (NUM_SOURCES),
        .CLASSES(QOS_CLASSES)
    ) u_pick (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_early   (early[s]),
        .i_late    (late[s]),
        .i_present (present[s]),
        .i_class   (src_class),
        .i_aged    (aged_r),
        .i_older   (older_r),
        .i_weight  (src_weight),
        .o_grant   (grant[s])
    );
  end

  // Select the granted request
  always_comb begin
    granted = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      grant_req[s]   = '0;
      grant_moves[s] = 1'b0;
      granted        = granted | grant[s];
      for (int i = 0; i < NUM_SOURCES; i++) begin
        if (grant[s][i]) begin
          grant_req[s]   = grant_req[s] | src_req[i];
          grant_moves[s] = grant_moves[s] | src_moves[i];
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_ar_ready[p] = granted[2*p];
      o_aw_ready[p] = granted[2*p+1];
    end
  end

  // Register the grant for the tracker
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      alloc_valid_nxt[s] = |grant[s];
      alloc_moves_nxt[s] = grant_moves[s];
      alloc_req_nxt[s]   = grant_req[s];
      alloc_mu_nxt[s]    = |(grant[s] & src_mu);
      for (int p = 0; p < NUM_PORTS; p++) begin
        alloc_normal_nxt[s][p] = (grant[s][2*p] && !src_mu[2*p]) ||
            (grant[s][2*p+1] && !src_mu[2*p+1]);
      end
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc_req   = alloc_req_r;

  // Queue a move with the tracker index returned at allocation
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      move_push[s].port = alloc_req_r[s].port;
      move_push[s].line = alloc_req_r[s].wbuf_line;
      move_push[s].trk  = i_alloc_idx[s];
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_mover
    zci_arb_mover #(
        .MOVE_DEPTH(MOVE_DEPTH)
    ) u_mover (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .o_room      (move_room[s]),
        .i_reserve   (grant_moves[s]),
        .i_push_valid(alloc_valid_r[s] && alloc_moves_r[s]),
        .i_push      (move_push[s]),
        .o_rd_valid  (rd_valid[s]),
        .o_rd_port   (rd_port[s]),
        .o_rd_line   (rd_line[s]),
        .o_rd_beat   (rd_beat[s]),
        .i_rd_grant  (rd_grant[s]),
        .i_rd_data   (i_wbuf_rd_data),
        .i_rd_strb   (i_wbuf_rd_strb),
        .o_lbw_valid (o_lbw_valid[s]),
        .o_lbw       (o_lbw[s]),
        .i_lbw_ready (i_lbw_ready[s]),
        .o_done_valid(o_wdata_done_valid[s]),
        .o_done_trk  (o_wdata_done_trk[s]),
        .o_free_valid(free_valid[s]),
        .o_free_port (free_port[s]),
        .o_free_line (free_line[s]),
        .i_free_taken(free_taken[s])
    );
  end

  // Share each port read between the two movers, alternating on conflict
  always_comb begin
    rd_grant        = '0;
    rd_prio_nxt     = rd_prio_r;
    o_wbuf_rd_valid = '0;
    o_wbuf_rd_line  = '0;
    o_wbuf_rd_beat  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_valid[0] && rd_port[0] == port_t'(p) &&
          !(rd_valid[1] && rd_port[1] == port_t'(p) && rd_prio_r[p])) begin
        rd_grant[0]        = 1'b1;
        o_wbuf_rd_valid[p] = 1'b1;
        o_wbuf_rd_line[p]  = rd_line[0];
        o_wbuf_rd_beat[p]  = rd_beat[0];
        if (rd_valid[1] && rd_port[1] == port_t'(p)) rd_prio_nxt[p] = 1'b1;
      end else if (rd_valid[1] && rd_port[1] == port_t'(p)) begin
        rd_grant[1]        = 1'b1;
        o_wbuf_rd_valid[p] = 1'b1;
        o_wbuf_rd_line[p]  = rd_line[1];
        o_wbuf_rd_beat[p]  = rd_beat[1];
        if (rd_valid[0] && rd_port[0] == port_t'(p)) rd_prio_nxt[p] = 1'b0;
      end
    end
  end

  // Free port lines with slice 0 first. The losing slice waits a single cycle,
  // because a mover finishes at most one line every four cycles.
  always_comb begin
    free_taken          = '0;
    wbuf_free_valid_nxt = '0;
    wbuf_free_line_nxt  = wbuf_free_line_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (free_valid[0] && free_port[0] == port_t'(p)) begin
        free_taken[0]          = 1'b1;
        wbuf_free_valid_nxt[p] = 1'b1;
        wbuf_free_line_nxt[p]  = free_line[0];
      end else if (free_valid[1] && free_port[1] == port_t'(p)) begin
        free_taken[1]          = 1'b1;
        wbuf_free_valid_nxt[p] = 1'b1;
        wbuf_free_line_nxt[p]  = free_line[1];
      end
    end
  end

  assign o_wbuf_free_valid = wbuf_free_valid_r;
  assign o_wbuf_free_line  = wbuf_free_line_r;

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r     <= '0;
      alloc_moves_r     <= '0;
      alloc_mu_r        <= '0;
      alloc_normal_r    <= '0;
      rd_prio_r         <= '0;
      wbuf_free_valid_r <= '0;
      wait_r            <= '0;
      aged_r            <= '0;
      for (int i = 0; i < NUM_SOURCES; i++) begin
        for (int j = 0; j < NUM_SOURCES; j++) older_r[i][j] <= j < i;
      end
    end else begin
      alloc_valid_r     <= alloc_valid_nxt;
      alloc_moves_r     <= alloc_moves_nxt;
      alloc_mu_r        <= alloc_mu_nxt;
      alloc_normal_r    <= alloc_normal_nxt;
      rd_prio_r         <= rd_prio_nxt;
      wbuf_free_valid_r <= wbuf_free_valid_nxt;
      wait_r            <= wait_nxt;
      aged_r            <= aged_nxt;
      older_r           <= older_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_req_r      <= alloc_req_nxt;
    wbuf_free_line_r <= wbuf_free_line_nxt;
  end

`ifndef SYNTHESIS
  logic [NUM_SLICES-1:0][NUM_SOURCES-1:0] grant_room;
  logic [           3:0]                  free_owed_r;
  logic [           3:0]                  free_owed_nxt;

  // Recompute class, quota and mover room for every grant
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < NUM_SOURCES; i++) begin
        grant_room[s][i] = src_class_ok[i][s] && src_quota_ok[i][s] &&
                           (!src_moves[i] || move_room[s]);
      end
    end
  end

  // Count line frees still owed for finished moves
  always_comb begin
    free_owed_nxt = free_owed_r;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (o_wdata_done_valid[s]) free_owed_nxt = free_owed_nxt + 4'd1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_wbuf_free_valid[p]) free_owed_nxt = free_owed_nxt - 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_owed_r <= '0;
    else free_owed_r <= free_owed_nxt;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_assert_slice
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[s]));
    a_grant_has_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[s] & ~grant_room[s]) == '0);
    a_grant_right_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) |grant[s] |-> addr_slice(
        grant_req[s].addr
    ) == 1'(s));
    a_alloc_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     alloc_mu_r[s] == (o_alloc_valid[s] && txn_is_mem_update(
        o_alloc_req[s].txn
    ) && o_alloc_req[s].port < PORT_W'(NUM_ACE)) && alloc_normal_r[s] ==
        ((o_alloc_valid[s] && !alloc_mu_r[s]) ? NUM_PORTS'(1) << o_alloc_req[s].port : '0));
    a_alloc_follows_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     |grant[s] |=> o_alloc_valid[s] && o_alloc_req[s] == $past(
        grant_req[s]
    ));
  end

  // Count the cycles in which an aged request competes and loses. Only an older aged
  // request can win such a cycle, and it is renewed behind, so fifteen is the most.
  logic [NUM_SOURCES-1:0]      src_eligible;
  logic [NUM_SOURCES-1:0][4:0] passed_r;
  logic [NUM_SOURCES-1:0][4:0] passed_nxt;

  always_comb begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      src_eligible[i] = early[addr_slice(src_req[i].addr)][i] &&
                        late[addr_slice(src_req[i].addr)][i];
      passed_nxt[i]   = passed_r[i];
      if (!src_valid[i] || granted[i]) passed_nxt[i] = '0;
      else if (aged_r[i] && src_eligible[i] && passed_r[i] != '1)
        passed_nxt[i] = passed_r[i] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) passed_r <= '0;
    else passed_r <= passed_nxt;
  end

  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_assert_source
    a_aged_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[i] <= 5'(NUM_SOURCES - 1));
  end

  a_source_one_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[0] & grant[1]) == '0);
  a_ready_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_ar_ready & ~i_ar_valid) == '0 && (o_aw_ready & ~i_aw_valid) == '0);
  a_free_never_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_owed_r[3]);
  a_free_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_owed_r <= 4'd2);
`endif

endmodule
