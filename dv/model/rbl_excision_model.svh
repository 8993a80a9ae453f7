// Pacer pulse excision reference model

class rbl_excision_model;

  // Delay line between the CIC and the FIR engine, in 16 kHz samples
  localparam int unsigned Depth = 64;

  // Span geometry: the clean sample before the onset, the CIC settling after the last edge, the
  // longest span and the earliest onset the line can serve at a close
  localparam int unsigned OnsetLead = 4;
  localparam int unsigned SettleSamples = 4;
  localparam int unsigned SpanLimit = 52;
  localparam int unsigned OnsetReach = 44;

  // Baseline: one sum of BaseSamples ending on the span start
  localparam int unsigned BaseSamples = 8;
  localparam int unsigned BaseShift = 3;

  // Decay measurement: two sums of WindowSamples, the second DecayGap samples after the first, or a
  // quarter or half of that when the next mark closes before the second sum is complete
  localparam int unsigned WindowSamples = 8;
  localparam int unsigned DecayGap = 32;
  localparam int unsigned GapChoices = 3;
  localparam int unsigned RatioBits = 16;

  // Decay table: TableSize time constants from TauShortest to TauShortest * TauRange samples
  localparam int unsigned TableSize = 64;
  localparam real TauShortest = 32.0;
  localparam real TauRange = 64.0;
  localparam int unsigned FactorBits = 18;

  // Mains tracker: a sine table over one period of 1,600 steps, 5 steps per sample at 50 Hz and 6 at 60 Hz,
  // two LMS weights per lead with WeightFraction bits below the LSB, and a slow mean that it works around
  localparam int unsigned SineSteps = 1600;
  localparam int unsigned SineQuarter = SineSteps / 4;
  localparam int unsigned SineBits = 15;
  localparam real SineScale = 32767.0;
  localparam int unsigned WeightFraction = 12;
  localparam int unsigned MeanShift = 12;

  // Tail value carries TailFraction bits below the CIC LSB
  localparam int unsigned TailFraction = 8;
  localparam int unsigned TailSlots = 2;
  localparam int unsigned TailHandover = 4;
  localparam longint CicLimit = 64'sd1 << 20;
  localparam longint RailLevel = 64'sd1 << 19;

  // Smallest overshoot that gets a tail, and the longest tail, in 16 kHz samples
  localparam longint OvershootMin = 256;
  localparam int unsigned TailLimit = 16384;

  static longint factor[TableSize];
  static longint ratio_bound[GapChoices][TableSize-1];
  static bit table_ready;
  static longint sine[SineSteps];

  // Active mains setting of the conditioning engine, and span printing for the testbench
  bit mains_60 = 1'b0;
  bit verbose = 1'b0;

  // Mains tracker state, on the samples leaving the line
  longint weight_cos[NumLeads];
  longint weight_sin[NumLeads];
  longint mean_sum[NumLeads];

  // Delay line, one word per lead and sample
  longint line[NumLeads][Depth];
  longint unsigned count;

  // Mains setting of a mark from its first hit, of the span being filled and of the pending decay
  bit open_mains_60;
  bit span_mains_60;
  bit decay_mains_60;

  // Span of the latest mark
  bit span_pending;
  longint unsigned span_start;
  longint unsigned span_end;
  longint base_sum[NumLeads];
  longint base_mains[NumLeads];

  // Overshoot measurement after the span
  bit decay_pending;
  longint unsigned decay_start;
  longint overshoot[NumLeads];
  int unsigned kept_index[NumLeads];

  // Tails being subtracted at the delay line input, two per lead so that a pulse during an earlier
  // pulse's tail keeps both time constants
  longint tail[NumLeads][TailSlots];
  longint tail_factor[NumLeads][TailSlots];
  int unsigned tail_age[NumLeads][TailSlots];

  // New tail of each lead, correcting each word after it is stored until it takes a slot
  bit handover_pending;
  longint unsigned handover_at;
  longint handover[NumLeads];
  longint handover_factor[NumLeads];
  int unsigned handover_age[NumLeads];

  // Figures for the testbench
  int unsigned spans;
  int unsigned tails;
  int unsigned kept_tails;
  int unsigned rejected;
  int unsigned early;
  int unsigned cleared;
  int unsigned last_index[NumLeads];
  longint last_overshoot[NumLeads];

  function new();
    if (!table_ready) build_table();
    reset();
  endfunction

  // Round half up in double precision. A cast of a real rounds by itself, so floor it instead.
  static function longint round_real(real value);
    return longint'($floor(value + 0.5));
  endfunction

  // Build the factors exp(-1/tau), the ratio bounds at the geometric midpoints of the time constants
  // for each gap, and the sine from a quarter wave as the ROM holds it
  static function void build_table();
    real tau[TableSize];
    longint quarter[SineQuarter+1];

    foreach (tau[i]) tau[i] = TauShortest * (TauRange ** (real'(i) / real'(TableSize - 1)));
    foreach (factor[i]) factor[i] = round_real($exp(-1.0 / tau[i]) * real'(64'd1 << FactorBits));
    foreach (ratio_bound[g, i])
      ratio_bound[g][i] = round_real($exp(-real'(gap_of(g)) / $sqrt(tau[i] * tau[i+1])) * real'(64'd1 << RatioBits));

    foreach (quarter[i]) quarter[i] = round_real($sin(6.283185307179586 * real'(i) / real'(SineSteps)) * SineScale);
    foreach (sine[i]) begin
      if (i <= SineQuarter) sine[i] = quarter[i];
      else if (i < 2 * SineQuarter) sine[i] = quarter[2*SineQuarter-i];
      else if (i <= 3 * SineQuarter) sine[i] = -quarter[i-2*SineQuarter];
      else sine[i] = -quarter[SineSteps-i];
    end
    table_ready = 1'b1;
  endfunction

  static function int unsigned gap_of(int unsigned choice);
    return DecayGap >> (GapChoices - 1 - choice);
  endfunction

  static function real table_tau_ms(int unsigned index);
    return TauShortest * (TauRange ** (real'(index) / (TableSize - 1))) / 16.0;
  endfunction

  // Phase of a sample in sine table steps
  static function int unsigned phase_of(longint unsigned index, bit setting_60);
    return int'((index * (setting_60 ? 6 : 5)) % SineSteps);
  endfunction

  // Mains estimate of a lead at a sample, from the current weights
  function longint mains_at(int lead, longint unsigned index, bit setting_60);
    int unsigned phase = phase_of(index, setting_60);
    int unsigned quarter = (phase + SineQuarter) % SineSteps;
    return (weight_cos[lead] * sine[quarter] + weight_sin[lead] * sine[phase]) >>> (WeightFraction + SineBits);
  endfunction

  // Adapt the weights on a sample leaving the line
  function void track_mains(int lead, longint unsigned index, longint value);
    int unsigned phase = phase_of(index, mains_60);
    int unsigned quarter = (phase + SineQuarter) % SineSteps;
    longint error;
    mean_sum[lead] += value - (mean_sum[lead] >>> MeanShift);
    error = value - (mean_sum[lead] >>> MeanShift) - mains_at(lead, index, mains_60);
    weight_cos[lead] += (error * sine[quarter]) >>> SineBits;
    weight_sin[lead] += (error * sine[phase]) >>> SineBits;
  endfunction

  // rst_ni, clear_i and the start of every run
  function void reset();
    foreach (line[lead, k]) line[lead][k] = 0;
    count = 0;
    span_pending = 1'b0;
    decay_pending = 1'b0;
    handover_pending = 1'b0;
    open_mains_60 = 1'b0;
    span_mains_60 = 1'b0;
    decay_mains_60 = 1'b0;
    foreach (tail[lead]) begin
      foreach (tail[lead][slot]) begin
        tail[lead][slot] = 0;
        tail_factor[lead][slot] = 0;
        tail_age[lead][slot] = 0;
      end
      handover[lead] = 0;
      handover_factor[lead] = 0;
      handover_age[lead] = 0;
      overshoot[lead] = 0;
      kept_index[lead] = 0;
      base_sum[lead] = 0;
      base_mains[lead] = 0;
      weight_cos[lead] = 0;
      weight_sin[lead] = 0;
      mean_sum[lead] = 0;
    end
  endfunction

  function longint read(int lead, longint unsigned index);
    return line[lead][index % Depth];
  endfunction

  static function longint clamp(longint value);
    if (value > CicLimit) return CicLimit;
    if (value < -CicLimit) return -CicLimit;
    return value;
  endfunction

  function void write(int lead, longint unsigned index, longint value);
    line[lead][index % Depth] = clamp(value);
  endfunction

  static function longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  static function longint round_tail(longint value);
    return (value + (longint'(1) << (TailFraction - 1))) >>> TailFraction;
  endfunction

  // One tail step scales the magnitude and rounds it toward zero, so that every step shrinks it
  static function longint step_value(longint value, longint scale);
    longint shrunk = (magnitude(value) * scale) >>> FactorBits;
    return (value < 0) ? -shrunk : shrunk;
  endfunction

  static function bit tail_done(longint value, int unsigned age);
    return magnitude(value) < (longint'(1) << TailFraction) || age >= TailLimit;
  endfunction

  function void step_tail(int lead, int slot);
    tail[lead][slot] = step_value(tail[lead][slot], tail_factor[lead][slot]);
    tail_age[lead][slot]++;
    if (tail_done(tail[lead][slot], tail_age[lead][slot])) tail[lead][slot] = 0;
  endfunction

  function void step_handover(int lead);
    handover[lead] = step_value(handover[lead], handover_factor[lead]);
    handover_age[lead]++;
    if (tail_done(handover[lead], handover_age[lead])) handover[lead] = 0;
  endfunction

  // Floor of a signed quotient, as the shift-subtract divider and its sign fix give it
  static function longint floor_divide(longint numerator, longint denominator);
    longint quotient = numerator / denominator;
    if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) quotient--;
    return quotient;
  endfunction

  // Baseline of a lead at a sample, the mean before the span with the mains moved to the sample
  function longint baseline(int lead, longint unsigned index, bit setting_60);
    return (base_sum[lead] >>> BaseShift) + mains_at(lead, index, setting_60) - (base_mains[lead] >>> BaseShift);
  endfunction

  // Take one CIC sample per lead with the usable flags and the pacer's span strobes, return the words
  // leaving the delay line
  function void push(longint value[NumLeads], logic [NumLeads-1:0] usable, bit span_open, bit span_close,
                     longint unsigned onset, longint unsigned last_edge, output longint delayed[NumLeads]);
    longint unsigned index = count;

    // Read the word leaving the line before the new word takes its place
    foreach (delayed[lead]) delayed[lead] = (index >= Depth) ? read(lead, index - Depth) : 0;

    // Clear the tails of a lead that is not usable
    foreach (usable[lead])
      if (!usable[lead]) begin
        if (tail[lead][0] != 0 || tail[lead][1] != 0 || (handover_pending && handover[lead] != 0)) cleared++;
        foreach (tail[lead][slot]) tail[lead][slot] = 0;
        handover[lead] = 0;
      end

    // Hand a new tail over to a slot before the input word is formed
    if (handover_pending && index == handover_at) begin
      foreach (handover[lead]) if (handover[lead] != 0) take_slot(lead);
      handover_pending = 1'b0;
    end

    // Store the new sample less the running tails, then correct it by a tail not yet handed over
    foreach (value[lead]) begin
      longint stored = value[lead];
      foreach (tail[lead][slot])
        if (tail[lead][slot] != 0) begin
          stored -= round_tail(tail[lead][slot]);
          step_tail(lead, slot);
        end
      write(lead, index, stored);
      if (handover_pending && handover[lead] != 0) begin
        write(lead, index, read(lead, index) - round_tail(handover[lead]));
        step_handover(lead);
      end
    end

    // Note the mains setting of a mark at its first hit
    if (span_open) open_mains_60 = mains_60;

    // Measure a pending decay at once when the next mark closes, on the longest gap whose second sum
    // ends on the new span start at the latest
    if (span_close && decay_pending) begin
      longint unsigned clean_end = clamp_onset(onset, index) - OnsetLead;
      int choice = GapChoices - 1;
      while (choice >= 0 && decay_start + gap_of(choice) + WindowSamples - 1 > clean_end) choice--;
      early++;
      measure_decay(choice, index);
      decay_pending = 1'b0;
    end

    // Close a span and take its baseline sums
    if (span_close) begin
      span_pending = 1'b1;
      span_mains_60 = open_mains_60;
      span_start = clamp_onset(onset, index) - OnsetLead;
      span_end = last_edge + SettleSamples;
      if (span_end <= span_start || span_end - span_start > SpanLimit)
        $error("excision model: span %0d..%0d of onset %0d out of range", span_start, span_end, onset);
      spans++;
      if (verbose) $display("excision: sample %0d span %0d..%0d, onset %0d", index, span_start, span_end, onset);
      foreach (base_sum[lead]) begin
        base_sum[lead] = 0;
        base_mains[lead] = 0;
        for (int k = 0; k < BaseSamples; k++) begin
          base_sum[lead] += read(lead, span_start - k);
          base_mains[lead] += mains_at(lead, span_start - k, span_mains_60);
        end
      end
    end

    // Replace the span by a straight line once its end sample is in
    if (span_pending && index >= span_end) begin
      fill_span(usable);
      span_pending = 1'b0;
      decay_pending = 1'b1;
      decay_start = span_end;
      decay_mains_60 = span_mains_60;
    end

    // Measure the decay on the longest gap
    if (decay_pending && index >= decay_start + DecayGap + WindowSamples - 1) begin
      measure_decay(GapChoices - 1, index);
      decay_pending = 1'b0;
    end

    // Adapt the mains weights on the word that left the line
    if (index >= Depth) foreach (delayed[lead]) track_mains(lead, index - Depth, delayed[lead]);
    count++;
  endfunction

  // Keep the onset within the samples the line holds at a close
  function longint unsigned clamp_onset(longint unsigned onset, longint unsigned index);
    if (index >= OnsetReach && onset < index - OnsetReach) return index - OnsetReach;
    return onset;
  endfunction

  // Put a new tail into a free slot. With both in use, fold the smaller tail into the larger one, which
  // keeps its own factor and age, because the error is then at most the smaller tail.
  function void take_slot(int lead);
    int slot = (tail[lead][0] == 0) ? 0 : 1;
    if (tail[lead][0] != 0 && tail[lead][1] != 0) begin
      slot = (magnitude(tail[lead][0]) < magnitude(tail[lead][1])) ? 0 : 1;
      tail[lead][1-slot] += tail[lead][slot];
    end
    tail[lead][slot] = handover[lead];
    tail_factor[lead][slot] = handover_factor[lead];
    tail_age[lead][slot] = handover_age[lead];
    handover[lead] = 0;
  endfunction

  // Straight line from the span start to the span end less its overshoot. A lead that is railed at the
  // span end or not usable keeps no overshoot.
  function void fill_span(logic [NumLeads-1:0] usable);
    longint unsigned length = span_end - span_start;
    foreach (line[lead]) begin
      longint start_value = read(lead, span_start);
      longint end_value = read(lead, span_end);
      longint excess = end_value - baseline(lead, span_end, span_mains_60);
      overshoot[lead] = 0;
      if ((excess >= OvershootMin || excess <= -OvershootMin) && magnitude(end_value) < RailLevel && usable[lead]) begin
        overshoot[lead] = excess;
        end_value -= excess;
      end
      if (verbose)
        $display("excision: fill lead %0d from %0d at %0d to %0d at %0d, base %0d, excess %0d", lead, start_value,
                 span_start, end_value, span_end, baseline(lead, span_end, span_mains_60), excess);

      // Draw the line between the mains-free end points and put the mains estimate back on it
      start_value -= mains_at(lead, span_start, span_mains_60);
      end_value -= mains_at(lead, span_end, span_mains_60);
      for (longint unsigned k = 1; k <= length; k++)
        write(lead, span_start + k, start_value + floor_divide((end_value - start_value) * longint'(k), longint'(length)) +
              mains_at(lead, span_start + k, span_mains_60));
    end
  endfunction

  // Pick each lead's time constant from the ratio of two window sums, or its kept one when no gap fits
  // (choice below zero), and start its tail with the words already in the line
  function void measure_decay(int choice, longint unsigned index);
    if (handover_pending) $error("excision model: decay measured at %0d while a tail waits for its slot", index);
    foreach (line[lead]) begin
      longint first = 0;
      longint second = 0;
      longint ratio;
      int unsigned table_index = 0;

      last_index[lead] = TableSize;
      last_overshoot[lead] = overshoot[lead];
      handover[lead] = 0;
      if (overshoot[lead] == 0) continue;

      if (choice < 0) begin
        table_index = kept_index[lead];
        kept_tails++;
      end else begin
        for (int k = 0; k < WindowSamples; k++) begin
          longint unsigned near = decay_start + k;
          longint unsigned far = decay_start + gap_of(choice) + k;
          first += read(lead, near) - baseline(lead, near, decay_mains_60);
          second += read(lead, far) - baseline(lead, far, decay_mains_60);
        end
        first += overshoot[lead];

        // Fold the overshoot's sign out, so that a decaying overshoot gives two positive sums. A second sum
        // that is no smaller but within an eighth of the first is a decay too slow to measure, and it takes
        // the longest time constant. A ratio below the first bound decays faster than the table.
        if (overshoot[lead] < 0) begin
          first = -first;
          second = -second;
        end
        if (first > 0 && second >= first && second - first <= (first >>> 3)) second = first - 1;
        if (first <= 0 || second <= 0 || second >= first) begin
          rejected++;
          if (verbose)
            $display("excision: sample %0d lead %0d overshoot %0d sums %0d %0d rejected", decay_start, lead,
                     overshoot[lead], first, second);
          continue;
        end
        ratio = (second << RatioBits) / first;
        if (ratio < ratio_bound[choice][0]) begin
          rejected++;
          if (verbose)
            $display("excision: sample %0d lead %0d overshoot %0d ratio %0d faster than the table", decay_start, lead,
                     overshoot[lead], ratio);
          continue;
        end
        while (table_index < TableSize - 1 && ratio >= ratio_bound[choice][table_index]) table_index++;
        kept_index[lead] = table_index;
        if (verbose)
          $display("excision: sample %0d lead %0d overshoot %0d sums %0d %0d gap %0d ratio %0d tau %.2f ms", decay_start,
                   lead, overshoot[lead], first, second, gap_of(choice), ratio, table_tau_ms(table_index));
      end
      last_index[lead] = table_index;
      tails++;

      // Correct the words already in the line, and the next ones as they arrive until the hand-over
      handover_factor[lead] = factor[table_index];
      handover_age[lead] = 0;
      handover[lead] = overshoot[lead] <<< TailFraction;
      step_handover(lead);
      for (longint unsigned k = decay_start + 1; k <= index; k++) begin
        if (handover[lead] == 0) break;
        write(lead, k, read(lead, k) - round_tail(handover[lead]));
        step_handover(lead);
      end
    end
    handover_pending = 1'b1;
    handover_at = index + TailHandover;
  endfunction

endclass
