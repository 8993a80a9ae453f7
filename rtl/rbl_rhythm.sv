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
  seq_state_e                   state_q;
  logic        [BeatEvents-1:0] pending_q;
  logic        [BeatEvents-1:0] pending_next;
  logic                         mark_pending_q;
  pacer_mark_t                  mark_q;
  logic                         beat_offer;
  logic                         offer_valid;
  event_t                       offer_event;
  logic                         divide_last;

  // Take the next record while idle
  assign take = (state_q == SeqIdle) && queue_valid;

  // Rhythm state
  logic    [7:0] beat_count_q;
  length_t       run_q;
  logic          run_reported_q;
  length_t       pattern_q;
  logic          pattern_last_ventricular_q;
  logic          pattern_reported_q;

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
    count_plus = beat_count_q + 8'd1;
    heart_rate_due = (count_plus >= interval);
    beat_count_next = heart_rate_due ? 8'd0 : count_plus;

    // Extend or end the ventricular run
    run_plus = (run_q == LengthMax) ? run_q : run_q + length_t'(1);
    if (is_ventricular) begin
      run_next = run_plus;
      run_due = !run_reported_q && (run_plus >= length_t'(run_length));
      run_end = 1'b0;
      run_value = run_plus;
      run_reported_next = run_reported_q || run_due;
    end else begin
      run_next = '0;
      run_due = run_reported_q;
      run_end = 1'b1;
      run_value = run_q;
      run_reported_next = 1'b0;
    end

    // Extend, restart or end the bigeminy pattern
    pattern_plus = (pattern_q == LengthMax) ? pattern_q : pattern_q + length_t'(1);
    pattern_next = pattern_q;
    pattern_reported_next = pattern_reported_q;
    pattern_due = 1'b0;
    pattern_end = 1'b0;
    pattern_value = pattern_q;
    if (!is_normal && !is_ventricular) begin
      pattern_next = '0;
      pattern_due = pattern_reported_q;
      pattern_end = 1'b1;
      pattern_reported_next = 1'b0;
    end else if (pattern_q == '0) begin
      pattern_next = length_t'(1);
    end else if (pattern_last_ventricular_q == is_ventricular) begin
      pattern_next = length_t'(1);
      pattern_due = pattern_reported_q;
      pattern_end = 1'b1;
      pattern_reported_next = 1'b0;
    end else begin
      pattern_next = pattern_plus;
      pattern_due = !pattern_reported_q && (pattern_plus >= length_t'(bigeminy_length));
      pattern_value = pattern_plus;
      pattern_reported_next = pattern_reported_q || pattern_due;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      run_q <= '0;
      run_reported_q <= 1'b0;
      pattern_q <= '0;
      pattern_last_ventricular_q <= 1'b0;
      pattern_reported_q <= 1'b0;
    end else if (clear_i) begin
      beat_count_q <= '0;
      run_q <= '0;
      run_reported_q <= 1'b0;
      pattern_q <= '0;
      pattern_last_ventricular_q <= 1'b0;
      pattern_reported_q <= 1'b0;
    end else if (take) begin
      beat_count_q <= beat_count_next;
      run_q <= run_next;
      run_reported_q <= run_reported_next;
      pattern_q <= pattern_next;
      pattern_reported_q <= pattern_reported_next;
      if (is_normal || is_ventricular) begin
        pattern_last_ventricular_q <= is_ventricular;
      end
    end
  end

  // Event values of the beat in progress
  tick_t event_tick_q;
  rr_t average_q;
  rr_t pause_value_q;
  logic run_end_q;
  length_t run_value_q;
  logic pattern_end_q;
  length_t pattern_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_tick_q <= '0;
      average_q <= '0;
      pause_value_q <= '0;
      run_end_q <= 1'b0;
      run_value_q <= '0;
      pattern_end_q <= 1'b0;
      pattern_value_q <= '0;
    end else if (clear_i) begin
      event_tick_q <= '0;
      average_q <= '0;
      pause_value_q <= '0;
      run_end_q <= 1'b0;
      run_value_q <= '0;
      pattern_end_q <= 1'b0;
      pattern_value_q <= '0;
    end else if (take) begin
      event_tick_q <= entry.tick;
      average_q <= entry.average_rr;
      pause_value_q <= entry.post_rr;
      run_end_q <= run_end;
      run_value_q <= run_value;
      pattern_end_q <= pattern_end;
      pattern_value_q <= pattern_value;
    end
  end

  // Heart-rate division, one quotient bit per cycle
  logic [DividendWidth-1:0] dividend_q;
  rr_t divisor_q;
  rr_t remainder_q;
  logic [DivideCountWidth-1:0] divide_count_q;
  logic [15:0] heart_rate_q;
  logic [RrWidth:0] partial;
  logic partial_fits;
  logic [DividendWidth-1:0] quotient;

  assign partial = {remainder_q, dividend_q[DividendWidth-1]};
  assign partial_fits = (partial >= {1'b0, divisor_q});
  assign quotient = {dividend_q[DividendWidth-2:0], partial_fits};
  assign divide_last = (state_q == SeqDivide) && (32'(divide_count_q) == DivideCycles - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      divide_count_q <= '0;
      heart_rate_q <= '0;
    end else if (clear_i) begin
      dividend_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      divide_count_q <= '0;
      heart_rate_q <= '0;
    end else if (take && heart_rate_due) begin
      dividend_q <= RateScale + DividendWidth'(entry.average_rr >> 1);
      divisor_q <= entry.average_rr;
      remainder_q <= '0;
      divide_count_q <= '0;
    end else if (state_q == SeqDivide) begin
      dividend_q <= quotient;
      remainder_q <= partial_fits ? rr_t'(partial - {1'b0, divisor_q}) : rr_t'(partial);
      divide_count_q <= divide_count_q + 1'b1;

      // Saturate the quotient to 16 bits and give zero for a zero average
      if (divide_last) begin
        if (divisor_q == '0) begin
          heart_rate_q <= '0;
        end else if (quotient > DividendWidth'(16'hFFFF)) begin
          heart_rate_q <= 16'hFFFF;
        end else begin
          heart_rate_q <= quotient[15:0];
        end
      end
    end
  end

  assign heart_rate_o = heart_rate_q;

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
  assign lowest = pending_q & (~pending_q + 1'b1);
  assign beat_offer = (state_q == SeqEmit) && !mark_pending_q;

  always_comb begin
    pending_next = pending_q;
    if (take) begin
      pending_next = due & beat_enable;
    end else if (beat_offer) begin
      pending_next = pending_q & ~lowest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SeqIdle;
      pending_q <= '0;
    end else if (clear_i) begin
      state_q   <= SeqIdle;
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
      unique case (state_q)
        SeqIdle: begin
          if (take && heart_rate_due) begin
            state_q <= SeqDivide;
          end else if (take && (pending_next != '0)) begin
            state_q <= SeqEmit;
          end
        end
        SeqDivide: begin
          if (divide_last) begin
            state_q <= (pending_q != '0) ? SeqEmit : SeqIdle;
          end
        end
        SeqEmit: begin
          if (pending_next == '0) begin
            state_q <= SeqIdle;
          end
        end
        default: state_q <= SeqIdle;
      endcase
    end
  end

  // Pacer mark, offered in the cycle after its strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_pending_q <= 1'b0;
      mark_q <= '0;
    end else if (clear_i) begin
      mark_pending_q <= 1'b0;
      mark_q <= '0;
    end else begin
      mark_pending_q <= mark_valid_i && event_enable_i[PacerEnableBit];
      if (mark_valid_i) begin
        mark_q <= mark_i;
      end
    end
  end

  // Event offered to the FIFO
  always_comb begin
    offer_valid = mark_pending_q || (beat_offer && (pending_q != '0));
    offer_event = '{kind: EventPacer, tick: event_tick_q, value: '0};
    if (mark_pending_q) begin
      offer_event.tick  = mark_q.tick;
      offer_event.value = 32'({mark_q.leads, mark_q.phase});
    end else begin
      unique case (1'b1)
        lowest[SlotHeartRate]: begin
          offer_event.kind  = EventHeartRate;
          offer_event.value = {average_q, heart_rate_q};
        end
        lowest[SlotPause]: begin
          offer_event.kind  = EventPause;
          offer_event.value = {16'd0, pause_value_q};
        end
        lowest[SlotRun]: begin
          offer_event.kind  = EventVentricularRun;
          offer_event.value = {run_end_q, 15'd0, run_value_q};
        end
        lowest[SlotBigeminy]: begin
          offer_event.kind  = EventBigeminy;
          offer_event.value = {pattern_end_q, 15'd0, pattern_value_q};
        end
        default: begin
          offer_event.kind  = EventPacer;
          offer_event.value = '0;
        end
      endcase
    end
  end

  // Event FIFO, drop when full
  logic                        fifo_ready;
  logic                        fifo_push;
  logic                        drop;
  logic                        fifo_valid;
  logic                        take_out;
  event_t                      fifo_head;
  logic   [FifoCountWidth-1:0] fifo_count;
  logic   [      GapWidth-1:0] gap_q;
  logic   [              15:0] drop_count_q;

  assign fifo_push = offer_valid && fifo_ready;
  assign drop = offer_valid && !fifo_ready;
  assign take_out = fifo_valid && (gap_q == '0);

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
      gap_q <= '0;
      drop_count_q <= '0;
      event_valid_o <= 1'b0;
      event_o <= '0;
    end else if (clear_i) begin
      gap_q <= '0;
      drop_count_q <= '0;
      event_valid_o <= 1'b0;
      event_o <= '0;
    end else begin
      if (take_out) begin
        gap_q <= GapWidth'(RhythmEventSpacing - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      if (drop && (drop_count_q != 16'hFFFF)) begin
        drop_count_q <= drop_count_q + 16'd1;
      end
      event_valid_o <= take_out;
      if (take_out) begin
        event_o <= fifo_head;
      end
    end
  end

  assign drop_count_o = drop_count_q;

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
    offer_valid && !mark_pending_q |-> (lowest & enable_taken_q) != '0);

  a_pacer_event_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) mark_pending_q |-> $past(
      event_enable_i[PacerEnableBit]
  ));

  a_take_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    take |-> state_q == SeqIdle);

  a_divide_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    state_q == SeqDivide |-> 32'(divide_count_q) < DivideCycles);

  a_divide_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    take && heart_rate_due |=> (state_q == SeqDivide) [* DivideCycles]);

  a_heart_rate_at_divide_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) $changed(
      heart_rate_q
  ) |-> $past(
      divide_last
  ) || $past(
      clear_i
  ));

  a_emit_has_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i)
    state_q == SeqEmit |-> pending_q != '0);

  a_run_reported_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    run_reported_q |-> run_q >= length_t'(RhythmRunLengthMin));

  a_run_zero_unreported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q) run_q == '0 |-> !run_reported_q);

  a_run_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) $past(
      run_q
  ) == LengthMax && run_q != LengthMax |-> run_q == '0);

  a_pattern_reported_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    pattern_reported_q |-> pattern_q >= length_t'(RhythmBigeminyLengthMin));

  a_pattern_zero_unreported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q)
    pattern_q == '0 |-> !pattern_reported_q);

  a_beat_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q) beat_count_q != 8'hFF);

  a_drop_count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q || clear_i) $past(
      drop_count_q
  ) == 16'hFFFF && !$past(
      clear_i
  ) |-> drop_count_q == 16'hFFFF);

  a_queue_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking_q) 32'(queue_count) <= QueueDepth);
`endif

endmodule
