// Conditioning engine definitions

package rbl_cond_pkg;

  import rbl_pkg::SampleWidth;

  // Number formats
  localparam int unsigned MantissaWidth = 12;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned FractionBits = 24;
  localparam int unsigned OverflowBits = 4;
  localparam int unsigned StateWidth = OverflowBits + SampleWidth + FractionBits;
  localparam int unsigned ProductWidth = MantissaWidth + StateWidth;

  // Coefficient map
  localparam int unsigned NumSections = 3;
  localparam int unsigned CoefPerSection = 5;
  localparam int unsigned CoefIndexWidth = 8;
  localparam int unsigned CoefDataWidth = 32;
  localparam int unsigned SectionIndexLsb = 3;
  localparam int unsigned SelectWidth = 7;
  localparam int unsigned BypassLsb = 4;

  // Microprogram
  localparam int unsigned ProgramLength = 32;
  localparam int unsigned ProgramCounterWidth = 5;
  localparam int unsigned StepsPerSection = 10;
  localparam int unsigned PipelineStages = 3;
  localparam int unsigned MinTickSpacing = 128;
  localparam int unsigned OutputLatency = 120;
  localparam int unsigned LatencyWidth = 7;

  typedef logic signed [StateWidth-1:0] state_t;

  typedef struct packed {
    logic [ShiftWidth-1:0] shift;
    logic signed [MantissaWidth-1:0] mantissa;
  } coef_t;

  localparam coef_t CoefPlusOne = '{shift: 5'd10, mantissa: 12'sd1024};
  localparam coef_t CoefMinusOne = '{shift: 5'd10, mantissa: -12'sd1024};

  typedef struct packed {
    coef_t [NumSections-1:0][CoefPerSection-1:0] coef;
    logic [NumSections-1:0] bypass;
  } bank_t;

  typedef enum logic [1:0] {
    SectionHighPass = 2'd0,
    SectionNotch = 2'd1,
    SectionLowPass = 2'd2,
    SectionNone = 2'd3
  } section_e;

  // Coefficient order inside a section, also the index map
  typedef enum logic [2:0] {
    CoefA1 = 3'd0,
    CoefA2 = 3'd1,
    CoefD = 3'd2,
    CoefC1 = 3'd3,
    CoefC2 = 3'd4,
    CoefPlus = 3'd5,
    CoefMinus = 3'd6
  } coef_select_e;

  typedef enum logic [2:0] {
    OperandIn,
    OperandV,
    OperandSigma,
    OperandX1,
    OperandX2
  } operand_e;

  typedef enum logic [2:0] {
    TargetNone,
    TargetV,
    TargetSigma,
    TargetX1,
    TargetX2,
    TargetOut
  } target_e;

  typedef struct packed {
    section_e section;
    operand_e operand;
    coef_select_e coef;
    logic first;
    logic last;
    target_e target;
  } instruction_t;

  // Register numbers seen by the interlock
  localparam int unsigned RegisterWidth = 5;
  localparam int unsigned NumStates = 18;
  localparam int unsigned NumWorking = NumStates + 2;

  typedef logic [RegisterWidth-1:0] register_t;

  localparam register_t RegisterSigma = 5'd18;
  localparam register_t RegisterV = 5'd19;
  localparam register_t RegisterIn = 5'd20;
  localparam register_t RegisterOut = 5'd24;

  // One issued datapath operation
  typedef struct packed {
    register_t source;
    coef_t coef;
    logic first;
    logic last;
    register_t target;
  } operation_t;

endpackage
