// Sample history and in-place lifting

module rbl_lifting_engine
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             tick_valid_i,
    input  tick_bus_t                        tick_i,
    output logic                             done_valid_o,
    output tick_t                            done_tick_o,
    input  logic                             feature_req_i,
    input  logic      [                 1:0] feature_lead_i,
    input  logic      [HistoryAddrWidth-1:0] feature_addr_i,
    output logic                             feature_gnt_o,
    output logic                             feature_rvalid_o,
    output logic      [HistoryWordWidth-1:0] feature_rdata_o,
    input  logic                             snippet_req_i,
    input  logic      [                 1:0] snippet_lead_i,
    input  logic      [HistoryAddrWidth-1:0] snippet_addr_i,
    output logic                             snippet_gnt_o,
    output logic                             snippet_rvalid_o,
    output logic      [HistoryWordWidth-1:0] snippet_rdata_o
);

  localparam int unsigned Levels = 5;
  localparam int unsigned LevelWidth = 3;
  localparam int unsigned OffsetWidth = 7;
  localparam int unsigned CountWidth = HistoryAddrWidth + 1;
  localparam int unsigned WideWidth = CoefWidth + 2;
  localparam int unsigned MinTickSpacing = 40;
  localparam int unsigned DoneLatency = 32;
  localparam int unsigned WaitWidth = $clog2(DoneLatency);
  localparam int unsigned SpacingWidth = 6;

  typedef logic [HistoryAddrWidth-1:0] addr_t;
  typedef logic [HistoryWordWidth-1:0] word_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  typedef enum logic [2:0] {
    StepIdle,
    StepSample,
    StepReadApprox,
    StepReadOdd,
    StepReadRight,
    StepReadLeft,
    StepWriteDetail,
    StepWriteApprox
  } step_e;

  typedef struct packed {
    quality_t             flags;
    coef_t                coef;
    beat_sample_t sample;
  } history_word_t;

  step_e step_q;
  logic [LevelWidth-1:0] level_q;
  logic [LevelWidth-1:0] last_level_q;
  tick_t tick_q;
  beat_sample_t [NumLeads-1:0] sample_q;
  quality_t [NumLeads-1:0] flags_q;
  logic [CountWidth-1:0] written_q;
  addr_t last_addr_q;
  logic seen_tick_q;
  logic done_valid_q;
  tick_t done_tick_q;
  logic [WaitWidth-1:0] done_wait_q;

  offset_t step_offset;
  addr_t step_addr;
  logic step_before_first;
  logic lift_access;
  logic lift_write;
  logic read_zero_q;

  history_word_t [NumLeads-1:0] read_word;
  history_word_t [NumLeads-1:0] approx_word_q;
  history_word_t [NumLeads-1:0] odd_word_q;
  history_word_t [NumLeads-1:0] right_word_q;
  coef_t [NumLeads-1:0] left_coef_q;
  coef_t [NumLeads-1:0] detail_q;
  wide_t [NumLeads-1:0] detail_wide;
  wide_t [NumLeads-1:0] approx_wide;
  word_t [NumLeads-1:0] ram_wdata;
  word_t [NumLeads-1:0] ram_rdata;

  logic port_busy;
  logic grant_feature;
  logic grant_snippet;
  logic [1:0] port_lead;
  addr_t port_addr;
  logic port_written;
  logic feature_rvalid_q;
  logic snippet_rvalid_q;
  logic [1:0] port_lead_q;
  logic port_zero_q;
  word_t port_rdata;

  // Count the levels of a tick: trailing zeros of n + 2, at most five
  function automatic logic [LevelWidth-1:0] levels_of(logic [Levels-1:0] index_low);
    logic [Levels-1:0] next_low;
    logic [LevelWidth-1:0] count;
    next_low = index_low + Levels'(2);
    count = LevelWidth'(Levels);
    for (int bit_index = Levels - 1; bit_index >= 0; bit_index--) begin
      if (next_low[bit_index]) begin
        count = LevelWidth'(bit_index);
      end
    end
    return count;
  endfunction

  // Find how far back from the tick a step reaches
  function automatic offset_t offset_of(step_e step, logic [LevelWidth-1:0] level);
    offset_t half;
    offset_t full;
    offset_t offset;
    half = offset_t'(1) << (level - 1'b1);
    full = offset_t'(1) << level;
    unique case (step)
      StepReadApprox, StepWriteApprox: offset = (full << 1) - offset_t'(2);
      StepReadOdd, StepWriteDetail: offset = full + half - offset_t'(2);
      StepReadRight: offset = full - offset_t'(2);
      StepReadLeft: offset = (full << 1) - offset_t'(2) + half;
      default: offset = '0;
    endcase
    return offset;
  endfunction

  // The conditioned samples stay on the tick bus for the detector only
  logic unused_conditioned;
  assign unused_conditioned = ^tick_i.sample;

  // Step sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepIdle;
      level_q <= '0;
      last_level_q <= '0;
      tick_q <= '0;
      sample_q <= '0;
      flags_q <= '0;
      written_q <= '0;
      last_addr_q <= '0;
      seen_tick_q <= 1'b0;
    end else if (clear_i) begin
      step_q <= StepIdle;
      level_q <= '0;
      last_level_q <= '0;
      tick_q <= '0;
      sample_q <= '0;
      flags_q <= '0;
      written_q <= '0;
      last_addr_q <= '0;
      seen_tick_q <= 1'b0;
    end else begin
      unique case (step_q)
        StepIdle: begin
          if (tick_valid_i) begin
            step_q <= StepSample;
            tick_q <= tick_i.index;
            sample_q <= tick_i.beat_sample;
            flags_q <= tick_i.quality;
            last_level_q <= levels_of(tick_i.index[Levels-1:0]);
            level_q <= LevelWidth'(1);
            seen_tick_q <= 1'b1;
          end
        end
        StepSample: begin
          last_addr_q <= tick_q[HistoryAddrWidth-1:0];
          if (written_q != CountWidth'(Cfg.HistoryDepth)) begin
            written_q <= written_q + 1'b1;
          end
          if (last_level_q == '0) begin
            step_q <= StepIdle;
          end else begin
            step_q <= StepReadApprox;
          end
        end
        StepReadApprox: step_q <= StepReadOdd;
        StepReadOdd: step_q <= StepReadRight;
        StepReadRight: step_q <= StepReadLeft;
        StepReadLeft: step_q <= StepWriteDetail;
        StepWriteDetail: step_q <= StepWriteApprox;
        StepWriteApprox: begin
          if (level_q == last_level_q) begin
            step_q <= StepIdle;
          end else begin
            step_q  <= StepReadApprox;
            level_q <= level_q + 1'b1;
          end
        end
        default: step_q <= StepIdle;
      endcase
    end
  end

  // Raise done a fixed time after the strobe, so every tick looks the same downstream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q  <= '0;
      done_valid_q <= 1'b0;
      done_tick_q  <= '0;
    end else if (clear_i) begin
      done_wait_q  <= '0;
      done_valid_q <= 1'b0;
      done_tick_q  <= '0;
    end else begin
      done_valid_q <= 1'b0;
      if ((step_q == StepIdle) && tick_valid_i) begin
        done_wait_q <= WaitWidth'(DoneLatency - 1);
      end else if (done_wait_q != '0) begin
        done_wait_q <= done_wait_q - 1'b1;
        if (done_wait_q == WaitWidth'(1)) begin
          done_valid_q <= 1'b1;
          done_tick_q  <= tick_q;
        end
      end
    end
  end

  // Address the current step and apply the boundary rule
  assign step_offset = offset_of(step_q, level_q);
  assign step_addr = tick_q[HistoryAddrWidth-1:0] - addr_t'(step_offset);
  assign step_before_first = (CountWidth'(step_offset) >= written_q);
  assign lift_access = (step_q != StepIdle);
  assign lift_write = (step_q == StepSample)
                    | (((step_q == StepWriteDetail) | (step_q == StepWriteApprox))
                       & !step_before_first);

  // Capture words read by the previous step
  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_lead
    assign read_word[lead] = read_zero_q ? '0 : history_word_t'(ram_rdata[lead]);

    // Predict and update on the captured words
    assign detail_wide[lead] = wide_t'(odd_word_q[lead].coef)
                             - ((wide_t'(approx_word_q[lead].coef)
                                 + wide_t'(right_word_q[lead].coef)) >>> 1);
    assign approx_wide[lead] = wide_t'(approx_word_q[lead].coef)
                             + ((wide_t'(left_coef_q[lead]) + wide_t'(detail_q[lead])
                                 + wide_t'(2)) >>> 2);

    always_ff @(posedge clk_i) begin
      unique case (step_q)
        StepReadOdd: approx_word_q[lead] <= read_word[lead];
        StepReadRight: odd_word_q[lead] <= read_word[lead];
        StepReadLeft: right_word_q[lead] <= read_word[lead];
        StepWriteDetail: begin
          left_coef_q[lead] <= read_word[lead].coef;
          detail_q[lead] <= coef_t'(detail_wide[lead]);
        end
        default: ;
      endcase
    end

    // Select the word to write
    always_comb begin
      unique case (step_q)
        StepWriteDetail: begin
          ram_wdata[lead] = {
            odd_word_q[lead].flags, coef_t'(detail_wide[lead]), odd_word_q[lead].sample
          };
        end
        StepWriteApprox: begin
          ram_wdata[lead] = {
            approx_word_q[lead].flags, coef_t'(approx_wide[lead]), approx_word_q[lead].sample
          };
        end
        default: begin
          ram_wdata[lead] = {flags_q[lead], coef_t'(sample_q[lead]), sample_q[lead]};
        end
      endcase
    end

    rbl_ram_sp #(
        .Words(Cfg.HistoryDepth),
        .Width(HistoryWordWidth)
    ) u_history (
        .clk_i  (clk_i),
        .req_i  (lift_access | ((grant_feature | grant_snippet) & (port_lead == lead))),
        .we_i   (lift_access & lift_write),
        .addr_i (lift_access ? step_addr : port_addr),
        .wdata_i(ram_wdata[lead]),
        .rdata_o(ram_rdata[lead])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_zero_q <= 1'b0;
    end else begin
      read_zero_q <= step_before_first;
    end
  end

  // Arbitrate the read port
  assign port_busy = lift_access | clear_i;
  assign grant_feature = feature_req_i & !port_busy;
  assign grant_snippet = snippet_req_i & !feature_req_i & !port_busy;
  assign port_lead = grant_feature ? feature_lead_i : snippet_lead_i;
  assign port_addr = grant_feature ? feature_addr_i : snippet_addr_i;
  assign port_written = (CountWidth'(addr_t'(last_addr_q - port_addr)) < written_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feature_rvalid_q <= 1'b0;
      snippet_rvalid_q <= 1'b0;
      port_lead_q <= '0;
      port_zero_q <= 1'b1;
    end else begin
      feature_rvalid_q <= grant_feature;
      snippet_rvalid_q <= grant_snippet;
      if (grant_feature | grant_snippet) begin
        port_lead_q <= port_lead;
        port_zero_q <= !port_written;
      end
    end
  end

  assign port_rdata = port_zero_q ? '0 : ram_rdata[port_lead_q];

  assign feature_gnt_o = grant_feature;
  assign feature_rvalid_o = feature_rvalid_q;
  assign feature_rdata_o = port_rdata;
  assign snippet_gnt_o = grant_snippet;
  assign snippet_rvalid_o = snippet_rvalid_q;
  assign snippet_rdata_o = port_rdata;
  assign done_valid_o = done_valid_q;
  assign done_tick_o = done_tick_q;

  // Assertions
`ifndef SYNTHESIS
  logic [SpacingWidth-1:0] spacing_q;
  tick_t last_index_q;
  logic checking_q;

  // Gate checks with a flop so rst_ni is never sampled as data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '1;
      last_index_q <= '0;
    end else if (tick_valid_i) begin
      spacing_q <= '0;
      last_index_q <= tick_i.index;
    end else if (spacing_q != '1) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    tick_valid_i |-> (step_q == StepIdle) && (32'(spacing_q) >= MinTickSpacing - 1));

  a_tick_consecutive :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    tick_valid_i && seen_tick_q |-> tick_i.index == last_index_q + 1'b1);

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_range
    a_detail_range :
    assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
      (step_q == StepWriteDetail) |-> detail_wide[lead] == wide_t'(coef_t'(detail_wide[lead])));

    a_approx_range :
    assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
      (step_q == StepWriteApprox) |-> approx_wide[lead] == wide_t'(coef_t'(approx_wide[lead])));
  end

  a_feature_held :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    feature_req_i && !feature_gnt_o |=> feature_req_i
      && $stable(
      feature_lead_i
  ) && $stable(
      feature_addr_i
  ));

  a_snippet_held :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    snippet_req_i && !snippet_gnt_o |=> snippet_req_i
      && $stable(
      snippet_lead_i
  ) && $stable(
      snippet_addr_i
  ));

  a_feature_lead :
  assert property (@(posedge clk_i) disable iff (!checking_q)
    feature_req_i |-> 32'(feature_lead_i) < NumLeads);

  a_snippet_lead :
  assert property (@(posedge clk_i) disable iff (!checking_q)
    snippet_req_i |-> 32'(snippet_lead_i) < NumLeads);

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!checking_q) !(feature_gnt_o && snippet_gnt_o));

  // Snippet reads take only cycles that neither the sequence nor a feature read wants
  a_snippet_lowest :
  assert property (@(posedge clk_i) disable iff (!checking_q)
    snippet_gnt_o |-> !lift_access && !feature_req_i && !clear_i);

  a_feature_not_delayed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
    feature_req_i && !lift_access && !clear_i |-> feature_gnt_o);

  a_done_after_writes :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    done_valid_o |-> step_q == StepIdle);

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    done_valid_o |-> done_tick_o == tick_q && !$past(
      done_valid_o
  ));
`endif

endmodule
