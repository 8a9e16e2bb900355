// Tree pseudo-LRU: masked victim pick and touch update
`include "gha_defs.vh"

// Node n of the tree has children 2n+1 (lower ways) and 2n+2 (upper ways).
// A node bit of 1 sends the victim search to the upper half. The search
// follows the node bits but turns to the other half whenever the preferred
// half holds no candidate, so any nonempty candidate mask yields a victim.
// Touching a way points every node on its path away from it.
module gha_plru #(
    parameter WAYS = 16
) (
    input  wire [        WAYS-2:0] tree,
    input  wire [        WAYS-1:0] candidates,
    output wire [        WAYS-1:0] victim,
    output wire                    victim_valid,
    input  wire [$clog2(WAYS)-1:0] touch_way,
    output wire [        WAYS-2:0] touch_tree
);

  localparam LEVELS = $clog2(WAYS);
  localparam NODES = 2 * WAYS - 1;

  // candidates below each node, leaves last
  wire [NODES-1:0] any_below;
  wire [NODES-1:0] selected;
  wire [ WAYS-2:0] go_upper;

  genvar node;
  generate
    for (node = 0; node < WAYS; node = node + 1) begin : g_leaf
      assign any_below[WAYS-1+node] = candidates[node];
    end

    for (node = 0; node < WAYS - 1; node = node + 1) begin : g_node
      assign any_below[node] = any_below[2*node+1] | any_below[2*node+2];
      assign go_upper[node] = any_below[2*node+2] & (tree[node] | ~any_below[2*node+1]);
      assign selected[2*node+1] = selected[node] & ~go_upper[node];
      assign selected[2*node+2] = selected[node] & go_upper[node];
    end
  endgenerate

  assign selected[0] = any_below[0];
  assign victim = selected[NODES-1:WAYS-1];
  assign victim_valid = any_below[0];

  // touch update
  genvar level;
  genvar position;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (position = 0; position < (1 << level); position = position + 1) begin : g_position
        localparam NODE = (1 << level) - 1 + position;
        wire on_path;
        if (level == 0) begin : g_root
          assign on_path = 1'b1;
        end else begin : g_inner
          assign on_path = (touch_way[LEVELS-1:LEVELS-level] == position);
        end
        assign touch_tree[NODE] = on_path ? ~touch_way[LEVELS-1-level] : tree[NODE];
      end
    end
  endgenerate

endmodule
