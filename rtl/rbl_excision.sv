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

  // Line depth in 16 kHz samples
  localparam int unsigned Depth = ExcisionDepth;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned RatioBits = 16;

  // Widths
  localparam int unsigned WordWidth = CicWidth;
  localparam int unsigned IndexWidth = SpanIndexWidth;
  localparam int unsigned FactorBits = 18;
  localparam int unsigned MulAWidth = 36;
  localparam int unsigned MulBWidth = 19;
  localparam int unsigned ProductWidth = MulAWidth + MulBWidth;
  localparam int unsigned EstimateWidth = 26;
  localparam int unsigned LevelWidth = ExcisionLevelWidth;
  localparam int unsigned OvershootWidth = 23;
  localparam int unsigned TailWidth = ExcisionTailWidth;
  localparam int unsigned DividerWidth = LevelWidth;
  localparam int unsigned CountWidth = $clog2(DividerWidth + 1);
  localparam int unsigned TableWidth = 6;
  localparam int unsigned FillCountWidth = $clog2(Depth + 1);

  typedef logic signed [WordWidth-1:0] word_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic signed [MulAWidth-1:0] mul_a_t;
  typedef logic signed [MulBWidth-1:0] mul_b_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [EstimateWidth-1:0] estimate_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [OvershootWidth-1:0] overshoot_t;
  typedef logic signed [TailWidth-1:0] tail_t;
  typedef logic [FactorBits-1:0] factor_t;
  typedef logic [TableWidth-1:0] table_index_t;
  typedef logic [DividerWidth-1:0] divide_t;
  typedef logic [1:0] lead_t;
  typedef logic [1:0] gap_t;

  typedef enum logic [4:0] {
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
    Measure,
    Mains,
    LoopRead,
    LoopWrite,
    Sums,
    Fill
  } state_e;

  logic running;
  logic accept;

  // Sequencer
  state_e state_q;
  state_e idle_next;
  state_e resume_q;
  logic resume_valid_q;
  lead_t slot_lead_q;
  lead_t job_lead_q;
  lead_t loop_lead_q;
  logic strobe_q;
  logic slot_due_q;

  // Strobe inputs
  cic_sample_t input_q;
  logic [NumLeads-1:0] usable_q;
  logic mains_60_q;
  pacer_span_t span_q;

  // Sample count of the newest word and the words written since the start of the run
  index_t newest_q;
  logic [FillCountWidth-1:0] written_q;

  // Output word of every lead and whether it came from the line
  cic_sample_t out_q;
  logic out_live_q;

  // Decay measurement
  logic measure_due;
  logic measure_job;
  index_t measure_index;
  logic measure_sixty;
  logic measure_cosine;
  logic measure_sine;
  logic measure_divide;
  level_t measure_divisor;
  level_t measure_remainder;
  gap_t measure_gap;
  table_index_t bound_index;
  table_index_t factor_index;
  logic measure_tail;
  tail_t start_tail;
  logic tail_start;
  index_t tail_first;
  logic measure_next_lead;
  logic measure_done;

  // Span, baseline sums and line fill
  index_t close_start;
  logic fill_now;
  index_t fill_end;
  logic span_sixty;
  logic mains_job;
  logic sums_job;
  logic fill_job;
  logic span_active;
  level_t baseline;
  overshoot_t overshoot;
  index_t fill_index;
  logic fill_cosine;
  logic fill_sine;
  logic fill_read;
  logic fill_take;
  logic fill_write;
  word_t fill_word;
  logic fill_divide;
  divide_t fill_numerator;
  divide_t fill_divisor;
  logic fill_slot_wait;
  logic fill_loop_wait;
  logic fill_next_lead;
  logic fill_done;

  // Word in hand, its phase and the mains estimate
  index_t word_index;
  index_t word_distance;
  logic word_sixty;
  logic rom_cosine;
  logic job_cosine;
  logic job_sine;
  product_t product;
  estimate_t estimate;
  factor_t table_factor;
  logic [RatioBits-1:0] table_bound;

  // Line RAMs
  logic job_read;
  logic job_write;
  logic read_take;
  lead_t take_lead;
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
  logic [NumLeads-1:0] loop_ready;
  lead_t loop_pick;

  assign running = run_i & ~clear_i;
  assign accept  = in_valid_i & running;

  // Word in hand of each state
  always_comb begin
    unique case (state_q)
      Measure: word_index = measure_index;
      Mains, Sums, Fill: word_index = fill_index;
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
      Measure: word_sixty = measure_sixty;
      TrackCos, TrackSin, TrackError, TrackCosUpdate, TrackSinUpdate: word_sixty = mains_60_q;
      default: word_sixty = span_sixty;
    endcase
  end

  // Cosine in the first multiply of an estimate or a weight update, sine in the second
  assign span_active = state_q inside {Mains, Sums, Fill};
  assign job_cosine = (state_q == Measure && measure_cosine) || (span_active && fill_cosine);
  assign job_sine = (state_q == Measure && measure_sine) || (span_active && fill_sine);
  assign rom_cosine = state_q == TrackCos || state_q == TrackError || job_cosine;

  // Mains estimate of the word in hand, the tracker update and the shared multiplier
  rbl_excision_mains u_mains (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .running_i     (running),
      .advance_i     (state_q == SlotStart),
      .distance_i    (word_distance),
      .sixty_i       (word_sixty),
      .cosine_i      (rom_cosine),
      .factor_index_i(factor_index),
      .bound_gap_i   (measure_gap),
      .bound_index_i (bound_index),
      .lead_i        (slot_lead_q),
      .job_lead_i    (job_lead_q),
      .word_i        (word_t'(out_q.value[slot_lead_q])),
      .track_cos_i   (state_q == TrackCos),
      .track_sin_i   (state_q == TrackSin),
      .track_error_i (state_q == TrackError),
      .cos_update_i  (state_q == TrackCosUpdate),
      .sin_update_i  (state_q == TrackSinUpdate),
      .copy_i        (state_q == SlotTrigger && (measure_due || span_q.close || fill_now)),
      .job_cosine_i  (job_cosine),
      .job_sine_i    (job_sine),
      .tail_i        (state_q inside {SlotInput, SlotStepFirst, LoopRead}),
      .tail_a_i      (tail_mul_a),
      .tail_b_i      (tail_mul_b),
      .start_i       (state_q == Measure && measure_tail),
      .start_tail_i  (start_tail),
      .factor_o      (table_factor),
      .bound_o       (table_bound),
      .product_o     (product),
      .estimate_o    (estimate)
  );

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
      .product_i       (product),
      .start_i         (state_q == Measure && tail_start),
      .start_lead_i    (job_lead_q),
      .start_tail_i    (start_tail),
      .start_factor_i  (table_factor),
      .start_first_i   (tail_first),
      .arm_i           (state_q == Measure && measure_done),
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

  // Decay measurement of the latest fill
  rbl_excision_decay u_decay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .running_i      (running),
      .newest_i       (newest_q),
      .trigger_i      (state_q == SlotTrigger),
      .close_i        (span_q.close),
      .close_start_i  (close_start),
      .fill_i         (fill_now),
      .fill_end_i     (fill_end),
      .fill_mains_60_i(span_sixty),
      .start_i        (state_q == Idle && idle_next == Measure),
      .active_i       (state_q == Measure),
      .lead_i         (job_lead_q),
      .overshoot_i    (overshoot),
      .baseline_i     (baseline),
      .read_word_i    (read_word),
      .divide_done_i  (divide_done),
      .quotient_i     (divide_quotient[RatioBits-1:0]),
      .bound_i        (table_bound),
      .due_o          (measure_due),
      .job_o          (measure_job),
      .index_o        (measure_index),
      .sixty_o        (measure_sixty),
      .cosine_o       (measure_cosine),
      .sine_o         (measure_sine),
      .divide_o       (measure_divide),
      .divisor_o      (measure_divisor),
      .remainder_o    (measure_remainder),
      .gap_o          (measure_gap),
      .bound_index_o  (bound_index),
      .factor_index_o (factor_index),
      .tail_o         (measure_tail),
      .start_tail_o   (start_tail),
      .tail_start_o   (tail_start),
      .tail_first_o   (tail_first),
      .next_lead_o    (measure_next_lead),
      .done_o         (measure_done)
  );

  // Span of each close, its baseline sums and its line fill
  rbl_excision_fill u_fill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .running_i    (running),
      .newest_i     (newest_q),
      .trigger_i    (state_q == SlotTrigger),
      .span_i       (span_q),
      .mains_60_i   (mains_60_q),
      .usable_i     (usable_q),
      .mains_start_i(state_q == Idle && idle_next == Mains),
      .sums_start_i (state_q == Idle && idle_next == Sums),
      .fill_start_i (state_q == Idle && idle_next == Fill),
      .active_i     (span_active),
      .slot_due_i   (slot_due_q),
      .loop_ready_i (loop_ready != '0),
      .lead_i       (job_lead_q),
      .estimate_i   (estimate),
      .read_word_i  (read_word),
      .divide_done_i(divide_done),
      .quotient_i   (divide_quotient),
      .rest_i       (divide_rest),
      .close_start_o(close_start),
      .fill_now_o   (fill_now),
      .fill_end_o   (fill_end),
      .sixty_o      (span_sixty),
      .mains_job_o  (mains_job),
      .sums_job_o   (sums_job),
      .fill_job_o   (fill_job),
      .baseline_o   (baseline),
      .overshoot_o  (overshoot),
      .index_o      (fill_index),
      .cosine_o     (fill_cosine),
      .sine_o       (fill_sine),
      .read_o       (fill_read),
      .take_o       (fill_take),
      .write_o      (fill_write),
      .write_word_o (fill_word),
      .divide_o     (fill_divide),
      .numerator_o  (fill_numerator),
      .divisor_o    (fill_divisor),
      .slot_wait_o  (fill_slot_wait),
      .loop_wait_o  (fill_loop_wait),
      .next_lead_o  (fill_next_lead),
      .done_o       (fill_done)
  );

  // Line RAMs and the lead of the read data that a state takes
  assign job_read = (state_q == Measure && measure_cosine) || (span_active && fill_read);
  assign job_write = span_active && fill_write;
  assign read_take = state_q inside {SlotCapture, LoopWrite} || (state_q == Measure && measure_sine)
                  || (span_active && fill_take);

  always_comb begin
    unique case (state_q)
      SlotCapture: take_lead = slot_lead_q;
      LoopWrite: take_lead = loop_lead_q;
      default: take_lead = job_lead_q;
    endcase
  end

  rbl_excision_line u_line (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr_t'(word_index)),
      .slot_write_i(state_q == SlotInput),
      .slot_read_i (state_q == SlotRead),
      .slot_lead_i (slot_lead_q),
      .slot_word_i (input_word),
      .job_read_i  (job_read),
      .job_write_i (job_write),
      .job_lead_i  (job_lead_q),
      .job_word_i  (fill_word),
      .loop_read_i (state_q == LoopRead),
      .loop_write_i(state_q == LoopWrite),
      .loop_lead_i (loop_lead_q),
      .loop_word_i (loop_word),
      .take_i      (read_take),
      .take_lead_i (take_lead),
      .read_word_o (read_word)
  );

  // Divider for the line quotient and the decay ratio
  always_comb begin
    divide_start = 1'b0;
    divide_steps = CountWidth'(DividerWidth);
    divide_numerator = '0;
    divide_remainder = '0;
    divide_divisor = fill_divisor;
    if (span_active && fill_divide) begin
      divide_start = 1'b1;
      divide_numerator = fill_numerator;
    end else if (state_q == Measure && measure_divide) begin
      divide_start = 1'b1;
      divide_steps = CountWidth'(RatioBits);
      divide_remainder = divide_t'(measure_remainder);
      divide_divisor = divide_t'(measure_divisor);
    end
  end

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

  // Pick the next work: slot work, then the jobs in the order their results are needed
  always_comb begin
    idle_next = Idle;
    if (slot_due_q) begin
      idle_next = SlotStart;
    end else if (measure_job) begin
      idle_next = Measure;
    end else if (mains_job) begin
      idle_next = Mains;
    end else if (loop_ready != '0) begin
      idle_next = LoopRead;
    end else if (sums_job) begin
      idle_next = Sums;
    end else if (fill_job) begin
      idle_next = Fill;
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      resume_q <= Idle;
      resume_valid_q <= 1'b0;
      slot_lead_q <= '0;
      job_lead_q <= '0;
      loop_lead_q <= '0;
      slot_due_q <= 1'b0;
      newest_q <= '1;
      written_q <= '0;
      out_q <= '0;
      out_live_q <= 1'b0;
    end else if (!running) begin
      state_q <= Idle;
      resume_q <= Idle;
      resume_valid_q <= 1'b0;
      slot_due_q <= 1'b0;
      newest_q <= '1;
      written_q <= '0;
      out_q <= '0;
      out_live_q <= 1'b0;
    end else begin
      if (strobe_q) begin
        slot_due_q <= 1'b1;
      end

      unique case (state_q)
        Idle: begin
          if (idle_next inside {Measure, Mains, Sums, Fill}) begin
            job_lead_q <= '0;
          end
          if (idle_next == LoopRead) begin
            loop_lead_q <= loop_pick;
          end
          state_q <= idle_next;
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

        // Start the jobs of this strobe in the children
        SlotTrigger: begin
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

        Measure: begin
          if (measure_next_lead) begin
            job_lead_q <= job_lead_q + 1'b1;
          end
          if (measure_done) begin
            state_q <= Idle;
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

        // The fill gives way to the slot work and the corrections, and comes back where it left
        Mains, Sums, Fill: begin
          if (fill_slot_wait) begin
            resume_q <= Fill;
            resume_valid_q <= 1'b1;
            state_q <= SlotStart;
          end else if (fill_loop_wait) begin
            resume_q <= Fill;
            resume_valid_q <= 1'b1;
            loop_lead_q <= loop_pick;
            state_q <= LoopRead;
          end else if (fill_done) begin
            state_q <= Idle;
          end
          if (fill_next_lead) begin
            job_lead_q <= job_lead_q + 1'b1;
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
    accept |-> !measure_job && !mains_job);

  // Every word read or written is still in the line, and a write never meets a word already read out
  a_line_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_read || job_write || state_q inside {LoopRead, LoopWrite}
      |-> word_distance <= index_t'(Depth - 2));

  // A new job waits for no earlier one, and the pending tail is complete at its hand-over
  a_jobs_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotTrigger && (measure_due || span_q.close || fill_now)
      |-> !fill_job && !sums_job && !measure_job);

  a_measure_after_handover :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotTrigger && measure_due |-> !handover_armed && pending_work == '0);

  a_divider_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start |-> !divide_busy);

  a_span_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(span_i.open && span_i.close));
`endif

endmodule
