// Excision span, baseline sums and line fill

module rbl_excision_fill
  import rbl_pkg::*;
#(
    localparam int unsigned WordWidth      = CicWidth,
    localparam int unsigned LevelWidth     = ExcisionLevelWidth,
    localparam int unsigned EstimateWidth  = 26,
    localparam int unsigned OvershootWidth = 23,
    localparam int unsigned LengthWidth    = 6
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             running_i,
    input  logic        [SpanIndexWidth-1:0] newest_i,
    input  logic                             trigger_i,
    input  pacer_span_t                      span_i,
    input  logic                             mains_60_i,
    input  logic        [      NumLeads-1:0] usable_i,
    input  logic                             mains_start_i,
    input  logic                             sums_start_i,
    input  logic                             fill_start_i,
    input  logic                             active_i,
    input  logic                             slot_due_i,
    input  logic                             loop_ready_i,
    input  logic        [               1:0] lead_i,
    input  logic signed [ EstimateWidth-1:0] estimate_i,
    input  logic signed [     WordWidth-1:0] read_word_i,
    input  logic                             divide_done_i,
    input  logic        [    LevelWidth-1:0] quotient_i,
    input  logic        [    LevelWidth-1:0] rest_i,
    output logic        [SpanIndexWidth-1:0] close_start_o,
    output logic                             fill_now_o,
    output logic        [SpanIndexWidth-1:0] fill_end_o,
    output logic                             sixty_o,
    output logic                             mains_job_o,
    output logic                             sums_job_o,
    output logic                             fill_job_o,
    output logic signed [    LevelWidth-1:0] baseline_o,
    output logic signed [OvershootWidth-1:0] overshoot_o,
    output logic        [SpanIndexWidth-1:0] index_o,
    output logic                             cosine_o,
    output logic                             sine_o,
    output logic                             read_o,
    output logic                             take_o,
    output logic                             write_o,
    output logic signed [     WordWidth-1:0] write_word_o,
    output logic                             divide_o,
    output logic        [    LevelWidth-1:0] numerator_o,
    output logic        [    LevelWidth-1:0] divisor_o,
    output logic                             slot_wait_o,
    output logic                             loop_wait_o,
    output logic                             next_lead_o,
    output logic                             done_o
);

  // Span geometry, in 16 kHz samples
  localparam int unsigned OnsetLead = 4;
  localparam int unsigned SettleSamples = 4;
  localparam int unsigned SpanReach = 48;
  localparam int unsigned BaseSamples = 8;
  localparam int unsigned BaseShift = 3;
  localparam int unsigned OvershootMin = 256;
  localparam int unsigned RailLevel = PacerRailLevel;

  localparam int unsigned IndexWidth = SpanIndexWidth;
  localparam int unsigned BaseSumWidth = WordWidth + 3;
  localparam int unsigned MainsSumWidth = EstimateWidth + 3;

  typedef logic signed [WordWidth-1:0] word_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [OvershootWidth-1:0] overshoot_t;
  typedef logic signed [BaseSumWidth-1:0] base_sum_t;
  typedef logic signed [MainsSumWidth-1:0] mains_sum_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [LengthWidth-1:0] step_t;
  typedef logic [1:0] lead_t;

  typedef enum logic [3:0] {
    Idle,
    MainsCos,
    MainsSin,
    MainsSum,
    SumRead,
    SumAdd,
    EndCos,
    EndSin,
    EndSum,
    StartCos,
    StartSin,
    StartSum,
    Divide,
    LineCos,
    LineSin,
    LineWrite
  } state_e;

  state_e state_q;
  step_t step_q;

  // Span of the latest close and its baseline sums
  logic mains_60_q;
  logic pending_q;
  index_t span_start_q;
  index_t span_end_q;
  length_t span_length_q;
  logic mains_job_q;
  logic sums_job_q;
  base_sum_t [NumLeads-1:0] base_sum_q;
  mains_sum_t [NumLeads-1:0] mains_sum_q;

  // Line fill
  logic fill_job_q;
  logic [NumLeads-1:0] usable_q;
  overshoot_t [NumLeads-1:0] overshoot_q;
  word_t point_word_q;
  level_t end_value_q;
  level_t line_value_q;
  level_t line_quotient_q;
  length_t line_step_q;
  length_t line_remainder_q;
  logic line_negative_q;

  index_t close_start;
  index_t close_end;
  logic end_in_close;
  logic end_in_span;
  logic fill_now;
  level_t point_excess;
  logic point_small;
  overshoot_t overshoot_kept;
  level_t difference;
  logic [LengthWidth:0] remainder_sum;
  logic line_carry;
  logic sum_last;
  logic line_last;
  logic lead_last;
  logic lead_end;

  function automatic logic railed(word_t value);
    return value >= word_t'(RailLevel) || value <= -word_t'(RailLevel);
  endfunction

  // Span of a close, and whether its end has arrived
  always_comb begin
    index_t onset_start;
    onset_start = span_i.onset - index_t'(OnsetLead);
    close_start = onset_start;
    if (ahead(newest_i, onset_start) > $signed(IndexWidth'(SpanReach))) begin
      close_start = newest_i - index_t'(SpanReach);
    end
    close_end = span_i.last_edge + index_t'(SettleSamples);
  end

  assign end_in_close = ahead(newest_i, close_end) >= 0;
  assign end_in_span = ahead(newest_i, span_end_q) >= 0;
  assign fill_now = (span_i.close && end_in_close) || (pending_q && end_in_span);

  assign baseline_o = (level_t'(base_sum_q[lead_i]) >>> BaseShift) + level_t'(estimate_i)
                    - (level_t'(mains_sum_q[lead_i]) >>> BaseShift);

  // Overshoot of the end word above its baseline, kept only when large and on a usable lead
  assign point_excess = level_t'(point_word_q) - baseline_o;
  assign point_small = point_excess < level_t'(OvershootMin) && point_excess > -level_t'(OvershootMin);

  always_comb begin
    level_t limit;
    limit = level_t'((1 << (OvershootWidth - 1)) - 1);
    overshoot_kept = overshoot_t'(point_excess);
    if (point_excess > limit) overshoot_kept = overshoot_t'(limit);
    if (point_excess < -limit) overshoot_kept = -overshoot_t'(limit);
    if (point_small || railed(point_word_q) || !usable_q[lead_i]) overshoot_kept = '0;
  end

  // Rise of the line, and the step of its remainder
  assign difference = end_value_q - (level_t'(point_word_q) - level_t'(estimate_i));
  assign remainder_sum = {1'b0, line_remainder_q} + {1'b0, line_step_q};
  assign line_carry = remainder_sum >= {1'b0, span_length_q};

  assign sum_last = step_q == step_t'(BaseSamples - 1);
  assign line_last = step_q == step_t'(span_length_q);
  assign lead_last = lead_i == lead_t'(NumLeads - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      step_q <= '0;
      mains_60_q <= 1'b0;
      pending_q <= 1'b0;
      span_start_q <= '0;
      span_end_q <= '0;
      span_length_q <= '0;
      mains_job_q <= 1'b0;
      sums_job_q <= 1'b0;
      base_sum_q <= '0;
      mains_sum_q <= '0;
      fill_job_q <= 1'b0;
      usable_q <= '0;
      overshoot_q <= '0;
      point_word_q <= '0;
      end_value_q <= '0;
      line_value_q <= '0;
      line_quotient_q <= '0;
      line_step_q <= '0;
      line_remainder_q <= '0;
      line_negative_q <= 1'b0;
    end else if (!running_i) begin
      state_q <= Idle;
      pending_q <= 1'b0;
      mains_job_q <= 1'b0;
      sums_job_q <= 1'b0;
      fill_job_q <= 1'b0;
    end else begin
      // Take the span of a close, and start its fill once its end has arrived
      if (trigger_i) begin
        if (span_i.open) begin
          mains_60_q <= mains_60_i;
        end
        if (span_i.close) begin
          mains_job_q <= 1'b1;
          sums_job_q <= 1'b1;
          pending_q <= 1'b1;
          span_start_q <= close_start;
          span_end_q <= close_end;
          span_length_q <= length_t'(close_end - close_start);
        end
        if (fill_now) begin
          fill_job_q <= 1'b1;
          usable_q   <= usable_i;
          pending_q  <= 1'b0;
        end
      end

      if (mains_start_i) begin
        step_q  <= '0;
        state_q <= MainsCos;
      end
      if (sums_start_i) begin
        step_q  <= '0;
        state_q <= SumRead;
      end
      if (fill_start_i) begin
        state_q <= EndCos;
      end

      if (active_i) begin
        unique case (state_q)
          // Mains sum of the baseline, all leads in the close strobe
          MainsCos: state_q <= MainsSin;

          MainsSin: state_q <= MainsSum;

          MainsSum: begin
            mains_sum_q[lead_i] <= ((step_q == '0) ? '0 : mains_sum_q[lead_i]) + mains_sum_t'(estimate_i);
            step_q <= sum_last ? '0 : step_q + 1'b1;
            if (sum_last && lead_last) begin
              mains_job_q <= 1'b0;
              state_q <= Idle;
            end else begin
              state_q <= MainsCos;
            end
          end

          // Word sum of the baseline, once every earlier word is corrected
          SumRead: state_q <= SumAdd;

          SumAdd: begin
            base_sum_q[lead_i] <= ((step_q == '0) ? '0 : base_sum_q[lead_i]) + base_sum_t'(read_word_i);
            step_q <= sum_last ? '0 : step_q + 1'b1;
            if (sum_last && lead_last) begin
              sums_job_q <= 1'b0;
              state_q <= Idle;
            end else begin
              state_q <= SumRead;
            end
          end

          // End point and overshoot
          EndCos: state_q <= EndSin;

          EndSin: begin
            point_word_q <= read_word_i;
            state_q <= EndSum;
          end

          EndSum: begin
            overshoot_q[lead_i] <= overshoot_kept;
            end_value_q <= level_t'(point_word_q) - level_t'(overshoot_kept) - level_t'(estimate_i);
            state_q <= StartCos;
          end

          // Start point, then divide the rise by the length
          StartCos: state_q <= StartSin;

          StartSin: begin
            point_word_q <= read_word_i;
            state_q <= StartSum;
          end

          StartSum: begin
            line_value_q <= level_t'(point_word_q) - level_t'(estimate_i);
            line_negative_q <= difference < 0;
            state_q <= Divide;
          end

          // Round a falling line's quotient down and mirror its remainder
          Divide: begin
            if (!slot_due_i && divide_done_i) begin
              line_remainder_q <= '0;
              step_q <= step_t'(1);
              if (!line_negative_q) begin
                line_quotient_q <= level_t'(quotient_i);
                line_step_q <= length_t'(rest_i);
              end else if (rest_i == '0) begin
                line_quotient_q <= -level_t'(quotient_i);
                line_step_q <= '0;
              end else begin
                line_quotient_q <= -level_t'(quotient_i) - 1'b1;
                line_step_q <= span_length_q - length_t'(rest_i);
              end
              state_q <= LineCos;
            end
          end

          // One line word per pass
          LineCos: begin
            if (!slot_due_i && !loop_ready_i) begin
              line_value_q <= line_value_q + line_quotient_q + (line_carry ? level_t'(1) : '0);
              line_remainder_q <= line_carry ? length_t'(remainder_sum - {1'b0, span_length_q})
                                             : length_t'(remainder_sum);
              state_q <= LineSin;
            end
          end

          LineSin: state_q <= LineWrite;

          LineWrite: begin
            if (!line_last) begin
              step_q  <= step_q + 1'b1;
              state_q <= LineCos;
            end else if (!lead_last) begin
              state_q <= EndCos;
            end else begin
              fill_job_q <= 1'b0;
              state_q <= Idle;
            end
          end

          default: ;
        endcase
      end
    end
  end

  assign close_start_o = close_start;
  assign fill_now_o = fill_now;
  assign fill_end_o = span_i.close ? close_end : span_end_q;
  assign sixty_o = mains_60_q;
  assign mains_job_o = mains_job_q;
  assign sums_job_o = sums_job_q;
  assign fill_job_o = fill_job_q;
  assign overshoot_o = overshoot_q[lead_i];

  // Word in hand
  always_comb begin
    unique case (state_q)
      MainsCos, MainsSin, MainsSum, SumRead, SumAdd: index_o = span_start_q - index_t'(step_q);
      EndCos, EndSin, EndSum: index_o = span_end_q;
      StartCos, StartSin, StartSum: index_o = span_start_q;
      default: index_o = span_start_q + index_t'(step_q);
    endcase
  end

  assign cosine_o = state_q inside {MainsCos, EndCos, StartCos, LineCos};
  assign sine_o = state_q inside {MainsSin, EndSin, StartSin, LineSin};
  assign read_o = state_q inside {SumRead, EndCos, StartCos};
  assign take_o = state_q inside {SumAdd, EndSin, StartSin};
  assign write_o = state_q == LineWrite;
  assign write_word_o = clamp_word(line_value_q + level_t'(estimate_i));

  assign divide_o = state_q == StartSum;
  assign numerator_o = difference[LevelWidth-1] ? -difference : difference;
  assign divisor_o = LevelWidth'(span_length_q);

  // Give way to the slot work between words, and to the corrections before a line word
  assign slot_wait_o = state_q inside {Divide, LineCos} && slot_due_i;
  assign loop_wait_o = state_q == LineCos && !slot_due_i && loop_ready_i;

  // Move to the next lead at the end of a lead's sums or line
  always_comb begin
    unique case (state_q)
      MainsSum, SumAdd: lead_end = sum_last;
      LineWrite: lead_end = line_last;
      default: lead_end = 1'b0;
    endcase
  end

  assign next_lead_o = lead_end && !lead_last;
  assign done_o = lead_end && lead_last;

  // Assertions
`ifndef SYNTHESIS
  // Spans are ordered and short enough for the fill
  a_span_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger_i && span_i.close |-> ahead(
      close_end, close_start
  ) > 0 && ahead(
      close_end, close_start
  ) <= $signed(
      IndexWidth'(SpanReach + SettleSamples)
  ));

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mains_start_i || sums_start_i || fill_start_i |-> state_q == Idle);

  // The overshoot fits its width before the saturation
  a_overshoot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_i && state_q == EndSum |-> point_excess <= level_t'((1 << (OvershootWidth - 1)) - 1)
      && point_excess >= -level_t'((1 << (OvershootWidth - 1)) - 1));
`endif

endmodule
