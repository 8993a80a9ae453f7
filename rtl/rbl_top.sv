// Roblin-ECG top level

module rbl_top
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = rbl_pkg::apb_req_t,
    parameter type apb_rsp_t = rbl_pkg::apb_rsp_t,
    parameter type axi_req_t = rbl_pkg::axi_req_t,
    parameter type axi_rsp_t = rbl_pkg::axi_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    mod_clk_o,
    input  logic     [NumLeads-1:0] mod_data_i,
    input  logic     [NumLeads-1:0] lead_off_i,
    input  apb_req_t                apb_req_i,
    output apb_rsp_t                apb_rsp_o,
    output axi_req_t                axi_req_o,
    input  axi_rsp_t                axi_rsp_i,
    output logic                    irq_o,
    output logic                    rsync_o
);

  logic rst_n;
  reg2hw_t reg2hw;
  hw2reg_t hw2reg;

  logic mod_bit_valid;
  logic [NumLeads-1:0] mod_bit;
  logic cic_valid;
  cic_sample_t cic_sample;
  logic dec_valid;
  dec_sample_t dec_sample;

  logic timing_valid;
  sample_t [NumLeads-1:0] timing_sample;
  logic timing_mains_60;
  logic mains_60;
  pacer_span_t pacer_span;
  logic blank_valid;
  blank_t blank;

  logic cond_valid;
  cond_sample_t cond_sample;
  logic cond_committed;

  logic tick_valid;
  tick_bus_t tick;
  logic [NumLeads-1:0] usable;
  logic [NumLeads-1:0] restore;

  logic fiducial_valid;
  fiducial_t fiducial;
  tick_t watermark;
  logic search_back_drop;

  logic lift_done_valid;
  tick_t lift_done_tick;
  logic feature_read_req;
  logic [1:0] feature_read_lead;
  logic [HistoryAddrWidth-1:0] feature_read_addr;
  logic feature_read_gnt;
  logic feature_read_valid;
  logic [HistoryWordWidth-1:0] feature_read_data;
  logic snippet_read_req;
  logic [1:0] snippet_read_lead;
  logic [HistoryAddrWidth-1:0] snippet_read_addr;
  logic snippet_read_gnt;
  logic snippet_read_valid;
  logic [HistoryWordWidth-1:0] snippet_read_data;

  logic alloc_valid;
  alloc_t alloc;
  logic alloc_bank;
  logic alloc_model_valid;
  logic [1:0] bank_busy;
  logic post_valid;
  post_t post;
  logic verdict_valid;
  verdict_t verdict;
  logic beat_valid;
  beat_t beat;
  logic pacer_mark_valid;
  pacer_mark_t pacer_mark;
  logic event_valid;
  event_t event_record;
  logic [15:0] beat_sequence;
  logic snippet_valid;
  logic snippet_accept;
  logic [15:0] snippet_sequence;
  logic snippet_word_valid;
  logic [31:0] snippet_word;
  logic snippet_word_taken;
  logic slot_overflow;

  logic desc_bank;
  logic [1:0][FeatureIndexWidth:0] feature_count;
  feature_index_t desc_index;
  descriptor_t desc;
  tree_header_t [1:0][Cfg.MaxTrees-1:0] tree_table;
  logic [1:0][TreeIndexWidth:0] tree_count;
  logic [1:0] bank_valid;
  logic [1:0][VersionWidth-1:0] bank_version;
  logic [1:0] node_req;
  logic [1:0] node_bank;
  logic [1:0][NodeIndexWidth-1:0] node_addr;
  logic [1:0][NodeWidth-1:0] node_data;
  logic model_accepted;
  logic model_rejected;
  logic model_swapped;
  logic loader_drained;

  axi_req_t write_req;
  axi_req_t read_req;
  logic writer_drained;
  logic [NumRings-1:0] ring_record;
  logic ring_drop;
  logic ring_error;

  // Reset
  rbl_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Registers
  rbl_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .tick_i   (dec_valid),
      .reg2hw_o (reg2hw),
      .hw2reg_i (hw2reg),
      .irq_o    (irq_o)
  );

  // Signal path
  rbl_decimator #(
      .Cfg(Cfg)
  ) u_decimator (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (reg2hw.clear),
      .run_i            (reg2hw.run),
      .mod_clk_o        (mod_clk_o),
      .mod_data_i       (mod_data_i),
      .mod_bit_valid_o  (mod_bit_valid),
      .mod_bit_o        (mod_bit),
      .cic_valid_o      (cic_valid),
      .cic_o            (cic_sample),
      .sample_valid_o   (dec_valid),
      .sample_o         (dec_sample),
      .mains_60_i       (mains_60),
      .timing_valid_o   (timing_valid),
      .timing_o         (timing_sample),
      .timing_mains_60_o(timing_mains_60),
      .span_i           (pacer_span),
      .usable_i         (usable)
  );

  rbl_cond_engine #(
      .Cfg(Cfg)
  ) u_cond_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (reg2hw.clear),
      .timebase_i      (reg2hw.timebase),
      .select_i        (reg2hw.cond_select),
      .select_write_i  (reg2hw.cond_select_write),
      .coef_index_i    (reg2hw.cond_coef_index),
      .coef_data_i     (reg2hw.cond_coef_data),
      .coef_write_i    (reg2hw.cond_coef_write),
      .commit_i        (reg2hw.cond_commit),
      .beat_shift_i    (reg2hw.beat_shift),
      .commit_pending_o(hw2reg.cond_commit_pending),
      .coef_data_o     (hw2reg.cond_coef_data),
      .committed_o     (cond_committed),
      .mains_60_o      (mains_60),
      .in_valid_i      (dec_valid),
      .in_i            (dec_sample),
      .restore_i       (restore),
      .out_valid_o     (cond_valid),
      .out_o           (cond_sample)
  );

  rbl_signal_quality #(
      .Cfg(Cfg)
  ) u_signal_quality (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (reg2hw.clear),
      .lead_off_i       (lead_off_i),
      .mod_bit_valid_i  (mod_bit_valid),
      .mod_bit_i        (mod_bit),
      .debounce_i       (reg2hw.lead_off_debounce),
      .run_limit_i      (reg2hw.run_limit),
      .flat_threshold_i (reg2hw.flat_threshold),
      .noise_threshold_i(reg2hw.noise_threshold),
      .in_valid_i       (cond_valid),
      .in_i             (cond_sample),
      .tick_valid_o     (tick_valid),
      .tick_o           (tick),
      .usable_o         (usable),
      .restore_o        (restore),
      .restore_count_o  (hw2reg.lead_restore_count)
  );

  rbl_pacer_detector #(
      .Cfg(Cfg)
  ) u_pacer_detector (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (reg2hw.clear),
      .run_i            (reg2hw.run),
      .enable_i         (reg2hw.pacer_enable),
      .slope_threshold_i(reg2hw.pacer_slope),
      .width_min_i      (reg2hw.pacer_width_min),
      .width_max_i      (reg2hw.pacer_width_max),
      .blank_length_i   (reg2hw.pacer_blank),
      .timebase_i       (reg2hw.timebase),
      .cic_valid_i      (cic_valid),
      .cic_i            (cic_sample),
      .usable_i         (usable),
      .lead_enable_i    (reg2hw.lead_enable),
      .mark_valid_o     (pacer_mark_valid),
      .mark_o           (pacer_mark),
      .blank_valid_o    (blank_valid),
      .blank_o          (blank),
      .count_o          (hw2reg.pacer_count),
      .span_o           (pacer_span)
  );

  rbl_qrs_detector #(
      .Cfg(Cfg)
  ) u_qrs_detector (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .clear_i                 (reg2hw.clear),
      .timing_valid_i          (timing_valid),
      .timing_i                (timing_sample),
      .timing_mains_60_i       (timing_mains_60),
      .tick_valid_i            (tick_valid),
      .tick_i                  (tick),
      .usable_i                (usable),
      .blank_valid_i           (blank_valid),
      .blank_i                 (blank),
      .lead_enable_i           (reg2hw.lead_enable),
      .polarity_mode_i         (reg2hw.rsync_polarity),
      .rsync_delay_i           (reg2hw.rsync_delay),
      .rsync_width_i           (reg2hw.rsync_width),
      .refractory_i            (reg2hw.refractory),
      .pause_i                 (reg2hw.pause),
      .learn_ticks_i           (reg2hw.learn_ticks),
      .join_quiet_i            (reg2hw.join_quiet),
      .fiducial_valid_o        (fiducial_valid),
      .fiducial_o              (fiducial),
      .watermark_o             (watermark),
      .rsync_o                 (rsync_o),
      .search_back_count_o     (hw2reg.search_back_count),
      .search_back_drop_count_o(hw2reg.search_back_drop_count),
      .search_back_drop_o      (search_back_drop),
      .joined_o                (hw2reg.lead_joined),
      .late_count_o            (hw2reg.rsync_late_count)
  );

  // Beat path
  rbl_lifting_engine #(
      .Cfg(Cfg)
  ) u_lifting_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (reg2hw.clear),
      .tick_valid_i    (tick_valid),
      .tick_i          (tick),
      .done_valid_o    (lift_done_valid),
      .done_tick_o     (lift_done_tick),
      .feature_req_i   (feature_read_req),
      .feature_lead_i  (feature_read_lead),
      .feature_addr_i  (feature_read_addr),
      .feature_gnt_o   (feature_read_gnt),
      .feature_rvalid_o(feature_read_valid),
      .feature_rdata_o (feature_read_data),
      .snippet_req_i   (snippet_read_req),
      .snippet_lead_i  (snippet_read_lead),
      .snippet_addr_i  (snippet_read_addr),
      .snippet_gnt_o   (snippet_read_gnt),
      .snippet_rvalid_o(snippet_read_valid),
      .snippet_rdata_o (snippet_read_data)
  );

  rbl_beat_tracker #(
      .Cfg(Cfg)
  ) u_beat_tracker (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .clear_i              (reg2hw.clear),
      .pre_fiducial_i       (reg2hw.pre_fiducial),
      .pause_i              (reg2hw.pause),
      .lift_done_valid_i    (lift_done_valid),
      .lift_done_tick_i     (lift_done_tick),
      .fiducial_valid_i     (fiducial_valid),
      .fiducial_i           (fiducial),
      .watermark_i          (watermark),
      .read_req_o           (feature_read_req),
      .read_lead_o          (feature_read_lead),
      .read_addr_o          (feature_read_addr),
      .read_gnt_i           (feature_read_gnt),
      .read_valid_i         (feature_read_valid),
      .read_data_i          (feature_read_data),
      .alloc_bank_i         (alloc_bank),
      .alloc_model_valid_i  (alloc_model_valid),
      .bank_busy_o          (bank_busy),
      .desc_bank_o          (desc_bank),
      .desc_index_o         (desc_index),
      .desc_i               (desc),
      .feature_count_i      (feature_count),
      .alloc_valid_o        (alloc_valid),
      .alloc_o              (alloc),
      .post_valid_o         (post_valid),
      .post_o               (post),
      .verdict_valid_i      (verdict_valid),
      .verdict_i            (verdict),
      .beat_valid_o         (beat_valid),
      .beat_o               (beat),
      .beat_count_o         (hw2reg.beat_count),
      .slot_overflow_count_o(hw2reg.slot_overflow_count),
      .slot_overflow_o      (slot_overflow)
  );

  rbl_tree_engine #(
      .Cfg(Cfg)
  ) u_tree_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (reg2hw.clear),
      .alloc_valid_i  (alloc_valid),
      .alloc_i        (alloc),
      .post_valid_i   (post_valid),
      .post_i         (post),
      .bank_valid_i   (bank_valid),
      .bank_version_i (bank_version),
      .tree_count_i   (tree_count),
      .tree_table_i   (tree_table),
      .node_req_o     (node_req),
      .node_bank_o    (node_bank),
      .node_addr_o    (node_addr),
      .node_data_i    (node_data),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict)
  );

  rbl_model_store #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_model_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .clear_i            (reg2hw.clear),
      .drain_i            (reg2hw.drain),
      .drained_o          (loader_drained),
      .address_i          (reg2hw.model_address),
      .load_i             (reg2hw.model_load),
      .axi_req_o          (read_req),
      .axi_rsp_i          (axi_rsp_i),
      .loading_o          (hw2reg.model_loading),
      .pending_o          (hw2reg.model_pending),
      .valid_o            (hw2reg.model_valid),
      .bank_o             (hw2reg.model_bank),
      .reason_o           (hw2reg.model_reason),
      .version_o          (hw2reg.model_version),
      .pending_version_o  (hw2reg.model_pending_version),
      .accepted_o         (model_accepted),
      .rejected_o         (model_rejected),
      .swapped_o          (model_swapped),
      .alloc_i            (alloc_valid),
      .alloc_bank_o       (alloc_bank),
      .alloc_model_valid_o(alloc_model_valid),
      .bank_busy_i        (bank_busy),
      .desc_bank_i        (desc_bank),
      .desc_index_i       (desc_index),
      .desc_o             (desc),
      .feature_count_o    (feature_count),
      .bank_valid_o       (bank_valid),
      .bank_version_o     (bank_version),
      .tree_count_o       (tree_count),
      .tree_table_o       (tree_table),
      .node_req_i         (node_req),
      .node_bank_i        (node_bank),
      .node_addr_i        (node_addr),
      .node_data_o        (node_data)
  );

  // Rhythm events
  rbl_rhythm #(
      .Cfg(Cfg)
  ) u_rhythm (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .clear_i              (reg2hw.clear),
      .beat_valid_i         (beat_valid),
      .beat_i               (beat),
      .mark_valid_i         (pacer_mark_valid),
      .mark_i               (pacer_mark),
      .event_enable_i       (reg2hw.event_enable),
      .heart_rate_interval_i(reg2hw.heart_rate_interval),
      .run_length_i         (reg2hw.run_length),
      .bigeminy_length_i    (reg2hw.bigeminy_length),
      .event_valid_o        (event_valid),
      .event_o              (event_record),
      .heart_rate_o         (hw2reg.heart_rate),
      .drop_count_o         (hw2reg.event_drop_count)
  );

  // Snippets
  rbl_snippet_reader u_snippet_reader (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (reg2hw.clear),
      .class_mask_i      (reg2hw.snippet_class_mask),
      .every_i           (reg2hw.snippet_every),
      .request_i         (reg2hw.snippet_request),
      .pre_fiducial_i    (reg2hw.pre_fiducial),
      .tick_valid_i      (tick_valid),
      .tick_index_i      (tick.index),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .beat_sequence_i   (beat_sequence),
      .snippet_valid_o   (snippet_valid),
      .snippet_accept_i  (snippet_accept),
      .snippet_sequence_i(snippet_sequence),
      .read_req_o        (snippet_read_req),
      .read_lead_o       (snippet_read_lead),
      .read_addr_o       (snippet_read_addr),
      .read_gnt_i        (snippet_read_gnt),
      .read_rvalid_i     (snippet_read_valid),
      .read_rdata_i      (snippet_read_data),
      .word_valid_o      (snippet_word_valid),
      .word_o            (snippet_word),
      .word_taken_i      (snippet_word_taken),
      .truncated_count_o (hw2reg.snippet_truncated_count)
  );

  // Records
  rbl_record_writer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_record_writer (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .clear_i             (reg2hw.clear),
      .drain_i             (reg2hw.drain),
      .drained_o           (writer_drained),
      .beat_valid_i        (beat_valid),
      .beat_i              (beat),
      .event_valid_i       (event_valid),
      .event_i             (event_record),
      .beat_sequence_o     (beat_sequence),
      .snippet_valid_i     (snippet_valid),
      .snippet_accept_o    (snippet_accept),
      .snippet_sequence_o  (snippet_sequence),
      .snippet_word_valid_i(snippet_word_valid),
      .snippet_word_i      (snippet_word),
      .snippet_word_taken_o(snippet_word_taken),
      .ring_enable_i       (reg2hw.ring_enable),
      .ring_base_i         (reg2hw.ring_base),
      .ring_size_i         (reg2hw.ring_size),
      .ring_tail_i         (reg2hw.ring_tail),
      .drops_clear_i       (reg2hw.ring_drops_clear),
      .failed_clear_i      (reg2hw.ring_failed_clear),
      .error_clear_i       (reg2hw.ring_error_clear),
      .write_bursts_i      (reg2hw.write_bursts),
      .ring_head_o         (hw2reg.ring_head),
      .ring_drops_o        (hw2reg.ring_drops),
      .ring_failed_o       (hw2reg.ring_failed),
      .ring_error_valid_o  (hw2reg.ring_error_valid),
      .ring_error_index_o  (hw2reg.ring_error_index),
      .ring_busy_o         (hw2reg.ring_busy),
      .ring_record_o       (ring_record),
      .ring_drop_o         (ring_drop),
      .ring_error_o        (ring_error),
      .axi_req_o           (write_req),
      .axi_rsp_i           (axi_rsp_i)
  );

  // AXI channels: writes from the record writer, reads from the loader
  always_comb begin
    axi_req_o = write_req;
    axi_req_o.ar = read_req.ar;
    axi_req_o.ar_valid = read_req.ar_valid;
    axi_req_o.r_ready = read_req.r_ready;
  end

  // Status and interrupt sources
  assign hw2reg.drained = loader_drained & writer_drained;
  assign hw2reg.quality = tick.quality;

  always_comb begin
    hw2reg.irq_event = '0;
    hw2reg.irq_event[IrqBeatRecord] = ring_record[0];
    hw2reg.irq_event[IrqEventRecord] = ring_record[1];
    hw2reg.irq_event[IrqSnippetRecord] = ring_record[2];
    hw2reg.irq_event[IrqRingDrop] = ring_drop;
    hw2reg.irq_event[IrqRingError] = ring_error;
    hw2reg.irq_event[IrqModelAccepted] = model_accepted;
    hw2reg.irq_event[IrqModelRejected] = model_rejected;
    hw2reg.irq_event[IrqModelSwapped] = model_swapped;
    hw2reg.irq_event[IrqSlotOverflow] = slot_overflow;
    hw2reg.irq_event[IrqSearchBackDrop] = search_back_drop;
    hw2reg.irq_event[IrqCondCommitted] = cond_committed;
  end

  // Assertions
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  // Check the outputs during reset without a disable, because reset is the condition
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
    !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.ar_valid
    && !axi_req_o.b_ready && !axi_req_o.r_ready && !apb_rsp_o.pready);

  a_write_owner_reads_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_n) !write_req.ar_valid && !write_req.r_ready);

  a_read_owner_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !read_req.aw_valid && !read_req.w_valid && !read_req.b_ready);
`endif

endmodule
