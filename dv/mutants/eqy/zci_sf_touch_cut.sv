// Filter touch path as stored in the side RAM

// The filter writes the tree bits through the side RAM mask, and the RAM keeps
// only masked bits, so this word is all that a later read can see of a touch.
module zci_sf_touch_cut
  import zci_pkg::*;
(
    input  logic    [SF_LRU_W-1:0] i_tree,
    input  logic    [ SF_WAYS-1:0] i_eligible,
    input  sf_way_t                i_touch_way,
    input  logic    [SF_LRU_W-1:0] i_stored,
    output logic                   o_victim_valid,
    output sf_way_t                o_victim_way,
    output logic    [SF_LRU_W-1:0] o_stored
);

  logic [SF_LRU_W-1:0] touch_tree;
  logic [SF_LRU_W-1:0] touch_mask;

  zci_sf_plru u_plru (
      .i_tree        (i_tree),
      .i_eligible    (i_eligible),
      .o_victim_valid(o_victim_valid),
      .o_victim_way  (o_victim_way),
      .i_touch_way   (i_touch_way),
      .o_touch_tree  (touch_tree),
      .o_touch_mask  (touch_mask)
  );

  assign o_stored = (i_stored & ~touch_mask) | (touch_tree & touch_mask);

endmodule
