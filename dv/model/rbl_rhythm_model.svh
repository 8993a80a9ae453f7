// Rhythm and event model

class rbl_rhythm_model;

  typedef enum int {
    TypeNormal,
    TypeVentricular,
    TypeOther
  } beat_type_e;

  // Register fields, clamped as the unit clamps them
  bit [NumEventKinds-1:0] event_enable = 5'h1F;
  int unsigned heart_rate_interval = 60;
  int unsigned run_length = 3;
  int unsigned bigeminy_length = 6;

  // Rhythm state
  int unsigned count;
  int unsigned run;
  bit run_reported;
  int unsigned pattern;
  beat_type_e pattern_type;
  bit pattern_reported;
  int unsigned heart_rate;

  // Sequencer and event FIFO timing, in cycles
  longint sequencer_free;
  longint fifo_pop[$];
  longint last_pop;
  int unsigned fifo_depth = DefaultCfg.EventFifoDepth;

  // Results
  event_t events[$];
  longint arrivals[$];
  int unsigned beats;
  int unsigned due_events[NumEventKinds+1];
  int unsigned drops;
  int unsigned runs_ended[$];

  function new();
    reset();
  endfunction

  // State after rst_ni or clear_i; registers live in the register block
  function void reset();
    count = 0;
    run = 0;
    run_reported = 0;
    pattern = 0;
    pattern_type = TypeNormal;
    pattern_reported = 0;
    heart_rate = 0;
    drops = 0;
    sequencer_free = 0;
    fifo_pop.delete();
    last_pop = -1000;
    events.delete();
    arrivals.delete();
  endfunction

  function void set_event_enable(int unsigned value);
    event_enable = value[NumEventKinds-1:0];
  endfunction

  function void set_heart_rate_interval(int unsigned value);
    heart_rate_interval = value[7:0] < 1 ? 1 : value[7:0];
  endfunction

  function void set_run_length(int unsigned value);
    run_length = value[7:0] < 2 ? 2 : value[7:0];
  endfunction

  function void set_bigeminy_length(int unsigned value);
    bigeminy_length = value[7:0] < 4 ? 4 : value[7:0];
  endfunction

  // Heart rate in 1/16 beat per minute from the average RR
  static function int unsigned rate_of(int unsigned average_rr);
    longint quotient;
    if (average_rr == 0) return 0;
    quotient = (960000 + average_rr / 2) / average_rr;
    return quotient > 65535 ? 65535 : int'(quotient);
  endfunction

  // Lead-off or saturation on any lead makes a beat poor quality
  static function bit poor_quality(quality_t [NumLeads-1:0] mask);
    for (int lead = 0; lead < NumLeads; lead++)
    if (mask[lead].lead_off || mask[lead].saturation) return 1;
    return 0;
  endfunction

  static function beat_type_e type_of(beat_t beat);
    if (beat.no_model || beat.pacer || poor_quality(beat.quality)) return TypeOther;
    if (beat.class_id == 3'd2) return TypeVentricular;
    if (beat.class_id == 3'd0) return TypeNormal;
    return TypeOther;
  endfunction

  // Offer an event to the FIFO in a cycle; true when the kind is enabled
  function bit offer(event_kind_e kind, tick_t tick, bit [31:0] value, longint cycle);
    event_t item;
    int unsigned held = 0;
    longint pop;
    due_events[kind]++;
    if (!event_enable[kind-1]) return 0;

    // Entries still held at the start of the cycle
    while (fifo_pop.size() > 0 && fifo_pop[0] < cycle) void'(fifo_pop.pop_front());
    held = fifo_pop.size();
    if (held >= fifo_depth) begin
      drops = drops < 65535 ? drops + 1 : 65535;
      return 1;
    end
    pop = cycle + 1 > last_pop + 8 ? cycle + 1 : last_pop + 8;
    last_pop = pop;
    fifo_pop.push_back(pop);
    item.kind  = kind;
    item.tick  = tick;
    item.value = value;
    events.push_back(item);
    arrivals.push_back(pop + 1);
    return 1;
  endfunction

  // Take one beat record strobed in a cycle and queue its enabled events with their arrival cycles
  function void beat(beat_t record, longint strobe = 0);
    beat_type_e kind = type_of(record);
    bit rate_due = 0;
    bit run_due = 0;
    bit [31:0] run_value;
    bit pattern_due = 0;
    bit [31:0] pattern_value;
    longint start;
    longint next;
    beats++;
    start = strobe + 1 > sequencer_free ? strobe + 1 : sequencer_free;

    // Heart-rate interval
    count = (count + 1) & 8'hFF;
    if (count >= heart_rate_interval) begin
      rate_due = 1;
      count = 0;
      heart_rate = rate_of(record.average_rr);
    end

    // Ventricular run
    if (kind == TypeVentricular) begin
      run = run < 65535 ? run + 1 : 65535;
      if (!run_reported && run >= run_length) begin
        run_due = 1;
        run_value = {1'b0, 15'd0, run[15:0]};
        run_reported = 1;
      end
    end else begin
      if (run_reported) begin
        run_due   = 1;
        run_value = {1'b1, 15'd0, run[15:0]};
      end
      if (run != 0) runs_ended.push_back(run);
      run = 0;
      run_reported = 0;
    end

    // Bigeminy pattern
    if (kind == TypeOther) begin
      if (pattern_reported) begin
        pattern_due   = 1;
        pattern_value = {1'b1, 15'd0, pattern[15:0]};
      end
      pattern = 0;
      pattern_reported = 0;
    end else if (pattern == 0) begin
      pattern = 1;
      pattern_type = kind;
    end else if (kind == pattern_type) begin
      if (pattern_reported) begin
        pattern_due   = 1;
        pattern_value = {1'b1, 15'd0, pattern[15:0]};
      end
      pattern = 1;
      pattern_reported = 0;
    end else begin
      pattern = pattern < 65535 ? pattern + 1 : 65535;
      pattern_type = kind;
      if (!pattern_reported && pattern >= bigeminy_length) begin
        pattern_due = 1;
        pattern_value = {1'b0, 15'd0, pattern[15:0]};
        pattern_reported = 1;
      end
    end

    // Events in their fixed order, one offer per cycle after the division
    next = rate_due ? start + 21 : start + 1;
    if (rate_due && offer(EventHeartRate, record.tick, {record.average_rr, heart_rate[15:0]}, next))
      next++;
    if (record.pause && offer(EventPause, record.tick, {16'd0, record.post_rr}, next)) next++;
    if (run_due && offer(EventVentricularRun, record.tick, run_value, next)) next++;
    if (pattern_due && offer(EventBigeminy, record.tick, pattern_value, next)) next++;
    sequencer_free = next;
  endfunction

  // One pacer event per mark, offered in the cycle after its strobe
  function void mark(pacer_mark_t value, longint strobe = 0);
    void'(offer(EventPacer, value.tick, {25'd0, value.leads, value.phase}, strobe + 1));
  endfunction

  static function string format(event_t item);
    return $sformatf("%s tick %0d value 0x%08x", item.kind.name(), item.tick, item.value);
  endfunction

endclass
