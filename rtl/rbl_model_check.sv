// Model image node structure check

module rbl_model_check
  import rbl_pkg::*;
#(
    parameter int unsigned Features = 64,
    parameter int unsigned SumWidth = 10
) (
    input  logic                                             clk_i,
    // Assertions sample rst_ni in disable iff, which Verilator reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                             start_i,
    input  logic                                             valid_i,
    input  logic                                             lane_i,
    input  logic                                             tree_start_i,
    input  logic                                             tree_last_i,
    input  node_index_t                                      index_i,
    input  node_t                                            data_i,
    input  logic         [FeatureIndexWidth:0]               feature_count_i,
    input  logic         [       Features-1:0]               post_rr_i,
    output logic                                             fail_o,
    output load_reason_e                                     reason_o,
    output logic         [                1:0][SumWidth-1:0] full_o,
    output logic         [                1:0][SumWidth-1:0] post_o
);

  localparam int unsigned StackDepth = MaxTreeDepth + 1;
  localparam int unsigned DepthWidth = 3;
  localparam int unsigned PointerWidth = $clog2(StackDepth + 1);
  localparam int unsigned SpanWidth = NodeIndexWidth + 1;
  localparam logic [DepthWidth-1:0] DepthLimit = DepthWidth'(MaxTreeDepth + 1);

  typedef logic [DepthWidth-1:0] depth_t;

  // Open node with its right child, its children's depth and the shallowest post-RR test above them
  typedef struct packed {
    logic [SpanWidth-1:0] right;
    depth_t depth;
    logic post_valid;
    depth_t post_depth;
  } frame_t;

  frame_t stack_q[StackDepth];

  // Walk position and depth sums
  typedef struct packed {
    logic [PointerWidth-1:0] pointer;
    depth_t depth;
    logic post_valid;
    depth_t post_depth;
    depth_t tree_depth;
    depth_t tree_post;
    logic [1:0][SumWidth-1:0] full;
    logic [1:0][SumWidth-1:0] post;
  } walk_state_t;

  walk_state_t state_q;

  node_internal_t internal;
  node_leaf_t leaf;
  logic unused_values;
  logic [PointerWidth-1:0] pointer;
  depth_t depth;
  logic post_valid;
  depth_t post_depth;
  depth_t tree_depth;
  depth_t tree_post;
  depth_t leaf_walk;
  frame_t top;
  frame_t push;
  logic reserved_set;

  logic do_push;
  logic do_pop;
  logic do_close;
  depth_t tree_depth_next;
  depth_t tree_post_next;
  logic [1:0][SumWidth-1:0] full_next;
  logic [1:0][SumWidth-1:0] post_next;

  assign internal = node_internal_t'(data_i);
  assign leaf = node_leaf_t'(data_i);
  assign unused_values = ^{internal.threshold, leaf.leaf, leaf.score};

  // Take the path state of this node, fresh at a tree root
  always_comb begin
    if (tree_start_i) begin
      pointer = '0;
      depth = '0;
      post_valid = 1'b0;
      post_depth = '0;
      tree_depth = '0;
      tree_post = '0;
    end else begin
      pointer = state_q.pointer;
      depth = state_q.depth;
      post_valid = state_q.post_valid;
      post_depth = state_q.post_depth;
      tree_depth = state_q.tree_depth;
      tree_post = state_q.tree_post;
    end
  end

  assign top = (pointer != '0) ? stack_q[pointer-1'b1] : '0;
  assign reserved_set = internal.leaf ? (leaf.reserved != '0) : (internal.reserved != '0);
  assign leaf_walk = depth - post_depth + depth_t'(1);

  // Frame pushed by an internal node for its children
  always_comb begin
    push.right = SpanWidth'(index_i) + SpanWidth'(internal.right);
    push.depth = depth + depth_t'(1);
    if (post_valid) begin
      push.post_valid = 1'b1;
      push.post_depth = post_depth;
    end else begin
      push.post_valid = post_rr_i[internal.feature];
      push.post_depth = depth;
    end
  end

  // Check the node in table order of the reasons
  always_comb begin
    fail_o   = 1'b0;
    reason_o = LoadOk;
    do_push  = 1'b0;
    do_pop   = 1'b0;
    do_close = 1'b0;
    if (valid_i) begin
      if (depth >= DepthLimit) begin
        fail_o   = 1'b1;
        reason_o = LoadTooDeep;
      end else if (reserved_set) begin
        fail_o   = 1'b1;
        reason_o = LoadBadChild;
      end else if (!internal.leaf) begin
        if ({1'b0, internal.feature} >= feature_count_i) begin
          fail_o   = 1'b1;
          reason_o = LoadBadFeature;
        end else if (tree_last_i) begin
          fail_o   = 1'b1;
          reason_o = LoadBadChild;
        end else begin
          do_push = 1'b1;
        end
      end else if (pointer == '0) begin
        if (!tree_last_i) begin
          fail_o   = 1'b1;
          reason_o = LoadUnclosed;
        end else begin
          do_close = 1'b1;
        end
      end else if ((top.right != SpanWidth'(index_i) + SpanWidth'(1)) || tree_last_i) begin
        fail_o   = 1'b1;
        reason_o = LoadBadChild;
      end else begin
        do_pop = 1'b1;
      end
    end
  end

  // Deepest leaf and longest walk from a post-RR test in this tree
  always_comb begin
    depth_t new_depth;
    depth_t new_post;
    new_depth = tree_depth;
    new_post  = tree_post;
    if (internal.leaf) begin
      if (depth > new_depth) begin
        new_depth = depth;
      end
      if (post_valid && (leaf_walk > new_post)) begin
        new_post = leaf_walk;
      end
    end
    full_next = state_q.full;
    post_next = state_q.post;
    if (do_close) begin
      full_next[lane_i] = state_q.full[lane_i] + SumWidth'(new_depth) + SumWidth'(1);
      post_next[lane_i] = state_q.post[lane_i] + SumWidth'(new_post);
    end
    tree_depth_next = new_depth;
    tree_post_next  = new_post;
  end

  // Keep the stack and the path of the next node
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (start_i) begin
      state_q <= '0;
    end else if (do_push) begin
      stack_q[pointer] <= push;
      state_q.pointer <= pointer + 1'b1;
      state_q.depth <= push.depth;
      state_q.post_valid <= push.post_valid;
      state_q.post_depth <= push.post_depth;
      state_q.tree_depth <= tree_depth_next;
      state_q.tree_post <= tree_post_next;
    end else if (do_pop) begin
      state_q.pointer <= pointer - 1'b1;
      state_q.depth <= top.depth;
      state_q.post_valid <= top.post_valid;
      state_q.post_depth <= top.post_depth;
      state_q.tree_depth <= tree_depth_next;
      state_q.tree_post <= tree_post_next;
    end else if (do_close) begin
      state_q.pointer <= '0;
      state_q.full <= full_next;
      state_q.post <= post_next;
    end
  end

  assign full_o = state_q.full;
  assign post_o = state_q.post;

  // Assertions
`ifndef SYNTHESIS
  a_stack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(state_q.pointer) <= StackDepth);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_push |-> 32'(pointer) < StackDepth);

  a_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {do_push, do_pop, do_close, fail_o}
  ));
`endif

endmodule
