// Decimator reference model

class rbl_decimator_model;

  localparam int unsigned Stage1Taps = 31;
  localparam int unsigned Stage2Taps = 63;
  localparam longint CicModulus = 64'd1 << CicWidth;
  localparam longint SampleMax = (64'd1 << (SampleWidth - 1)) - 1;
  localparam longint SampleMin = -(64'd1 << (SampleWidth - 1));
  localparam int unsigned TimingTaps = 21;

  // Timing branch coefficients, first half and centre, for 50 Hz and 60 Hz mains
  localparam longint Timing50[11] = '{26214, 52429, 52429, 52429, 52429, 52429, 52429, 52429, 52429, 52429, 52426};
  localparam longint Timing60[11] = '{-9403, 15997, 38255, 66823, 67975, 60667, 64414, 61745, 63916, 61996, 63806};

  static longint stage1_coef[Stage1Taps];
  static longint stage2_coef[Stage2Taps];
  static bit table_loaded;

  // Filter state per lead
  longint integrator[NumLeads][4];
  longint comb_delay[NumLeads][4];
  longint cic_history[NumLeads][Stage1Taps];
  longint stage1_history[NumLeads][Stage2Taps];
  longint tick_history[NumLeads][TimingTaps];
  longint bit_count;
  longint cic_count;
  longint stage1_count;

  // The FIR stages take their input from push_fir, through the excision delay line
  bit split = 1'b0;

  // Last outputs
  longint cic_value[NumLeads];
  sample_t sample[NumLeads];
  logic [NumLeads-1:0] saturated;

  function new();
    if (!table_loaded) load_table();
    clear();
  endfunction

  // Read the generated coefficient table and check its documented sums
  static function void load_table(string path = "rtl/rbl_fir_table.sv");
    int file;
    string line;
    int stage = 0;
    int tap;
    longint value;
    longint sum1 = 0;
    longint sum2 = 0;
    int found1 = 0;
    int found2 = 0;
    int found_timing = 0;

    void'($value$plusargs("fir_table=%s", path));
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("decimator model: cannot open %s", path);
      return;
    end

    while ($fgets(line, file) > 0) begin
      if (has_text(line, "end else")) stage++;
      if (!parse_entry(line, tap, value)) continue;
      if (stage == 0 && tap < Stage1Taps) begin
        stage1_coef[tap] = value;
        found1++;
      end else if (stage == 1 && tap < Stage2Taps) begin
        stage2_coef[tap] = value;
        found2++;
      end else if (stage >= 2 && tap < TimingTaps) begin
        // The timing sets are typed in from the decimator page, so compare the table with them
        found_timing++;
        if (value != timing_coefficient(stage == 3, tap))
          $error("decimator model: timing tap %0d of set %0d is %0d in %s, %0d on the decimator page", tap,
                 stage - 2, value, path, timing_coefficient(stage == 3, tap));
      end
    end
    $fclose(file);

    foreach (stage1_coef[k]) sum1 += stage1_coef[k];
    foreach (stage2_coef[k]) sum2 += stage2_coef[k];
    if (found1 != Stage1Taps || found2 != Stage2Taps || found_timing != 2 * TimingTaps)
      $error("decimator model: %0d, %0d and %0d taps read from %s", found1, found2, found_timing, path);
    if (sum1 != (64'd1 << 18) || sum2 != 9 * (64'd1 << 16))
      $error("decimator model: coefficient sums %0d and %0d differ from the documented ones", sum1, sum2);
    foreach (stage1_coef[k])
      if (stage1_coef[k] != stage1_coef[Stage1Taps-1-k]) $error("decimator model: stage 1 not symmetric at %0d", k);
    foreach (stage2_coef[k])
      if (stage2_coef[k] != stage2_coef[Stage2Taps-1-k]) $error("decimator model: stage 2 not symmetric at %0d", k);
    table_loaded = 1'b1;
  endfunction

  static function bit has_text(string line, string text);
    for (int i = 0; i + text.len() <= line.len(); i++)
      if (line.substr(i, i + text.len() - 1) == text) return 1'b1;
    return 1'b0;
  endfunction

  // Parse "6'dK: coef_o = [-]18'sdV;"
  static function bit parse_entry(string line, output int tap, output longint value);
    int position = 0;
    bit negative = 1'b0;

    tap = 0;
    value = 0;
    while (position < line.len() && (line[position] == " " || line[position] == "\t")) position++;
    if (position + 3 > line.len() || line.substr(position, position + 2) != "6'd") return 1'b0;
    position += 3;
    while (position < line.len() && line[position] >= "0" && line[position] <= "9") begin
      tap = tap * 10 + (line[position] - "0");
      position++;
    end

    while (position + 3 <= line.len() && line.substr(position, position + 2) != "'sd") begin
      if (line[position] == "-") negative = 1'b1;
      position++;
    end
    if (position + 3 > line.len()) return 1'b0;
    position += 3;
    while (position < line.len() && line[position] >= "0" && line[position] <= "9") begin
      value = value * 10 + (line[position] - "0");
      position++;
    end
    if (negative) value = -value;
    return 1'b1;
  endfunction

  // Return to the state of a new run
  function void clear();
    foreach (integrator[lead, stage]) begin
      integrator[lead][stage] = 0;
      comb_delay[lead][stage] = 0;
    end
    foreach (cic_history[lead, k]) cic_history[lead][k] = 0;
    foreach (stage1_history[lead, k]) stage1_history[lead][k] = 0;
    foreach (tick_history[lead, k]) tick_history[lead][k] = 0;
    bit_count = 0;
    cic_count = 0;
    stage1_count = 0;
  endfunction

  // Clear the outputs as rst_ni and clear_i do
  function void reset();
    clear();
    foreach (cic_value[lead]) begin
      cic_value[lead] = 0;
      sample[lead] = '0;
    end
    saturated = '0;
  endfunction

  static function longint wrap_cic(longint value);
    longint wrapped = value & (CicModulus - 1);
    if (wrapped >= CicModulus / 2) wrapped -= CicModulus;
    return wrapped;
  endfunction

  // Accept one bit of a run, returns 1 when a tick sample is ready
  function bit push(logic [NumLeads-1:0] bits, output bit cic_ready);
    longint value;
    longint delayed;

    cic_ready = 1'b0;
    foreach (integrator[lead]) begin
      integrator[lead][0] = wrap_cic(integrator[lead][0] + (bits[lead] ? 1 : -1));
      for (int stage = 1; stage < 4; stage++)
        integrator[lead][stage] = wrap_cic(integrator[lead][stage] + integrator[lead][stage-1]);
    end
    bit_count++;
    if (bit_count % 32 != 0) return 1'b0;

    // Comb at 16 kHz
    foreach (integrator[lead]) begin
      value = integrator[lead][3];
      for (int stage = 0; stage < 4; stage++) begin
        delayed = comb_delay[lead][stage];
        comb_delay[lead][stage] = value;
        value = wrap_cic(value - delayed);
      end
      cic_value[lead] = value;
      if (!split) begin
        for (int k = Stage1Taps - 1; k > 0; k--) cic_history[lead][k] = cic_history[lead][k-1];
        cic_history[lead][0] = value;
      end
    end
    cic_ready = 1'b1;
    if (split) return 1'b0;
    return push_fir(cic_value);
  endfunction

  // Enter one sample per lead into the FIR stages, returns 1 when a tick sample is ready
  function bit push_fir(longint input_value[NumLeads]);
    longint value;

    if (split)
      foreach (cic_history[lead]) begin
        for (int k = Stage1Taps - 1; k > 0; k--) cic_history[lead][k] = cic_history[lead][k-1];
        cic_history[lead][0] = input_value[lead];
      end
    cic_count++;
    if (cic_count % 4 != 0) return 1'b0;

    // First FIR stage at 4 kHz
    foreach (cic_history[lead]) begin
      value = 0;
      for (int k = 0; k < Stage1Taps; k++) value += stage1_coef[k] * cic_history[lead][k];
      value = (value + 32768) >>> 16;
      for (int k = Stage2Taps - 1; k > 0; k--) stage1_history[lead][k] = stage1_history[lead][k-1];
      stage1_history[lead][0] = value;
    end
    stage1_count++;
    if (stage1_count % 4 != 0) return 1'b0;

    // Second FIR stage at 1 kHz, clamped to 24 bits
    foreach (stage1_history[lead]) begin
      value = 0;
      for (int k = 0; k < Stage2Taps; k++) value += stage2_coef[k] * stage1_history[lead][k];
      value = (value + 131072) >>> 18;
      saturated[lead] = 1'b0;
      if (value > SampleMax) begin
        value = SampleMax;
        saturated[lead] = 1'b1;
      end else if (value < SampleMin) begin
        value = SampleMin;
        saturated[lead] = 1'b1;
      end
      sample[lead] = sample_t'(value);
      for (int k = TimingTaps - 1; k > 0; k--) tick_history[lead][k] = tick_history[lead][k-1];
      tick_history[lead][0] = value;
    end
    return 1'b1;
  endfunction

  // Enter one tick sample directly, for detector-level tests
  function void push_tick(dec_sample_t value);
    foreach (tick_history[lead]) begin
      for (int k = TimingTaps - 1; k > 0; k--) tick_history[lead][k] = tick_history[lead][k-1];
      tick_history[lead][0] = longint'(value.sample[lead]);
    end
  endfunction

  static function longint timing_coefficient(bit mains_60, int k);
    int half = (k <= 10) ? k : TimingTaps - 1 - k;
    return mains_60 ? Timing60[half] : Timing50[half];
  endfunction

  // Timing branch sample of the newest tick
  function void timing(bit mains_60, output sample_t value[NumLeads]);
    longint sum;
    foreach (tick_history[lead]) begin
      sum = 0;
      for (int k = 0; k < TimingTaps; k++) sum += timing_coefficient(mains_60, k) * tick_history[lead][k];
      sum = (sum + 524288) >>> 20;
      if (sum > SampleMax) sum = SampleMax;
      if (sum < SampleMin) sum = SampleMin;
      value[lead] = sample_t'(sum);
    end
  endfunction

  // Check the documented sums of the timing sets
  static function bit timing_table_ok();
    longint sum50 = 0;
    longint sum60 = 0;
    for (int k = 0; k < TimingTaps; k++) begin
      sum50 += timing_coefficient(1'b0, k);
      sum60 += timing_coefficient(1'b1, k);
    end
    return sum50 == (64'd1 << 20) && sum60 == (64'd1 << 20);
  endfunction

endclass
