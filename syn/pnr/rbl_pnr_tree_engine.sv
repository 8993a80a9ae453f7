// Tree engine at the reduced size

module rbl_pnr_tree_engine
  import rbl_pkg::*;
  import rbl_pnr_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    input  logic                                        alloc_valid_i,
    input  alloc_t                                      alloc_i,
    input  logic                                        post_valid_i,
    input  post_t                                       post_i,
    input  logic         [1:0]                          bank_valid_i,
    input  logic         [1:0][       VersionWidth-1:0] bank_version_i,
    input  logic         [1:0][       TreeIndexWidth:0] tree_count_i,
    input  tree_header_t [1:0][ReducedCfg.MaxTrees-1:0] tree_table_i,
    output logic         [1:0]                          node_req_o,
    output logic         [1:0]                          node_bank_o,
    output logic         [1:0][     NodeIndexWidth-1:0] node_addr_o,
    input  logic         [1:0][          NodeWidth-1:0] node_data_i,
    output logic                                        verdict_valid_o,
    output verdict_t                                    verdict_o
);

  rbl_tree_engine #(
      .Cfg(ReducedCfg)
  ) u_tree_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_i        (alloc_i),
      .post_valid_i   (post_valid_i),
      .post_i         (post_i),
      .bank_valid_i   (bank_valid_i),
      .bank_version_i (bank_version_i),
      .tree_count_i   (tree_count_i),
      .tree_table_i   (tree_table_i),
      .node_req_o     (node_req_o),
      .node_bank_o    (node_bank_o),
      .node_addr_o    (node_addr_o),
      .node_data_i    (node_data_i),
      .verdict_valid_o(verdict_valid_o),
      .verdict_o      (verdict_o)
  );

endmodule
