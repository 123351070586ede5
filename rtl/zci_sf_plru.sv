// Filter pseudo-LRU tree

module zci_sf_plru
  import zci_pkg::*;
(
    input  logic    [SF_LRU_W-1:0] i_tree,
    input  logic    [ SF_WAYS-1:0] i_eligible,
    output logic                   o_victim_valid,
    output sf_way_t                o_victim_way,
    input  sf_way_t                i_touch_way,
    output logic    [SF_LRU_W-1:0] o_touch_tree,
    output logic    [SF_LRU_W-1:0] o_touch_mask
);

  // Nodes are kept in heap order: node n has children 2n+1 and 2n+2, and the
  // leaf of way w is node SF_LRU_W + w. A tree bit of 1 points at the right child.
  localparam int NODES = SF_LRU_W + SF_WAYS;
  localparam int NODE_W = $clog2(NODES);
  localparam int TREE_W = $clog2(SF_LRU_W);

  logic [NODES-1:0] avail;

  // Mark subtrees that hold an eligible way
  always_comb begin
    avail = '0;
    avail[NODES-1:SF_LRU_W] = i_eligible;
    for (int n = SF_LRU_W - 1; n >= 0; n--) begin
      avail[n] = avail[2*n+1] | avail[2*n+2];
    end
  end

  assign o_victim_valid = avail[0];

  // Walk from the root, turning away from an empty subtree
  always_comb begin
    logic [NODE_W-1:0] node;
    logic              right;
    node = '0;
    for (int level = 0; level < SF_WAY_W; level++) begin
      if (i_tree[node[TREE_W-1:0]]) right = avail[2*node+2] || !avail[2*node+1];
      else right = !avail[2*node+1] && avail[2*node+2];
      node = (node << 1) + NODE_W'(1) + NODE_W'(right);
    end
    o_victim_way = sf_way_t'(node - NODE_W'(SF_LRU_W));
  end

  // Point every node on the touched way's path away from it
  always_comb begin
    logic [NODE_W-1:0] node;
    logic [NODE_W-1:0] parent;
    o_touch_tree = '0;
    o_touch_mask = '0;
    node = NODE_W'(SF_LRU_W) + NODE_W'(i_touch_way);
    for (int level = 0; level < SF_WAY_W; level++) begin
      parent = (node - NODE_W'(1)) >> 1;
      o_touch_mask[parent[TREE_W-1:0]] = 1'b1;
      o_touch_tree[parent[TREE_W-1:0]] = node[0];
      node = parent;
    end
  end

endmodule
