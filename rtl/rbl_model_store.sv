// Model banks, loader and swap

module rbl_model_store
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = rbl_pkg::axi_req_t,
    parameter type axi_rsp_t = rbl_pkg::axi_rsp_t
) (
    input  logic                                       clk_i,
    // Assertions sample rst_ni in disable iff, which Verilator reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                       clear_i,
    input  logic                                       drain_i,
    output logic                                       drained_o,
    input  logic           [31:0]                      address_i,
    input  logic                                       load_i,
    output axi_req_t                                   axi_req_o,
    input  axi_rsp_t                                   axi_rsp_i,
    output logic                                       loading_o,
    output logic                                       pending_o,
    output logic                                       valid_o,
    output logic                                       bank_o,
    output load_reason_e                               reason_o,
    output version_t                                   version_o,
    output version_t                                   pending_version_o,
    output logic                                       accepted_o,
    output logic                                       rejected_o,
    output logic                                       swapped_o,
    input  logic                                       alloc_i,
    output logic                                       alloc_bank_o,
    output logic                                       alloc_model_valid_o,
    input  logic           [ 1:0]                      bank_busy_i,
    input  logic                                       desc_bank_i,
    input  feature_index_t                             desc_index_i,
    output descriptor_t                                desc_o,
    output logic           [ 1:0][FeatureIndexWidth:0] feature_count_o,
    output logic           [ 1:0]                      bank_valid_o,
    output logic           [ 1:0][   VersionWidth-1:0] bank_version_o,
    output logic           [ 1:0][   TreeIndexWidth:0] tree_count_o,
    output tree_header_t   [ 1:0][   Cfg.MaxTrees-1:0] tree_table_o,
    input  logic           [ 1:0]                      node_req_i,
    input  logic           [ 1:0]                      node_bank_i,
    input  logic           [ 1:0][ NodeIndexWidth-1:0] node_addr_i,
    output logic           [ 1:0][      NodeWidth-1:0] node_data_o
);

  localparam int unsigned Trees = Cfg.MaxTrees;
  localparam int unsigned Features = Cfg.MaxFeatures;
  localparam int unsigned Banks = 2;
  localparam int unsigned Lanes = 2;
  localparam int unsigned MainWords = 2048;
  localparam int unsigned ExtraWords = Cfg.LaneNodes - MainWords;
  localparam int unsigned MainAddrWidth = $clog2(MainWords);
  localparam int unsigned ExtraAddrWidth = $clog2(ExtraWords);
  localparam int unsigned SumWidth = 10;

  // Bank state
  descriptor_t desc_q[Banks][Features];
  tree_header_t [Banks-1:0][Trees-1:0] tree_q;
  logic [Banks-1:0] bank_valid_q;
  version_t version_q[Banks];
  logic [TreeIndexWidth:0] tree_count_q[Banks];
  logic [FeatureIndexWidth:0] feature_count_q[Banks];
  logic [Lanes-1:0][SumWidth-1:0] post_q[Banks];

  // Active and pending model
  logic active_q;
  logic valid_q;
  logic pending_q;
  logic target_q;
  load_reason_e reason_q;
  logic accepted_q;
  logic rejected_q;
  logic swapped_q;

  logic swap;
  logic start;
  logic target;

  // Loader
  logic loader_busy;
  logic loader_quiet;
  logic loader_claim;
  logic desc_write;
  feature_index_t desc_index;
  descriptor_t desc_data;
  logic tree_write;
  logic [TreeIndexWidth-1:0] tree_index;
  tree_header_t tree_data;
  logic [Lanes-1:0] node_write;
  node_index_t node_index;
  node_t node_data;
  logic load_done;
  logic load_accept;
  load_reason_e load_reason;
  version_t load_version;
  logic [TreeIndexWidth:0] load_tree_count;
  logic [FeatureIndexWidth:0] load_feature_count;
  logic [Lanes-1:0][SumWidth-1:0] load_post;
  logic [Lanes-1:0][SumWidth-1:0] active_post;

  // Node RAM ports
  logic [Banks-1:0][Lanes-1:0] read_main;
  logic [Banks-1:0][Lanes-1:0] read_extra;
  logic [Banks-1:0][Lanes-1:0] write_main;
  logic [Banks-1:0][Lanes-1:0] write_extra;
  node_t main_rdata[Banks][Lanes];
  node_t extra_rdata[Banks][Lanes];
  logic [Lanes-1:0] read_bank_q;
  logic [Lanes-1:0] read_extra_q;

  // Swap on an allocation while a bank is pending and the loader is idle. A clear in the same
  // cycle drops the pending bank, so it must also block the swap.
  assign swap = alloc_i && pending_q && !loader_busy && !clear_i;
  assign alloc_bank_o = swap ? !active_q : active_q;
  assign alloc_model_valid_o = swap || valid_q;

  // Start a load into the bank that is inactive after this cycle's swap
  assign start = load_i && !loader_busy && !drain_i && !clear_i;
  assign target = swap ? active_q : !active_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      active_post[lane] = valid_q ? post_q[active_q][lane] : '0;
    end
  end

  rbl_loader #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .SumWidth (SumWidth)
  ) u_loader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .drain_i        (drain_i),
      .start_i        (start),
      .address_i      (address_i),
      .target_busy_i  (bank_busy_i[target_q]),
      .active_post_i  (active_post),
      .tree_table_i   (tree_q[target_q]),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .busy_o         (loader_busy),
      .quiet_o        (loader_quiet),
      .claim_o        (loader_claim),
      .desc_write_o   (desc_write),
      .desc_index_o   (desc_index),
      .desc_data_o    (desc_data),
      .tree_write_o   (tree_write),
      .tree_index_o   (tree_index),
      .tree_data_o    (tree_data),
      .node_write_o   (node_write),
      .node_index_o   (node_index),
      .node_data_o    (node_data),
      .done_o         (load_done),
      .accept_o       (load_accept),
      .reason_o       (load_reason),
      .version_o      (load_version),
      .tree_count_o   (load_tree_count),
      .feature_count_o(load_feature_count),
      .post_o         (load_post)
  );

  // Keep the active, pending and last-result state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      valid_q <= 1'b0;
      pending_q <= 1'b0;
      target_q <= 1'b1;
      reason_q <= LoadOk;
      bank_valid_q <= '0;
      accepted_q <= 1'b0;
      rejected_q <= 1'b0;
      swapped_q <= 1'b0;
      for (int b = 0; b < Banks; b++) begin
        version_q[b] <= '0;
        tree_count_q[b] <= '0;
        feature_count_q[b] <= '0;
        post_q[b] <= '0;
      end
    end else begin
      accepted_q <= load_done && load_accept;
      rejected_q <= load_done && !load_accept;
      swapped_q  <= swap;

      if (swap) begin
        active_q  <= !active_q;
        valid_q   <= 1'b1;
        pending_q <= 1'b0;
      end

      // A new load or a clear drops the pending bank
      if (start) begin
        target_q <= target;
        if (!swap) begin
          pending_q <= 1'b0;
        end
      end
      if (clear_i && pending_q) begin
        pending_q <= 1'b0;
        bank_valid_q[!active_q] <= 1'b0;
      end

      if (loader_claim) begin
        bank_valid_q[target_q] <= 1'b0;
      end

      if (load_done) begin
        reason_q <= load_reason;
        if (load_accept) begin
          bank_valid_q[target_q] <= 1'b1;
          version_q[target_q] <= load_version;
          tree_count_q[target_q] <= load_tree_count;
          feature_count_q[target_q] <= load_feature_count;
          post_q[target_q] <= load_post;
          pending_q <= 1'b1;
        end
      end
    end
  end

  // Write the tables of the target bank
  always_ff @(posedge clk_i) begin
    if (desc_write) begin
      desc_q[target_q][desc_index] <= desc_data;
    end
    if (tree_write) begin
      tree_q[target_q][tree_index] <= tree_data;
    end
  end

  // Decode node reads and loader writes onto the lane RAMs
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic read;
        logic write;
        read = node_req_i[lane] && (node_bank_i[lane] == b[0]);
        write = node_write[lane] && (target_q == b[0]);
        read_main[b][lane] = read && (32'(node_addr_i[lane]) < MainWords);
        read_extra[b][lane] = read && (32'(node_addr_i[lane]) >= MainWords);
        write_main[b][lane] = write && (32'(node_index) < MainWords);
        write_extra[b][lane] = write && (32'(node_index) >= MainWords);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      logic [ MainAddrWidth-1:0] main_addr;
      logic [ExtraAddrWidth-1:0] extra_addr;

      assign main_addr = write_main[b][lane] ? node_index[MainAddrWidth-1:0]
                                             : node_addr_i[lane][MainAddrWidth-1:0];
      assign extra_addr = write_extra[b][lane] ? node_index[ExtraAddrWidth-1:0]
                                               : node_addr_i[lane][ExtraAddrWidth-1:0];

      rbl_ram_sp #(
          .Words(MainWords),
          .Width(NodeWidth)
      ) u_main (
          .clk_i  (clk_i),
          .req_i  (read_main[b][lane] || write_main[b][lane]),
          .we_i   (write_main[b][lane]),
          .addr_i (main_addr),
          .wdata_i(node_data),
          .rdata_o(main_rdata[b][lane])
      );

      rbl_ram_sp #(
          .Words(ExtraWords),
          .Width(NodeWidth)
      ) u_extra (
          .clk_i  (clk_i),
          .req_i  (read_extra[b][lane] || write_extra[b][lane]),
          .we_i   (write_extra[b][lane]),
          .addr_i (extra_addr),
          .wdata_i(node_data),
          .rdata_o(extra_rdata[b][lane])
      );
    end
  end

  // Select the read data by the bank and part read in the previous cycle
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (node_req_i[lane]) begin
        read_bank_q[lane]  <= node_bank_i[lane];
        read_extra_q[lane] <= (32'(node_addr_i[lane]) >= MainWords);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      node_data_o[lane] = read_extra_q[lane] ? extra_rdata[read_bank_q[lane]][lane]
                                             : main_rdata[read_bank_q[lane]][lane];
    end
  end

  // Table reads and status
  assign desc_o = desc_q[desc_bank_i][desc_index_i];
  assign tree_table_o = tree_q;
  assign drained_o = drain_i && loader_quiet;
  assign loading_o = loader_busy;
  assign pending_o = pending_q;
  assign valid_o = valid_q;
  assign bank_o = active_q;
  assign reason_o = reason_q;
  assign version_o = valid_q ? version_q[active_q] : '0;
  assign pending_version_o = pending_q ? version_q[!active_q] : '0;
  assign accepted_o = accepted_q;
  assign rejected_o = rejected_q;
  assign swapped_o = swapped_q;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_valid_o[b] = bank_valid_q[b];
      bank_version_o[b] = version_q[b];
      tree_count_o[b] = tree_count_q[b];
      feature_count_o[b] = feature_count_q[b];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic ram_collision;

  always_comb begin
    ram_collision = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if ((read_main[b][lane] && write_main[b][lane])
            || (read_extra[b][lane] && write_extra[b][lane])) begin
          ram_collision = 1'b1;
        end
      end
    end
  end

  a_no_ram_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ram_collision);

  a_read_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!node_req_i[0] || bank_valid_q[node_bank_i[0]])
    && (!node_req_i[1] || bank_valid_q[node_bank_i[1]]));

  a_read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!node_req_i[0] || (32'(node_addr_i[0]) < Cfg.LaneNodes))
    && (!node_req_i[1] || (32'(node_addr_i[1]) < Cfg.LaneNodes)));

  logic active_seen_q;

  always_ff @(posedge clk_i) begin
    active_seen_q <= active_q;
  end

  a_swap_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (active_q != active_seen_q) |-> swapped_o && valid_q && !pending_q);

  a_target_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loader_claim |-> (target_q != active_q) && !pending_q);

  a_pending_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q |-> bank_valid_q[!active_q] && !loader_busy);

  // The loader writes only a bank that is idle, inactive and not pending
  a_write_idle_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_write || tree_write || (node_write != '0)
    |-> !bank_busy_i[target_q] && (target_q != active_q) && !pending_q);

  a_active_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> bank_valid_q[active_q]);

  a_alloc_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i && alloc_model_valid_o |-> bank_valid_q[alloc_bank_o]);

  a_busy_bank_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ($past(
      bank_busy_i & bank_valid_q
  ) & ~bank_valid_q) == '0);
`endif

endmodule
