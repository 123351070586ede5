// Tracker decision copies

module zci_trk_fanout
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter  int TRACKERS = NUM_TRK,
    localparam int GROUPS   = (TRACKERS + (1 << CMD_GROUP_W) - 1) >> CMD_GROUP_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decisions
    input logic     [CMD_SRCS-1:0] i_cmd_valid,
    input trk_cmd_t                i_cmd      [CMD_SRCS],
    input port_t                   i_lkp_port,

    // One copy of each decision per group of entries
    output trk_cmd_t [  GROUPS-1:0] o_lkp_cmd,
    output trk_cmd_t [  GROUPS-1:0] o_victim_cmd,
    output trk_cmd_t [  GROUPS-1:0] o_snoop_cmd,
    output logic     [CMD_SRCS-1:0] o_sel       [TRACKERS],

    // Snoop decided by the registered lookup decision, which its entry does not show yet
    output logic  o_lkp_snoop,
    output port_t o_lkp_snoop_port
);

  logic     [GROUPS-1:0] lkp_cmd_valid_r;
  trk_cmd_t [GROUPS-1:0] lkp_cmd_r;
  logic     [GROUPS-1:0] victim_valid_copy;
  trk_cmd_t [GROUPS-1:0] victim_cmd_copy;
  logic     [GROUPS-1:0] snoop_valid_copy;
  trk_cmd_t [GROUPS-1:0] snoop_cmd_copy;
  logic                  lkp_cmd_snoop_r;
  port_t                 lkp_cmd_port_r;

  // Give each group of entries its own copy of the victim and snoop result decisions. Both
  // depend on this cycle's inputs, the victim decision on the allocation and the snoop
  // result on the state of the tracker it names, so one net of either into all 64 entries
  // is too slow for the cycle. A copy is cleared outside its own group so that synthesis
  // cannot merge the copies back into one net of fanout 64. The entry selects also come
  // from the copies, so that no field of either decision reaches every entry.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      victim_valid_copy[g] = i_cmd_valid[CMD_VICTIM] && in_group(i_cmd[CMD_VICTIM].trk, trk_t'(g));
      snoop_valid_copy[g]  = i_cmd_valid[CMD_SNOOP] && in_group(i_cmd[CMD_SNOOP].trk, trk_t'(g));
      victim_cmd_copy[g]   = group_cmd(i_cmd[CMD_VICTIM], trk_t'(g));
      snoop_cmd_copy[g]    = group_cmd(i_cmd[CMD_SNOOP], trk_t'(g));
    end
  end

  // Register the lookup decision before it reaches the entries, one copy per group of
  // entries and cleared outside that group as above. The direct memory read and snoop
  // still leave from the decision itself, and the entries apply it in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_cmd_valid_r <= '0;
      lkp_cmd_snoop_r <= 1'b0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        lkp_cmd_valid_r[g] <= i_cmd_valid[CMD_LKP] && in_group(i_cmd[CMD_LKP].trk, trk_t'(g));
      end
      lkp_cmd_snoop_r <= i_cmd_valid[CMD_LKP] && i_cmd[CMD_LKP].snoop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) lkp_cmd_r[g] <= group_cmd(i_cmd[CMD_LKP], trk_t'(g));
    lkp_cmd_port_r <= i_lkp_port;
  end

  // Select the entry that each decision names
  for (genvar t = 0; t < TRACKERS; t++) begin : g_sel
    assign o_sel[t][CMD_LKP] = lkp_cmd_valid_r[t>>CMD_GROUP_W] &&
        lkp_cmd_r[t>>CMD_GROUP_W].trk == trk_t'(t);
    assign o_sel[t][CMD_VICTIM] = victim_valid_copy[t>>CMD_GROUP_W] &&
        victim_cmd_copy[t>>CMD_GROUP_W].trk == trk_t'(t);
    assign o_sel[t][CMD_SNOOP] = snoop_valid_copy[t>>CMD_GROUP_W] &&
        snoop_cmd_copy[t>>CMD_GROUP_W].trk == trk_t'(t);
  end

  assign o_lkp_cmd        = lkp_cmd_r;
  assign o_victim_cmd     = victim_cmd_copy;
  assign o_snoop_cmd      = snoop_cmd_copy;
  assign o_lkp_snoop      = lkp_cmd_snoop_r;
  assign o_lkp_snoop_port = lkp_cmd_port_r;

`ifndef SYNTHESIS
  for (genvar t = 0; t < TRACKERS; t++) begin : g_copy
    a_victim_copy_equal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_sel[t][CMD_VICTIM] |-> victim_cmd_copy[t>>CMD_GROUP_W] == i_cmd[CMD_VICTIM]);
    a_snoop_copy_equal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_sel[t][CMD_SNOOP] |-> snoop_cmd_copy[t>>CMD_GROUP_W] == i_cmd[CMD_SNOOP]);
  end
  for (genvar t = 0; t < TRACKERS; t++) begin : g_sel_check
    a_victim_sel_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_sel[t][CMD_VICTIM] == (i_cmd_valid[CMD_VICTIM] &&
                     i_cmd[CMD_VICTIM].trk == trk_t'(t)));
    a_snoop_sel_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_sel[t][CMD_SNOOP] == (i_cmd_valid[CMD_SNOOP] &&
                     i_cmd[CMD_SNOOP].trk == trk_t'(t)));
  end
  a_lkp_cmd_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lkp_cmd_valid_r));
`endif

endmodule
