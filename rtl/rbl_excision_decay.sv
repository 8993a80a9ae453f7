// Excision decay measurement

module rbl_excision_decay
  import rbl_pkg::*;
#(
    localparam int unsigned WordWidth      = CicWidth,
    localparam int unsigned LevelWidth     = ExcisionLevelWidth,
    localparam int unsigned TailWidth      = ExcisionTailWidth,
    localparam int unsigned OvershootWidth = 23,
    localparam int unsigned RatioBits      = 16,
    localparam int unsigned TableWidth     = 6
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             running_i,
    input  logic        [SpanIndexWidth-1:0] newest_i,
    input  logic                             trigger_i,
    input  logic                             close_i,
    input  logic        [SpanIndexWidth-1:0] close_start_i,
    input  logic                             fill_i,
    input  logic        [SpanIndexWidth-1:0] fill_end_i,
    input  logic                             fill_mains_60_i,
    input  logic                             start_i,
    input  logic                             active_i,
    input  logic        [               1:0] lead_i,
    input  logic signed [OvershootWidth-1:0] overshoot_i,
    input  logic signed [    LevelWidth-1:0] baseline_i,
    input  logic signed [     WordWidth-1:0] read_word_i,
    input  logic                             divide_done_i,
    input  logic        [     RatioBits-1:0] quotient_i,
    input  logic        [     RatioBits-1:0] bound_i,
    output logic                             due_o,
    output logic                             job_o,
    output logic        [SpanIndexWidth-1:0] index_o,
    output logic                             sixty_o,
    output logic                             cosine_o,
    output logic                             sine_o,
    output logic                             divide_o,
    output logic signed [    LevelWidth-1:0] divisor_o,
    output logic signed [    LevelWidth-1:0] remainder_o,
    output logic        [               1:0] gap_o,
    output logic        [    TableWidth-1:0] bound_index_o,
    output logic        [    TableWidth-1:0] factor_index_o,
    output logic                             tail_o,
    output logic signed [     TailWidth-1:0] start_tail_o,
    output logic                             tail_start_o,
    output logic        [SpanIndexWidth-1:0] tail_first_o,
    output logic                             next_lead_o,
    output logic                             done_o
);

  localparam int unsigned WindowSamples = 8;
  localparam int unsigned DecayGap = 32;
  localparam int unsigned MeasureDelay = DecayGap + WindowSamples - 1;
  localparam int unsigned TailFraction = 8;
  localparam int unsigned SearchSteps = 5;

  typedef logic signed [WordWidth-1:0] word_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [TailWidth-1:0] tail_t;
  typedef logic [SpanIndexWidth-1:0] index_t;
  typedef logic [TableWidth-1:0] table_index_t;
  typedef logic [3:0] step_t;
  typedef logic [1:0] lead_t;
  typedef logic [1:0] gap_t;

  // Gap choices: 8, 16 and 32 samples
  localparam gap_t GapLongest = 2'd2;

  typedef enum logic [3:0] {
    Idle,
    Lead,
    WindowCos,
    WindowSin,
    WindowSum,
    Fold,
    Divide,
    Search,
    TailStart,
    TailStep,
    NextLead
  } state_e;

  state_e state_q;

  // Measurement pending after a fill
  logic pending_q;
  index_t pending_start_q;
  logic pending_mains_60_q;

  // Measurement in hand
  logic job_q;
  index_t start_q;
  gap_t gap_q;
  logic fallback_q;
  logic mains_60_q;
  step_t step_q;
  word_t point_word_q;
  level_t window_first_q;
  level_t window_second_q;
  logic [RatioBits-1:0] ratio_q;
  table_index_t search_index_q;
  logic [2:0] search_step_q;
  table_index_t [NumLeads-1:0] kept_index_q;

  logic cut_now;
  logic measure_now;
  gap_t cut_gap;
  logic cut_fits;
  level_t point_excess;
  table_index_t search_next;

  // Decay sums with the overshoot's sign folded out, and the slow-decay rule
  function automatic level_t fold_first();
    return overshoot_i[OvershootWidth-1] ? -window_first_q : window_first_q;
  endfunction

  function automatic level_t fold_second();
    level_t first;
    level_t second;
    first  = fold_first();
    second = overshoot_i[OvershootWidth-1] ? -window_second_q : window_second_q;
    if (first > 0 && second >= first && second - first <= (first >>> 3)) second = first - 1;
    return second;
  endfunction

  function automatic logic measure_accept();
    level_t first;
    level_t second;
    first  = fold_first();
    second = fold_second();
    return first > 0 && second > 0 && second < first;
  endfunction

  // Pick the longest gap whose second window ends by the new span's start
  always_comb begin
    cut_gap  = GapLongest;
    cut_fits = 1'b0;
    for (int choice = 0; choice < 3; choice++) begin
      if (ahead(
              close_start_i,
              pending_start_q + index_t'((DecayGap >> (2 - choice)) + WindowSamples - 1)
          ) >= 0) begin
        cut_gap  = gap_t'(choice);
        cut_fits = 1'b1;
      end
    end
  end

  // Measure at a close while pending, or once the longest gap has passed
  assign cut_now = close_i && pending_q;
  assign measure_now = pending_q && !close_i && newest_i == pending_start_q + index_t'(MeasureDelay);

  assign point_excess = level_t'(point_word_q) - baseline_i;
  assign search_next = search_index_q + (table_index_t'(1) << search_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      pending_q <= 1'b0;
      pending_start_q <= '0;
      pending_mains_60_q <= 1'b0;
      job_q <= 1'b0;
      start_q <= '0;
      gap_q <= GapLongest;
      fallback_q <= 1'b0;
      mains_60_q <= 1'b0;
      step_q <= '0;
      point_word_q <= '0;
      window_first_q <= '0;
      window_second_q <= '0;
      ratio_q <= '0;
      search_index_q <= '0;
      search_step_q <= '0;
      kept_index_q <= '0;
    end else if (!running_i) begin
      state_q <= Idle;
      pending_q <= 1'b0;
      job_q <= 1'b0;
      kept_index_q <= '0;
    end else begin
      // Start the measurement of this strobe, then leave the new span's measurement pending
      if (trigger_i && (cut_now || measure_now)) begin
        job_q <= 1'b1;
        start_q <= pending_start_q;
        mains_60_q <= pending_mains_60_q;
        gap_q <= measure_now ? GapLongest : cut_gap;
        fallback_q <= cut_now && !cut_fits;
        pending_q <= 1'b0;
      end
      if (trigger_i && fill_i) begin
        pending_q <= 1'b1;
        pending_start_q <= fill_end_i;
        pending_mains_60_q <= fill_mains_60_i;
      end

      if (start_i) begin
        state_q <= Lead;
      end

      unique case (state_q)
        Lead: begin
          step_q <= '0;
          window_first_q <= '0;
          window_second_q <= '0;
          if (overshoot_i == '0) begin
            state_q <= NextLead;
          end else if (fallback_q) begin
            search_index_q <= kept_index_q[lead_i];
            state_q <= TailStart;
          end else begin
            state_q <= WindowCos;
          end
        end

        // Sum both windows above the baseline, one word per pass
        WindowCos: state_q <= WindowSin;

        WindowSin: begin
          point_word_q <= read_word_i;
          state_q <= WindowSum;
        end

        WindowSum: begin
          if (step_q < step_t'(WindowSamples)) begin
            window_first_q <= window_first_q + point_excess
                            + ((step_q == '0) ? level_t'(overshoot_i) : '0);
          end else begin
            window_second_q <= window_second_q + point_excess;
          end
          step_q  <= step_q + 1'b1;
          state_q <= (step_q == step_t'(2 * WindowSamples - 1)) ? Fold : WindowCos;
        end

        Fold: state_q <= measure_accept() ? Divide : NextLead;

        Divide: begin
          if (divide_done_i) begin
            ratio_q <= quotient_i;
            search_index_q <= '0;
            search_step_q <= 3'(SearchSteps);
            state_q <= Search;
          end
        end

        // Count the ratio bounds at or below the ratio, six probes of the constant table
        Search: begin
          if (bound_i <= ratio_q) begin
            search_index_q <= search_next;
          end
          if (search_step_q == '0) begin
            state_q <= TailStart;
          end else begin
            search_step_q <= search_step_q - 1'b1;
          end
        end

        TailStart: begin
          if (!fallback_q && search_index_q == '0) begin
            state_q <= NextLead;
          end else begin
            kept_index_q[lead_i] <= search_index_q;
            state_q <= TailStep;
          end
        end

        TailStep: state_q <= NextLead;

        NextLead: begin
          if (lead_i == lead_t'(NumLeads - 1)) begin
            job_q   <= 1'b0;
            state_q <= Idle;
          end else begin
            state_q <= Lead;
          end
        end

        default: ;
      endcase
    end
  end

  assign due_o = cut_now || measure_now;
  assign job_o = job_q;

  // Word in hand, from the first window or the second
  always_comb begin
    index_o = start_q + index_t'(step_q[2:0]);
    if (step_q >= step_t'(WindowSamples)) begin
      index_o = start_q + index_t'(step_q[2:0]) + index_t'(DecayGap >> (2 - gap_q));
    end
  end

  assign sixty_o = mains_60_q;
  assign cosine_o = state_q == WindowCos;
  assign sine_o = state_q == WindowSin;

  assign divide_o = state_q == Fold && measure_accept();
  assign divisor_o = fold_first();
  assign remainder_o = fold_second();

  assign gap_o = gap_q;
  assign bound_index_o = search_next - 1'b1;
  assign factor_index_o = search_index_q;

  // Tail of the lead, started from its overshoot and stepped once
  assign tail_o = state_q == TailStart;
  assign start_tail_o = tail_t'(overshoot_i) <<< TailFraction;
  assign tail_start_o = state_q == TailStep;
  assign tail_first_o = start_q + 1'b1;

  assign next_lead_o = state_q == NextLead && lead_i != lead_t'(NumLeads - 1);
  assign done_o = state_q == NextLead && lead_i == lead_t'(NumLeads - 1);

  // Assertions
`ifndef SYNTHESIS
  // The measurement runs to its end without giving way
  a_runs_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != Idle |-> active_i);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == Idle && job_q);
`endif

endmodule
