// Shared decimating and timing FIR engine

module rbl_fir_engine
  import rbl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       run_i,
    input  logic                       in_valid_i,
    input  cic_sample_t                in_i,
    input  logic                       mains_60_i,
    output logic                       out_valid_o,
    output dec_sample_t                out_o,
    output logic                       timing_valid_o,
    output sample_t     [NumLeads-1:0] timing_o,
    output logic                       timing_mains_60_o
);

  localparam int unsigned FirCoefWidth = 18;
  localparam int unsigned ProductWidth = SampleWidth + FirCoefWidth;
  localparam int unsigned AccWidth = 46;
  localparam int unsigned TapWidth = 6;
  localparam int unsigned LeadWidth = 2;
  localparam int unsigned Stage1Taps = FirStage1Taps;
  localparam int unsigned Stage2Taps = FirStage2Taps;
  localparam int unsigned Stage1Shift = 16;
  localparam int unsigned Stage2Shift = 18;
  localparam int unsigned TimingShift = 20;
  localparam int unsigned Decimation = FirDecimation;
  localparam int unsigned PhaseWidth = $clog2(Decimation);

  // Per lead, the stage 1 ring fills words 0 to 31, stage 2 words 32 to 95 and timing 96 to 127
  localparam int unsigned Ring1Words = 32;
  localparam int unsigned Ring2Words = 64;
  localparam int unsigned Ring3Words = 32;
  localparam int unsigned Ring1Width = $clog2(Ring1Words);
  localparam int unsigned Ring2Width = $clog2(Ring2Words);
  localparam int unsigned Ring3Width = $clog2(Ring3Words);
  localparam int unsigned Ring2Base = Ring1Words;
  localparam int unsigned Ring3Base = Ring1Words + Ring2Words;
  localparam int unsigned HistoryWords = Ring1Words + Ring2Words + Ring3Words;
  localparam int unsigned RamAddrWidth = $clog2(HistoryWords);
  localparam int unsigned TimingLatency = 3 + NumLeads * TimingTaps + 2;

  typedef enum logic [1:0] {
    StageFirst  = 2'd0,
    StageSecond = 2'd1,
    StageTiming = 2'd2
  } stage_e;

  typedef logic signed [SampleWidth-1:0] data_t;
  typedef logic signed [FirCoefWidth-1:0] coef_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [TapWidth-1:0] tap_t;
  typedef logic [LeadWidth-1:0] lead_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;

  logic running;
  logic issue_kept;
  logic read_kept;
  logic product_kept;

  // Sequence state
  logic [PhaseWidth-1:0] cic_phase_q;
  logic [PhaseWidth-1:0] mid_phase_q;
  logic [Ring1Width-1:0] newest1_q;
  logic [Ring2Width-1:0] newest2_q;
  logic [Ring3Width-1:0] newest3_q;
  logic [Ring1Width-1:0] fill1_q;
  logic [Ring2Width-1:0] fill2_q;
  logic [Ring3Width-1:0] fill3_q;
  logic [Ring3Width-1:0] timing_fill_q;
  logic second_due_q;
  logic timing_due_q;
  logic pass_mains_60_q;
  logic active_q;
  stage_e stage_q;
  lead_t lead_q;
  tap_t tap_q;
  logic last_tap;
  logic tap_live;
  ram_addr_t read_addr;
  logic [Ring1Width-1:0] ring1_read;
  logic [Ring1Width-1:0] ring1_write;
  logic [Ring2Width-1:0] ring2_read;
  logic [Ring3Width-1:0] ring3_read;

  // Pipeline
  logic read_valid_q;
  logic read_first_q;
  logic read_last_q;
  logic read_live_q;
  lead_t read_lead_q;
  stage_e read_stage_q;
  coef_t coef;
  coef_t coef_q;
  data_t read_data;
  logic product_valid_q;
  logic product_first_q;
  logic product_last_q;
  lead_t product_lead_q;
  stage_e product_stage_q;
  product_t product_q;
  acc_t acc_q;
  logic done_q;
  lead_t done_lead_q;
  stage_e done_stage_q;

  // Result
  acc_t rounded;
  data_t result;
  logic result_clipped;
  data_t [NumLeads-1:0] staged_sample_q;
  logic [NumLeads-1:0] staged_saturated_q;
  logic out_valid_q;
  dec_sample_t out_q;
  data_t [NumLeads-1:0] staged_timing_q;
  logic timing_valid_q;
  data_t [NumLeads-1:0] timing_q;
  logic timing_mains_60_q;

  // History RAMs
  logic [NumLeads-1:0] ram_req;
  logic [NumLeads-1:0] ram_we;
  ram_addr_t [NumLeads-1:0] ram_addr;
  data_t [NumLeads-1:0] ram_wdata;
  data_t [NumLeads-1:0] ram_rdata;

  assign running = run_i & ~clear_i;

  // A stop drops a decimating pass, but the timing passes of a tick already out run to their end
  assign issue_kept = running || (!clear_i && stage_q == StageTiming);
  assign read_kept = running || (!clear_i && read_stage_q == StageTiming);
  assign product_kept = running || (!clear_i && product_stage_q == StageTiming);

  // Step through taps, then leads, then the second stage when it is due
  always_comb begin
    unique case (stage_q)
      StageFirst: last_tap = (tap_q == tap_t'(Stage1Taps - 1));
      StageSecond: last_tap = (tap_q == tap_t'(Stage2Taps - 1));
      default: last_tap = (tap_q == tap_t'(TimingTaps - 1));
    endcase
  end

  // Taps behind the first sample of the run read as zero
  always_comb begin
    unique case (stage_q)
      StageFirst: tap_live = (tap_q < tap_t'(fill1_q));
      StageSecond: tap_live = (tap_q < tap_t'(fill2_q));
      default: tap_live = (tap_q < tap_t'(timing_fill_q));
    endcase
  end

  // Ring offsets wrap within their own width
  assign ring1_read  = newest1_q - tap_q[Ring1Width-1:0];
  assign ring2_read  = newest2_q - tap_q[Ring2Width-1:0];
  assign ring3_read  = newest3_q - tap_q[Ring3Width-1:0];
  assign ring1_write = newest1_q + 1'b1;

  always_comb begin
    unique case (stage_q)
      StageFirst: read_addr = ram_addr_t'(ring1_read);
      StageSecond: read_addr = ram_addr_t'(Ring2Base) + ram_addr_t'(ring2_read);
      default: read_addr = ram_addr_t'(Ring3Base) + ram_addr_t'(ring3_read);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cic_phase_q <= '0;
      mid_phase_q <= '0;
      newest1_q <= '0;
      newest2_q <= '0;
      newest3_q <= '0;
      fill1_q <= '0;
      fill2_q <= '0;
      fill3_q <= '0;
      timing_fill_q <= '0;
      second_due_q <= 1'b0;
      timing_due_q <= 1'b0;
      pass_mains_60_q <= 1'b0;
      active_q <= 1'b0;
      stage_q <= StageFirst;
      lead_q <= '0;
      tap_q <= '0;
    end else if (clear_i) begin
      cic_phase_q <= '0;
      mid_phase_q <= '0;
      newest1_q <= '0;
      newest2_q <= '0;
      newest3_q <= '0;
      fill1_q <= '0;
      fill2_q <= '0;
      fill3_q <= '0;
      timing_fill_q <= '0;
      second_due_q <= 1'b0;
      timing_due_q <= 1'b0;
      pass_mains_60_q <= 1'b0;
      active_q <= 1'b0;
      stage_q <= StageFirst;
      lead_q <= '0;
      tap_q <= '0;
    end else begin
      // Store a CIC sample and start stage 1 on every fourth
      if (run_i && in_valid_i) begin
        cic_phase_q <= cic_phase_q + 1'b1;
        newest1_q   <= newest1_q + 1'b1;
        if (fill1_q != '1) begin
          fill1_q <= fill1_q + 1'b1;
        end
        if (cic_phase_q == '1) begin
          active_q <= 1'b1;
          stage_q <= StageFirst;
          lead_q <= '0;
          tap_q <= '0;
          mid_phase_q <= mid_phase_q + 1'b1;
          second_due_q <= (mid_phase_q == '1);
          // Reserve the stage 2 slot now, because stage 2 reads start before
          // the last stage 1 result is written back
          newest2_q <= newest2_q + 1'b1;
          if (fill2_q != '1) begin
            fill2_q <= fill2_q + 1'b1;
          end
          // Reserve the timing slot for the tick that this pass completes
          if (mid_phase_q == '1) begin
            newest3_q <= newest3_q + 1'b1;
            if (fill3_q != '1) begin
              fill3_q <= fill3_q + 1'b1;
            end
          end
        end
      end

      // Keep the tick's timing fill for its passes, because a stop clears fill3_q before they read
      if (out_valid_q) begin
        timing_fill_q <= fill3_q;
      end

      // Start the timing passes in the cycle after the tick strobe, so that a
      // commit taking effect at this tick has already reached mains_60_i
      timing_due_q <= out_valid_q;
      if (timing_due_q) begin
        active_q <= 1'b1;
        stage_q <= StageTiming;
        lead_q <= '0;
        tap_q <= '0;
        pass_mains_60_q <= mains_60_i;
      end

      // Advance the read sequence
      if (active_q && issue_kept) begin
        if (!last_tap) begin
          tap_q <= tap_q + 1'b1;
        end else begin
          tap_q <= '0;
          if (lead_q != lead_t'(NumLeads - 1)) begin
            lead_q <= lead_q + 1'b1;
          end else begin
            lead_q <= '0;
            if (stage_q == StageFirst && second_due_q) begin
              stage_q <= StageSecond;
            end else begin
              active_q <= 1'b0;
            end
          end
        end
      end

      // Restart the counts on a stop and drop a decimating pass. The ring
      // pointers carry on, because the fill counts alone decide which taps
      // read zero, and a timing pass may still be reading ring 3.
      if (!run_i) begin
        cic_phase_q  <= '0;
        mid_phase_q  <= '0;
        fill1_q      <= '0;
        fill2_q      <= '0;
        fill3_q      <= '0;
        second_due_q <= 1'b0;
        if (active_q && stage_q != StageTiming) begin
          active_q <= 1'b0;
          stage_q <= StageFirst;
          lead_q <= '0;
          tap_q <= '0;
        end
      end
    end
  end

  // Coefficient table
  rbl_fir_table u_fir_table (
      .stage_i   (stage_q),
      .mains_60_i(pass_mains_60_q),
      .tap_i     (tap_q),
      .coef_o    (coef)
  );

  // Multiply and accumulate
  assign read_data = read_live_q ? ram_rdata[read_lead_q] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      read_valid_q <= active_q & issue_kept;
      product_valid_q <= read_valid_q & read_kept;
      done_q <= product_valid_q & product_last_q & product_kept;
    end
  end

  // Pipeline data needs no reset, because the valid bits above qualify it
  always_ff @(posedge clk_i) begin
    read_first_q <= (tap_q == '0);
    read_last_q <= last_tap;
    read_live_q <= tap_live;
    read_lead_q <= lead_q;
    read_stage_q <= stage_q;
    coef_q <= coef;

    product_q <= read_data * coef_q;
    product_first_q <= read_first_q;
    product_last_q <= read_last_q;
    product_lead_q <= read_lead_q;
    product_stage_q <= read_stage_q;

    if (product_valid_q) begin
      acc_q <= product_first_q ? acc_t'(product_q) : acc_q + acc_t'(product_q);
    end
    done_lead_q  <= product_lead_q;
    done_stage_q <= product_stage_q;
  end

  // Round half up, then clamp to the sample range
  always_comb begin
    unique case (done_stage_q)
      StageFirst: rounded = (acc_q + (acc_t'(1) <<< (Stage1Shift - 1))) >>> Stage1Shift;
      StageSecond: rounded = (acc_q + (acc_t'(1) <<< (Stage2Shift - 1))) >>> Stage2Shift;
      default: rounded = (acc_q + (acc_t'(1) <<< (TimingShift - 1))) >>> TimingShift;
    endcase
    result_clipped = 1'b0;
    if (rounded > acc_t'({1'b0, {(SampleWidth - 1) {1'b1}}})) begin
      result = {1'b0, {(SampleWidth - 1) {1'b1}}};
      result_clipped = 1'b1;
    end else if (rounded < -acc_t'({1'b1, {(SampleWidth - 1) {1'b0}}})) begin
      result = {1'b1, {(SampleWidth - 1) {1'b0}}};
      result_clipped = 1'b1;
    end else begin
      result = data_t'(rounded);
    end
  end

  // Drive the history ports, where CIC writes, tap reads and write-back never meet
  always_comb begin
    for (int lead = 0; lead < NumLeads; lead++) begin
      ram_req[lead] = 1'b0;
      ram_we[lead] = 1'b0;
      ram_addr[lead] = read_addr;
      ram_wdata[lead] = data_t'($signed(in_i.value[lead]));
      if (running && in_valid_i) begin
        ram_req[lead]  = 1'b1;
        ram_we[lead]   = 1'b1;
        ram_addr[lead] = ram_addr_t'(ring1_write);
      end else if (running && done_q && done_stage_q == StageFirst
                   && done_lead_q == lead_t'(lead)) begin
        ram_req[lead] = 1'b1;
        ram_we[lead] = 1'b1;
        ram_addr[lead] = ram_addr_t'(Ring2Base) + ram_addr_t'(newest2_q);
        ram_wdata[lead] = result;
      end else if (running && done_q && done_stage_q == StageSecond
                   && done_lead_q == lead_t'(lead)) begin
        ram_req[lead] = 1'b1;
        ram_we[lead] = 1'b1;
        ram_addr[lead] = ram_addr_t'(Ring3Base) + ram_addr_t'(newest3_q);
        ram_wdata[lead] = result;
      end else if (issue_kept && active_q && lead_q == lead_t'(lead)) begin
        ram_req[lead] = 1'b1;
      end
    end
  end

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_history
    rbl_ram_sp #(
        .Words(HistoryWords),
        .Width(SampleWidth)
    ) u_history (
        .clk_i  (clk_i),
        .req_i  (ram_req[lead]),
        .we_i   (ram_we[lead]),
        .addr_i (ram_addr[lead]),
        .wdata_i(ram_wdata[lead]),
        .rdata_o(ram_rdata[lead])
    );
  end

  // Collect the three leads and publish them together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_sample_q <= '0;
      staged_saturated_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (clear_i) begin
      staged_sample_q <= '0;
      staged_saturated_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      out_valid_q <= 1'b0;
      if (running && done_q && done_stage_q == StageSecond) begin
        staged_sample_q[done_lead_q] <= result;
        staged_saturated_q[done_lead_q] <= result_clipped;
        if (done_lead_q == lead_t'(NumLeads - 1)) begin
          out_valid_q <= 1'b1;
          for (int lead = 0; lead < NumLeads - 1; lead++) begin
            out_q.sample[lead] <= staged_sample_q[lead];
            out_q.saturated[lead] <= staged_saturated_q[lead];
          end
          out_q.sample[NumLeads-1] <= result;
          out_q.saturated[NumLeads-1] <= result_clipped;
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Collect the timing results the same way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_timing_q <= '0;
      timing_valid_q <= 1'b0;
      timing_q <= '0;
      timing_mains_60_q <= 1'b0;
    end else if (clear_i) begin
      staged_timing_q <= '0;
      timing_valid_q <= 1'b0;
      timing_q <= '0;
      timing_mains_60_q <= 1'b0;
    end else begin
      timing_valid_q <= 1'b0;
      if (done_q && done_stage_q == StageTiming) begin
        staged_timing_q[done_lead_q] <= result;
        if (done_lead_q == lead_t'(NumLeads - 1)) begin
          timing_valid_q <= 1'b1;
          timing_mains_60_q <= pass_mains_60_q;
          for (int lead = 0; lead < NumLeads - 1; lead++) begin
            timing_q[lead] <= staged_timing_q[lead];
          end
          timing_q[NumLeads-1] <= result;
        end
      end
    end
  end

  assign timing_valid_o = timing_valid_q;
  assign timing_mains_60_o = timing_mains_60_q;
  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_timing_out
    assign timing_o[lead] = sample_t'(timing_q[lead]);
  end

  // Assertions
`ifndef SYNTHESIS
  typedef logic [$clog2(TimingLatency + 1):0] since_t;
  since_t since_tick_q;

  // Count cycles from the tick strobe to the timing strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q <= '1;
    end else if (out_valid_q) begin
      since_tick_q <= since_t'(1);
    end else if (since_tick_q != '1) begin
      since_tick_q <= since_tick_q + 1'b1;
    end
  end

  a_input_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !running)
    in_valid_i |-> !active_q && !read_valid_q && !product_valid_q && !done_q);

  a_timing_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    timing_due_q |-> !active_q && !in_valid_i);

  a_timing_after_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    timing_valid_q |-> since_tick_q == since_t'(TimingLatency));

  // Only a clear or reset drops the timing sample of a tick that has come out
  a_timing_every_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    out_valid_q |-> ##(TimingLatency) timing_valid_q);

  a_stage1_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !running)
    done_q && done_stage_q == StageFirst |-> !result_clipped);

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_port_check
    a_one_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !running)
      in_valid_i || (done_q && done_stage_q != StageTiming && done_lead_q == lead_t'(lead))
      |-> !(active_q && lead_q == lead_t'(lead)));
  end

  // Read the history on every tap cycle, because the accumulator takes rdata_o only in the cycle
  // after a read, and a history macro need not hold it through write and idle cycles
  a_tap_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    active_q && issue_kept |-> ram_req[lead_q] && !ram_we[lead_q]);

  // The timing sets reach 2^43.05 at full scale, the decimating stages stay below 2^43
  a_accumulator_headroom :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !running)
    product_valid_q && !product_first_q && product_stage_q != StageTiming |->
      (acc_q[AccWidth-1] == acc_q[AccWidth-2]) && (acc_q[AccWidth-2] == acc_q[AccWidth-3]));

  a_timing_accumulator_headroom :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    product_valid_q && !product_first_q && product_stage_q == StageTiming |->
      acc_q[AccWidth-1] == acc_q[AccWidth-2]);
`endif

endmodule
