// QoS pick for one slice

module zci_arb_qos
  import zci_pkg::*;
#(
    parameter int N = 16,
    parameter int CLASSES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [N-1:0]                      i_early,
    input  logic [N-1:0]                      i_late,
    input  logic [N-1:0]                      i_present,
    input  logic [N-1:0][$clog2(CLASSES)-1:0] i_class,
    input  logic [N-1:0]                      i_aged,
    input  logic [N-1:0][              N-1:0] i_older,
    input  logic [N-1:0][   QOS_WEIGHT_W-1:0] i_weight,
    output logic [N-1:0]                      o_grant
);

  localparam int CLASS_W = $clog2(CLASSES);
  localparam int LEVELS = 1 + 2 * CLASSES;

  typedef logic [N-1:0] vec_t;
  typedef logic [LEVELS-1:0] level_t;
  typedef logic [QOS_WEIGHT_W-1:0] weight_t;

  vec_t                  mask_r;
  vec_t                  mask_nxt;
  weight_t [      N-1:0] credit_r;
  weight_t [      N-1:0] credit_nxt;
  vec_t                  in_credit;
  vec_t                  eligible;
  level_t  [      N-1:0] level;
  level_t  [      N-1:0] lower;
  vec_t    [      N-1:0] precede;
  vec_t    [      N-1:0] ahead;
  logic    [CLASS_W-1:0] grant_class;
  logic                  grant_reload;

  // Sort every source into its level, aged first, then by class with credit ahead
  always_comb begin
    for (int i = 0; i < N; i++) begin
      in_credit[i] = credit_r[i] != '0;
      level[i][0] = i_aged[i];
      for (int c = 0; c < CLASSES; c++) begin
        level[i][1+2*c] = !i_aged[i] && i_class[i] == CLASS_W'(CLASSES - 1 - c) && in_credit[i];
        level[i][2+2*c] = !i_aged[i] && i_class[i] == CLASS_W'(CLASSES - 1 - c) && !in_credit[i];
      end
      lower[i] = level[i] - 1'b1;
    end
  end

  // Order the sources as the pick does. Row i marks the sources that go ahead of
  // source i: those of a level with a lower number, in the aged level the older
  // ones, and in a class level the first at or above the pointer, else the first
  // at all. Aged requests go oldest first, because a pointer shared with the other
  // levels can skip a request that competes only now and then for as long as it
  // waits.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (|(level[j] & lower[i])) precede[i][j] = 1'b1;
        else if (level[j] != level[i]) precede[i][j] = 1'b0;
        else if (i_aged[i]) precede[i][j] = i_older[i][j];
        else if (mask_r[i]) precede[i][j] = mask_r[j] && j < i;
        else precede[i][j] = mask_r[j] || j < i;
      end
      ahead[i] = i_early & precede[i];
    end
  end

  // Grant the eligible source that no eligible source goes ahead of. Apply the
  // class and quota checks last, because they come late from the tracker.
  always_comb begin
    eligible = i_early & i_late;
    for (int i = 0; i < N; i++) o_grant[i] = eligible[i] && (ahead[i] & i_late) == '0;
  end

  // Describe the grant for the credit update
  always_comb begin
    grant_reload = |(o_grant & ~i_aged & ~in_credit);
    grant_class  = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i] && !i_aged[i]) grant_class = grant_class | i_class[i];
    end
  end

  // Spend one credit per grant. A grant without credit means that no source of its
  // class with credit was eligible, so the class starts a new round. A weight of 0
  // counts as 1.
  always_comb begin
    credit_nxt = credit_r;
    for (int i = 0; i < N; i++) begin
      weight_t weight;

      weight = (i_weight[i] == '0) ? weight_t'(1) : i_weight[i];
      if (grant_reload && (!i_present[i] || i_class[i] == grant_class)) begin
        credit_nxt[i] = o_grant[i] ? weight - 1'b1 : weight;
      end else if (o_grant[i] && in_credit[i]) begin
        credit_nxt[i] = credit_r[i] - 1'b1;
      end
    end
  end

  // Move the pointer just past the grant
  always_comb begin
    mask_nxt = mask_r;
    if (|o_grant) begin
      mask_nxt[0] = 1'b0;
      for (int i = 1; i < N; i++) mask_nxt[i] = mask_nxt[i-1] | o_grant[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r   <= '1;
      credit_r <= '0;
    end else begin
      mask_r   <= mask_nxt;
      credit_r <= credit_nxt;
    end
  end

`ifndef SYNTHESIS
  vec_t [LEVELS-1:0] level_req;
  vec_t [LEVELS-1:0] level_pick;
  vec_t              level_grant;
  logic              order_broken;
  logic              higher_waiting;
  logic              older_waiting;

  // First request at or above the pointer, else the first at all
  function automatic vec_t first_from(vec_t req, vec_t mask);
    for (int i = 0; i < N; i++) if (req[i] && mask[i]) return vec_t'(1) << i;
    for (int i = 0; i < N; i++) if (req[i]) return vec_t'(1) << i;
    return '0;
  endfunction

  // Pick by the rules from the first level that has a request
  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      for (int i = 0; i < N; i++) level_req[l][i] = eligible[i] && level[i][l];
    end
    for (int i = 0; i < N; i++) begin
      level_pick[0][i] = level_req[0][i] && (level_req[0] & i_older[i]) == '0;
    end
    for (int l = 1; l < LEVELS; l++) level_pick[l] = first_from(level_req[l], mask_r);
    level_grant = '0;
    for (int l = LEVELS - 1; l >= 0; l--) begin
      if (level_req[l] != '0) level_grant = level_pick[l];
    end
  end

  // Check that the order is strict and total
  always_comb begin
    order_broken = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i == j ? precede[i][j] : precede[i][j] == precede[j][i]) order_broken = 1'b1;
      end
    end
  end

  // Look for an aged request older than the grant
  always_comb begin
    older_waiting = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i] && (level_req[0] & i_older[i]) != '0) older_waiting = 1'b1;
    end
  end

  // Look for an eligible source of a higher class than the grant
  always_comb begin
    higher_waiting = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (eligible[i] && !i_aged[i] && i_class[i] > grant_class) higher_waiting = 1'b1;
    end
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~eligible) == '0);
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |eligible |-> |o_grant);
  a_grant_by_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant == level_grant);
  a_order_strict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !order_broken);
  a_aged_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   |(eligible & i_aged) |-> (o_grant & ~i_aged) == '0);
  a_aged_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |level_req[0] |-> !older_waiting);
  a_class_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   |o_grant && level_req[0] == '0 |-> !higher_waiting);
  a_reload_without_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grant_reload |-> (level_req[0] == '0) && (o_grant & in_credit) == '0);
`endif

endmodule
