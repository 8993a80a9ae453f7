// Rhythm unit testbench

`timescale 1ns / 1ps

module tb_rhythm;
  import rbl_pkg::*;

  localparam realtime ClockPeriod = 122ns;
  localparam int unsigned QueueDepth = DefaultCfg.Slots + 1;
  localparam int unsigned FifoDepth = DefaultCfg.EventFifoDepth;
  localparam int unsigned Spacing = RhythmEventSpacing;
  localparam int unsigned DivideCycles = 20;
  localparam int unsigned LengthMax = 65535;

  localparam int ClassN = 0;
  localparam int ClassS = 1;
  localparam int ClassV = 2;
  localparam int ClassF = 3;
  localparam int ClassQ = 4;

  typedef enum int {
    StepIdle,
    StepDivide,
    StepEmit
  } step_state_e;

  // Cycle model written from the rhythm page
  class rhythm_model;
    beat_t queue[$];
    event_t pending[$];
    event_t fifo[$];
    step_state_e state;
    int divide_left;
    int unsigned divide_result;
    bit mark_offer;
    event_t mark_event;
    int gap;
    bit out_valid;
    event_t out_event;
    int unsigned heart_rate;
    int unsigned drops;
    int unsigned count;
    int unsigned run;
    bit run_reported;
    int unsigned pattern;
    bit pattern_ventricular;
    bit pattern_reported;
    int unsigned offered;
    int unsigned dropped;

    function new();
      reset();
    endfunction

    function automatic void reset();
      queue.delete();
      pending.delete();
      fifo.delete();
      state = StepIdle;
      divide_left = 0;
      divide_result = 0;
      mark_offer = 0;
      mark_event = '0;
      gap = 0;
      out_valid = 0;
      out_event = '0;
      heart_rate = 0;
      drops = 0;
      count = 0;
      run = 0;
      run_reported = 0;
      pattern = 0;
      pattern_ventricular = 0;
      pattern_reported = 0;
    endfunction

    static function int unsigned rate_of(int unsigned average);
      longint unsigned quotient;
      if (average == 0) return 0;
      quotient = (64'd960000 + average / 2) / average;
      return (quotient > 65535) ? 65535 : int'(quotient);
    endfunction

    static function int unsigned at_least(int unsigned value, int unsigned floor);
      return (value < floor) ? floor : value;
    endfunction

    static function bit poor(beat_t beat);
      for (int lead = 0; lead < NumLeads; lead++) begin
        if (beat.quality[lead].lead_off || beat.quality[lead].saturation) return 1;
      end
      return 0;
    endfunction

    static function event_t make(event_kind_e kind, tick_t tick, logic [31:0] value);
      event_t result;
      result.kind  = kind;
      result.tick  = tick;
      result.value = value;
      return result;
    endfunction

    // Apply the rules of one beat and list its enabled events
    function automatic void take(beat_t beat, logic [4:0] enable, int unsigned interval_field,
                                 int unsigned run_field, int unsigned bigeminy_field,
                                 output bit divide);
      int unsigned interval = at_least(interval_field, 1);
      int unsigned run_length = at_least(run_field, 2);
      int unsigned bigeminy_length = at_least(bigeminy_field, 4);
      bit good = !beat.no_model && !beat.pacer && !poor(beat);
      bit is_v = good && beat.class_id == 3'(ClassV);
      bit is_n = good && beat.class_id == 3'(ClassN);
      event_t list[$];

      count++;
      divide = (count >= interval);
      if (divide) begin
        count = 0;
        divide_result = rate_of(beat.average_rr);
        list.push_back(make(EventHeartRate, beat.tick, {beat.average_rr, 16'(divide_result)}));
      end

      if (beat.pause) list.push_back(make(EventPause, beat.tick, {16'd0, beat.post_rr}));

      if (is_v) begin
        if (run < LengthMax) run++;
        if (!run_reported && run >= run_length) begin
          run_reported = 1;
          list.push_back(make(EventVentricularRun, beat.tick, 32'(run)));
        end
      end else begin
        if (run_reported) begin
          list.push_back(make(EventVentricularRun, beat.tick, 32'h8000_0000 | 32'(run)));
        end
        run = 0;
        run_reported = 0;
      end

      if (!is_v && !is_n) begin
        if (pattern_reported) begin
          list.push_back(make(EventBigeminy, beat.tick, 32'h8000_0000 | 32'(pattern)));
        end
        pattern = 0;
        pattern_reported = 0;
      end else if (pattern == 0) begin
        pattern = 1;
        pattern_ventricular = is_v;
      end else if (pattern_ventricular == is_v) begin
        if (pattern_reported) begin
          list.push_back(make(EventBigeminy, beat.tick, 32'h8000_0000 | 32'(pattern)));
        end
        pattern = 1;
        pattern_ventricular = is_v;
        pattern_reported = 0;
      end else begin
        if (pattern < LengthMax) pattern++;
        pattern_ventricular = is_v;
        if (!pattern_reported && pattern >= bigeminy_length) begin
          pattern_reported = 1;
          list.push_back(make(EventBigeminy, beat.tick, 32'(pattern)));
        end
      end

      pending.delete();
      foreach (list[index]) begin
        if (enable[int'(list[index].kind)-1]) pending.push_back(list[index]);
      end
    endfunction

    // Advance one clock edge with the inputs seen at that edge
    function automatic void step(bit clear, bit beat_valid, beat_t beat, bit mark_valid,
                                 pacer_mark_t mark, logic [4:0] enable, int unsigned interval,
                                 int unsigned run_length, int unsigned bigeminy_length);
      step_state_e next_state = state;
      bit have_offer = 0;
      event_t offer;
      int unsigned size;

      if (clear) begin
        reset();
        return;
      end

      // Offer a pacer event first, else the next beat event
      if (mark_offer) begin
        offer = mark_event;
        have_offer = 1;
      end else if (state == StepEmit) begin
        offer = pending.pop_front();
        have_offer = 1;
        if (pending.size() == 0) next_state = StepIdle;
      end

      // Take a beat or count down the division
      if (state == StepIdle && queue.size() > 0) begin
        bit divide;
        take(queue.pop_front(), enable, interval, run_length, bigeminy_length, divide);
        if (divide) begin
          next_state  = StepDivide;
          divide_left = DivideCycles;
        end else if (pending.size() > 0) begin
          next_state = StepEmit;
        end
      end else if (state == StepDivide) begin
        divide_left--;
        if (divide_left == 0) begin
          heart_rate = divide_result;
          next_state = (pending.size() > 0) ? StepEmit : StepIdle;
        end
      end
      state = next_state;

      // Event FIFO and output spacing
      size = fifo.size();
      out_valid = (size > 0) && (gap == 0);
      if (out_valid) out_event = fifo.pop_front();
      if (have_offer) begin
        offered++;
        if (size < FifoDepth) begin
          fifo.push_back(offer);
        end else begin
          dropped++;
          if (drops < 65535) drops++;
        end
      end
      gap = out_valid ? Spacing - 1 : ((gap > 0) ? gap - 1 : 0);

      // Marks and beats arriving at this edge
      mark_offer = mark_valid && enable[4];
      if (mark_valid) begin
        mark_event = make(EventPacer, mark.tick, 32'({mark.leads, mark.phase}));
      end
      if (beat_valid) queue.push_back(beat);
    endfunction

    function automatic bit idle();
      return state == StepIdle && queue.size() == 0 && fifo.size() == 0 && !mark_offer;
    endfunction
  endclass

  logic clk;
  logic rst_n;
  logic clear;
  logic beat_valid;
  beat_t beat;
  logic mark_valid;
  pacer_mark_t mark;
  logic [4:0] event_enable;
  logic [7:0] interval;
  logic [7:0] run_length;
  logic [7:0] bigeminy_length;
  logic event_valid;
  event_t event_record;
  logic [15:0] heart_rate;
  logic [15:0] drop_count;

  rbl_rhythm #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (clear),
      .beat_valid_i         (beat_valid),
      .beat_i               (beat),
      .mark_valid_i         (mark_valid),
      .mark_i               (mark),
      .event_enable_i       (event_enable),
      .heart_rate_interval_i(interval),
      .run_length_i         (run_length),
      .bigeminy_length_i    (bigeminy_length),
      .event_valid_o        (event_valid),
      .event_o              (event_record),
      .heart_rate_o         (heart_rate),
      .drop_count_o         (drop_count)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Run state
  rhythm_model model;
  string test_name;
  longint unsigned cycle;
  int errors;
  int unsigned checked_cycles;
  int unsigned events_seen;
  int unsigned kinds_seen[6];
  event_t observed[$];
  tick_t next_tick;
  int unsigned beats_sent;
  int unsigned marks_sent;
  int unsigned max_queue;
  int unsigned max_fifo;
  bit reset_seen;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0d ERROR %s", cycle, message);
  endtask

  function automatic string show(event_t value);
    return $sformatf("kind %0d tick %0d value 0x%08h", value.kind, value.tick, value.value);
  endfunction

  // Step the model at every edge and compare every output after it
  always @(posedge clk) begin
    if (rst_n) begin
      model.step(clear, beat_valid, beat, mark_valid, mark, event_enable, interval, run_length,
                 bigeminy_length);
      if (model.queue.size() > max_queue) max_queue = model.queue.size();
      if (model.fifo.size() > max_fifo) max_fifo = model.fifo.size();
    end
    cycle++;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      checked_cycles++;
      if (event_valid !== model.out_valid) begin
        fail($sformatf("event_valid_o %b, model %b", event_valid, model.out_valid));
      end
      if (event_record !== model.out_event) begin
        fail($sformatf("event_o %s, model %s", show(event_record), show(model.out_event)));
      end
      if (heart_rate !== 16'(model.heart_rate)) begin
        fail($sformatf("heart_rate_o %0d, model %0d", heart_rate, model.heart_rate));
      end
      if (drop_count !== 16'(model.drops)) begin
        fail($sformatf("drop_count_o %0d, model %0d", drop_count, model.drops));
      end
      if (event_valid === 1'b1) begin
        events_seen++;
        kinds_seen[int'(event_record.kind)]++;
        observed.push_back(event_record);
      end
    end else if (reset_seen && (event_valid !== 1'b0 || event_record !== '0 ||
                                heart_rate !== '0 || drop_count !== '0)) begin
      fail("outputs not zero in reset");
    end
    reset_seen = !rst_n;
  end

  // Drivers, all changes at the falling edge after the checks
  task automatic idle_inputs();
    beat_valid = 1'b0;
    mark_valid = 1'b0;
    clear = 1'b0;
  endtask

  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic beat_t make_beat(int class_id, int unsigned rr, int unsigned average);
    beat_t result;
    result = '0;
    next_tick += tick_t'(rr);
    result.tick = next_tick;
    result.class_id = 3'(class_id);
    result.pre_rr = 16'(rr);
    result.post_rr = 16'(rr);
    result.average_rr = 16'(average);
    result.score[0] = 16'($urandom);
    result.margin = 16'($urandom);
    result.version = 16'h0101;
    return result;
  endfunction

  // Send one beat, waiting while the queue is full
  task automatic send(beat_t value, int unsigned gap = 0);
    while (model.queue.size() >= QueueDepth) @(negedge clk);
    beat = value;
    beat_valid = 1'b1;
    @(negedge clk);
    beat_valid = 1'b0;
    beats_sent++;
    if (gap > 0) cycles(gap);
  endtask

  task automatic send_class(int class_id, int unsigned gap = 30);
    send(make_beat(class_id, 800, 800), gap);
  endtask

  task automatic send_mark(tick_t tick, logic [3:0] phase, logic [2:0] leads);
    mark = '{tick: tick, phase: phase, leads: leads};
    mark_valid = 1'b1;
    @(negedge clk);
    mark_valid = 1'b0;
    marks_sent++;
  endtask

  task automatic drain();
    int unsigned guard = 0;
    while (!model.idle() || model.gap != 0) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) begin
        fail("unit never went idle");
        return;
      end
    end
    cycles(2);
  endtask

  // Compare the events seen since a mark with a list written by hand
  task automatic expect_events(int unsigned from, event_t expected[$], string label);
    int unsigned got = observed.size() - from;
    if (got != expected.size()) begin
      fail($sformatf("%s: %0d events, expected %0d", label, got, expected.size()));
    end
    foreach (expected[index]) begin
      if (from + index < observed.size() && observed[from+index] !== expected[index]) begin
        fail($sformatf(
             "%s: event %0d is %s, expected %s",
             label,
             index,
             show(
                 observed[from+index]
             ),
             show(
                 expected[index]
             )
             ));
      end
    end
    $display("%0d %s: %0d events as expected", cycle, label, expected.size());
  endtask

  function automatic event_t ev(event_kind_e kind, tick_t tick, logic [31:0] value);
    return rhythm_model::make(kind, tick, value);
  endfunction

  task automatic hard_reset();
    rst_n = 1'b0;
    model.reset();
    cycles(3);
    rst_n = 1'b1;
  endtask

  // Registers back to their reset values, except heart-rate events, which only their own tests
  // expect in the hand-written lists
  task automatic defaults();
    event_enable = RhythmEnableReset & 5'b11110;
    interval = 8'd255;
    run_length = RhythmRunLengthReset;
    bigeminy_length = RhythmBigeminyLengthReset;
  endtask

  // Pauses with and without a model, and a run interrupted by one
  task automatic test_pause();
    int unsigned from = observed.size();
    beat_t b[4];
    event_t expected[$];
    $display("%0d pauses", cycle);
    b[0] = make_beat(ClassN, 800, 800);
    b[1] = make_beat(ClassQ, 800, 800);
    b[1].no_model = 1'b1;
    b[1].pause = 1'b1;
    b[1].post_rr = 16'd2000;
    b[2] = make_beat(ClassN, 2600, 1025);
    b[2].pause = 1'b1;
    b[2].post_rr = 16'd400;
    b[3] = make_beat(ClassV, 3000, 1000);
    b[3].pause = 1'b1;
    b[3].post_rr = 16'd3000;
    foreach (b[index]) send(b[index], 40);
    drain();
    expected = '{
        ev(EventPause, b[1].tick, 32'd2000),
        ev(EventPause, b[2].tick, 32'd400),
        ev(EventPause, b[3].tick, 32'd3000)
    };
    expect_events(from, expected, "pauses");
  endtask

  // Runs of 2, 3, 4 and, with a run length of 5, runs of 5 and 6
  task automatic test_runs();
    int unsigned from;
    event_t expected[$];
    beat_t beat_list[$];
    $display("%0d ventricular runs", cycle);
    send_class(ClassN);

    from = observed.size();
    send_class(ClassV);
    send_class(ClassV);
    send_class(ClassN);
    drain();
    expected.delete();
    expect_events(from, expected, "couplet");

    for (int length = 3; length <= 4; length++) begin
      from = observed.size();
      beat_list.delete();
      for (int index = 0; index < length; index++) beat_list.push_back(make_beat(ClassV, 500, 600));
      beat_list.push_back(make_beat(ClassN, 900, 650));
      foreach (beat_list[index]) send(beat_list[index], 30);
      drain();
      expected = '{
          ev(EventVentricularRun, beat_list[2].tick, 32'd3),
          ev(EventVentricularRun, beat_list[length].tick, 32'h8000_0000 | 32'(length))
      };
      expect_events(from, expected, $sformatf("run of %0d", length));
    end

    run_length = 8'd5;
    for (int length = 4; length <= 6; length++) begin
      from = observed.size();
      beat_list.delete();
      for (int index = 0; index < length; index++) beat_list.push_back(make_beat(ClassV, 400, 500));
      beat_list.push_back(make_beat(ClassS, 600, 500));
      foreach (beat_list[index]) send(beat_list[index], 30);
      drain();
      expected.delete();
      if (length >= 5) begin
        expected.push_back(ev(EventVentricularRun, beat_list[4].tick, 32'd5));
        expected.push_back(
            ev(EventVentricularRun, beat_list[length].tick, 32'h8000_0000 | 32'(length)));
      end
      expect_events(from, expected, $sformatf("run of %0d at length 5", length));
    end

    // Lower the length in the middle of a run
    from = observed.size();
    beat_list.delete();
    for (int index = 0; index < 4; index++) beat_list.push_back(make_beat(ClassV, 400, 500));
    beat_list.push_back(make_beat(ClassN, 800, 600));
    send(beat_list[0], 30);
    send(beat_list[1], 30);
    send(beat_list[2], 30);
    drain();
    run_length = 8'd3;
    send(beat_list[3], 30);
    send(beat_list[4], 30);
    drain();
    expected = '{
        ev(EventVentricularRun, beat_list[3].tick, 32'd4),
        ev(EventVentricularRun, beat_list[4].tick, 32'h8000_0004)
    };
    expect_events(from, expected, "length lowered in a run");
  endtask

  // Bigeminy that starts and ends in each way
  task automatic test_bigeminy();
    int unsigned from;
    event_t expected[$];
    beat_t beat_list[$];
    int pattern[$];
    $display("%0d bigeminy", cycle);

    // N V N V N V N V N N
    from = observed.size();
    pattern = '{ClassN, ClassV, ClassN, ClassV, ClassN, ClassV, ClassN, ClassV, ClassN, ClassN};
    beat_list.delete();
    foreach (pattern[index]) beat_list.push_back(make_beat(pattern[index], 700, 800));
    foreach (beat_list[index]) send(beat_list[index], 30);
    drain();
    expected = '{
        ev(EventBigeminy, beat_list[5].tick, 32'd6),
        ev(EventBigeminy, beat_list[9].tick, 32'h8000_0009)
    };
    expect_events(from, expected, "bigeminy ended by N N");

    // V N V N V N V V: a couplet ends the pattern and the run stays short
    send_class(ClassS);
    from = observed.size();
    pattern = '{ClassV, ClassN, ClassV, ClassN, ClassV, ClassN, ClassV, ClassV, ClassN};
    beat_list.delete();
    foreach (pattern[index]) beat_list.push_back(make_beat(pattern[index], 700, 800));
    foreach (beat_list[index]) send(beat_list[index], 30);
    drain();
    expected = '{
        ev(EventBigeminy, beat_list[5].tick, 32'd6),
        ev(EventBigeminy, beat_list[7].tick, 32'h8000_0007)
    };
    expect_events(from, expected, "bigeminy ended by V V");

    // N V N V N V S with a length of 4
    bigeminy_length = 8'd4;
    send_class(ClassS);
    from = observed.size();
    pattern = '{ClassN, ClassV, ClassN, ClassV, ClassN, ClassV, ClassS, ClassN};
    beat_list.delete();
    foreach (pattern[index]) beat_list.push_back(make_beat(pattern[index], 700, 800));
    foreach (beat_list[index]) send(beat_list[index], 30);
    drain();
    expected = '{
        ev(EventBigeminy, beat_list[3].tick, 32'd4),
        ev(EventBigeminy, beat_list[6].tick, 32'h8000_0006)
    };
    expect_events(from, expected, "bigeminy ended by S at length 4");
    bigeminy_length = RhythmBigeminyLengthReset;
  endtask

  // Heart rate at 30, 60, 120 and 240 beats per minute
  task automatic test_heart_rate();
    int unsigned rates[4] = '{30, 60, 120, 240};
    int unsigned from;
    event_t expected[$];
    beat_t beat_list[$];
    $display("%0d heart rate", cycle);
    event_enable = RhythmEnableReset;
    foreach (rates[index]) begin
      int unsigned rr = 60000 / rates[index];
      interval = 8'd4;
      from = observed.size();
      beat_list.delete();
      for (int count = 0; count < 8; count++) beat_list.push_back(make_beat(ClassN, rr, rr));
      foreach (beat_list[number]) send(beat_list[number], 40);
      drain();
      expected = '{
          ev(EventHeartRate, beat_list[3].tick, {16'(rr), 16'(rates[index] * 16)}),
          ev(EventHeartRate, beat_list[7].tick, {16'(rr), 16'(rates[index] * 16)})
      };
      expect_events(from, expected, $sformatf("%0d bpm", rates[index]));
      if (heart_rate != 16'(rates[index] * 16)) begin
        fail($sformatf("HEART_RATE %0d at %0d bpm", heart_rate, rates[index]));
      end
    end

    // Rounding, a zero average and saturation
    interval = 8'd1;
    from = observed.size();
    beat_list = '{
        make_beat(ClassN, 0, 0),
        make_beat(ClassN, 7, 7),
        make_beat(ClassN, 14, 14),
        make_beat(ClassN, 15, 15),
        make_beat(ClassN, 777, 777),
        make_beat(ClassN, 32767, 32767),
        make_beat(ClassN, 1000, 65535)
    };
    foreach (beat_list[number]) send(beat_list[number], 60);
    drain();
    expected = '{
        ev(EventHeartRate, beat_list[0].tick, 32'd0),
        ev(EventHeartRate, beat_list[1].tick, {16'd7, 16'd65535}),
        ev(EventHeartRate, beat_list[2].tick, {16'd14, 16'd65535}),
        ev(EventHeartRate, beat_list[3].tick, {16'd15, 16'd64000}),
        ev(EventHeartRate, beat_list[4].tick, {16'd777, 16'd1236}),
        ev(EventHeartRate, beat_list[5].tick, {16'd32767, 16'd29}),
        ev(EventHeartRate, beat_list[6].tick, {16'd65535, 16'd15})
    };
    expect_events(from, expected, "rounding and limits");
    interval = 8'd255;
  endtask

  // Every beat kind in the middle of a reported run and a reported pattern
  task automatic test_interrupts();
    string names[] = '{
        "S",
        "F",
        "Q",
        "no model",
        "paced V",
        "lead-off V",
        "saturated V",
        "flat V",
        "noisy V",
        "search-back V",
        "pause V",
        "late V",
        "settling V"
    };
    $display("%0d every beat kind inside runs and patterns", cycle);
    foreach (names[index]) begin
      beat_t interrupt;
      beat_t beat_list[$];
      event_t expected[$];
      int unsigned from;
      bit v_like;
      bit breaks;
      interrupt = make_beat(ClassV, 700, 700);
      case (index)
        0: interrupt.class_id = 3'(ClassS);
        1: interrupt.class_id = 3'(ClassF);
        2: interrupt.class_id = 3'(ClassQ);
        3: interrupt.no_model = 1'b1;
        4: interrupt.pacer = 1'b1;
        5: interrupt.quality[1].lead_off = 1'b1;
        6: interrupt.quality[2].saturation = 1'b1;
        7: interrupt.quality[0].flat = 1'b1;
        8: interrupt.quality[0].noise = 1'b1;
        9: interrupt.search_back = 1'b1;
        10: interrupt.pause = 1'b1;
        11: interrupt.late = 1'b1;
        default: interrupt.settling = 1'b1;
      endcase
      breaks = (index <= 6);

      // Inside a run of four
      from   = observed.size();
      beat_list.delete();
      for (int count = 0; count < 4; count++) beat_list.push_back(make_beat(ClassV, 500, 600));
      interrupt.tick = next_tick + 500;
      next_tick = interrupt.tick;
      beat_list.push_back(interrupt);
      beat_list.push_back(make_beat(ClassV, 500, 600));
      beat_list.push_back(make_beat(ClassN, 900, 600));
      foreach (beat_list[number]) send(beat_list[number], 30);
      drain();
      expected.delete();
      expected.push_back(ev(EventVentricularRun, beat_list[2].tick, 32'd3));
      if (index == 10) expected.push_back(ev(EventPause, interrupt.tick, 32'(interrupt.post_rr)));
      if (breaks) begin
        expected.push_back(ev(EventVentricularRun, interrupt.tick, 32'h8000_0004));
      end else begin
        expected.push_back(ev(EventVentricularRun, beat_list[6].tick, 32'h8000_0006));
      end
      expect_events(from, expected, {names[index], " in a run"});

      // Inside a pattern N V N V N V, in the place of a V
      from = observed.size();
      beat_list.delete();
      for (int count = 0; count < 6; count++) begin
        beat_list.push_back(make_beat((count % 2 == 0) ? ClassN : ClassV, 700, 700));
      end
      beat_list.push_back(make_beat(ClassN, 700, 700));
      interrupt.tick = next_tick + 700;
      next_tick = interrupt.tick;
      beat_list.push_back(interrupt);
      beat_list.push_back(make_beat(ClassN, 700, 700));
      beat_list.push_back(make_beat(ClassN, 700, 700));
      foreach (beat_list[number]) send(beat_list[number], 30);
      drain();
      expected.delete();
      expected.push_back(ev(EventBigeminy, beat_list[5].tick, 32'd6));
      if (index == 10) expected.push_back(ev(EventPause, interrupt.tick, 32'(interrupt.post_rr)));
      if (breaks) begin
        expected.push_back(ev(EventBigeminy, interrupt.tick, 32'h8000_0007));
      end else begin
        expected.push_back(ev(EventBigeminy, beat_list[9].tick, 32'h8000_0009));
      end
      expect_events(from, expected, {names[index], " in a pattern"});
    end
  endtask

  // Pacer marks with every phase, alone and against beat events
  task automatic test_pacer();
    int unsigned from = observed.size();
    event_t expected[$];
    $display("%0d pacer marks", cycle);
    for (int phase = 0; phase < 16; phase++) begin
      tick_t tick = 48'hABCD_0000_0000 + 48'(phase * 1000);
      send_mark(tick, 4'(phase), 3'(phase % 8));
      expected.push_back(ev(EventPacer, tick, 32'({3'(phase % 8), 4'(phase)})));
      cycles(20);
    end
    drain();
    expect_events(from, expected, "pacer events");

    // A mark in every cycle offset around a beat with four events
    interval = 8'd1;
    for (int offset = 0; offset < 30; offset++) begin
      send_class(ClassV, 0);
      send_class(ClassV, 0);
      fork
        begin
          beat_t pause_beat = make_beat(ClassN, 900, 700);
          pause_beat.pause = 1'b1;
          send(pause_beat, 0);
        end
        begin
          cycles(offset);
          send_mark(next_tick + 5, 4'(offset), 3'b101);
        end
      join
      drain();
    end
    interval = 8'd255;
  endtask

  // Kinds switched off one at a time, with the state kept
  task automatic test_enables();
    $display("%0d event enables", cycle);
    event_enable = RhythmEnableReset;
    interval = 8'd2;
    for (int mask = 0; mask < 32; mask++) begin
      int unsigned from = observed.size();
      event_enable = 5'(mask);
      for (int count = 0; count < 4; count++) send_class(ClassV, 5);
      send_class(ClassN, 5);
      send_class(ClassV, 5);
      send_class(ClassN, 5);
      send_class(ClassV, 5);
      send_class(ClassN, 5);
      begin
        beat_t pause_beat = make_beat(ClassS, 700, 700);
        pause_beat.pause = 1'b1;
        send(pause_beat, 5);
      end
      send_mark(next_tick, 4'd3, 3'b001);
      drain();
      for (int index = from; index < observed.size(); index++) begin
        if (!event_enable[int'(observed[index].kind)-1]) begin
          fail($sformatf("kind %0d seen while disabled", observed[index].kind));
        end
      end
    end
    event_enable = RhythmEnableReset;
    interval = 8'd255;
  endtask

  // Register values under their clamps
  task automatic test_clamps();
    int unsigned from = observed.size();
    event_t expected[$];
    beat_t beat_list[$];
    $display("%0d clamps", cycle);
    interval = 8'd0;
    run_length = 8'd0;
    bigeminy_length = 8'd1;
    event_enable = 5'b11100;
    beat_list = '{
        make_beat(ClassN, 800, 800),
        make_beat(ClassV, 800, 800),
        make_beat(ClassN, 800, 800),
        make_beat(ClassV, 800, 800),
        make_beat(ClassV, 800, 800),
        make_beat(ClassN, 800, 800)
    };
    foreach (beat_list[index]) send(beat_list[index], 40);
    drain();
    expected = '{
        ev(EventBigeminy, beat_list[3].tick, 32'd4),
        ev(EventVentricularRun, beat_list[4].tick, 32'd2),
        ev(EventBigeminy, beat_list[4].tick, 32'h8000_0004),
        ev(EventVentricularRun, beat_list[5].tick, 32'h8000_0002)
    };
    expect_events(from, expected, "clamped lengths");
    if (heart_rate != 16'd1200) fail($sformatf("HEART_RATE %0d with interval 0", heart_rate));
    run_length = 8'd1;
    event_enable = 5'b00100;
    from = observed.size();
    send_class(ClassV);
    send_class(ClassN);
    drain();
    expected.delete();
    expect_events(from, expected, "run length 1 clamped to 2");
    defaults();
  endtask

  // Bursts that fill the FIFO, then runs checked against the kept state
  task automatic test_fifo_full();
    int unsigned from;
    event_t expected[$];
    beat_t beat_list[$];
    $display("%0d FIFO full", cycle);
    event_enable = RhythmEnableReset;
    interval = 8'd8;
    bigeminy_length = 8'd4;
    run_length = 8'd2;
    for (int round = 0; round < 40; round++) begin
      for (int count = 0; count < 4; count++) begin
        beat_t value = make_beat((count % 2 == 0) ? ClassN : ClassV, 500, 500);
        value.pause = 1'b1;
        send(value, 0);
      end
      for (int count = 0; count < 3; count++) begin
        beat_t value = make_beat(ClassV, 500, 500);
        value.pause = (count != 1);
        send(value, 0);
      end
      send_mark(next_tick, 4'd7, 3'b111);
      send(make_beat(ClassS, 500, 500), 0);
    end
    drain();
    $display("%0d %0d events offered, %0d dropped, EVENT_DROPS %0d", cycle, model.offered,
             model.dropped, drop_count);
    if (drop_count == 0) fail("no drop while flooding the FIFO");

    // The run state survived the drops
    interval = 8'd255;
    run_length = RhythmRunLengthReset;
    bigeminy_length = RhythmBigeminyLengthReset;
    from = observed.size();
    beat_list = '{
        make_beat(ClassV, 500, 500),
        make_beat(ClassV, 500, 500),
        make_beat(ClassV, 500, 500),
        make_beat(ClassN, 500, 500)
    };
    foreach (beat_list[index]) send(beat_list[index], 40);
    drain();
    expected = '{
        ev(EventVentricularRun, beat_list[2].tick, 32'd3),
        ev(EventVentricularRun, beat_list[3].tick, 32'h8000_0003)
    };
    expect_events(from, expected, "run after the drops");
    if (heart_rate != 16'd1920) fail($sformatf("HEART_RATE %0d after the drops", heart_rate));
  endtask

  // Soft reset in the middle of a reported run and of a division
  task automatic test_clear();
    int unsigned from;
    event_t expected[$];
    beat_t beat_list[$];
    $display("%0d clear in the middle of a run", cycle);
    for (int count = 0; count < 5; count++) send_class(ClassV);
    interval = 8'd1;
    send(make_beat(ClassV, 500, 500), 7);
    clear = 1'b1;
    beat = make_beat(ClassV, 500, 500);
    beat_valid = 1'b1;
    @(negedge clk);
    idle_inputs();
    if (heart_rate != 0 || drop_count != 0) fail("registers not cleared");
    from = observed.size();
    beat_list = '{
        make_beat(ClassN, 500, 500),
        make_beat(ClassV, 500, 500),
        make_beat(ClassV, 500, 500),
        make_beat(ClassN, 500, 500)
    };
    interval = 8'd255;
    foreach (beat_list[index]) send(beat_list[index], 30);
    drain();
    expected.delete();
    expect_events(from, expected, "no end event after the clear");

    // Clear in every cycle of a beat's work, then a beat in the next cycle
    event_enable = RhythmEnableReset;
    for (int offset = 0; offset < 60; offset++) begin
      interval = (offset % 2 == 0) ? 8'd1 : 8'd255;
      for (int count = 0; count < 3; count++) send_class(ClassV, 0);
      send_class(ClassN, 0);
      cycles(offset);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      send_class(ClassV, 0);
      drain();
    end
    interval = 8'd255;
  endtask

  // Hard reset in mid-traffic and a beat in the first cycle after it
  task automatic test_reset();
    $display("%0d reset in mid-traffic", cycle);
    event_enable = RhythmEnableReset;
    for (int offset = 0; offset < 60; offset += 3) begin
      interval = (offset % 2 == 0) ? 8'd1 : 8'd255;
      for (int count = 0; count < 3; count++) send_class(ClassV, 0);
      send_class(ClassN, 0);
      cycles(offset);
      rst_n = 1'b0;
      model.reset();
      idle_inputs();
      cycles(2);
      rst_n = 1'b1;
      send_class(ClassV, 0);
      drain();
    end
    interval = 8'd255;
  endtask

  // Runs long enough to saturate the run and pattern lengths
  task automatic test_long_run();
    int unsigned from;
    event_t expected[$];
    tick_t last_tick;
    $display("%0d run and pattern lengths saturate", cycle);
    from = observed.size();
    for (int count = 0; count < 65540; count++) send(make_beat(ClassV, 300, 300), 0);
    send_class(ClassN, 0);
    last_tick = next_tick;
    drain();
    if (observed.size() - from < 2) fail("long run not reported");
    else if (observed[observed.size()-1] !== ev(
            EventVentricularRun, last_tick, 32'h8000_FFFF
        )) begin
      fail($sformatf("long run ended with %s", show(observed[observed.size()-1])));
    end
    from = observed.size();
    for (int count = 0; count < 65540; count++) send_class((count % 2 == 0) ? ClassN : ClassV, 0);
    send_class(ClassS, 0);
    last_tick = next_tick;
    drain();
    if (observed.size() - from < 2) fail("long pattern not reported");
    else if (observed[observed.size()-1] !== ev(EventBigeminy, last_tick, 32'h8000_FFFF)) begin
      fail($sformatf("long pattern ended with %s", show(observed[observed.size()-1])));
    end
    $display("%0d run and pattern ended at 65,535", cycle);
  endtask

  // Enough drops to saturate EVENT_DROPS
  task automatic test_drop_saturate();
    $display("%0d EVENT_DROPS saturates", cycle);
    interval = 8'd255;
    run_length = 8'd2;
    bigeminy_length = 8'd4;
    while (model.dropped < 65600) begin
      for (int count = 0; count < 4; count++) begin
        beat_t value = make_beat(ClassV, 500, 500);
        value.pause = 1'b1;
        send(value, 0);
        value = make_beat(ClassN, 500, 500);
        value.pause = 1'b1;
        send(value, 0);
      end
    end
    drain();
    $display("%0d %0d drops, EVENT_DROPS %0d", cycle, model.dropped, drop_count);
    if (drop_count != 16'hFFFF) fail("EVENT_DROPS did not saturate");
    defaults();
  endtask

  // Random beats, marks, register changes and clears
  task automatic test_random(int unsigned beats);
    $display("%0d random traffic, %0d beats", cycle, beats);
    for (int count = 0; count < beats; count++) begin
      int unsigned pick = $urandom_range(99);
      int class_id;
      beat_t value;
      bit dense = (count % 2000) >= 1800;
      if (count % 2000 == 1800) $display("%0d dense traffic from beat %0d", cycle, count);
      if (pick < 45) class_id = ClassN;
      else if (pick < 80) class_id = ClassV;
      else class_id = $urandom_range(4);
      value = make_beat(class_id, $urandom_range(200, 3000), $urandom_range(0, 4000));
      value.pause = dense ? $urandom_range(1) : ($urandom_range(15) == 0);
      value.no_model = ($urandom_range(40) == 0);
      value.pacer = ($urandom_range(30) == 0);
      value.search_back = ($urandom_range(10) == 0);
      value.late = ($urandom_range(10) == 0);
      value.settling = ($urandom_range(20) == 0);
      if ($urandom_range(25) == 0) value.quality = 12'($urandom);
      if (value.pause) value.post_rr = 16'($urandom_range(400, 3000));
      send(value, (dense || $urandom_range(3) == 0) ? 0 : $urandom_range(1, 60));
      if ($urandom_range(dense ? 2 : 7) == 0) send_mark(next_tick, 4'($urandom), 3'($urandom));
      if ($urandom_range(50) == 0) event_enable = 5'($urandom);
      if ($urandom_range(60) == 0) interval = 8'($urandom_range(0, 12));
      if ($urandom_range(80) == 0) run_length = 8'($urandom_range(0, 7));
      if ($urandom_range(80) == 0) bigeminy_length = 8'($urandom_range(0, 9));
      if ($urandom_range(1500) == 0) begin
        cycles($urandom_range(30));
        $display("%0d clear after %0d beats", cycle, count);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end
      if (count % 5000 == 4999) begin
        $display("%0d %0d beats, %0d events, %0d drops, %0d errors", cycle, count + 1, events_seen,
                 model.dropped, errors);
      end
    end
    drain();
  endtask

  initial begin
    int unsigned beats;
    model = new();
    errors = 0;
    cycle = 0;
    next_tick = 48'd1000;
    rst_n = 1'b0;
    idle_inputs();
    beat = '0;
    mark = '0;
    defaults();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("beats=%d", beats)) beats = 20000;
    $display("tb_rhythm test %s", test_name);
    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    case (test_name)
      "pause": test_pause();
      "runs": test_runs();
      "bigeminy": test_bigeminy();
      "heart_rate": test_heart_rate();
      "interrupts": test_interrupts();
      "pacer": test_pacer();
      "enables": test_enables();
      "clamps": test_clamps();
      "fifo_full": test_fifo_full();
      "clear": test_clear();
      "reset": test_reset();
      "long_run": test_long_run();
      "drop_saturate": test_drop_saturate();
      "random": begin
        event_enable = RhythmEnableReset;
        interval = 8'd3;
        test_random(beats);
      end
      default: fail({"unknown test ", test_name});
    endcase
    drain();

    $display(
        "%0d beats, %0d marks, %0d events (HR %0d, pause %0d, run %0d, bigeminy %0d, pacer %0d)",
        beats_sent, marks_sent, events_seen, kinds_seen[1], kinds_seen[2], kinds_seen[3],
        kinds_seen[4], kinds_seen[5]);
    $display(
        "%0d offered, %0d dropped, deepest beat queue %0d, deepest FIFO %0d, %0d cycles checked",
        model.offered, model.dropped, max_queue, max_fifo, checked_cycles);
    if (checked_cycles == 0 || beats_sent == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(ClockPeriod * 64'd20_000_000);
    $display("TEST FAILED on timeout");
    $finish;
  end

endmodule
