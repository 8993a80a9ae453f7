// Conditioning engine reference model

class rbl_cond_model;

  localparam int unsigned Sections = 3;
  localparam int unsigned Coefficients = 5;
  localparam int unsigned FractionBits = 24;
  localparam longint WordMax = (longint'(1) <<< 51) - 1;
  localparam longint WordMin = -(longint'(1) <<< 51);
  localparam logic [31:0] DataMask = 32'h001F_0FFF;
  localparam logic [31:0] UnitPlus = 32'h000A_0400;
  localparam logic [31:0] UnitMinus = 32'h000A_0C00;

  // Coefficient order in a section
  localparam int unsigned A1 = 0;
  localparam int unsigned A2 = 1;
  localparam int unsigned D = 2;
  localparam int unsigned C1 = 3;
  localparam int unsigned C2 = 4;

  typedef struct {
    logic [31:0] coefficient[Sections][Coefficients];
    bit bypass[Sections];
    bit mains_60;
  } bank_t;

  // Standard sections of the conditioning page, as data words
  localparam logic [31:0] Standard[Sections][2][Coefficients] = '{
    '{'{32'h170747, 32'h160747, 32'h0A0400, 32'h000000, 32'h000000},
      '{32'h13048A, 32'h12048D, 32'h0B07FB, 32'h000000, 32'h000000}},
    '{'{32'h0B060E, 32'h0D0413, 32'h0B07E0, 32'h0A0400, 32'h0B060E},
      '{32'h0B068A, 32'h0D056A, 32'h0B07E0, 32'h0A0400, 32'h0B068A}},
    '{'{32'h0D04DA, 32'h0C05A4, 32'h1106D7, 32'h0A0400, 32'h0D04DA},
      '{32'h0C06B3, 32'h0A0502, 32'h0D0432, 32'h0A0400, 32'h0C06B3}}
  };

  bank_t active;
  bank_t shadow;
  bit commit_pending;
  logic [3:0] beat_shift = 4'd8;
  int unsigned commits;
  int unsigned restores;

  // States per lead and section
  longint x1[NumLeads][Sections];
  longint x2[NumLeads][Sections];

  // Cycles from in_valid_i to out_valid_o
  localparam int unsigned OutputCycles = 120;

  function new();
    reset_registers();
    reset();
  endfunction

  // Modulator bits captured after the decimator strobe, up to and including the out_valid_o cycle
  function int unsigned latency_bits();
    return (288 + OutputCycles) / ModClockDivide - 288 / ModClockDivide;
  endfunction

  // Chain delay at QRS frequencies with the default 40 Hz low-pass
  function real group_delay_ticks();
    return 7.0;
  endfunction

  // Zero the states, as rst_ni and clear_i do
  function void reset();
    foreach (x1[lead, section]) begin
      x1[lead][section] = 0;
      x2[lead][section] = 0;
    end
  endfunction

  // Load the reset banks, as rst_ni does
  function void reset_registers();
    load_select(7'h01, active);
    shadow = active;
    commit_pending = 1'b0;
    beat_shift = 4'd8;
  endfunction

  function void load_select(logic [6:0] value, ref bank_t bank);
    for (int section = 0; section < Sections; section++) begin
      for (int k = 0; k < Coefficients; k++)
        bank.coefficient[section][k] = Standard[section][value[section]][k];
      bank.bypass[section] = value[4 + section];
    end
    bank.mains_60 = value[1];
  endfunction

  // Mains setting of the active bank, as mains_60_o gives it to the timing branch
  function bit mains_60();
    return active.mains_60;
  endfunction

  // Register side
  function void write_select(logic [6:0] value);
    load_select(value, shadow);
  endfunction

  function bit index_valid(logic [7:0] index);
    return index[7:5] == 0 && index[4:3] != 2'b11 && index[2:0] < Coefficients;
  endfunction

  function void write_coefficient(logic [7:0] index, logic [31:0] data);
    if (index_valid(index)) shadow.coefficient[index[4:3]][index[2:0]] = data & DataMask;
  endfunction

  function logic [31:0] read_coefficient(logic [7:0] index);
    if (!index_valid(index)) return '0;
    return shadow.coefficient[index[4:3]][index[2:0]];
  endfunction

  // The copy happens at the next decimator strobe, including one in the same cycle
  function void request_commit();
    commit_pending = 1'b1;
  endfunction

  static function longint saturate(longint value);
    if (value > WordMax) return WordMax;
    if (value < WordMin) return WordMin;
    return value;
  endfunction

  // One product term, rounded half up once
  static function longint term(longint operand, logic [31:0] coefficient);
    longint mantissa = longint'(signed'(coefficient[11:0]));
    int shift = coefficient[20:16];
    longint product = mantissa * operand;
    if (shift == 0) return saturate(product);
    return saturate((product + (longint'(1) <<< (shift - 1))) >>> shift);
  endfunction

  // Run one section of the microprogram on V
  function void run_section(int lead, int section, ref longint v);
    logic [31:0] coefficient[Coefficients] = active.coefficient[section];
    longint sigma;
    longint accumulator;

    sigma = term(v, UnitPlus);
    sigma = saturate(sigma + term(x1[lead][section], UnitMinus));
    sigma = saturate(sigma + term(x2[lead][section], UnitMinus));

    accumulator = term(x1[lead][section], coefficient[C1]);
    accumulator = saturate(accumulator + term(x2[lead][section], coefficient[C2]));
    v = saturate(accumulator + term(sigma, coefficient[D]));

    accumulator = term(x1[lead][section], UnitPlus);
    x1[lead][section] = saturate(accumulator + term(x2[lead][section], coefficient[A1]));

    accumulator = term(x2[lead][section], UnitPlus);
    x2[lead][section] = saturate(accumulator + term(sigma, coefficient[A2]));
  endfunction

  // Filter one tick of all leads, restoring the sections of the leads in restore to (v, 0)
  function cond_sample_t process(dec_sample_t in, tick_t index, logic [NumLeads-1:0] restore = '0);
    cond_sample_t out;
    longint v;
    longint rounded;
    longint shifted;

    if (commit_pending) begin
      active = shadow;
      commit_pending = 1'b0;
      commits++;
    end

    out.index = index;
    out.saturated = in.saturated;
    for (int lead = 0; lead < NumLeads; lead++) begin
      v = longint'(in.sample[lead]) <<< FractionBits;
      if (restore[lead]) restores++;
      for (int section = 0; section < Sections; section++)
        if (!active.bypass[section]) begin
          if (restore[lead]) begin
            x1[lead][section] = v;
            x2[lead][section] = 0;
          end
          run_section(lead, section, v);
        end

      rounded = (v + (longint'(1) <<< (FractionBits - 1))) >>> FractionBits;
      if (rounded > 8388607) rounded = 8388607;
      if (rounded < -8388608) rounded = -8388608;
      out.sample[lead] = sample_t'(rounded);

      shifted = rounded >>> beat_shift;
      if (shifted > 32767) shifted = 32767;
      if (shifted < -32768) shifted = -32768;
      out.beat_sample[lead] = beat_sample_t'(shifted);
    end
    return out;
  endfunction

  // Quantized coefficient value, for floating-point references
  static function real value_of(logic [31:0] coefficient);
    real value = real'(longint'(signed'(coefficient[11:0])));
    int shift = coefficient[20:16];
    repeat (shift) value = value / 2.0;
    return value;
  endfunction

endclass
