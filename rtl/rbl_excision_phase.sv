// Excision mains phase and constant tables

module rbl_excision_phase
  import rbl_pkg::*;
#(
    localparam int unsigned SineWidth   = 15,
    localparam int unsigned FactorWidth = 18,
    localparam int unsigned BoundWidth  = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             running_i,
    input  logic                             advance_i,
    input  logic        [SpanIndexWidth-1:0] distance_i,
    input  logic                             sixty_i,
    input  logic                             cosine_i,
    output logic signed [     SineWidth+1:0] sine_o,
    input  logic        [               5:0] factor_index_i,
    output logic        [   FactorWidth-1:0] factor_o,
    input  logic        [               1:0] bound_gap_i,
    input  logic        [               5:0] bound_index_i,
    output logic        [    BoundWidth-1:0] bound_o
);

  localparam int unsigned SineSteps = 1600;
  localparam int unsigned SineQuarter = SineSteps / 4;
  localparam int unsigned PhaseWidth = 11;
  localparam int unsigned StepFifty = 5;
  localparam int unsigned StepSixty = 6;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [PhaseWidth:0] wide_phase_t;

  phase_t phase50_q;
  phase_t phase60_q;
  wide_phase_t back;
  logic signed [PhaseWidth+1:0] wrapped;
  wide_phase_t quarter;
  phase_t word_phase;
  phase_t cos_phase;
  phase_t rom_phase;
  logic [8:0] sine_index;
  logic [SineWidth-1:0] sine_magnitude;
  logic sine_negative;

  // Phase of the newest word at each setting, zero at the first word of a run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase50_q <= phase_t'(SineSteps - StepFifty);
      phase60_q <= phase_t'(SineSteps - StepSixty);
    end else if (!running_i) begin
      phase50_q <= phase_t'(SineSteps - StepFifty);
      phase60_q <= phase_t'(SineSteps - StepSixty);
    end else if (advance_i) begin
      phase50_q <= (phase50_q >= phase_t'(SineSteps - StepFifty))
                 ? phase50_q - phase_t'(SineSteps - StepFifty) : phase50_q + phase_t'(StepFifty);
      phase60_q <= (phase60_q >= phase_t'(SineSteps - StepSixty))
                 ? phase60_q - phase_t'(SineSteps - StepSixty) : phase60_q + phase_t'(StepSixty);
    end
  end

  // Step back from the newest word to the word in hand
  assign back = wide_phase_t'(distance_i) * (sixty_i ? wide_phase_t'(StepSixty) : wide_phase_t'(StepFifty));

  always_comb begin
    wrapped = $signed({2'b00, sixty_i ? phase60_q : phase50_q}) - $signed({1'b0, back});
    if (wrapped < 0) wrapped = wrapped + (PhaseWidth + 2)'(SineSteps);
  end

  assign word_phase = phase_t'(wrapped);
  assign quarter = {1'b0, word_phase} + wide_phase_t'(SineQuarter);
  assign cos_phase = (quarter >= wide_phase_t'(SineSteps)) ? phase_t'(quarter - wide_phase_t'(SineSteps))
                                                           : phase_t'(quarter);
  assign rom_phase = cosine_i ? cos_phase : word_phase;

  // Fold the phase onto the quarter wave
  always_comb begin
    sine_negative = rom_phase >= phase_t'(2 * SineQuarter);
    if (rom_phase <= phase_t'(SineQuarter)) begin
      sine_index = 9'(rom_phase);
    end else if (rom_phase < phase_t'(2 * SineQuarter)) begin
      sine_index = 9'(phase_t'(2 * SineQuarter) - rom_phase);
    end else if (rom_phase <= phase_t'(3 * SineQuarter)) begin
      sine_index = 9'(rom_phase - phase_t'(2 * SineQuarter));
    end else begin
      sine_index = 9'(phase_t'(SineSteps) - rom_phase);
    end
  end

  assign sine_o = sine_negative ? -$signed(
      {2'b00, sine_magnitude}
  ) : $signed(
      {2'b00, sine_magnitude}
  );

  rbl_excision_table u_table (
      .sine_index_i  (sine_index),
      .sine_o        (sine_magnitude),
      .factor_index_i(factor_index_i),
      .factor_o      (factor_o),
      .bound_gap_i   (bound_gap_i),
      .bound_index_i (bound_index_i),
      .bound_o       (bound_o)
  );

  // Assertions
`ifndef SYNTHESIS
  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase50_q < phase_t'(SineSteps) && phase60_q < phase_t'(SineSteps));

  a_word_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrapped >= 0 && wrapped < (PhaseWidth + 2)'(SineSteps));

  a_quarter_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sine_index <= 9'(SineQuarter));
`endif

endmodule
