// Rhythm and event unit

module rbl_rhythm
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               beat_valid_i,
    input  beat_t              beat_i,
    input  logic               mark_valid_i,
    input  pacer_mark_t        mark_i,
    input  logic        [ 4:0] event_enable_i,
    input  logic        [ 7:0] heart_rate_interval_i,
    input  logic        [ 7:0] run_length_i,
    input  logic        [ 7:0] bigeminy_length_i,
    output logic               event_valid_o,
    output event_t             event_o,
    output logic        [15:0] heart_rate_o,
    output logic        [15:0] drop_count_o
);

  localparam int unsigned QueueDepth = Cfg.Slots + 1;
  localparam int unsigned FifoDepth = Cfg.EventFifoDepth;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned LengthWidth = 16;
  localparam int unsigned RrWidth = 16;
  localparam int unsigned DividendWidth = 20;
  localparam int unsigned DivideCycles = DividendWidth;
  localparam int unsigned DivideCountWidth = $clog2(DivideCycles);
  localparam int unsigned GapWidth = $clog2(RhythmEventSpacing);
  localparam logic [DividendWidth-1:0] RateScale = DividendWidth'(960000);
  localparam logic [LengthWidth-1:0] LengthMax = '1;
  localparam class_t ClassNormal = 3'd0;
  localparam class_t ClassVentricular = 3'd2;

  // Beat event slots in offer order
  localparam int unsigned SlotHeartRate = 0;
  localparam int unsigned SlotPause = 1;
  localparam int unsigned SlotRun = 2;
  localparam int unsigned SlotBigeminy = 3;
  localparam int unsigned BeatEvents = 4;
  localparam int unsigned PacerEnableBit = 4;

  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [RrWidth-1:0] rr_t;

  typedef struct packed {
    tick_t  tick;
    class_t class_id;
    rr_t    post_rr;
    rr_t    average_rr;
    logic   poor;
    logic   pacer;
    logic   no_model;
    logic   pause;
  } queue_entry_t;

  typedef enum logic [1:0] {
    SeqIdle,
    SeqDivide,
    SeqEmit
  } seq_state_e;

  // Register groups and their reset values
  typedef struct packed {
    seq_state_e            state;
    logic [BeatEvents-1:0] pending;
  } sequencer_t;

  typedef struct packed {
    logic        pending;
    pacer_mark_t mark;
  } pacer_t;

  typedef struct packed {
    logic [7:0] beat_count;
    length_t    run;
    logic       run_reported;
    length_t    pattern;
    logic       pattern_last_ventricular;
    logic       pattern_reported;
  } rhythm_t;

  typedef struct packed {
    tick_t   tick;
    rr_t     average;
    rr_t     pause_value;
    logic    run_end;
    length_t run_value;
    logic    pattern_end;
    length_t pattern_value;
  } beat_values_t;

  typedef struct packed {
    logic [DividendWidth-1:0]    dividend;
    rr_t                         divisor;
    rr_t                         remainder;
    logic [DivideCountWidth-1:0] count;
    logic [15:0]                 heart_rate;
  } divider_t;

  typedef struct packed {
    logic [GapWidth-1:0] gap;
    logic [15:0]         drop_count;
    logic                valid;
    event_t              data;
  } output_t;

  localparam sequencer_t SequencerReset = '{state: SeqIdle, pending: '0};
  localparam pacer_t PacerReset = '0;
  localparam rhythm_t RhythmReset = '0;
  localparam beat_values_t BeatValuesReset = '0;
  localparam divider_t DividerReset = '0;
  localparam output_t OutputReset = '0;

  // Clamp the register fields
  logic [7:0] interval;
  logic [7:0] run_length;
  logic [7:0] bigeminy_length;

  assign interval = (heart_rate_interval_i < 8'(RhythmIntervalMin)) ?
      8'(RhythmIntervalMin) : heart_rate_interval_i;
  assign run_length = (run_length_i < 8'(RhythmRunLengthMin)) ?
      8'(RhythmRunLengthMin) : run_length_i;
  assign bigeminy_length = (bigeminy_length_i < 8'(RhythmBigeminyLengthMin)) ?
      8'(RhythmBigeminyLengthMin) : bigeminy_length_i;

  // Beat queue
  queue_entry_t                       queue_in;
  queue_entry_t                       entry;
  logic                               queue_ready;
  logic                               queue_valid;
  logic                               take;
  logic         [QueueCountWidth-1:0] queue_count;
  logic                               poor_quality;

  // Flag lead-off or saturation on any lead
  always_comb begin
    poor_quality = 1'b0;
    for (int lead = 0; lead < NumLeads; lead++) begin
      poor_quality |= |(beat_i.quality[lead] & RhythmPoorQuality);
    end
  end

  // Ignore the fields the rhythm rules do not read
  logic unused_beat;
  assign unused_beat = ^{beat_i.score, beat_i.margin, beat_i.version, beat_i.pre_rr,
                         beat_i.fraction, beat_i.search_back, beat_i.late, beat_i.settling};

  // Queue the fields the rules read
  assign queue_in = '{
          tick: beat_i.tick,
          class_id: beat_i.class_id,
          post_rr: beat_i.post_rr,
          average_rr: beat_i.average_rr,
          poor: poor_quality,
          pacer: beat_i.pacer,
          no_model: beat_i.no_model,
          pause: beat_i.pause
      };

  rbl_fifo #(
      .data_t(queue_entry_t),
      .Depth (QueueDepth)
  ) u_beat_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (beat_valid_i && queue_ready),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(take),
      .out_data_o (entry),
      .count_o    (queue_count)
  );

  // Sequencer state
  sequencer_t                  sequencer_q;
  logic       [BeatEvents-1:0] pending_next;
  pacer_t                      pacer_q;
  logic                        beat_offer;
  logic                        offer_valid;
  event_t                      offer_event;
  logic                        divide_last;

  // Take the next record while idle
  assign take = (sequencer_q.state == SeqIdle) && queue_valid;

  // Rhythm state
  rhythm_t       rhythm_q;

  // Update for the beat taken this cycle
  logic          is_normal;
  logic          is_ventricular;
  logic    [7:0] beat_count_next;
  logic          heart_rate_due;
  length_t       run_next;
  logic          run_reported_next;
  logic          run_due;
  logic          run_end;
  length_t       run_value;
  length_t       pattern_next;
  logic          pattern_reported_next;
  logic          pattern_due;
  logic          pattern_end;
  length_t       pattern_value;

  always_comb begin
    logic qualifying;
    logic [7:0] count_plus;
    length_t run_plus;
    length_t pattern_plus;

    // Classify the beat
    qualifying = !entry.no_model && !entry.poor && !entry.pacer;
    is_normal = qualifying && (entry.class_id == ClassNormal);
    is_ventricular = qualifying && (entry.class_id == ClassVentricular);

    // Count beats towards the heart-rate interval
    count_plus = rhythm_q.beat_count + 8'd1;
    heart_rate_due = (count_plus >= interval);
    beat_count_next = heart_rate_due ? 8'd0 : count_plus;

    // Extend or end the ventricular run
    run_plus = (rhythm_q.run == LengthMax) ? rhythm_q.run : rhythm_q.run + length_t'(1);
    if (is_ventricular) begin
      run_next = run_plus;
      run_due = !rhythm_q.run_reported && (run_plus >= length_t'(run_length));
      run_end = 1'b0;
      run_value = run_plus;
      run_reported_next = rhythm_q.run_reported || run_due;
    end else begin
      run_next = '0;
      run_due = rhythm_q.run_reported;
      run_end = 1'b1;
      run_value = rhythm_q.run;
      run_reported_next = 1'b0;
    end

    // Extend, restart or end the bigeminy pattern
    pattern_plus = (rhythm_q.pattern == LengthMax) ? rhythm_q.pattern :
        rhythm_q.pattern + length_t'(1);
    pattern_next = rhythm_q.pattern;
    pattern_reported_next = rhythm_q.pattern_reported;
    pattern_due = 1'b0;
    pattern_end = 1'b0;
    pattern_value = rhythm_q.pattern;
    if (!is_normal && !is_ventricular) begin
      pattern_next = '0;
      pattern_due = rhythm_q.pattern_reported;
      pattern_end = 1'b1;
      pattern_reported_next = 1'b0;
    end else if (rhythm_q.pattern == '0) begin
      pattern_next = length_t'(1);
    end else if (rhythm_q.pattern_last_ventricular == is_ventricular) begin
      pattern_next = length_t'(1);
      pattern_due = rhythm_q.pattern_reported;
      pattern_end = 1'b1;
      pattern_reported_next = 1'b0;
    end else begin
      pattern_next = pattern_plus;
      pattern_due = !rhythm_q.pattern_reported && (pattern_plus >= length_t'(bigeminy_length));
      pattern_value = pattern_plus;
      pattern_reported_next = rhythm_q.pattern_reported || pattern_due;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rhythm_q <= RhythmReset;
    end else if (clear_i) begin
      rhythm_q <= RhythmReset;
    end else if (take) begin
      rhythm_q.beat_count <= beat_count_next;
      rhythm_q.run <= run_next;
      rhythm_q.run_reported <= run_reported_next;
      rhythm_q.pattern <= pattern_next;
      rhythm_q.pattern_reported <= pattern_reported_next;
      if (is_normal || is_ventricular) begin
        rhythm_q.pattern_last_ventricular <= is_ventricular;
      end
    end
  end

  // Event values of the beat in progress
  beat_values_t values_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      values_q <= BeatValuesReset;
    end else if (clear_i) begin
      values_q <= BeatValuesReset;
    end else if (take) begin
      values_q <= '{
          tick: entry.tick,
          average: entry.average_rr,
          pause_value: entry.post_rr,
          run_end: run_end,
          run_value: run_value,
          pattern_end: pattern_end,
          pattern_value: pattern_value
      };
    end
  end

  // Heart-rate division, one quotient bit per cycle
  divider_t divider_q;
  logic [RrWidth:0] partial;
  logic partial_fits;
  logic [DividendWidth-1:0] quotient;

  assign partial = {divider_q.remainder, divider_q.dividend[DividendWidth-1]};
  assign partial_fits = (partial >= {1'b0, divider_q.divisor});
  assign quotient = {divider_q.dividend[DividendWidth-2:0], partial_fits};
  assign divide_last = (sequencer_q.state == SeqDivide) &&
      (32'(divider_q.count) == DivideCycles - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divider_q <= DividerReset;
    end else if (clear_i) begin
      divider_q <= DividerReset;
    end else if (take && heart_rate_due) begin
      divider_q.dividend <= RateScale + DividendWidth'(entry.average_rr >> 1);
      divider_q.divisor <= entry.average_rr;
      divider_q.remainder <= '0;
      divider_q.count <= '0;
    end else if (sequencer_q.state == SeqDivide) begin
      divider_q.dividend <= quotient;
      divider_q.remainder <= partial_fits ? rr_t'(partial - {1'b0, divider_q.divisor}) :
          rr_t'(partial);
      divider_q.count <= divider_q.count + 1'b1;

      // Saturate the quotient to 16 bits and give zero for a zero average
      if (divide_last) begin
        if (divider_q.divisor == '0) begin
          divider_q.heart_rate <= '0;
        end else if (quotient > DividendWidth'(16'hFFFF)) begin
          divider_q.heart_rate <= 16'hFFFF;
        end else begin
          divider_q.heart_rate <= quotient[15:0];
        end
      end
    end
  end

  assign heart_rate_o = divider_q.heart_rate;

  // Sequencer
  logic [BeatEvents-1:0] due;
  logic [BeatEvents-1:0] beat_enable;
  logic [BeatEvents-1:0] lowest;

  assign due[SlotHeartRate] = heart_rate_due;
  assign due[SlotPause] = entry.pause;
  assign due[SlotRun] = run_due;
  assign due[SlotBigeminy] = pattern_due;
  assign beat_enable = event_enable_i[BeatEvents-1:0];

  // Pick the first pending beat event, yielding to a pacer event
  assign lowest = sequencer_q.pending & (~sequencer_q.pending + 1'b1);
  assign beat_offer = (sequencer_q.state == SeqEmit) && !pacer_q.pending;

  always_comb begin
    pending_next = sequencer_q.pending;
    if (take) begin
      pending_next = due & beat_enable;
    end else if (beat_offer) begin
      pending_next = sequencer_q.pending & ~lowest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequencer_q <= SequencerReset;
    end else if (clear_i) begin
      sequencer_q <= SequencerReset;
    end else begin
      sequencer_q.pending <= pending_next;
      unique case (sequencer_q.state)
        SeqIdle: begin
          if (take && heart_rate_due) begin
            sequencer_q.state <= SeqDivide;
          end else if (take && (pending_next != '0)) begin
            sequencer_q.state <= SeqEmit;
          end
        end
        SeqDivide: begin
          if (divide_last) begin
            sequencer_q.state <= (sequencer_q.pending != '0) ? SeqEmit : SeqIdle;
          end
        end
        SeqEmit: begin
          if (pending_next == '0) begin
            sequencer_q.state <= SeqIdle;
          end
        end
        default: sequencer_q.state <= SeqIdle;
      endcase
    end
  end

  // Pacer mark, offered in the cycle after its strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pacer_q <= PacerReset;
    end else if (clear_i) begin
      pacer_q <= PacerReset;
    end else begin
      pacer_q.pending <= mark_valid_i && event_enable_i[PacerEnableBit];
      if (mark_valid_i) begin
        pacer_q.mark <= mark_i;
      end
    end
  end

  // Event offered to the FIFO
  always_comb begin
    offer_valid = pacer_q.pending || (beat_offer && (sequencer_q.pending != '0));
    offer_event = '{kind: EventPacer, tick: values_q.tick, value: '0};
    if (pacer_q.pending) begin
      offer_event.tick  = pacer_q.mark.tick;
      offer_event.value = 32'({pacer_q.mark.leads, pacer_q.mark.phase});
    end else begin
      unique case (1'b1)
        lowest[SlotHeartRate]: begin
          offer_event.kind  = EventHeartRate;
          offer_event.value = {values_q.average, divider_q.heart_rate};
        end
        lowest[SlotPause]: begin
          offer_event.kind  = EventPause;
          offer_event.value = {16'd0, values_q.pause_value};
        end
        lowest[SlotRun]: begin
          offer_event.kind  = EventVentricularRun;
          offer_event.value = {values_q.run_end, 15'd0, values_q.run_value};
        end
        lowest[SlotBigeminy]: begin
          offer_event.kind  = EventBigeminy;
          offer_event.value = {values_q.pattern_end, 15'd0, values_q.pattern_value};
        end
        default: begin
          offer_event.kind  = EventPacer;
          offer_event.value = '0;
        end
      endcase
    end
  end

  // Event FIFO, drop when full
  logic                         fifo_ready;
  logic                         fifo_push;
  logic                         drop;
  logic                         fifo_valid;
  logic                         take_out;
  event_t                       fifo_head;
  logic    [FifoCountWidth-1:0] fifo_count;
  output_t                      output_q;

  assign fifo_push = offer_valid && fifo_ready;
  assign drop = offer_valid && !fifo_ready;
  assign take_out = fifo_valid && (output_q.gap == '0);

  rbl_fifo #(
      .data_t(event_t),
      .Depth (FifoDepth)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (offer_event),
      .out_valid_o(fifo_valid),
      .out_ready_i(take_out),
      .out_data_o (fifo_head),
      .count_o    (fifo_count)
  );

  // Space the output and count drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_q <= OutputReset;
    end else if (clear_i) begin
      output_q <= OutputReset;
    end else begin
      if (take_out) begin
        output_q.gap <= GapWidth'(RhythmEventSpacing - 1);
      end else if (output_q.gap != '0) begin
        output_q.gap <= output_q.gap - 1'b1;
      end
      if (drop && (output_q.drop_count != 16'hFFFF)) begin
        output_q.drop_count <= output_q.drop_count + 16'd1;
      end
      output_q.valid <= take_out;
      if (take_out) begin
        output_q.data <= fifo_head;
      end
    end
  end

  assign event_valid_o = output_q.valid;
  assign event_o = output_q.data;
  assign drop_count_o = output_q.drop_count;

  // Assertions
`ifndef SYNTHESIS
  logic checking_q;
  logic [BeatEvents-1:0] enable_taken_q;
  logic [7:0] since_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      enable_taken_q <= '0;
      since_event_q <= '1;
    end else begin
      checking_q <= 1'b1;
      if (take) begin
        enable_taken_q <= beat_enable;
      end
      if (clear_i) begin
        since_event_q <= '1;
      end else if (event_valid_o) begin
        since_event_q <= 8'd1;
      end else if (since_event_q != '1) begin
        since_event_q <= since_event_q + 8'd1;
      end
    end
  end

  a_beat_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    beat_valid_i |-> queue_ready);

  a_mark_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    mark_valid_i |=> !mark_valid_i);

  a_fifo_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    fifo_push |-> fifo_ready && 32'(fifo_count) < FifoDepth);

  a_fifo_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    drop |-> 32'(fifo_count) == FifoDepth);

  a_fifo_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) take_out |-> fifo_valid);

  a_output_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    event_valid_o |-> 32'(since_event_q) >= RhythmEventSpacing);

  a_beat_event_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    offer_valid && !pacer_q.pending |-> (lowest & enable_taken_q) != '0);

  a_pacer_event_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) pacer_q.pending |-> $past(
      event_enable_i[PacerEnableBit]
  ));

  a_take_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    take |-> sequencer_q.state == SeqIdle);

  a_divide_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    sequencer_q.state == SeqDivide |-> 32'(divider_q.count) < DivideCycles);

  a_divide_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    take && heart_rate_due |=> (sequencer_q.state == SeqDivide) [* DivideCycles]);

  a_heart_rate_at_divide_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) $changed(
      divider_q.heart_rate
  ) |-> $past(
      divide_last
  ) || $past(
      clear_i
  ));

  a_emit_has_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    sequencer_q.state == SeqEmit |-> sequencer_q.pending != '0);

  a_run_reported_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    rhythm_q.run_reported |-> rhythm_q.run >= length_t'(RhythmRunLengthMin));

  a_run_zero_unreported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    rhythm_q.run == '0 |-> !rhythm_q.run_reported);

  a_run_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) $past(
      rhythm_q.run
  ) == LengthMax && rhythm_q.run != LengthMax |-> rhythm_q.run == '0);

  a_pattern_reported_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    rhythm_q.pattern_reported |-> rhythm_q.pattern >= length_t'(RhythmBigeminyLengthMin));

  a_pattern_zero_unreported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    rhythm_q.pattern == '0 |-> !rhythm_q.pattern_reported);

  a_beat_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    rhythm_q.beat_count != 8'hFF);

  a_drop_count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) $past(
      output_q.drop_count
  ) == 16'hFFFF && !$past(
      clear_i
  ) |-> output_q.drop_count == 16'hFFFF);

  a_queue_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q) 32'(queue_count) <= QueueDepth);
`endif

endmodule
