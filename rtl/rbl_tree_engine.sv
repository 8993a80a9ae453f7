// Boosted tree engine

module rbl_tree_engine
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                                   clk_i,
    // Assertions sample rst_ni in disable iff, which Verilator reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                   clear_i,
    input  logic                                   alloc_valid_i,
    input  alloc_t                                 alloc_i,
    input  logic                                   post_valid_i,
    input  post_t                                  post_i,
    input  logic         [1:0]                     bank_valid_i,
    input  logic         [1:0][  VersionWidth-1:0] bank_version_i,
    input  logic         [1:0][  TreeIndexWidth:0] tree_count_i,
    input  tree_header_t [1:0][  Cfg.MaxTrees-1:0] tree_table_i,
    output logic         [1:0]                     node_req_o,
    output logic         [1:0]                     node_bank_o,
    output logic         [1:0][NodeIndexWidth-1:0] node_addr_o,
    input  logic         [1:0][     NodeWidth-1:0] node_data_i,
    output logic                                   verdict_valid_o,
    output verdict_t                               verdict_o
);

  localparam int unsigned Slots = Cfg.Slots;
  localparam int unsigned Trees = Cfg.MaxTrees;
  localparam int unsigned Features = Cfg.MaxFeatures;
  localparam int unsigned Lanes = 2;
  localparam int unsigned TreeWidth = $clog2(Trees);
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned AccWidth = 24;
  localparam int unsigned SpanWidth = NodeIndexWidth + 1;

  typedef logic [TreeWidth-1:0] tree_t;
  typedef logic [Trees-1:0] trees_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  // Bits of the tree index, one mask per index bit
  function automatic logic [TreeWidth-1:0][Trees-1:0] index_masks();
    logic [TreeWidth-1:0][Trees-1:0] masks;
    for (int b = 0; b < TreeWidth; b++) begin
      for (int t = 0; t < Trees; t++) begin
        masks[b][t] = ((t >> b) & 1) == 1;
      end
    end
    return masks;
  endfunction

  localparam logic [TreeWidth-1:0][Trees-1:0] IndexMask = index_masks();

  // Slot state
  logic [Slots-1:0] active_q;
  logic [Slots-1:0] bank_q;
  logic [Slots-1:0] no_model_q;
  version_t version_q[Slots];
  logic [Slots-1:0][Features-1:0] posted_q;
  feature_t value_q[Slots][Features];
  acc_t acc_q[Slots][NumClasses];

  // Tree states, one vector per slot and state
  // A tree that is in none of the three vectors is done.
  trees_t ready_q[Slots];
  trees_t ready_d[Slots];
  trees_t busy_q[Slots];
  trees_t busy_d[Slots];
  trees_t blocked_q[Slots];
  trees_t blocked_d[Slots];
  trees_t lane_q[Slots];
  node_index_t node_q[Slots][Trees];
  feature_index_t wait_q[Slots][Trees];

  // Age queue, oldest at position 0
  typedef struct packed {
    slot_t [Slots-1:0] order;
    logic [CountWidth-1:0] count;
  } queue_t;

  queue_t queue_q;

  // Lane issue and evaluation
  logic [Lanes-1:0] pick_valid;
  slot_t pick_slot[Lanes];
  trees_t pick_onehot[Lanes];
  tree_t pick_tree[Lanes];
  logic [Lanes-1:0] eval_valid_q;
  slot_t eval_slot_q[Lanes];
  tree_t eval_tree_q[Lanes];
  trees_t eval_onehot_q[Lanes];

  node_internal_t eval_internal[Lanes];
  node_leaf_t eval_leaf[Lanes];
  logic [Lanes-1:0] eval_is_leaf;
  logic [Lanes-1:0] eval_bypass;
  logic [Lanes-1:0] eval_posted;
  feature_t eval_value[Lanes];
  node_index_t eval_next[Lanes];
  class_t eval_class[Lanes];
  acc_t eval_score[Lanes];
  logic same_target;

  // Wake and start
  trees_t wake;
  trees_t start_ready;
  logic [Trees:0] start_span;

  // Retire
  logic [Slots-1:0] all_done;
  slot_t head_slot;
  logic retire;
  score_t [NumClasses-1:0] retire_score;

  logic post_live;
  logic unused_table;
  logic unused_span;

  // Saturate an accumulator to the score range
  function automatic score_t saturate(acc_t value);
    if (value > acc_t'(32767)) begin
      return score_t'(32767);
    end else if (value < -acc_t'(32768)) begin
      return score_t'(-32768);
    end
    return score_t'(value);
  endfunction

  assign post_live = post_valid_i
                   & (active_q[post_i.slot] | (alloc_valid_i & (alloc_i.slot == post_i.slot)));

  // Pick the oldest slot with a ready tree in the lane, then its lowest tree
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      trees_t lane_mask[Slots];
      trees_t vector;
      for (int s = 0; s < Slots; s++) begin
        lane_mask[s] = ready_q[s] & ((lane == 0) ? ~lane_q[s] : lane_q[s]);
      end
      pick_valid[lane] = 1'b0;
      pick_slot[lane]  = '0;
      for (int p = 0; p < Slots; p++) begin
        if (!pick_valid[lane] && (p < int'(queue_q.count))
            && (lane_mask[queue_q.order[p]] != '0)) begin
          pick_valid[lane] = 1'b1;
          pick_slot[lane]  = queue_q.order[p];
        end
      end
      vector = lane_mask[pick_slot[lane]];
      pick_onehot[lane] = vector & (~vector + trees_t'(1));
      for (int b = 0; b < TreeWidth; b++) begin
        pick_tree[lane][b] = |(pick_onehot[lane] & IndexMask[b]);
      end
    end
  end

  // Issue node reads
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      node_req_o[lane]  = pick_valid[lane];
      node_bank_o[lane] = bank_q[pick_slot[lane]];
      node_addr_o[lane] = node_q[pick_slot[lane]][pick_tree[lane]];
    end
  end

  // Evaluate the node words of the previous cycle
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      slot_t slot;
      tree_t tree;
      slot = eval_slot_q[lane];
      tree = eval_tree_q[lane];
      eval_internal[lane] = node_internal_t'(node_data_i[lane]);
      eval_leaf[lane] = node_leaf_t'(node_data_i[lane]);
      eval_is_leaf[lane] = eval_internal[lane].leaf;
      eval_bypass[lane] = post_valid_i && (post_i.slot == slot)
                        && (post_i.feature == eval_internal[lane].feature);
      eval_posted[lane] = posted_q[slot][eval_internal[lane].feature] | eval_bypass[lane];
      eval_value[lane] = eval_bypass[lane] ? post_i.value
                                           : value_q[slot][eval_internal[lane].feature];
      if ($signed(eval_value[lane]) < $signed(eval_internal[lane].threshold)) begin
        eval_next[lane] = node_q[slot][tree] + node_index_t'(1);
      end else begin
        eval_next[lane] = node_q[slot][tree] + node_index_t'(eval_internal[lane].right);
      end
      eval_class[lane] = tree_table_i[bank_q[slot]][tree].class_id;
      eval_score[lane] = acc_t'($signed(eval_leaf[lane].score));
    end
  end

  // Find the trees of the posted slot that wait for the posted feature
  always_comb begin
    wake = '0;
    if (post_valid_i && (blocked_q[post_i.slot] != '0)) begin
      for (int t = 0; t < Trees; t++) begin
        wake[t] = blocked_q[post_i.slot][t] && (wait_q[post_i.slot][t] == post_i.feature);
      end
    end
  end

  assign start_span  = ((Trees + 1)'(1) << tree_count_i[alloc_i.bank]) - (Trees + 1)'(1);
  assign start_ready = alloc_i.model_valid ? trees_t'(start_span) : '0;

  // Update tree states
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      ready_d[s] = ready_q[s];
      busy_d[s] = busy_q[s];
      blocked_d[s] = blocked_q[s];
    end

    // Wake trees blocked on the posted feature
    ready_d[post_i.slot]   = ready_d[post_i.slot] | wake;
    blocked_d[post_i.slot] = blocked_d[post_i.slot] & ~wake;

    for (int lane = 0; lane < Lanes; lane++) begin
      // Mark issued trees in flight
      if (pick_valid[lane]) begin
        ready_d[pick_slot[lane]] = ready_d[pick_slot[lane]] & ~pick_onehot[lane];
        busy_d[pick_slot[lane]]  = busy_d[pick_slot[lane]] | pick_onehot[lane];
      end

      // Apply evaluated nodes
      if (eval_valid_q[lane]) begin
        busy_d[eval_slot_q[lane]] = busy_d[eval_slot_q[lane]] & ~eval_onehot_q[lane];
        if (!eval_is_leaf[lane] && eval_posted[lane]) begin
          ready_d[eval_slot_q[lane]] = ready_d[eval_slot_q[lane]] | eval_onehot_q[lane];
        end else if (!eval_is_leaf[lane]) begin
          blocked_d[eval_slot_q[lane]] = blocked_d[eval_slot_q[lane]] | eval_onehot_q[lane];
        end
      end
    end

    // Start every tree of an allocated slot at its root
    if (alloc_valid_i) begin
      ready_d[alloc_i.slot] = start_ready;
      busy_d[alloc_i.slot] = '0;
      blocked_d[alloc_i.slot] = '0;
    end

    // Drop every tree on a clear
    if (clear_i) begin
      ready_d = '{default: '0};
      busy_d = '{default: '0};
      blocked_d = '{default: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '{default: '0};
      busy_q <= '{default: '0};
      blocked_q <= '{default: '0};
    end else begin
      ready_q <= ready_d;
      busy_q <= busy_d;
      blocked_q <= blocked_d;
    end
  end

  // Pointers, lanes and wait features are qualified by the state
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (eval_valid_q[lane] && !eval_is_leaf[lane]) begin
        if (eval_posted[lane]) begin
          node_q[eval_slot_q[lane]][eval_tree_q[lane]] <= eval_next[lane];
        end else begin
          wait_q[eval_slot_q[lane]][eval_tree_q[lane]] <= eval_internal[lane].feature;
        end
      end
    end
    if (alloc_valid_i) begin
      for (int t = 0; t < Trees; t++) begin
        node_q[alloc_i.slot][t] <= tree_table_i[alloc_i.bank][t].root;
        lane_q[alloc_i.slot][t] <= tree_table_i[alloc_i.bank][t].lane;
      end
    end
  end

  // Track evaluations one cycle behind the issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= '0;
    end else if (clear_i) begin
      eval_valid_q <= '0;
    end else begin
      eval_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      eval_slot_q[lane]   <= pick_slot[lane];
      eval_tree_q[lane]   <= pick_tree[lane];
      eval_onehot_q[lane] <= pick_onehot[lane];
    end
  end

  // Store posted features
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q <= '0;
    end else if (clear_i) begin
      posted_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        posted_q[alloc_i.slot] <= '0;
      end
      if (post_live) begin
        posted_q[post_i.slot][post_i.feature] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_live) begin
      value_q[post_i.slot][post_i.feature] <= post_i.value;
    end
  end

  // Accumulate leaf scores, both lanes into one class when they meet
  assign same_target = (eval_slot_q[0] == eval_slot_q[1]) && (eval_class[0] == eval_class[1]);

  always_ff @(posedge clk_i) begin
    logic [Lanes-1:0] add;
    add = eval_valid_q & eval_is_leaf;
    if (&add && same_target) begin
      acc_q[eval_slot_q[0]][eval_class[0]] <= acc_q[eval_slot_q[0]][eval_class[0]]
                                            + eval_score[0] + eval_score[1];
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (add[lane]) begin
          acc_q[eval_slot_q[lane]][eval_class[lane]] <= acc_q[eval_slot_q[lane]][eval_class[lane]]
                                                      + eval_score[lane];
        end
      end
    end
    if (alloc_valid_i) begin
      for (int k = 0; k < NumClasses; k++) begin
        acc_q[alloc_i.slot][k] <= '0;
      end
    end
  end

  // Retire the oldest slot once all its trees are done
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      all_done[s] = ((ready_q[s] | busy_q[s] | blocked_q[s]) == '0);
    end
  end

  assign head_slot = queue_q.order[0];
  assign retire = (queue_q.count != '0) && (no_model_q[head_slot] || all_done[head_slot]);

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      retire_score[k] = saturate(acc_q[head_slot][k]);
    end
  end

  // Keep slots and the age queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      queue_q  <= '0;
    end else if (clear_i) begin
      active_q <= '0;
      queue_q  <= '0;
    end else begin
      logic [CountWidth-1:0] count;
      count = queue_q.count;

      // Pop the head
      if (retire) begin
        active_q[head_slot] <= 1'b0;
        for (int p = 0; p < Slots - 1; p++) begin
          queue_q.order[p] <= queue_q.order[p+1];
        end
        count = count - 1'b1;
      end

      // Push the allocated slot at the tail
      if (alloc_valid_i) begin
        active_q[alloc_i.slot] <= 1'b1;
        queue_q.order[count]   <= alloc_i.slot;
        count = count + 1'b1;
      end
      queue_q.count <= count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      no_model_q <= '0;
      for (int s = 0; s < Slots; s++) begin
        version_q[s] <= '0;
      end
    end else if (alloc_valid_i) begin
      bank_q[alloc_i.slot] <= alloc_i.bank;
      no_model_q[alloc_i.slot] <= !alloc_i.model_valid;
      version_q[alloc_i.slot] <= alloc_i.model_valid ? bank_version_i[alloc_i.bank] : '0;
    end
  end

  // Argmax and margin
  rbl_tree_verdict u_verdict (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .in_valid_i     (retire),
      .in_slot_i      (head_slot),
      .in_no_model_i  (no_model_q[head_slot]),
      .in_version_i   (version_q[head_slot]),
      .in_score_i     (retire_score),
      .verdict_valid_o(verdict_valid_o),
      .verdict_o      (verdict_o)
  );

  // Header fields the engine does not use
  assign unused_table = ^tree_table_i;
  assign unused_span  = start_span[Trees];

  // Assertions
`ifndef SYNTHESIS
  logic blocked_on_posted;
  logic idle_not_done;
  logic [Lanes-1:0] read_outside_tree;
  logic [Lanes-1:0] read_invalid_bank;
  logic [Lanes-1:0] eval_not_busy;
  logic state_overlap;

  // Check every blocked tree in the cycles where a post or a walk can change it
  always_comb begin
    blocked_on_posted = 1'b0;
    idle_not_done = 1'b0;
    state_overlap = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if ((post_valid_i || (eval_valid_q != '0)) && (blocked_q[s] != '0)) begin
        for (int t = 0; t < Trees; t++) begin
          if (blocked_q[s][t] && posted_q[s][wait_q[s][t]]) begin
            blocked_on_posted = 1'b1;
          end
        end
      end
      if (!active_q[s] && ((ready_q[s] | busy_q[s] | blocked_q[s]) != '0)) begin
        idle_not_done = 1'b1;
      end
      if (((ready_q[s] & busy_q[s]) | (ready_q[s] & blocked_q[s]) | (busy_q[s] & blocked_q[s]))
          != '0) begin
        state_overlap = 1'b1;
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [SpanWidth-1:0] root;
      logic [SpanWidth-1:0] nodes;
      root = SpanWidth'(tree_table_i[node_bank_o[lane]][pick_tree[lane]].root);
      nodes = SpanWidth'(tree_table_i[node_bank_o[lane]][pick_tree[lane]].nodes);
      read_outside_tree[lane] = node_req_o[lane]
                              && ((SpanWidth'(node_addr_o[lane]) < root)
                                  || (SpanWidth'(node_addr_o[lane]) >= root + nodes));
      read_invalid_bank[lane] = node_req_o[lane] && !bank_valid_i[node_bank_o[lane]];
      eval_not_busy[lane] = eval_valid_q[lane]
                          && ((busy_q[eval_slot_q[lane]] & eval_onehot_q[lane]) == '0);
    end
  end

  a_one_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !state_overlap);

  a_never_blocked_on_posted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !blocked_on_posted);

  a_idle_slot_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_not_done);

  a_read_inside_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_outside_tree == '0);

  a_read_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_invalid_bank == '0);

  a_eval_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_not_busy == '0);

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> !active_q[alloc_i.slot] && (32'(alloc_i.slot) < Slots));

  a_alloc_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && alloc_i.model_valid |-> bank_valid_i[alloc_i.bank]);

  a_post_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_valid_i && active_q[post_i.slot] && !(alloc_valid_i && alloc_i.slot == post_i.slot)
    |-> !posted_q[post_i.slot][post_i.feature]);

  a_queue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_q.count) == 32'($countones(
      active_q
  )));

  a_retire_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> active_q[head_slot]);

  a_lanes_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &pick_valid |-> (pick_slot[0] != pick_slot[1]) || (pick_tree[0] != pick_tree[1]));

  logic queue_repeat;
  logic [Lanes-1:0] lane_work;
  logic [Lanes-1:0] lane_passed_older;

  // Find repeated slots in the age queue and lanes that skip or idle past ready work
  always_comb begin
    queue_repeat = 1'b0;
    for (int p = 0; p < Slots; p++) begin
      for (int q = p + 1; q < Slots; q++) begin
        if ((q < int'(queue_q.count)) && (queue_q.order[p] == queue_q.order[q])) begin
          queue_repeat = 1'b1;
        end
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      logic older;
      lane_work[lane] = 1'b0;
      lane_passed_older[lane] = 1'b0;
      older = 1'b1;
      for (int p = 0; p < Slots; p++) begin
        trees_t mask;
        mask = ready_q[queue_q.order[p]] & ((lane == 0) ? ~lane_q[queue_q.order[p]]
                                                        : lane_q[queue_q.order[p]]);
        if (p < int'(queue_q.count)) begin
          if (mask != '0) begin
            lane_work[lane] = 1'b1;
            if (older && (pick_slot[lane] != queue_q.order[p])) begin
              lane_passed_older[lane] = 1'b1;
            end
            older = 1'b0;
          end
        end
      end
    end
  end

  a_queue_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_repeat);

  // Verdicts leave in allocation order, one per retired slot
  a_verdict_follows_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    retire |-> ##2 verdict_valid_o && (verdict_o.slot == $past(
      head_slot, 2
  )));

  a_verdict_from_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) verdict_valid_o |-> $past(
      retire, 2
  ));

  a_retire_frees_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) retire |=> !active_q[$past(
      head_slot
  )] && (32'(queue_q.count) == 32'($past(
      queue_q.count
  )) - 1 + 32'($past(
      alloc_valid_i
  ))));

  // A lane never idles or passes the oldest slot while a tree of the lane is ready
  a_lane_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid == lane_work);

  a_lane_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_passed_older == '0);

  a_head_retires_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (queue_q.count != '0) && all_done[head_slot] |-> retire);

  cp_walk_post_lane0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    eval_valid_q[0] && !eval_is_leaf[0] && eval_bypass[0]);

  cp_walk_post_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    eval_valid_q[1] && !eval_is_leaf[1] && eval_bypass[1]);
`endif

endmodule
