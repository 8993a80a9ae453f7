// Tree engine proof harness

module rbl_tree_engine_formal
  import rbl_pkg::*;
  import rbl_formal_pkg::*;
#(
    parameter int unsigned Slots = 3,
    parameter int unsigned Depth = 2
) (
    input logic                          clk_i,
    input logic                          clear_i,
    input logic                          alloc_valid_i,
    input slot_t                         alloc_slot_i,
    input logic                          alloc_bank_i,
    input logic                          alloc_model_valid_i,
    input logic                          post_valid_i,
    input slot_t                         post_slot_i,
    input logic                          post_feature_i,
    input feature_t                      post_value_i,
    input logic     [1:0][NodeWidth-1:0] node_data_i
);

  localparam rbl_cfg_t Cfg = with_slots(Slots);
  localparam int unsigned Trees = Cfg.MaxTrees;
  localparam int unsigned Features = Cfg.MaxFeatures;
  localparam int unsigned Lanes = 2;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned TimerWidth = 6;

  logic [1:0] cycle_q = '0;
  logic rst_ni;

  // Model banks, fixed for the whole run
  logic [1:0] bank_valid_q;
  logic [1:0][VersionWidth-1:0] bank_version_q;
  logic [1:0][TreeIndexWidth:0] tree_count_q;
  tree_header_t [1:0][Trees-1:0] tree_table_q;

  alloc_t alloc;
  post_t post;
  logic [1:0] node_req;
  logic [1:0] node_bank;
  logic [1:0][NodeIndexWidth-1:0] node_addr;
  logic verdict_valid;
  verdict_t verdict;

  // Beats between allocation and verdict, oldest first
  slot_t [Slots-1:0] order_q;
  logic [CountWidth-1:0] count_q;
  logic [Slots-1:0] pending_q;
  logic [Slots-1:0] no_model_q;
  logic [Slots-1:0][Features-1:0] posted_q;
  logic [Slots-1:0][Trees-1:0][1:0] depth_q;
  logic [Slots-1:0] settled;

  // Trees read in the previous cycle
  logic [Lanes-1:0] read_valid_q;
  slot_t [Lanes-1:0] read_slot_q;
  logic [Lanes-1:0][$clog2(Trees)-1:0] read_tree_q;

  // Hold reset for the first cycle
  always_ff @(posedge clk_i) begin
    if (cycle_q != 2'd3) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_ni = (cycle_q != '0);

  // Keep the bank tables constant
  always_ff @(posedge clk_i) begin
    bank_valid_q   <= bank_valid_q;
    bank_version_q <= bank_version_q;
    tree_count_q   <= tree_count_q;
    tree_table_q   <= tree_table_q;
  end

  assign alloc.slot = alloc_slot_i;
  assign alloc.bank = alloc_bank_i;
  assign alloc.model_valid = alloc_model_valid_i;
  assign post.slot = post_slot_i;
  assign post.feature = feature_index_t'(post_feature_i);
  assign post.value = post_value_i;

  rbl_tree_engine #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_i        (alloc),
      .post_valid_i   (post_valid_i),
      .post_i         (post),
      .bank_valid_i   (bank_valid_q),
      .bank_version_i (bank_version_q),
      .tree_count_i   (tree_count_q),
      .tree_table_i   (tree_table_q),
      .node_req_o     (node_req),
      .node_bank_o    (node_bank),
      .node_addr_o    (node_addr),
      .node_data_i    (node_data_i),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict)
  );

  // Constrain the beat tracker and the model store
  always_comb begin
    assume (32'(tree_count_q[0]) <= Trees && 32'(tree_count_q[1]) <= Trees);
    if (rst_ni) begin
      assume (!(clear_i && (alloc_valid_i || post_valid_i)));
      if (alloc_valid_i) begin
        assume (32'(alloc_slot_i) < Slots);
        assume (!pending_q[alloc_slot_i]);
        assume (!alloc_model_valid_i || bank_valid_q[alloc_bank_i]);
      end
      if (post_valid_i && pending_q[post_slot_i]) begin
        assume (!posted_q[post_slot_i][post_feature_i]);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        node_internal_t node;
        node = node_internal_t'(node_data_i[lane]);
        assume (32'(node.feature) < Features);
        if (read_valid_q[lane] && (depth_q[read_slot_q[lane]][read_tree_q[lane]] == 2'(Depth))) begin
          assume (node.leaf);
        end
      end
    end
  end

  // Follow the reads of each lane
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_valid_q[lane] <= rst_ni && !clear_i && node_req[lane];
      read_slot_q[lane]  <= dut.pick_slot[lane];
      read_tree_q[lane]  <= dut.pick_tree[lane];
    end
  end

  // Track beats from allocation to verdict
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count_q   <= '0;
      pending_q <= '0;
      posted_q  <= '0;
    end else begin
      logic [CountWidth-1:0] count;
      count = count_q;

      // Retire the oldest beat
      if (verdict_valid) begin
        pending_q[order_q[0]] <= 1'b0;
        for (int index = 0; index < Slots - 1; index++) begin
          order_q[index] <= order_q[index+1];
        end
        count = count - 1'b1;
      end

      // Add a new beat at the tail
      if (alloc_valid_i) begin
        order_q[count] <= alloc_slot_i;
        count = count + 1'b1;
        pending_q[alloc_slot_i] <= 1'b1;
        no_model_q[alloc_slot_i] <= !alloc_model_valid_i;
        posted_q[alloc_slot_i] <= '0;
        depth_q[alloc_slot_i] <= '0;
      end
      count_q <= count;

      // Record posts to beats in flight
      if (post_valid_i && (pending_q[post_slot_i] || (alloc_valid_i && (alloc_slot_i == post_slot_i)))) begin
        posted_q[post_slot_i][post_feature_i] <= 1'b1;
      end

      // Count the internal nodes passed on each walk
      for (int lane = 0; lane < Lanes; lane++) begin
        node_internal_t node;
        logic seen;
        node = node_internal_t'(node_data_i[lane]);
        seen = posted_q[read_slot_q[lane]][node.feature[0]]
             || (post_valid_i && (post_slot_i == read_slot_q[lane]) && (post_feature_i == node.feature[0]));
        if (read_valid_q[lane] && !node.leaf && seen
            && !(alloc_valid_i && (alloc_slot_i == read_slot_q[lane]))) begin
          depth_q[read_slot_q[lane]][read_tree_q[lane]] <= depth_q[read_slot_q[lane]][read_tree_q[lane]] + 1'b1;
        end
      end
    end
  end

  // Mark beats that have every feature they can wait for
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      settled[slot] = pending_q[slot] && (no_model_q[slot] || (posted_q[slot] == '1));
    end
  end

  // Time the oldest beat once all its features are in, and each ready tree of the engine's oldest
  // slot. The verdict bound counts every read of the beat, the idle cycles of its last tree and the
  // retire pipeline.
  localparam int unsigned HeadBound = Trees * (Depth + 1) + Depth + 5;

  logic [TimerWidth-1:0] head_timer_q;
  logic [Trees-1:0][TimerWidth-1:0] issue_wait_q;
  slot_t engine_head_q;
  logic engine_head_valid_q;

  always_ff @(posedge clk_i) begin
    slot_t engine_head;
    logic  engine_head_valid;
    engine_head = dut.queue_q.order[0];
    engine_head_valid = (dut.queue_q.count != '0);
    engine_head_q <= engine_head;
    engine_head_valid_q <= engine_head_valid;
    if (!rst_ni || clear_i || verdict_valid || (count_q == '0) || !settled[order_q[0]]) begin
      head_timer_q <= '0;
    end else if (head_timer_q != '1) begin
      head_timer_q <= head_timer_q + 1'b1;
    end
    for (int tree = 0; tree < Trees; tree++) begin
      logic issued;
      issued = 1'b0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (node_req[lane] && (dut.pick_slot[lane] == engine_head)
            && (32'(dut.pick_tree[lane]) == tree)) begin
          issued = 1'b1;
        end
      end
      if (!rst_ni || clear_i || !engine_head_valid || (engine_head_valid_q && (engine_head != engine_head_q))
          || !dut.ready_q[engine_head][tree] || issued) begin
        issue_wait_q[tree] <= '0;
      end else if (issue_wait_q[tree] != '1) begin
        issue_wait_q[tree] <= issue_wait_q[tree] + 1'b1;
      end
    end
  end

  // Check order, one verdict per beat and the verdict bound
  always_comb begin
    if (rst_ni) begin
      assert (32'(count_q) <= Slots);
      if (verdict_valid) begin
        assert (count_q != '0);
        assert (verdict.slot == order_q[0]);
        assert (pending_q[verdict.slot]);
        assert (verdict.no_model == no_model_q[verdict.slot]);
      end
`ifdef CHECK_ISSUE
      for (int tree = 0; tree < Trees; tree++) begin
        assert (32'(issue_wait_q[tree]) < Trees);
      end
`endif
`ifdef CHECK_VERDICT_BOUND
      assert (32'(head_timer_q) < HeadBound);
`endif
    end
  end

endmodule
