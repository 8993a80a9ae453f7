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
  logic [PointerWidth-1:0] pointer_q;
  depth_t depth_q;
  logic post_valid_q;
  depth_t post_depth_q;
  depth_t tree_depth_q;
  depth_t tree_post_q;
  logic [1:0][SumWidth-1:0] full_q;
  logic [1:0][SumWidth-1:0] post_q;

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
      pointer = pointer_q;
      depth = depth_q;
      post_valid = post_valid_q;
      post_depth = post_depth_q;
      tree_depth = tree_depth_q;
      tree_post = tree_post_q;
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
    full_next = full_q;
    post_next = post_q;
    if (do_close) begin
      full_next[lane_i] = full_q[lane_i] + SumWidth'(new_depth) + SumWidth'(1);
      post_next[lane_i] = post_q[lane_i] + SumWidth'(new_post);
    end
    tree_depth_next = new_depth;
    tree_post_next  = new_post;
  end

  // Keep the stack and the path of the next node
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      depth_q <= '0;
      post_valid_q <= 1'b0;
      post_depth_q <= '0;
      tree_depth_q <= '0;
      tree_post_q <= '0;
      full_q <= '0;
      post_q <= '0;
    end else if (start_i) begin
      pointer_q <= '0;
      depth_q <= '0;
      post_valid_q <= 1'b0;
      post_depth_q <= '0;
      tree_depth_q <= '0;
      tree_post_q <= '0;
      full_q <= '0;
      post_q <= '0;
    end else if (do_push) begin
      stack_q[pointer] <= push;
      pointer_q <= pointer + 1'b1;
      depth_q <= push.depth;
      post_valid_q <= push.post_valid;
      post_depth_q <= push.post_depth;
      tree_depth_q <= tree_depth_next;
      tree_post_q <= tree_post_next;
    end else if (do_pop) begin
      pointer_q <= pointer - 1'b1;
      depth_q <= top.depth;
      post_valid_q <= top.post_valid;
      post_depth_q <= top.post_depth;
      tree_depth_q <= tree_depth_next;
      tree_post_q <= tree_post_next;
    end else if (do_close) begin
      pointer_q <= '0;
      full_q <= full_next;
      post_q <= post_next;
    end
  end

  assign full_o = full_q;
  assign post_o = post_q;

  // Assertions
`ifndef SYNTHESIS
  a_stack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pointer_q) <= StackDepth);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_push |-> 32'(pointer) < StackDepth);

  a_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {do_push, do_pop, do_close, fail_o}
  ));
`endif

endmodule
