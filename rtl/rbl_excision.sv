// Pacer pulse excision

module rbl_excision
  import rbl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       run_i,
    input  logic                       mains_60_i,
    input  logic        [NumLeads-1:0] usable_i,
    input  logic                       in_valid_i,
    input  cic_sample_t                in_i,
    input  pacer_span_t                span_i,
    output logic                       out_valid_o,
    output cic_sample_t                out_o
);

  // Line and span geometry, in 16 kHz samples
  localparam int unsigned Depth = ExcisionDepth;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned OnsetLead = 4;
  localparam int unsigned SettleSamples = 4;
  localparam int unsigned SpanReach = 48;
  localparam int unsigned BaseSamples = 8;
  localparam int unsigned BaseShift = 3;
  localparam int unsigned WindowSamples = 8;
  localparam int unsigned DecayGap = 32;
  localparam int unsigned MeasureDelay = DecayGap + WindowSamples - 1;

  // Overshoot, tail and tracker constants
  localparam int unsigned OvershootMin = 256;
  localparam int unsigned TailFraction = 8;
  localparam int unsigned FactorBits = 18;
  localparam int unsigned RatioBits = 16;
  localparam int unsigned EstimateShift = 27;
  localparam int unsigned CicLimit = 1 << 20;
  localparam int unsigned RailLevel = PacerRailLevel;

  // Widths
  localparam int unsigned WordWidth = CicWidth;
  localparam int unsigned IndexWidth = SpanIndexWidth;
  localparam int unsigned StepWidth = 6;
  localparam int unsigned SineWidth = 15;
  localparam int unsigned MulAWidth = 36;
  localparam int unsigned MulBWidth = 19;
  localparam int unsigned ProductWidth = MulAWidth + MulBWidth;
  localparam int unsigned EstimateWidth = 26;
  localparam int unsigned BaseSumWidth = WordWidth + 3;
  localparam int unsigned MainsSumWidth = EstimateWidth + 3;
  localparam int unsigned LevelWidth = 30;
  localparam int unsigned OvershootWidth = 23;
  localparam int unsigned TailWidth = 32;
  localparam int unsigned WeightWidth = 36;
  localparam int unsigned ErrorWidth = 28;
  localparam int unsigned DividerWidth = 30;
  localparam int unsigned CountWidth = $clog2(DividerWidth + 1);
  localparam int unsigned LengthWidth = 6;
  localparam int unsigned FillCountWidth = $clog2(Depth + 1);

  typedef logic signed [WordWidth-1:0] word_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic signed [MulAWidth-1:0] mul_a_t;
  typedef logic signed [MulBWidth-1:0] mul_b_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [EstimateWidth-1:0] estimate_t;
  typedef logic signed [BaseSumWidth-1:0] base_sum_t;
  typedef logic signed [MainsSumWidth-1:0] mains_sum_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [OvershootWidth-1:0] overshoot_t;
  typedef logic signed [TailWidth-1:0] tail_t;
  typedef logic [FactorBits-1:0] factor_t;
  typedef logic [5:0] table_index_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic [DividerWidth-1:0] divide_t;
  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [1:0] lead_t;
  typedef logic [1:0] gap_t;

  // Gap choices of the decay measurement: 8, 16 and 32 samples
  localparam gap_t GapLongest = 2'd2;

  typedef enum logic [5:0] {
    Idle,
    SlotStart,
    SlotInput,
    SlotStepFirst,
    SlotStepSecond,
    SlotTrigger,
    TrackCos,
    TrackSin,
    TrackError,
    TrackCosUpdate,
    TrackSinUpdate,
    SlotRead,
    SlotCapture,
    MeasureLead,
    MeasureCos,
    MeasureSin,
    MeasureSum,
    MeasureFold,
    MeasureDivide,
    MeasureSearch,
    MeasureStart,
    MeasureStep,
    MeasureNext,
    CloseCos,
    CloseSin,
    CloseSum,
    CloseRead,
    CloseAdd,
    LoopRead,
    LoopWrite,
    FillEndCos,
    FillEndSin,
    FillEndSum,
    FillStartCos,
    FillStartSin,
    FillStartSum,
    FillDivide,
    FillCos,
    FillSin,
    FillWrite
  } state_e;

  logic running;
  logic accept;

  // Sequencer
  state_e state_q;
  state_e resume_q;
  logic resume_valid_q;
  lead_t slot_lead_q;
  lead_t job_lead_q;
  lead_t loop_lead_q;
  step_t step_q;
  logic strobe_q;
  logic slot_due_q;

  // Strobe inputs
  cic_sample_t input_q;
  logic [NumLeads-1:0] usable_q;
  logic mains_60_q;
  pacer_span_t span_q;

  // Sample count and mains phase of the newest word
  index_t newest_q;
  logic [FillCountWidth-1:0] written_q;

  // Output word of every lead and whether it came from the line
  cic_sample_t out_q;
  logic out_live_q;

  // Mains tracker and the weights a pulse job works with
  weight_t weight_cos;
  weight_t weight_sin;
  weight_t copy_cos;
  weight_t copy_sin;
  error_t track_error;
  error_t error_q;
  logic copy_weights;

  // Span of the latest close
  logic span_mains_60_q;
  logic span_pending_q;
  index_t span_start_q;
  index_t span_end_q;
  length_t span_length_q;
  base_sum_t [NumLeads-1:0] base_sum_q;
  mains_sum_t [NumLeads-1:0] mains_sum_q;
  overshoot_t [NumLeads-1:0] overshoot_q;
  logic [NumLeads-1:0] fill_usable_q;
  table_index_t [NumLeads-1:0] kept_index_q;

  // Decay measurement
  logic decay_pending_q;
  index_t decay_start_q;
  logic decay_mains_60_q;
  logic measure_job_q;
  index_t measure_start_q;
  gap_t measure_gap_q;
  logic measure_fallback_q;
  logic measure_mains_60_q;
  level_t window_first_q;
  level_t window_second_q;
  logic [RatioBits-1:0] ratio_q;
  table_index_t search_index_q;
  logic [2:0] search_step_q;

  // Close and fill jobs
  logic close_mains_job_q;
  logic close_sum_job_q;
  logic fill_job_q;
  word_t point_word_q;
  level_t end_value_q;
  level_t line_value_q;
  level_t line_quotient_q;
  length_t line_step_q;
  length_t line_remainder_q;
  logic line_negative_q;

  // Shared multiplier, its operands and the mains estimate of the word in hand
  mul_a_t mul_a;
  mul_b_t mul_b;
  product_t product_q;
  product_t estimate_acc_q;
  estimate_t estimate;

  // Word in hand and its phase
  index_t word_index;
  index_t word_distance;
  logic word_sixty;
  logic rom_cosine;
  logic signed [SineWidth+1:0] rom_sine;
  factor_t table_factor;
  logic [RatioBits-1:0] table_bound;
  table_index_t bound_index;

  // Line RAMs, one per lead
  logic [NumLeads-1:0] ram_req;
  logic ram_we;
  addr_t ram_addr;
  word_t ram_wdata;
  word_t [NumLeads-1:0] ram_rdata;
  logic read_q;
  lead_t read_lead_q;
  word_t read_word;

  // Divider
  logic divide_start;
  logic [CountWidth-1:0] divide_steps;
  divide_t divide_numerator;
  divide_t divide_remainder;
  divide_t divide_divisor;
  logic divide_busy;
  logic divide_done;
  divide_t divide_quotient;
  divide_t divide_rest;

  // Tails
  word_t input_word;
  word_t loop_word;
  index_t loop_index;
  mul_a_t tail_mul_a;
  mul_b_t tail_mul_b;
  logic handover_armed;
  logic [NumLeads-1:0] pending_work;

  // Triggers of the strobe
  index_t close_start;
  index_t close_end;
  logic end_in_close;
  logic end_in_span;
  logic fill_now;
  logic measure_now;
  logic cut_now;
  gap_t cut_gap;
  logic cut_fits;

  // Pulse job values
  level_t baseline;
  level_t point_excess;
  logic point_small;
  overshoot_t overshoot_kept;
  level_t fill_difference;
  logic [NumLeads-1:0] loop_ready;
  lead_t loop_pick;
  tail_t start_tail;
  table_index_t search_next;
  logic [LengthWidth:0] remainder_sum;
  logic line_carry;

  assign running = run_i & ~clear_i;
  assign accept  = in_valid_i & running;

  // Signed distance of two sample numbers modulo 128
  function automatic logic signed [IndexWidth-1:0] ahead(index_t later, index_t earlier);
    return $signed(later - earlier);
  endfunction

  function automatic word_t clamp_word(level_t value);
    if (value > level_t'(CicLimit)) return word_t'(CicLimit);
    if (value < -level_t'(CicLimit)) return -word_t'(CicLimit);
    return word_t'(value);
  endfunction

  function automatic mul_a_t magnitude_a(tail_t value);
    return value[TailWidth-1] ? -mul_a_t'(value) : mul_a_t'(value);
  endfunction

  function automatic logic railed(word_t value);
    return value >= word_t'(RailLevel) || value <= -word_t'(RailLevel);
  endfunction

  // Word in hand of each state
  always_comb begin
    unique case (state_q)
      MeasureCos, MeasureSin, MeasureSum: begin
        word_index = measure_start_q + index_t'(step_q[2:0]);
        if (step_q >= step_t'(WindowSamples)) begin
          word_index = measure_start_q + index_t'(step_q[2:0]) + index_t'(DecayGap >> (2 - measure_gap_q));
        end
      end
      CloseCos, CloseSin, CloseSum, CloseRead, CloseAdd:
      word_index = span_start_q - index_t'(step_q);
      FillEndCos, FillEndSin, FillEndSum: word_index = span_end_q;
      FillStartCos, FillStartSin, FillStartSum: word_index = span_start_q;
      FillCos, FillSin, FillWrite: word_index = span_start_q + index_t'(step_q);
      LoopRead, LoopWrite: word_index = loop_index;
      TrackCos, TrackSin, TrackError, TrackCosUpdate, TrackSinUpdate:
      word_index = newest_q - index_t'(Depth);
      SlotRead, SlotCapture: word_index = newest_q + 1'b1;
      default: word_index = newest_q;
    endcase
  end

  assign word_distance = newest_q - word_index;

  // Phase of the word in hand with the mains setting of its job
  always_comb begin
    unique case (state_q)
      MeasureCos, MeasureSin, MeasureSum: word_sixty = measure_mains_60_q;
      TrackCos, TrackSin, TrackError, TrackCosUpdate, TrackSinUpdate: word_sixty = mains_60_q;
      default: word_sixty = span_mains_60_q;
    endcase
  end

  // Cosine in the first multiply of an estimate or a weight update, sine in the second
  always_comb begin
    unique case (state_q)
      TrackCos, TrackError, MeasureCos, CloseCos, FillEndCos, FillStartCos, FillCos:
      rom_cosine = 1'b1;
      default: rom_cosine = 1'b0;
    endcase
  end

  assign search_next = search_index_q + (table_index_t'(1) << search_step_q);
  assign bound_index = search_next - 1'b1;

  rbl_excision_phase u_phase (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .running_i     (running),
      .advance_i     (state_q == SlotStart),
      .distance_i    (word_distance),
      .sixty_i       (word_sixty),
      .cosine_i      (rom_cosine),
      .sine_o        (rom_sine),
      .factor_index_i(search_index_q),
      .factor_o      (table_factor),
      .bound_gap_i   (measure_gap_q),
      .bound_index_i (bound_index),
      .bound_o       (table_bound)
  );

  // Mains estimate from the two products of the last two cycles
  always_comb begin
    product_t sum;
    sum = estimate_acc_q + product_q;
    estimate = estimate_t'(sum >>> EstimateShift);
  end

  assign baseline = (level_t'(base_sum_q[job_lead_q]) >>> BaseShift) + level_t'(estimate)
                  - (level_t'(mains_sum_q[job_lead_q]) >>> BaseShift);

  // Tail slots, the hand-over and the corrections of a new tail
  rbl_excision_tails u_tails (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .running_i       (running),
      .newest_i        (newest_q),
      .usable_i        (usable_q),
      .slot_lead_i     (slot_lead_q),
      .input_value_i   (word_t'(input_q.value[slot_lead_q])),
      .store_i         (state_q == SlotInput),
      .step_first_i    (state_q == SlotStepFirst),
      .step_second_i   (state_q == SlotStepSecond),
      .slot_end_i      (state_q == SlotStepSecond && slot_lead_q == lead_t'(NumLeads - 1)),
      .product_i       (product_q),
      .start_i         (state_q == MeasureStep),
      .start_lead_i    (job_lead_q),
      .start_tail_i    (start_tail),
      .start_factor_i  (table_factor),
      .start_first_i   (measure_start_q + 1'b1),
      .arm_i           (state_q == MeasureNext && job_lead_q == lead_t'(NumLeads - 1)),
      .loop_issue_i    (state_q == LoopRead),
      .loop_step_i     (state_q == LoopWrite),
      .loop_lead_i     (loop_lead_q),
      .loop_read_i     (read_word),
      .input_word_o    (input_word),
      .loop_word_o     (loop_word),
      .loop_index_o    (loop_index),
      .loop_ready_o    (loop_ready),
      .loop_pick_o     (loop_pick),
      .mul_a_o         (tail_mul_a),
      .mul_b_o         (tail_mul_b),
      .handover_armed_o(handover_armed),
      .pending_work_o  (pending_work)
  );

  // Triggers of the strobe, in the order the close, the fill and the measurement take effect
  always_comb begin
    index_t onset_start;
    onset_start = span_q.onset - index_t'(OnsetLead);
    close_start = onset_start;
    if (ahead(newest_q, onset_start) > $signed(IndexWidth'(SpanReach))) begin
      close_start = newest_q - index_t'(SpanReach);
    end
    close_end = span_q.last_edge + index_t'(SettleSamples);
  end

  always_comb begin
    cut_gap  = GapLongest;
    cut_fits = 1'b0;
    for (int choice = 0; choice < 3; choice++) begin
      if (ahead(
              close_start, decay_start_q + index_t'((DecayGap >> (2 - choice)) + WindowSamples - 1)
          ) >= 0) begin
        cut_gap  = gap_t'(choice);
        cut_fits = 1'b1;
      end
    end
  end

  assign cut_now = span_q.close && decay_pending_q;
  assign end_in_close = ahead(newest_q, close_end) >= 0;
  assign end_in_span = ahead(newest_q, span_end_q) >= 0;
  assign fill_now = (span_q.close && end_in_close) || (span_pending_q && end_in_span);
  assign measure_now = decay_pending_q && !span_q.close
                    && newest_q == decay_start_q + index_t'(MeasureDelay);

  // Pulse job arithmetic: the word in hand above its baseline, and the overshoot kept from it
  assign point_excess = level_t'(point_word_q) - baseline;
  assign point_small = point_excess < level_t'(OvershootMin) && point_excess > -level_t'(OvershootMin);

  always_comb begin
    level_t limit;
    limit = level_t'((1 << (OvershootWidth - 1)) - 1);
    overshoot_kept = overshoot_t'(point_excess);
    if (point_excess > limit) overshoot_kept = overshoot_t'(limit);
    if (point_excess < -limit) overshoot_kept = -overshoot_t'(limit);
    if (point_small || railed(point_word_q) || !fill_usable_q[job_lead_q]) overshoot_kept = '0;
  end

  assign fill_difference = end_value_q - (level_t'(point_word_q) - level_t'(estimate));

  assign start_tail = tail_t'(overshoot_q[job_lead_q]) <<< TailFraction;
  assign remainder_sum = {1'b0, line_remainder_q} + {1'b0, line_step_q};
  assign line_carry = remainder_sum >= {1'b0, span_length_q};

  // Shared multiplier operands
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (state_q)
      SlotInput, SlotStepFirst, LoopRead: begin
        mul_a = tail_mul_a;
        mul_b = tail_mul_b;
      end
      TrackCos: begin
        mul_a = mul_a_t'(weight_cos);
        mul_b = mul_b_t'(rom_sine);
      end
      TrackSin: begin
        mul_a = mul_a_t'(weight_sin);
        mul_b = mul_b_t'(rom_sine);
      end
      TrackError: begin
        mul_a = mul_a_t'(track_error);
        mul_b = mul_b_t'(rom_sine);
      end
      TrackCosUpdate: begin
        mul_a = mul_a_t'(error_q);
        mul_b = mul_b_t'(rom_sine);
      end
      MeasureCos, CloseCos, FillEndCos, FillStartCos, FillCos: begin
        mul_a = mul_a_t'(copy_cos);
        mul_b = mul_b_t'(rom_sine);
      end
      MeasureSin, CloseSin, FillEndSin, FillStartSin, FillSin: begin
        mul_a = mul_a_t'(copy_sin);
        mul_b = mul_b_t'(rom_sine);
      end
      MeasureStart: begin
        mul_a = magnitude_a(start_tail);
        mul_b = mul_b_t'({1'b0, table_factor});
      end
      default: ;
    endcase
  end

  // Mains tracker weights and the copy the pulse jobs work with
  assign copy_weights = state_q == SlotTrigger && (cut_now || measure_now || span_q.close || fill_now);

  rbl_excision_tracker u_tracker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .running_i   (running),
      .lead_i      (slot_lead_q),
      .job_lead_i  (job_lead_q),
      .word_i      (word_t'(out_q.value[slot_lead_q])),
      .estimate_i  (estimate),
      .product_i   (product_q),
      .mean_i      (state_q == TrackCos),
      .error_i     (state_q == TrackError),
      .cos_update_i(state_q == TrackCosUpdate),
      .sin_update_i(state_q == TrackSinUpdate),
      .copy_i      (copy_weights),
      .weight_cos_o(weight_cos),
      .weight_sin_o(weight_sin),
      .copy_cos_o  (copy_cos),
      .copy_sin_o  (copy_sin),
      .error_o     (track_error),
      .error_q_o   (error_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      estimate_acc_q <= '0;
    end else begin
      product_q <= mul_a * mul_b;
      estimate_acc_q <= product_q;
    end
  end

  // Line RAM port
  always_comb begin
    ram_req = '0;
    ram_we = 1'b0;
    ram_addr = addr_t'(word_index);
    ram_wdata = '0;
    unique case (state_q)
      SlotInput: begin
        ram_req[slot_lead_q] = 1'b1;
        ram_we = 1'b1;
        ram_wdata = input_word;
      end
      SlotRead: ram_req[slot_lead_q] = 1'b1;
      MeasureCos, CloseRead, FillEndCos, FillStartCos: ram_req[job_lead_q] = 1'b1;
      FillWrite: begin
        ram_req[job_lead_q] = 1'b1;
        ram_we = 1'b1;
        ram_wdata = clamp_word(line_value_q + level_t'(estimate));
      end
      LoopRead: ram_req[loop_lead_q] = 1'b1;
      LoopWrite: begin
        ram_req[loop_lead_q] = 1'b1;
        ram_we = 1'b1;
        ram_wdata = loop_word;
      end
      default: ;
    endcase
  end

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_line
    rbl_ram_sp #(
        .Words(Depth),
        .Width(WordWidth)
    ) u_line (
        .clk_i  (clk_i),
        .req_i  (ram_req[lead]),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[lead])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_lead_q <= '0;
    end else begin
      read_q <= ram_req != '0 && !ram_we;
      for (int lead = 0; lead < NumLeads; lead++) begin
        if (ram_req[lead]) read_lead_q <= lead_t'(lead);
      end
    end
  end

  assign read_word = ram_rdata[read_lead_q];

  // Divider for the line quotient and the decay ratio
  always_comb begin
    level_t magnitude;
    divide_start = 1'b0;
    divide_steps = CountWidth'(DividerWidth);
    divide_numerator = '0;
    divide_remainder = '0;
    divide_divisor = divide_t'(span_length_q);
    magnitude = fill_difference[LevelWidth-1] ? -fill_difference : fill_difference;
    if (state_q == FillStartSum) begin
      divide_start = 1'b1;
      divide_numerator = divide_t'(magnitude);
    end else if (state_q == MeasureFold && measure_accept()) begin
      divide_start = 1'b1;
      divide_steps = CountWidth'(RatioBits);
      divide_remainder = divide_t'(fold_second());
      divide_divisor = divide_t'(fold_first());
    end
  end

  // Decay sums with the overshoot's sign folded out, and the slow-decay rule
  function automatic level_t fold_first();
    return overshoot_q[job_lead_q][OvershootWidth-1] ? -window_first_q : window_first_q;
  endfunction

  function automatic level_t fold_second();
    level_t first;
    level_t second;
    first  = fold_first();
    second = overshoot_q[job_lead_q][OvershootWidth-1] ? -window_second_q : window_second_q;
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

  rbl_excision_divider #(
      .Width(DividerWidth)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (!running),
      .start_i    (divide_start),
      .steps_i    (divide_steps),
      .numerator_i(divide_numerator),
      .remainder_i(divide_remainder),
      .divisor_i  (divide_divisor),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (divide_quotient),
      .remainder_o(divide_rest)
  );

  // Strobe capture: the span message follows the CIC strobe by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      input_q <= '0;
      usable_q <= '0;
      mains_60_q <= 1'b0;
      span_q <= '0;
    end else if (!running) begin
      strobe_q <= 1'b0;
      span_q   <= '0;
    end else begin
      strobe_q <= accept;
      if (accept) begin
        input_q <= in_i;
        usable_q <= usable_i;
        mains_60_q <= mains_60_i;
      end
      if (strobe_q) begin
        span_q <= span_i;
      end
    end
  end

  // Sequencer and datapath registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      resume_q <= Idle;
      resume_valid_q <= 1'b0;
      slot_lead_q <= '0;
      job_lead_q <= '0;
      loop_lead_q <= '0;
      step_q <= '0;
      slot_due_q <= 1'b0;
      newest_q <= '1;
      written_q <= '0;
      out_q <= '0;
      out_live_q <= 1'b0;
      span_mains_60_q <= 1'b0;
      span_pending_q <= 1'b0;
      span_start_q <= '0;
      span_end_q <= '0;
      span_length_q <= '0;
      base_sum_q <= '0;
      mains_sum_q <= '0;
      overshoot_q <= '0;
      fill_usable_q <= '0;
      kept_index_q <= '0;
      decay_pending_q <= 1'b0;
      decay_start_q <= '0;
      decay_mains_60_q <= 1'b0;
      measure_job_q <= 1'b0;
      measure_start_q <= '0;
      measure_gap_q <= GapLongest;
      measure_fallback_q <= 1'b0;
      measure_mains_60_q <= 1'b0;
      window_first_q <= '0;
      window_second_q <= '0;
      ratio_q <= '0;
      search_index_q <= '0;
      search_step_q <= '0;
      close_mains_job_q <= 1'b0;
      close_sum_job_q <= 1'b0;
      fill_job_q <= 1'b0;
      point_word_q <= '0;
      end_value_q <= '0;
      line_value_q <= '0;
      line_quotient_q <= '0;
      line_step_q <= '0;
      line_remainder_q <= '0;
      line_negative_q <= 1'b0;
    end else if (!running) begin
      state_q <= Idle;
      resume_q <= Idle;
      resume_valid_q <= 1'b0;
      slot_due_q <= 1'b0;
      newest_q <= '1;
      written_q <= '0;
      out_q <= '0;
      out_live_q <= 1'b0;
      span_pending_q <= 1'b0;
      kept_index_q <= '0;
      decay_pending_q <= 1'b0;
      measure_job_q <= 1'b0;
      close_mains_job_q <= 1'b0;
      close_sum_job_q <= 1'b0;
      fill_job_q <= 1'b0;
    end else begin
      if (strobe_q) begin
        slot_due_q <= 1'b1;
      end

      unique case (state_q)
        // Pick the next work: slot work, then the jobs in the order their results are needed
        Idle: begin
          if (slot_due_q) begin
            state_q <= SlotStart;
          end else if (measure_job_q) begin
            job_lead_q <= '0;
            state_q <= MeasureLead;
          end else if (close_mains_job_q) begin
            job_lead_q <= '0;
            step_q <= '0;
            state_q <= CloseCos;
          end else if (loop_ready != '0) begin
            loop_lead_q <= loop_pick;
            state_q <= LoopRead;
          end else if (close_sum_job_q) begin
            job_lead_q <= '0;
            step_q <= '0;
            state_q <= CloseRead;
          end else if (fill_job_q) begin
            job_lead_q <= '0;
            state_q <= FillEndCos;
          end
        end

        // Advance the count and the phases to the new word
        SlotStart: begin
          slot_due_q <= 1'b0;
          newest_q   <= newest_q + 1'b1;
          if (written_q != FillCountWidth'(Depth)) begin
            written_q <= written_q + 1'b1;
          end
          slot_lead_q <= '0;
          state_q <= SlotInput;
        end

        // Store the word less its tails, then step both tails
        SlotInput: state_q <= SlotStepFirst;

        SlotStepFirst: state_q <= SlotStepSecond;

        SlotStepSecond: begin
          if (slot_lead_q == lead_t'(NumLeads - 1)) begin
            state_q <= SlotTrigger;
          end else begin
            slot_lead_q <= slot_lead_q + 1'b1;
            state_q <= SlotInput;
          end
        end

        // Start the jobs of this strobe and copy the weights they work with
        SlotTrigger: begin
          if (span_q.open) begin
            span_mains_60_q <= mains_60_q;
          end
          if (cut_now || measure_now) begin
            measure_job_q <= 1'b1;
            measure_start_q <= decay_start_q;
            measure_mains_60_q <= decay_mains_60_q;
            measure_gap_q <= measure_now ? GapLongest : cut_gap;
            measure_fallback_q <= cut_now && !cut_fits;
            decay_pending_q <= 1'b0;
          end
          if (span_q.close) begin
            close_mains_job_q <= 1'b1;
            close_sum_job_q <= 1'b1;
            span_pending_q <= 1'b1;
            span_start_q <= close_start;
            span_end_q <= close_end;
            span_length_q <= length_t'(close_end - close_start);
          end
          if (fill_now) begin
            fill_job_q <= 1'b1;
            span_pending_q <= 1'b0;
            decay_pending_q <= 1'b1;
            decay_start_q <= span_q.close ? close_end : span_end_q;
            decay_mains_60_q <= span_mains_60_q;
            fill_usable_q <= usable_q;
          end
          slot_lead_q <= '0;
          state_q <= out_live_q ? TrackCos : SlotRead;
        end

        // Adapt the weights on the word that left the line at this strobe
        TrackCos: state_q <= TrackSin;

        TrackSin: state_q <= TrackError;

        TrackError: state_q <= TrackCosUpdate;

        TrackCosUpdate: state_q <= TrackSinUpdate;

        TrackSinUpdate: begin
          if (slot_lead_q == lead_t'(NumLeads - 1)) begin
            slot_lead_q <= '0;
            state_q <= SlotRead;
          end else begin
            slot_lead_q <= slot_lead_q + 1'b1;
            state_q <= TrackCos;
          end
        end

        // Read the words that leave at the next strobe
        SlotRead: state_q <= SlotCapture;

        SlotCapture: begin
          out_q.value[slot_lead_q] <= (written_q == FillCountWidth'(Depth)) ? read_word : '0;
          if (slot_lead_q == lead_t'(NumLeads - 1)) begin
            out_live_q <= written_q == FillCountWidth'(Depth);
            resume_valid_q <= 1'b0;
            state_q <= resume_valid_q ? resume_q : Idle;
          end else begin
            slot_lead_q <= slot_lead_q + 1'b1;
            state_q <= SlotRead;
          end
        end

        // Decay measurement, lead by lead
        MeasureLead: begin
          step_q <= '0;
          window_first_q <= '0;
          window_second_q <= '0;
          if (overshoot_q[job_lead_q] == '0) begin
            state_q <= MeasureNext;
          end else if (measure_fallback_q) begin
            search_index_q <= kept_index_q[job_lead_q];
            state_q <= MeasureStart;
          end else begin
            state_q <= MeasureCos;
          end
        end

        MeasureCos: state_q <= MeasureSin;

        MeasureSin: begin
          point_word_q <= read_word;
          state_q <= MeasureSum;
        end

        MeasureSum: begin
          if (step_q < step_t'(WindowSamples)) begin
            window_first_q <= window_first_q + point_excess
                            + ((step_q == '0) ? level_t'(overshoot_q[job_lead_q]) : '0);
          end else begin
            window_second_q <= window_second_q + point_excess;
          end
          step_q  <= step_q + 1'b1;
          state_q <= (step_q == step_t'(2 * WindowSamples - 1)) ? MeasureFold : MeasureCos;
        end

        MeasureFold: begin
          if (measure_accept()) begin
            state_q <= MeasureDivide;
          end else begin
            state_q <= MeasureNext;
          end
        end

        MeasureDivide: begin
          if (divide_done) begin
            ratio_q <= divide_quotient[RatioBits-1:0];
            search_index_q <= '0;
            search_step_q <= 3'd5;
            state_q <= MeasureSearch;
          end
        end

        // Count the ratio bounds at or below the ratio, six probes of the constant table
        MeasureSearch: begin
          if (table_bound <= ratio_q) begin
            search_index_q <= search_next;
          end
          if (search_step_q == '0) begin
            state_q <= MeasureStart;
          end else begin
            search_step_q <= search_step_q - 1'b1;
          end
        end

        MeasureStart: begin
          if (!measure_fallback_q && search_index_q == '0) begin
            state_q <= MeasureNext;
          end else begin
            kept_index_q[job_lead_q] <= search_index_q;
            state_q <= MeasureStep;
          end
        end

        MeasureStep: begin
          state_q <= MeasureNext;
        end

        // Move to the next lead, or end the measurement and arm the hand-over
        MeasureNext: begin
          if (job_lead_q == lead_t'(NumLeads - 1)) begin
            measure_job_q <= 1'b0;
            state_q <= Idle;
          end else begin
            job_lead_q <= job_lead_q + 1'b1;
            state_q <= MeasureLead;
          end
        end

        // Mains sum of the baseline, all leads in the close strobe
        CloseCos: state_q <= CloseSin;

        CloseSin: state_q <= CloseSum;

        CloseSum: begin
          mains_sum_q[job_lead_q] <= ((step_q == '0) ? '0 : mains_sum_q[job_lead_q])
                                   + mains_sum_t'(estimate);
          if (step_q == step_t'(BaseSamples - 1)) begin
            step_q <= '0;
            if (job_lead_q == lead_t'(NumLeads - 1)) begin
              close_mains_job_q <= 1'b0;
              state_q <= Idle;
            end else begin
              job_lead_q <= job_lead_q + 1'b1;
              state_q <= CloseCos;
            end
          end else begin
            step_q  <= step_q + 1'b1;
            state_q <= CloseCos;
          end
        end

        // Word sum of the baseline, once every earlier word is corrected
        CloseRead: state_q <= CloseAdd;

        CloseAdd: begin
          base_sum_q[job_lead_q] <= ((step_q == '0) ? '0 : base_sum_q[job_lead_q])
                                  + base_sum_t'(read_word);
          if (step_q == step_t'(BaseSamples - 1)) begin
            step_q <= '0;
            if (job_lead_q == lead_t'(NumLeads - 1)) begin
              close_sum_job_q <= 1'b0;
              state_q <= Idle;
            end else begin
              job_lead_q <= job_lead_q + 1'b1;
              state_q <= CloseRead;
            end
          end else begin
            step_q  <= step_q + 1'b1;
            state_q <= CloseRead;
          end
        end

        // Correct one word with the tail not yet handed over
        LoopRead: begin
          if (slot_due_q) begin
            state_q <= SlotStart;
          end else begin
            state_q <= LoopWrite;
          end
        end

        LoopWrite: begin
          state_q <= resume_valid_q ? resume_q : Idle;
          resume_valid_q <= 1'b0;
        end

        // Line fill: the end point and the overshoot
        FillEndCos: state_q <= FillEndSin;

        FillEndSin: begin
          point_word_q <= read_word;
          state_q <= FillEndSum;
        end

        FillEndSum: begin
          overshoot_q[job_lead_q] <= overshoot_kept;
          end_value_q <= level_t'(point_word_q) - level_t'(overshoot_kept) - level_t'(estimate);
          state_q <= FillStartCos;
        end

        // The start point and the division of the rise by the length
        FillStartCos: state_q <= FillStartSin;

        FillStartSin: begin
          point_word_q <= read_word;
          state_q <= FillStartSum;
        end

        FillStartSum: begin
          line_value_q <= level_t'(point_word_q) - level_t'(estimate);
          line_negative_q <= fill_difference < 0;
          state_q <= FillDivide;
        end

        FillDivide: begin
          if (slot_due_q) begin
            resume_q <= FillDivide;
            resume_valid_q <= 1'b1;
            state_q <= SlotStart;
          end else if (divide_done) begin
            line_remainder_q <= '0;
            step_q <= step_t'(1);
            if (!line_negative_q) begin
              line_quotient_q <= level_t'(divide_quotient);
              line_step_q <= length_t'(divide_rest);
            end else if (divide_rest == '0) begin
              line_quotient_q <= -level_t'(divide_quotient);
              line_step_q <= '0;
            end else begin
              line_quotient_q <= -level_t'(divide_quotient) - 1'b1;
              line_step_q <= span_length_q - length_t'(divide_rest);
            end
            state_q <= FillCos;
          end
        end

        // One line word per pass, less the floor of the rise so far
        FillCos: begin
          if (slot_due_q) begin
            resume_q <= FillCos;
            resume_valid_q <= 1'b1;
            state_q <= SlotStart;
          end else if (loop_ready != '0) begin
            resume_q <= FillCos;
            resume_valid_q <= 1'b1;
            loop_lead_q <= loop_pick;
            state_q <= LoopRead;
          end else begin
            line_value_q <= line_value_q + line_quotient_q + (line_carry ? level_t'(1) : '0);
            line_remainder_q <= line_carry ? length_t'(remainder_sum - {1'b0, span_length_q})
                                           : length_t'(remainder_sum);
            state_q <= FillSin;
          end
        end

        FillSin: state_q <= FillWrite;

        FillWrite: begin
          if (step_q == step_t'(span_length_q)) begin
            if (job_lead_q == lead_t'(NumLeads - 1)) begin
              fill_job_q <= 1'b0;
              state_q <= Idle;
            end else begin
              job_lead_q <= job_lead_q + 1'b1;
              state_q <= FillEndCos;
            end
          end else begin
            step_q  <= step_q + 1'b1;
            state_q <= FillCos;
          end
        end

        default: state_q <= Idle;
      endcase
    end
  end

  assign out_valid_o = accept;
  assign out_o = out_q;

  // Assertions
`ifndef SYNTHESIS
  // Slot work ends before the next strobe, and so do the jobs that must finish in their own slot
  a_slot_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !running)
    accept |-> !slot_due_q && !(state_q inside {[SlotStart : SlotCapture]}));

  a_measure_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !running)
    accept |-> !measure_job_q && !close_mains_job_q);

  // Read data is taken only in the cycle after its read
  a_read_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {SlotCapture, MeasureSin, CloseAdd, LoopWrite, FillEndSin, FillStartSin}
      |-> read_q);

  // Every word read or written is still in the line, and a write never meets a word already read out
  a_line_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_req != '0 && !(state_q inside {SlotInput, SlotRead})
      |-> word_distance <= index_t'(Depth - 2));

  // Spans are ordered and short enough for the fill
  a_span_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotTrigger && span_q.close
      |-> ahead(
      close_end, close_start
  ) > 0 && ahead(
      close_end, close_start
  ) <= $signed(
      IndexWidth'(SpanReach + SettleSamples)
  ));

  // A new job waits for no earlier one, and the pending tail is complete at its hand-over
  a_jobs_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotTrigger && (cut_now || measure_now || span_q.close || fill_now)
      |-> !fill_job_q && !close_sum_job_q && !measure_job_q);

  a_measure_after_handover :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotTrigger && (cut_now || measure_now) |-> !handover_armed && pending_work == '0);

  a_divider_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start |-> !divide_busy);

  a_span_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(span_i.open && span_i.close));

  // Value ranges the widths are chosen for
  a_estimate_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (estimate_acc_q + product_q) >>> EstimateShift == product_t'(estimate));

  a_overshoot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == FillEndSum |-> point_excess <= level_t'((1 << (OvershootWidth - 1)) - 1)
      && point_excess >= -level_t'((1 << (OvershootWidth - 1)) - 1));
`endif

endmodule
