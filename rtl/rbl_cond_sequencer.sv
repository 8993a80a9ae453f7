// Conditioning microprogram sequencer

module rbl_cond_sequencer
  import rbl_pkg::*;
  import rbl_cond_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            start_i,
    input  bank_t                           bank_i,
    input  logic       [      NumLeads-1:0] restore_i,
    input  logic       [PipelineStages-1:0] write_pending_i,
    input  register_t  [PipelineStages-1:0] write_target_i,
    input  logic                            pipeline_busy_i,
    output logic                            issue_o,
    output operation_t                      operation_o,
    output logic                            restore_o,
    output register_t                       restore_state_o,
    output logic                            busy_o,
    output logic                            done_o
);

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateDrain
  } state_e;

  localparam logic [1:0] LastLead = 2'(NumLeads - 1);

  // Build the per-lead microprogram
  function automatic instruction_t step(section_e section, operand_e operand, coef_select_e coef,
                                        logic first, logic last, target_e target);
    return
    '{
        section: section,
        operand: operand,
        coef: coef,
        first: first,
        last: last,
        target: target
    }
    ;
  endfunction

  function automatic instruction_t program_step(int unsigned index);
    section_e section;
    int unsigned offset;
    if (index == 0) return step(SectionNone, OperandIn, CoefPlus, 1'b1, 1'b1, TargetV);
    if (index == ProgramLength - 1) begin
      return step(SectionNone, OperandV, CoefPlus, 1'b1, 1'b1, TargetOut);
    end
    section = section_e'((index - 1) / StepsPerSection);
    offset  = (index - 1) % StepsPerSection;
    case (offset)
      0: return step(section, OperandV, CoefPlus, 1'b1, 1'b0, TargetNone);
      1: return step(section, OperandX1, CoefMinus, 1'b0, 1'b0, TargetNone);
      2: return step(section, OperandX2, CoefMinus, 1'b0, 1'b1, TargetSigma);
      3: return step(section, OperandX1, CoefC1, 1'b1, 1'b0, TargetNone);
      4: return step(section, OperandX2, CoefC2, 1'b0, 1'b0, TargetNone);
      5: return step(section, OperandSigma, CoefD, 1'b0, 1'b1, TargetV);
      6: return step(section, OperandX1, CoefPlus, 1'b1, 1'b0, TargetNone);
      7: return step(section, OperandX2, CoefA1, 1'b0, 1'b1, TargetX1);
      8: return step(section, OperandX2, CoefPlus, 1'b1, 1'b0, TargetNone);
      default: return step(section, OperandSigma, CoefA2, 1'b0, 1'b1, TargetX2);
    endcase
  endfunction

  function automatic instruction_t [ProgramLength-1:0] build_program();
    instruction_t [ProgramLength-1:0] microprogram;
    for (int unsigned index = 0; index < ProgramLength; index++) begin
      microprogram[index] = program_step(index);
    end
    return microprogram;
  endfunction

  localparam instruction_t [ProgramLength-1:0] Program = build_program();

  // Mark the first step of every section, where a restore writes the states
  function automatic logic [ProgramLength-1:0] build_entries();
    logic [ProgramLength-1:0] entries;
    for (int unsigned index = 0; index < ProgramLength; index++) begin
      entries[index] = (Program[index].section != SectionNone)
                    && ((index - 1) % StepsPerSection == 0);
    end
    return entries;
  endfunction

  localparam logic [ProgramLength-1:0] SectionEntry = build_entries();

  state_e state_q;
  logic [ProgramCounterWidth-1:0] pc_q;
  logic [1:0] lead_q;
  instruction_t instruction;
  logic skip;
  logic hazard;
  logic advance;
  logic program_end;
  register_t state_base;
  register_t source;
  register_t target;
  coef_t coef;

  assign instruction = Program[pc_q];

  // Decode the instruction for this lead
  always_comb begin
    unique case (lead_q)
      2'd0: state_base = 5'd0;
      2'd1: state_base = 5'd6;
      default: state_base = 5'd12;
    endcase
    state_base = state_base + {2'b0, instruction.section, 1'b0};

    unique case (instruction.operand)
      OperandIn: source = RegisterIn + {3'b0, lead_q};
      OperandV: source = RegisterV;
      OperandSigma: source = RegisterSigma;
      OperandX1: source = state_base;
      default: source = state_base + 5'd1;
    endcase

    unique case (instruction.target)
      TargetV: target = RegisterV;
      TargetSigma: target = RegisterSigma;
      TargetX1: target = state_base;
      TargetX2: target = state_base + 5'd1;
      TargetOut: target = RegisterOut + {3'b0, lead_q};
      default: target = RegisterV;
    endcase

    unique case (instruction.coef)
      CoefPlus:  coef = CoefPlusOne;
      CoefMinus: coef = CoefMinusOne;
      default:   coef = bank_i.coef[instruction.section][instruction.coef];
    endcase
  end

  // Skip bypassed sections and stall on in-flight writes
  always_comb begin
    skip   = (instruction.section != SectionNone) && bank_i.bypass[instruction.section];
    hazard = 1'b0;
    for (int unsigned stage = 0; stage < PipelineStages; stage++) begin
      if (write_pending_i[stage] && (write_target_i[stage] == source)) hazard = 1'b1;
    end
  end

  assign advance = (state_q == StateRun) && (skip || !hazard);
  assign program_end = (pc_q == ProgramCounterWidth'(ProgramLength - 1)) && (lead_q == LastLead);
  assign issue_o = advance && !skip;
  assign restore_o = issue_o && SectionEntry[pc_q] && restore_i[lead_q];
  assign restore_state_o = state_base;
  assign operation_o = '{
          source: source,
          coef: coef,
          first: instruction.first,
          last: instruction.last,
          target: target
      };
  assign busy_o = (state_q != StateIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      pc_q <= '0;
      lead_q <= '0;
      done_o <= 1'b0;
    end else if (clear_i) begin
      state_q <= StateIdle;
      pc_q <= '0;
      lead_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        StateIdle: begin
          if (start_i) state_q <= StateRun;
        end
        StateRun: begin
          if (advance) begin
            pc_q <= pc_q + 1'b1;
            if (pc_q == ProgramCounterWidth'(ProgramLength - 1)) lead_q <= lead_q + 1'b1;
            if (program_end) begin
              lead_q  <= '0;
              state_q <= StateDrain;
            end
          end
        end
        default: begin
          if (!pipeline_busy_i) begin
            state_q <= StateIdle;
            done_o  <= 1'b1;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // Check the interlock and sequencing invariants
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> !hazard);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lead_q <= LastLead);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == StateIdle));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StateIdle) |-> (pc_q == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  // Check that a restore comes with step 1 of a section in use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restore_o |-> issue_o && (instruction.operand == OperandV) && instruction.first);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restore_o |-> !bank_i.bypass[instruction.section]);
`endif

endmodule
