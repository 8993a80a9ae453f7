// Conditioning engine

module rbl_cond_engine
  import rbl_pkg::*;
  import rbl_cond_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  tick_t                             timebase_i,
    input  logic         [   SelectWidth-1:0] select_i,
    input  logic                              select_write_i,
    input  logic         [CoefIndexWidth-1:0] coef_index_i,
    input  logic         [ CoefDataWidth-1:0] coef_data_i,
    input  logic                              coef_write_i,
    input  logic                              commit_i,
    input  logic         [               3:0] beat_shift_i,
    output logic                              commit_pending_o,
    output logic         [ CoefDataWidth-1:0] coef_data_o,
    output logic                              committed_o,
    output logic                              mains_60_o,
    input  logic                              in_valid_i,
    input  dec_sample_t                       in_i,
    input  logic         [      NumLeads-1:0] restore_i,
    output logic                              out_valid_o,
    output cond_sample_t                      out_o
);

  localparam int unsigned SpacingWidth = $clog2(MinTickSpacing + 1);
  localparam beat_sample_t BeatMax = {1'b0, {(BeatSampleWidth - 1) {1'b1}}};
  localparam beat_sample_t BeatMin = {1'b1, {(BeatSampleWidth - 1) {1'b0}}};

  // Look up the standard coefficients of the section settings
  function automatic bank_t standard_bank(logic [NumSections-1:0] setting,
                                          logic [NumSections-1:0] bypass);
    bank_t bank;
    for (int unsigned k = 0; k < CoefPerSection; k++) begin
      bank.coef[SectionHighPass][k] = rbl_cond_table::HighPass[setting[0]][k];
      bank.coef[SectionNotch][k] = rbl_cond_table::Notch[setting[1]][k];
      bank.coef[SectionLowPass][k] = rbl_cond_table::LowPass[setting[2]][k];
    end
    bank.bypass = bypass;
    return bank;
  endfunction

  localparam bank_t ResetBank = standard_bank(3'b001, 3'b000);

  // Shift and clamp to the beat-path width
  function automatic beat_sample_t beat_sample(sample_t sample, logic [3:0] shift);
    sample_t shifted;
    shifted = sample >>> shift;
    if (shifted > SampleWidth'(BeatMax)) return BeatMax;
    if (shifted < SampleWidth'(BeatMin)) return BeatMin;
    return shifted[BeatSampleWidth-1:0];
  endfunction

  bank_t shadow_q;
  bank_t active_q;
  logic shadow_mains_60_q;
  logic active_mains_60_q;
  logic pending_q;
  logic copy;
  logic start;
  logic [1:0] coef_section;
  logic [2:0] coef_position;
  logic coef_mapped;

  sample_t [NumLeads-1:0] in_sample_q;
  logic [NumLeads-1:0] saturated_q;
  tick_t index_q;
  sample_t [NumLeads-1:0] result_q;

  logic [NumLeads-1:0] restore_q;
  logic issue;
  operation_t operation;
  logic restore;
  register_t restore_state;
  logic [PipelineStages-1:0] write_pending;
  register_t [PipelineStages-1:0] write_target;
  logic pipeline_busy;
  logic sequencer_busy;
  logic done;
  logic timer_running_q;
  logic [LatencyWidth-1:0] timer_q;
  logic emit;
  logic result_valid;
  logic [1:0] result_lead;
  sample_t result;

  // Reject any lead count other than three
  if (Cfg.Leads != NumLeads) begin : g_leads_check
    $error("rbl_cond_engine supports exactly %0d leads", NumLeads);
  end

  logic unused_inputs;
  assign unused_inputs = ^{select_i[BypassLsb-1], coef_data_i[CoefDataWidth-1:16+ShiftWidth],
                           coef_data_i[15:MantissaWidth]};

  assign start = in_valid_i && !clear_i;
  assign copy = start && (pending_q || commit_i);

  // Decode the coefficient index
  assign coef_section = coef_index_i[SectionIndexLsb+:2];
  assign coef_position = coef_index_i[2:0];
  assign coef_mapped = (coef_index_i[CoefIndexWidth-1:SectionIndexLsb+2] == '0)
                    && (coef_section < 2'(NumSections))
                    && (coef_position < 3'(CoefPerSection));

  always_comb begin
    coef_data_o = '0;
    if (coef_mapped) begin
      coef_data_o[MantissaWidth-1:0] = shadow_q.coef[coef_section][coef_position].mantissa;
      coef_data_o[16+:ShiftWidth] = shadow_q.coef[coef_section][coef_position].shift;
    end
  end

  // Edit the shadow bank and copy it on commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ResetBank;
      active_q <= ResetBank;
      pending_q <= 1'b0;
      committed_o <= 1'b0;
    end else begin
      if (select_write_i) begin
        shadow_q <= standard_bank(select_i[NumSections-1:0], select_i[BypassLsb+:NumSections]);
      end else if (coef_write_i && coef_mapped) begin
        shadow_q.coef[coef_section][coef_position] <= '{
            shift: coef_data_i[16+:ShiftWidth],
            mantissa: coef_data_i[MantissaWidth-1:0]
        };
      end

      if (copy) active_q <= shadow_q;
      if (copy) pending_q <= 1'b0;
      else if (commit_i) pending_q <= 1'b1;
      committed_o <= copy;
    end
  end

  assign commit_pending_o = pending_q;

  // Follow the notch selection through the shadow and active banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_mains_60_q <= 1'b0;
      active_mains_60_q <= 1'b0;
    end else begin
      if (select_write_i) shadow_mains_60_q <= select_i[3'(SectionNotch)];
      if (copy) active_mains_60_q <= shadow_mains_60_q;
    end
  end

  assign mains_60_o = active_mains_60_q;

  // Capture the tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sample_q <= '0;
      saturated_q <= '0;
      index_q <= '0;
    end else if (clear_i) begin
      in_sample_q <= '0;
      saturated_q <= '0;
      index_q <= '0;
    end else if (in_valid_i) begin
      in_sample_q <= in_i.sample;
      saturated_q <= in_i.saturated;
      index_q <= timebase_i;
    end
  end

  // Hold the restore requests of the tick for its program only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= '0;
    end else if (clear_i) begin
      restore_q <= '0;
    end else if (start) begin
      restore_q <= restore_i;
    end else if (done) begin
      restore_q <= '0;
    end
  end

  rbl_cond_sequencer u_sequencer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        (start),
      .bank_i         (active_q),
      .restore_i      (restore_q),
      .write_pending_i(write_pending),
      .write_target_i (write_target),
      .pipeline_busy_i(pipeline_busy),
      .issue_o        (issue),
      .operation_o    (operation),
      .restore_o      (restore),
      .restore_state_o(restore_state),
      .busy_o         (sequencer_busy),
      .done_o         (done)
  );

  rbl_cond_datapath u_datapath (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .in_sample_i    (in_sample_q),
      .issue_i        (issue),
      .operation_i    (operation),
      .restore_i      (restore),
      .restore_state_i(restore_state),
      .write_pending_o(write_pending),
      .write_target_o (write_target),
      .busy_o         (pipeline_busy),
      .result_valid_o (result_valid),
      .result_lead_o  (result_lead),
      .result_o       (result)
  );

  // Count a fixed output latency, so the strobe does not depend on the bypass bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_running_q <= 1'b0;
      timer_q <= '0;
    end else if (clear_i) begin
      timer_running_q <= 1'b0;
      timer_q <= '0;
    end else if (start) begin
      timer_running_q <= 1'b1;
      timer_q <= LatencyWidth'(1);
    end else if (emit) begin
      timer_running_q <= 1'b0;
      timer_q <= '0;
    end else if (timer_running_q) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  assign emit = timer_running_q && (timer_q == LatencyWidth'(OutputLatency - 1));

  // Collect the lead results and drive the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      out_valid_o <= 1'b0;
      out_o <= '0;
    end else if (clear_i) begin
      result_q <= '0;
      out_valid_o <= 1'b0;
      out_o <= '0;
    end else begin
      if (result_valid) result_q[result_lead] <= result;
      out_valid_o <= emit;
      if (emit) begin
        out_o.index <= index_q;
        out_o.sample <= result_q;
        out_o.saturated <= saturated_q;
        for (int unsigned lead = 0; lead < NumLeads; lead++) begin
          out_o.beat_sample[lead] <= beat_sample(result_q[lead], beat_shift_i);
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [SpacingWidth-1:0] spacing_q;
  logic spacing_first_q;

  // Count cycles since the last tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      spacing_first_q <= 1'b1;
    end else if (clear_i) begin
      spacing_q <= '0;
      spacing_first_q <= 1'b1;
    end else if (in_valid_i) begin
      spacing_q <= SpacingWidth'(1);
      spacing_first_q <= 1'b0;
    end else if (spacing_q != SpacingWidth'(MinTickSpacing)) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  // Check that no register write meets a pending commit
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> !select_write_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> !coef_write_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> !commit_i);

  // Check the tick spacing and the program length
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> spacing_first_q || (spacing_q == SpacingWidth'(MinTickSpacing)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !sequencer_busy && !out_valid_o);

  // Check that the program ends before the output strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> timer_running_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> !sequencer_busy);

  // Check the commit and output strobes
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_o |-> !pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_o |=> !committed_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |=> !out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid_o && !$past(
      clear_i
  ) |-> $stable(
      out_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_write_i |-> !coef_write_i);

  // Check that restore requests are known at the strobe and last one program
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(restore_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !sequencer_busy && !done |-> (restore_q == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore |-> sequencer_busy);
`endif

endmodule
