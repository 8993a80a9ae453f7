// Model image loader

module rbl_loader
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = rbl_pkg::axi_req_t,
    parameter type axi_rsp_t = rbl_pkg::axi_rsp_t,
    parameter int unsigned SumWidth = 10
) (
    input  logic                                               clk_i,
    // Assertions sample rst_ni in disable iff, which Verilator reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                               clear_i,
    input  logic                                               drain_i,
    input  logic                                               start_i,
    input  logic           [               31:0]               address_i,
    input  logic                                               target_busy_i,
    input  logic           [                1:0][SumWidth-1:0] active_post_i,
    input  tree_header_t   [   Cfg.MaxTrees-1:0]               tree_table_i,
    output axi_req_t                                           axi_req_o,
    input  axi_rsp_t                                           axi_rsp_i,
    output logic                                               busy_o,
    output logic                                               quiet_o,
    output logic                                               claim_o,
    output logic                                               desc_write_o,
    output feature_index_t                                     desc_index_o,
    output descriptor_t                                        desc_data_o,
    output logic                                               tree_write_o,
    output logic           [ TreeIndexWidth-1:0]               tree_index_o,
    output tree_header_t                                       tree_data_o,
    output logic           [                1:0]               node_write_o,
    output node_index_t                                        node_index_o,
    output node_t                                              node_data_o,
    output logic                                               done_o,
    output logic                                               accept_o,
    output load_reason_e                                       reason_o,
    output version_t                                           version_o,
    output logic           [   TreeIndexWidth:0]               tree_count_o,
    output logic           [FeatureIndexWidth:0]               feature_count_o,
    output logic           [                1:0][SumWidth-1:0] post_o
);

  localparam int unsigned Trees = Cfg.MaxTrees;
  localparam int unsigned Features = Cfg.MaxFeatures;
  localparam int unsigned WordWidth = 13;
  localparam int unsigned CountWidth = TreeIndexWidth + 1;
  localparam int unsigned LaneWidth = NodeIndexWidth;
  localparam int unsigned HeaderWords = 4;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxNodes = 4096;
  localparam int unsigned MaxTreeNodes = 127;
  localparam int unsigned BudgetWidth = SumWidth + 2;
  localparam logic [2:0] BeatSize = 3'd2;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [TreeIndexWidth-1:0] tree_t;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadWait,
    LoadRun
  } load_state_e;

  load_state_e state_q;
  logic failed_q;
  logic aborted_q;
  load_reason_e reason_q;

  // Image header
  version_t version_q;
  logic [CountWidth-1:0] feature_count_q;
  logic [CountWidth-1:0] tree_count_q;
  logic [LaneWidth-1:0] lane_count_q[2];
  word_t desc_end;
  word_t tree_end;
  word_t lane1_start;
  word_t crc_word;

  // Table state

  // Table state rebuilt by every load
  typedef struct packed {
    logic [Features-1:0] post_rr;
    logic [1:0][Trees-1:0] lane_mask;
    logic [1:0][WordWidth-1:0] next_free;
    logic [7:0] left;
  } table_state_t;

  table_state_t tables_q;
  tree_t cursor_q;
  node_index_t node_index_q;

  // AXI read side
  logic ar_valid_q;
  logic [31:0] ar_addr_q;
  logic [7:0] ar_len_q;
  logic r_ready_q;
  logic [31:0] request_addr_q;
  word_t request_left_q;
  word_t word_q;
  logic [7:0] beat_q;
  logic length_push;
  logic length_pop;
  logic [7:0] length_head;
  logic length_ready;
  logic length_valid;
  logic [$clog2(Cfg.ReadBursts+1)-1:0] outstanding;

  logic ar_fire;
  logic r_fire;
  logic r_last;
  logic issue;
  word_t page_words;
  word_t beats;

  // Word processing
  logic take;
  node_t data;
  logic error_response;
  logic word_fail;
  load_reason_e word_reason;
  logic in_desc;
  logic in_tree;
  logic in_node;
  logic at_crc;
  logic header_done;
  descriptor_t descriptor;
  logic uses_lead;
  logic uses_level;
  logic unused_inputs;
  tree_header_t entry;
  logic entry_lane;
  logic [WordWidth-1:0] entry_free;
  logic [WordWidth-1:0] free_after[2];
  logic node_lane;
  logic lane_first;
  logic new_tree;
  tree_t cursor;
  logic [7:0] left;
  node_index_t node_index;
  logic check_valid;
  logic check_fail;
  load_reason_e check_reason;
  logic [1:0][SumWidth-1:0] full_sum;
  logic [1:0][SumWidth-1:0] post_sum;
  logic [31:0] crc;
  logic over_budget;
  logic complete;
  logic finish;
  load_reason_e finish_reason;

  // Return the first tree of a lane mask above a position
  function automatic tree_t next_tree(logic [Trees-1:0] mask, tree_t after, logic from_start);
    logic [Trees-1:0] above;
    tree_t index;
    above = from_start ? '1 : ~((Trees'(2) << after) - Trees'(1));
    index = '0;
    for (int t = Trees - 1; t >= 0; t--) begin
      if (mask[t] && above[t]) begin
        index = tree_t'(t);
      end
    end
    return index;
  endfunction

  assign desc_end = word_t'(HeaderWords) + word_t'(feature_count_q);
  assign tree_end = desc_end + word_t'(tree_count_q);
  assign lane1_start = tree_end + word_t'(lane_count_q[0]);
  assign crc_word = lane1_start + word_t'(lane_count_q[1]);

  assign ar_fire = ar_valid_q & axi_rsp_i.ar_ready;
  assign r_fire = axi_rsp_i.r_valid & r_ready_q;
  assign r_last = r_fire & axi_rsp_i.r.last;
  assign quiet_o = !ar_valid_q && !length_valid;
  assign busy_o = (state_q != LoadIdle);

  // Size the next burst to the words left, the beat limit and the 4 KB page
  assign page_words = word_t'((PageBytes - 32'(request_addr_q[11:0])) >> 2);
  always_comb begin
    beats = request_left_q;
    if (beats > word_t'(MaxBeats)) begin
      beats = word_t'(MaxBeats);
    end
    if (beats > page_words) begin
      beats = page_words;
    end
  end

  assign issue = (state_q == LoadRun) && !failed_q && !aborted_q && !drain_i && !clear_i
               && (request_left_q != '0) && !ar_valid_q && length_ready
               && (32'(outstanding) < Cfg.ReadBursts);

  // Burst lengths in flight
  assign length_push = ar_fire;
  assign length_pop = r_last;

  rbl_fifo #(
      .data_t(logic [7:0]),
      .Depth (Cfg.ReadBursts)
  ) u_lengths (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (length_push),
      .in_ready_o (length_ready),
      .in_data_i  (ar_len_q),
      .out_valid_o(length_valid),
      .out_ready_i(length_pop),
      .out_data_o (length_head),
      .count_o    (outstanding)
  );

  // Drive the read address
  // A clear does not reset this side, so a burst already requested still completes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      r_ready_q <= 1'b0;
      beat_q <= '0;
    end else begin
      r_ready_q <= 1'b1;
      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= request_addr_q;
        ar_len_q   <= 8'(beats - word_t'(1));
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      if (r_last) begin
        beat_q <= '0;
      end else if (r_fire) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = '0;
    axi_req_o.ar.addr = ar_addr_q;
    axi_req_o.ar.len = ar_len_q;
    axi_req_o.ar.size = BeatSize;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready = r_ready_q;
  end

  // Decode the word in flight
  // Drop the word that meets the drain's first cycle, so a load in flight when the drain rises
  // always ends aborted, even when that word is its last
  assign take = r_fire && (state_q == LoadRun) && !failed_q && !aborted_q && !drain_i;
  assign data = axi_rsp_i.r.data;
  assign error_response = (axi_rsp_i.r.resp != AxiRespOkay);
  assign in_desc = (word_q >= word_t'(HeaderWords)) && (word_q < desc_end);
  assign in_tree = (word_q >= desc_end) && (word_q < tree_end);
  assign in_node = (word_q >= tree_end) && (word_q < crc_word);
  assign at_crc = (word_q == crc_word);

  assign descriptor = descriptor_t'(data);
  assign uses_level = (descriptor.kind == FeatureDetail) || (descriptor.kind == FeatureApprox)
                    || (descriptor.kind == FeatureEnergy);
  assign uses_lead = uses_level || (descriptor.kind == FeatureQrsAmplitude);
  assign entry_lane = data[31];
  assign entry_free = tables_q.next_free[entry_lane];

  always_comb begin
    entry = '0;
    entry.lane = data[31];
    entry.class_id = data[30:28];
    entry.root = data[27:16];
    entry.reserved_low = data[15:8];
    entry.nodes = data[7:0];
  end

  always_comb begin
    free_after[0] = tables_q.next_free[0];
    free_after[1] = tables_q.next_free[1];
    free_after[entry_lane] = entry_free + WordWidth'(data[7:0]);
  end

  // Follow the trees of each lane through the node words
  assign node_lane = (word_q >= lane1_start);
  assign lane_first = node_lane ? (word_q == lane1_start) : (word_q == tree_end);
  assign new_tree = lane_first || (tables_q.left == '0);
  assign cursor = new_tree ? next_tree(
      tables_q.lane_mask[node_lane], cursor_q, lane_first
  ) : cursor_q;
  assign left = new_tree ? tree_table_i[cursor].nodes : tables_q.left;
  assign node_index = lane_first ? '0 : node_index_q;
  assign check_valid = take && in_node && !error_response;

  rbl_model_check #(
      .Features(Features),
      .SumWidth(SumWidth)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (claim_o),
      .valid_i        (check_valid),
      .lane_i         (node_lane),
      .tree_start_i   (new_tree),
      .tree_last_i    (left == 8'd1),
      .index_i        (node_index),
      .data_i         (data),
      .feature_count_i(feature_count_q),
      .post_rr_i      (tables_q.post_rr),
      .fail_o         (check_fail),
      .reason_o       (check_reason),
      .full_o         (full_sum),
      .post_o         (post_sum)
  );

  rbl_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(claim_o),
      .valid_i(take && !at_crc),
      .data_i (data),
      .crc_o  (crc)
  );

  // Check the budget of both lanes
  always_comb begin
    over_budget = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      logic [BudgetWidth-1:0] post;
      post = BudgetWidth'(post_sum[lane]);
      if (BudgetWidth'(active_post_i[lane]) > post) begin
        post = BudgetWidth'(active_post_i[lane]);
      end
      if (post + BudgetWidth'(full_sum[lane]) + BudgetWidth'(TreeOverhead)
          > BudgetWidth'(VerdictBudget)) begin
        over_budget = 1'b1;
      end
    end
  end

  // Check one word in image order
  always_comb begin
    word_fail   = 1'b0;
    word_reason = LoadOk;
    if (error_response) begin
      word_fail   = 1'b1;
      word_reason = LoadReadError;
    end else if (word_q == word_t'(0)) begin
      if (data != ModelMagic) begin
        word_fail   = 1'b1;
        word_reason = LoadBadHeader;
      end
    end else if (word_q == word_t'(1)) begin
      if (data[7:0] != ModelFormat) begin
        word_fail   = 1'b1;
        word_reason = LoadBadHeader;
      end
    end else if (word_q == word_t'(2)) begin
      if ((data[7:0] == '0) || (32'(data[7:0]) > Features) || (data[15:8] == '0)
          || (32'(data[15:8]) > Trees)) begin
        word_fail   = 1'b1;
        word_reason = LoadBadCounts;
      end
    end else if (word_q == word_t'(3)) begin
      if ((32'(data[11:0]) > Cfg.LaneNodes) || (32'(data[27:16]) > Cfg.LaneNodes)
          || (32'(data[11:0]) + 32'(data[27:16]) > MaxNodes)) begin
        word_fail   = 1'b1;
        word_reason = LoadBadCounts;
      end
    end else if (in_desc) begin
      if ((descriptor.kind > FeatureQrsAmplitude) || (uses_lead && (descriptor.lead > 2'd2))
          || (uses_level && ((descriptor.level == '0) || (descriptor.level > 3'd5)))
          || ((descriptor.kind == FeatureApprox) && (descriptor.level != 3'd5))) begin
        word_fail   = 1'b1;
        word_reason = LoadBadDescriptor;
      end
    end else if (in_tree) begin
      if ((entry.class_id > class_t'(NumClasses - 1)) || (entry.nodes == '0)
          || (32'(entry.nodes) > MaxTreeNodes) || (WordWidth'(entry.root) != entry_free)) begin
        word_fail   = 1'b1;
        word_reason = LoadBadTreeTable;
      end else if ((word_q == tree_end - word_t'(1))
                   && ((free_after[0] != WordWidth'(lane_count_q[0]))
                       || (free_after[1] != WordWidth'(lane_count_q[1])))) begin
        word_fail   = 1'b1;
        word_reason = LoadUnclosed;
      end
    end else if (in_node) begin
      word_fail   = check_fail;
      word_reason = check_reason;
    end else if (at_crc) begin
      if (data != crc) begin
        word_fail   = 1'b1;
        word_reason = LoadBadCrc;
      end else if (over_budget) begin
        word_fail   = 1'b1;
        word_reason = LoadOverBudget;
      end
    end
  end

  assign header_done = take && (word_q == word_t'(3)) && !word_fail;
  assign complete = take && at_crc;

  // End the load on the last word, or once the bus is quiet after a failure or abort
  always_comb begin
    finish = 1'b0;
    finish_reason = LoadOk;
    if (clear_i) begin
      finish = busy_o;
      finish_reason = LoadAborted;
    end else if (state_q == LoadWait) begin
      if (drain_i) begin
        finish = 1'b1;
        finish_reason = LoadAborted;
      end
    end else if (state_q == LoadRun) begin
      if (complete) begin
        finish = 1'b1;
        finish_reason = word_reason;
      end else if ((failed_q || aborted_q) && quiet_o) begin
        finish = 1'b1;
        finish_reason = (aborted_q || drain_i) ? LoadAborted : reason_q;
      end
    end
  end

  assign claim_o = (state_q == LoadWait) && !clear_i && !drain_i && !target_busy_i && quiet_o;

  // Run the load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      failed_q <= 1'b0;
      aborted_q <= 1'b0;
      reason_q <= LoadOk;
      request_addr_q <= '0;
      request_left_q <= '0;
      word_q <= '0;
    end else begin
      if (finish) begin
        state_q <= LoadIdle;
      end else begin
        case (state_q)
          LoadIdle: begin
            if (start_i && !clear_i) begin
              state_q <= LoadWait;
              request_addr_q <= {address_i[31:2], 2'b00};
            end
          end
          LoadWait: begin
            if (claim_o) begin
              state_q <= LoadRun;
              failed_q <= 1'b0;
              aborted_q <= 1'b0;
              reason_q <= LoadOk;
              request_left_q <= word_t'(HeaderWords);
              word_q <= '0;
            end
          end
          LoadRun: begin
            if (drain_i) begin
              aborted_q <= 1'b1;
            end
            if (take) begin
              word_q <= word_q + word_t'(1);
              if (word_fail) begin
                failed_q <= 1'b1;
                reason_q <= word_reason;
              end
            end
            request_left_q <= request_left_q - (issue ? beats : word_t'(0))
                            + (header_done ? body_length(
                data[11:0], data[27:16]
            ) : word_t'(0));
            if (issue) begin
              request_addr_q <= request_addr_q + 32'({beats, 2'b00});
            end
          end
          default: begin
            state_q <= LoadIdle;
          end
        endcase
      end
    end
  end

  // Body length once the lane counts are known
  function automatic word_t body_length(logic [11:0] lane0, logic [11:0] lane1);
    return word_t'(feature_count_q) + word_t'(tree_count_q) + word_t'(lane0) + word_t'(lane1)
         + word_t'(1);
  endfunction

  // Capture the header and tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      version_q <= '0;
      feature_count_q <= '0;
      tree_count_q <= '0;
      lane_count_q[0] <= '0;
      lane_count_q[1] <= '0;
      tables_q <= '0;
      cursor_q <= '0;
      node_index_q <= '0;
    end else if (claim_o) begin
      tables_q <= '0;
    end else if (take) begin
      if (word_q == word_t'(1)) begin
        version_q <= data[31:16];
      end
      if (word_q == word_t'(2)) begin
        feature_count_q <= CountWidth'(data[7:0]);
        tree_count_q <= CountWidth'(data[15:8]);
      end
      if (word_q == word_t'(3)) begin
        lane_count_q[0] <= data[11:0];
        lane_count_q[1] <= data[27:16];
      end
      if (in_desc) begin
        tables_q.post_rr[feature_index_t'(word_q-word_t'(HeaderWords))] <=
            (descriptor.kind == FeaturePostRr);
      end
      if (in_tree) begin
        tables_q.lane_mask[entry_lane][tree_t'(word_q-desc_end)] <= 1'b1;
        tables_q.next_free[0] <= free_after[0];
        tables_q.next_free[1] <= free_after[1];
      end
      if (in_node) begin
        cursor_q <= cursor;
        tables_q.left <= left - 8'd1;
        node_index_q <= node_index + node_index_t'(1);
      end
    end
  end

  // Table and node writes
  assign desc_write_o = take && in_desc;
  assign desc_index_o = feature_index_t'(word_q - word_t'(HeaderWords));
  assign desc_data_o = descriptor;
  assign tree_write_o = take && in_tree;
  assign tree_index_o = tree_t'(word_q - desc_end);
  assign tree_data_o = entry;
  assign node_write_o = {take && in_node && node_lane, take && in_node && !node_lane};
  assign node_index_o = node_index;
  assign node_data_o = data;

  // Fields the loader does not use
  assign unused_inputs = ^{address_i[1:0], axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b,
                           axi_rsp_i.b_valid};

  assign done_o = finish;
  assign accept_o = finish && (finish_reason == LoadOk);
  assign reason_o = finish_reason;
  assign version_o = version_q;
  assign tree_count_o = tree_count_q;
  assign feature_count_o = feature_count_q;
  assign post_o = post_sum;

  // Assertions
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q && !axi_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_addr_q
  ) && $stable(
      ar_len_q
  ));

  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q |-> (32'(ar_addr_q[11:0]) + 4 * (32'(ar_len_q) + 1)) <= PageBytes);

  a_ar_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |-> 32'(ar_len_q) < MaxBeats);

  a_ar_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(outstanding) + 32'(ar_valid_q) <= Cfg.ReadBursts);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> length_valid && (axi_rsp_i.r.id == '0));

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> axi_rsp_i.r.last == (beat_q == length_head));

  a_request_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && in_node |-> 32'(left) >= 1);

  a_write_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_write_o || tree_write_o || (node_write_o != '0) |-> (state_q == LoadRun) && !failed_q);

  a_claim_idle_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |-> !target_busy_i && quiet_o);

  cp_reject_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadReadError);

  cp_reject_bad_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadBadHeader);

  cp_reject_bad_counts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadBadCounts);

  cp_reject_bad_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    finish && finish_reason == LoadBadDescriptor);

  cp_reject_bad_tree_table :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    finish && finish_reason == LoadBadTreeTable);

  cp_reject_bad_child :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadBadChild);

  cp_reject_too_deep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadTooDeep);

  cp_reject_bad_feature :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadBadFeature);

  cp_reject_unclosed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadUnclosed);

  cp_reject_bad_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadBadCrc);

  cp_reject_over_budget :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadOverBudget);

  cp_reject_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && finish_reason == LoadAborted);
`endif

endmodule
