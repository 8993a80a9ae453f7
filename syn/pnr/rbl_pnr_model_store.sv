// Model store at the reduced size

module rbl_pnr_model_store
  import rbl_pkg::*;
  import rbl_pnr_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           drain_i,
    output logic                                           drained_o,
    input  logic           [31:0]                          address_i,
    input  logic                                           load_i,
    output axi_req_t                                       axi_req_o,
    input  axi_rsp_t                                       axi_rsp_i,
    output logic                                           loading_o,
    output logic                                           pending_o,
    output logic                                           valid_o,
    output logic                                           bank_o,
    output load_reason_e                                   reason_o,
    output version_t                                       version_o,
    output version_t                                       pending_version_o,
    output logic                                           accepted_o,
    output logic                                           rejected_o,
    output logic                                           swapped_o,
    input  logic                                           alloc_i,
    output logic                                           alloc_bank_o,
    output logic                                           alloc_model_valid_o,
    input  logic           [ 1:0]                          bank_busy_i,
    input  logic                                           desc_bank_i,
    input  feature_index_t                                 desc_index_i,
    output descriptor_t                                    desc_o,
    output logic           [ 1:0][    FeatureIndexWidth:0] feature_count_o,
    output logic           [ 1:0]                          bank_valid_o,
    output logic           [ 1:0][       VersionWidth-1:0] bank_version_o,
    output logic           [ 1:0][       TreeIndexWidth:0] tree_count_o,
    output tree_header_t   [ 1:0][ReducedCfg.MaxTrees-1:0] tree_table_o,
    input  logic           [ 1:0]                          node_req_i,
    input  logic           [ 1:0]                          node_bank_i,
    input  logic           [ 1:0][     NodeIndexWidth-1:0] node_addr_i,
    output logic           [ 1:0][          NodeWidth-1:0] node_data_o
);

  rbl_model_store #(
      .Cfg(ReducedCfg)
  ) u_model_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .drain_i            (drain_i),
      .drained_o          (drained_o),
      .address_i          (address_i),
      .load_i             (load_i),
      .axi_req_o          (axi_req_o),
      .axi_rsp_i          (axi_rsp_i),
      .loading_o          (loading_o),
      .pending_o          (pending_o),
      .valid_o            (valid_o),
      .bank_o             (bank_o),
      .reason_o           (reason_o),
      .version_o          (version_o),
      .pending_version_o  (pending_version_o),
      .accepted_o         (accepted_o),
      .rejected_o         (rejected_o),
      .swapped_o          (swapped_o),
      .alloc_i            (alloc_i),
      .alloc_bank_o       (alloc_bank_o),
      .alloc_model_valid_o(alloc_model_valid_o),
      .bank_busy_i        (bank_busy_i),
      .desc_bank_i        (desc_bank_i),
      .desc_index_i       (desc_index_i),
      .desc_o             (desc_o),
      .feature_count_o    (feature_count_o),
      .bank_valid_o       (bank_valid_o),
      .bank_version_o     (bank_version_o),
      .tree_count_o       (tree_count_o),
      .tree_table_o       (tree_table_o),
      .node_req_i         (node_req_i),
      .node_bank_i        (node_bank_i),
      .node_addr_i        (node_addr_i),
      .node_data_o        (node_data_o)
  );

endmodule
