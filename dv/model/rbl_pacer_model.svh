// Pacer detector reference model

class rbl_pacer_model;

  localparam int unsigned GuardSamples = 64;
  localparam int unsigned HoldSamples = 48;
  localparam int unsigned SettleSamples = 4;
  localparam int unsigned GatherSamples = 3;
  localparam int unsigned WidthLimit = 40;
  localparam int unsigned RunLimit = WidthLimit + 1;
  localparam int unsigned BlankStart = 7;
  localparam int unsigned MergeTicks = 9;
  localparam int unsigned TimingSpan = 20;
  localparam int unsigned NoiseMultiple = 7;
  localparam int unsigned ShortShift = 5;
  localparam int unsigned ShortWidth = 25;
  localparam int unsigned LongShift = 7;
  localparam int unsigned LongWidth = 27;
  localparam longint RailLevel = 64'd1 << 19;

  typedef struct {
    tick_t tick;
    int unsigned phase;
    longint unsigned number;
  } stamp_t;

  // Registers
  bit enable = PacerEnableDefault;
  logic [15:0] slope_threshold = PacerSlopeDefault;
  logic [7:0] width_min = PacerWidthMinDefault;
  logic [7:0] width_max = PacerWidthMaxDefault;
  logic [7:0] blank_length = PacerBlankDefault;
  logic [NumLeads-1:0] lead_enable = '1;

  // Settings an open mark took at its first hit
  logic [15:0] held_slope_threshold;
  logic [7:0] held_width_min;
  logic [7:0] held_width_max;
  logic [7:0] held_blank_length;

  // Per-lead state
  longint previous[NumLeads];
  longint unsigned short_sum[NumLeads];
  longint unsigned long_sum[NumLeads];
  int unsigned guard[NumLeads];
  int rail_sign[NumLeads];
  int unsigned run_length[NumLeads];
  bit armed[NumLeads];
  bit rising[NumLeads];
  int unsigned age[NumLeads];
  stamp_t onset[NumLeads];

  // Shared state
  longint unsigned sample_count;
  int unsigned hold;
  bit mark_open;
  int unsigned gather;
  logic [NumLeads-1:0] gather_leads;
  stamp_t gather_onset;
  longint unsigned last_edge;
  bit window_valid;
  tick_t window_first;
  tick_t window_last;

  // Outputs
  int unsigned count;
  pacer_mark_t marks[$];
  blank_t blanks[$];
  blank_t window;

  // Span strobes of the latest sample for the excision unit, an open strobe at the first hit and a
  // close strobe with the onset and the last edge when the mark is emitted
  bit span_open;
  longint unsigned open_onset;
  bit span_close;
  longint unsigned span_onset;
  longint unsigned span_edge;

  function new();
    reset();
  endfunction

  // rst_ni and clear_i
  function void reset();
    start_run();
    window_valid = 1'b0;
    window_first = '0;
    window_last = '0;
    window = '0;
    count = 0;
  endfunction

  // State at the first sample of a run
  function void start_run();
    foreach (previous[lead]) begin
      previous[lead] = 0;
      short_sum[lead] = 0;
      long_sum[lead] = 0;
      guard[lead] = GuardSamples;
      rail_sign[lead] = 0;
      run_length[lead] = 0;
      armed[lead] = 1'b0;
      rising[lead] = 1'b0;
      age[lead] = 0;
      onset[lead] = '{default: 0};
    end
    sample_count = 0;
    clear_gather();
  endfunction

  function void clear_gather();
    hold = 0;
    mark_open = 1'b0;
    gather = 0;
    gather_leads = '0;
    gather_onset = '{default: 0};
    last_edge = 0;
    held_slope_threshold = '0;
    held_width_min = '0;
    held_width_max = '0;
    held_blank_length = '0;
  endfunction

  // Take one accepted CIC strobe, returns 1 when it emits a mark
  function bit push(longint value[NumLeads], tick_t timebase, logic [NumLeads-1:0] usable);
    logic [15:0] slope_setting = mark_open ? held_slope_threshold : slope_threshold;
    logic [7:0] shortest = mark_open ? held_width_min : width_min;
    logic [7:0] longest = mark_open ? held_width_max : width_max;
    int unsigned low = (shortest == 0) ? 1 : shortest;
    int unsigned high = (longest > WidthLimit) ? WidthLimit : longest;
    longint threshold = longint'(slope_setting);
    bit hold_clear = (hold == 0);
    logic [NumLeads-1:0] hits = '0;
    logic [NumLeads-1:0] railed = '0;
    logic [NumLeads-1:0] returns = '0;
    stamp_t stamp;
    bit emitted = 1'b0;
    bit steep = 1'b0;

    span_open = 1'b0;
    span_close = 1'b0;
    stamp.tick = timebase;
    stamp.phase = sample_count % 16;
    stamp.number = sample_count;

    foreach (previous[lead]) begin
      longint difference = value[lead] - previous[lead];
      longint short_threshold = longint'((NoiseMultiple * short_sum[lead]) >> ShortShift);
      longint long_threshold = longint'((NoiseMultiple * long_sum[lead]) >> LongShift);
      longint noise_threshold = (short_threshold > long_threshold) ? short_threshold : long_threshold;
      longint lead_threshold = (noise_threshold > threshold) ? noise_threshold : threshold;
      int sign = (value[lead] >= RailLevel) ? 1 : ((value[lead] <= -RailLevel) ? -1 : 0);
      bit inside_run = (sign != 0) && (sign == rail_sign[lead]);
      bit near_rail = (sign != 0) || (rail_sign[lead] != 0);
      bit rises = !inside_run && (difference > lead_threshold);
      bit falls = !inside_run && (difference < -lead_threshold);
      int unsigned guard_read = guard[lead];
      bit in_use;

      // Note the rail and any return from a run, whatever the enables
      railed[lead] = (sign != 0);
      returns[lead] = (rail_sign[lead] != 0) && (sign != rail_sign[lead]);

      // Note an edge or a rail of an enabled, usable lead, whatever its guard
      if (enable && lead_enable[lead] && usable[lead] && (rises || falls || sign != 0)) steep = 1'b1;

      // Count the railed run, saturating one past the longest width
      if (sign == 0) run_length[lead] = 0;
      else if (!inside_run) run_length[lead] = 1;
      else if (run_length[lead] < RunLimit) run_length[lead]++;
      rail_sign[lead] = sign;
      previous[lead] = value[lead];

      // Read the guard, then restart it while a run outlasts the longest width
      if (sign != 0 && run_length[lead] > high) guard[lead] = GuardSamples;
      else if (guard[lead] > 0) guard[lead]--;
      in_use = enable && lead_enable[lead] && usable[lead] && guard_read == 0;

      // Update the noise sums on quiet samples of a lead in use, away from a rail
      if (in_use && !near_rail && !rises && !falls) begin
        longint unsigned magnitude = longint'(difference < 0 ? -difference : difference);
        short_sum[lead] += magnitude - (short_sum[lead] >> ShortShift);
        long_sum[lead] += magnitude - (long_sum[lead] >> LongShift);
        if (short_sum[lead] >= (64'd1 << ShortWidth) || long_sum[lead] >= (64'd1 << LongWidth))
          $error("pacer model: noise sums %0d and %0d of lead %0d overflow", short_sum[lead], long_sum[lead], lead);
      end

      // Test the width on the state before the sample, passing over an early opposite slope
      if (!in_use) begin
        armed[lead] = 1'b0;
      end else if (armed[lead]) begin
        int unsigned k = age[lead] + 1;
        bit opposite = rising[lead] ? falls : rises;
        if (k > high) begin
          armed[lead] = 1'b0;
        end else if (opposite && k >= low) begin
          hits[lead] = 1'b1;
          armed[lead] = 1'b0;
        end else begin
          age[lead] = k;
        end
      end else if (hold_clear && (rises || falls)) begin
        armed[lead] = 1'b1;
        rising[lead] = rises;
        age[lead] = 0;
        onset[lead] = stamp;
      end
    end

    // Drop an open mark while the detector is off
    if (!enable) begin
      clear_gather();
      sample_count++;
      return 1'b0;
    end

    // Open a mark on the first hit, reload the hold on a return inside its span
    if (!mark_open && hits != '0) begin
      mark_open = 1'b1;
      gather = 1;
      gather_leads = '0;
      hold = HoldSamples;
      held_slope_threshold = slope_threshold;
      held_width_min = width_min;
      held_width_max = width_max;
      held_blank_length = blank_length;
    end else begin
      if (mark_open && gather <= GatherSamples) gather++;
      if (mark_open && returns != '0) hold = HoldSamples;
      else if (hold > 0) hold--;
    end

    // Gather the hits of three samples, earliest onset first
    if (mark_open && gather <= GatherSamples) begin
      foreach (hits[lead])
        if (hits[lead]) begin
          if (gather_leads == '0 || onset[lead].number < gather_onset.number) gather_onset = onset[lead];
          gather_leads[lead] = 1'b1;
        end
    end

    // Report the opening and move the last edge while the mark is open
    if (mark_open && gather == 1) begin
      span_open = 1'b1;
      open_onset = gather_onset.number;
      last_edge = sample_count;
    end else if (mark_open && steep) begin
      last_edge = sample_count;
    end

    // Decide the mark once the longest width and the settling have passed its onset
    if (mark_open && gather >= GatherSamples &&
        sample_count - gather_onset.number >= high + SettleSamples) begin
      // Take out the leads still railed, and drop the mark if none is left
      gather_leads &= ~railed;
      if (gather_leads != '0) begin
        emit();
        emitted = 1'b1;
        span_close = 1'b1;
        span_onset = gather_onset.number;
        span_edge = last_edge;
      end
      foreach (armed[lead]) armed[lead] = 1'b0;
      mark_open = 1'b0;
      gather = 0;
      gather_leads = '0;
    end

    sample_count++;
    return emitted;
  endfunction

  // Mark, count and blanking window
  function void emit();
    pacer_mark_t mark;
    int unsigned length = (held_blank_length == 0) ? 1 : held_blank_length;
    tick_t first = gather_onset.tick + BlankStart;
    tick_t last = first + length - 1;
    tick_t timing_first;

    mark.tick = gather_onset.tick;
    mark.phase = 4'(gather_onset.phase);
    mark.leads = gather_leads;
    marks.push_back(mark);
    count++;

    // Merge with the latest window across the gaps the pacer page gives for each domain
    timing_first = first;
    if (window_valid && first <= window_last + MergeTicks + TimingSpan) timing_first = window.timing.first;
    if (window_valid && first <= window_last + MergeTicks) begin
      first = window_first;
      if (window_last > last) last = window_last;
    end
    window_valid = 1'b1;
    window_first = first;
    window_last = last;
    window.energy.first = first;
    window.energy.last = last;
    window.timing.first = timing_first;
    window.timing.last = last + TimingSpan;
    blanks.push_back(window);
  endfunction

  // A tick inside the latest window of its domain is blanked
  function bit energy_blanked(tick_t index);
    return window_valid && index >= window.energy.first && index <= window.energy.last;
  endfunction

  function bit timing_blanked(tick_t index);
    return window_valid && index >= window.timing.first && index <= window.timing.last;
  endfunction

endclass
