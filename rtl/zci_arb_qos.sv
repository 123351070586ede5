// QoS pick for one slice

module zci_arb_qos
  import zci_pkg::*;
#(
    parameter int N = 16,
    parameter int CLASSES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [N-1:0]                      i_eligible,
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
  typedef logic [QOS_WEIGHT_W-1:0] weight_t;

  vec_t                  mask_r;
  vec_t                  mask_nxt;
  weight_t [      N-1:0] credit_r;
  weight_t [      N-1:0] credit_nxt;
  vec_t                  in_credit;
  vec_t    [ LEVELS-1:0] level_req;
  vec_t    [ LEVELS-1:0] level_pick;
  logic    [ LEVELS-1:0] level_any;
  logic    [ LEVELS-1:0] level_win;
  logic    [CLASS_W-1:0] grant_class;
  logic                  grant_reload;

  // First request at or above the pointer, else the first at all
  function automatic vec_t pick_from(vec_t req, vec_t mask);
    vec_t masked;
    vec_t first_masked;
    vec_t first_any;
    masked       = req & mask;
    first_masked = masked & ~(masked - 1'b1);
    first_any    = req & ~(req - 1'b1);
    return (|masked) ? first_masked : first_any;
  endfunction

  // Sort eligible sources into levels, aged first, then by class with credit ahead
  always_comb begin
    for (int i = 0; i < N; i++) in_credit[i] = credit_r[i] != '0;
    level_req[0] = i_eligible & i_aged;
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < N; i++) begin
        level_req[1+2*c][i] = i_eligible[i] && !i_aged[i] &&
            i_class[i] == CLASS_W'(CLASSES - 1 - c) && in_credit[i];
        level_req[2+2*c][i] = i_eligible[i] && !i_aged[i] &&
            i_class[i] == CLASS_W'(CLASSES - 1 - c) && !in_credit[i];
      end
    end
  end

  // Oldest request, the one with no older request beside it
  function automatic vec_t pick_oldest(vec_t req, vec_t [N-1:0] older);
    vec_t oldest;
    for (int i = 0; i < N; i++) oldest[i] = req[i] && (req & older[i]) == '0;
    return oldest;
  endfunction

  // Pick within every level in parallel, then keep the highest level that has a request.
  // Aged requests go oldest first, because a pointer shared with the other levels can
  // skip a request that competes only now and then for as long as it waits.
  always_comb begin
    level_pick[0] = pick_oldest(level_req[0], i_older);
    for (int l = 1; l < LEVELS; l++) level_pick[l] = pick_from(level_req[l], mask_r);
    for (int l = 0; l < LEVELS; l++) level_any[l] = |level_req[l];
    level_win = level_any & ~(level_any - 1'b1);
    o_grant   = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (level_win[l]) o_grant = level_pick[l];
    end
  end

  // Describe the grant for the credit update
  always_comb begin
    grant_reload = 1'b0;
    grant_class  = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (level_win[1+2*c] || level_win[2+2*c]) grant_class = CLASS_W'(CLASSES - 1 - c);
      if (level_win[2+2*c]) grant_reload = 1'b1;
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
  logic higher_waiting;
  logic older_waiting;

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
      if (i_eligible[i] && !i_aged[i] && i_class[i] > grant_class) higher_waiting = 1'b1;
    end
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_eligible) == '0);
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_eligible |-> |o_grant);
  a_aged_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   |(i_eligible & i_aged) |-> (o_grant & ~i_aged) == '0);
  a_aged_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_win[0] |-> !older_waiting);
  a_class_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   |o_grant && !level_win[0] |-> !higher_waiting);
  a_reload_without_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grant_reload |-> (level_req[0] == '0) && (o_grant & in_credit) == '0);
`endif

endmodule
