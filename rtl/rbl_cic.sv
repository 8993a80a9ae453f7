// Fourth-order CIC decimator

module rbl_cic
  import rbl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       run_i,
    input  logic                       bit_valid_i,
    input  logic        [NumLeads-1:0] bit_i,
    output logic                       valid_o,
    output cic_sample_t                value_o
);

  localparam int unsigned Order = 4;
  localparam int unsigned Decimation = 32;
  localparam int unsigned PhaseWidth = $clog2(Decimation);
  localparam logic signed [CicWidth-1:0] FullScale = CicWidth'(1 << (Order * PhaseWidth));

  typedef logic signed [CicWidth-1:0] cic_value_t;

  logic running;
  logic accept;
  logic [PhaseWidth-1:0] phase_q;
  logic dump_q;
  cic_value_t [NumLeads-1:0][Order-1:0] integrator_q;
  cic_value_t [NumLeads-1:0][Order-1:0] integrator_next;
  cic_value_t [NumLeads-1:0][Order-1:0] comb_delay_q;
  cic_value_t [NumLeads-1:0][Order:0] comb_stage;
  logic valid_q;
  cic_sample_t value_q;

  assign running = run_i & ~clear_i;
  assign accept  = running & bit_valid_i;

  // Integrate each bit, every stage from the new value of the one before
  always_comb begin
    for (int lead = 0; lead < NumLeads; lead++) begin
      integrator_next[lead][0] = integrator_q[lead][0] + (bit_i[lead] ? cic_value_t'(1) : -cic_value_t'(1));
      for (int stage = 1; stage < Order; stage++) begin
        integrator_next[lead][stage] = integrator_q[lead][stage] + integrator_next[lead][stage-1];
      end
    end
  end

  // Comb chain on the last integrator at the decimation point
  always_comb begin
    for (int lead = 0; lead < NumLeads; lead++) begin
      comb_stage[lead][0] = integrator_q[lead][Order-1];
      for (int stage = 0; stage < Order; stage++) begin
        comb_stage[lead][stage+1] = comb_stage[lead][stage] - comb_delay_q[lead][stage];
      end
    end
  end

  // Filter state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      dump_q <= 1'b0;
      integrator_q <= '0;
      comb_delay_q <= '0;
    end else if (!running) begin
      phase_q <= '0;
      dump_q <= 1'b0;
      integrator_q <= '0;
      comb_delay_q <= '0;
    end else begin
      dump_q <= accept && (phase_q == PhaseWidth'(Decimation - 1));
      if (accept) begin
        phase_q <= phase_q + 1'b1;
        integrator_q <= integrator_next;
      end
      if (dump_q) begin
        for (int lead = 0; lead < NumLeads; lead++) begin
          for (int stage = 0; stage < Order; stage++) begin
            comb_delay_q[lead][stage] <= comb_stage[lead][stage];
          end
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      value_q <= '0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      value_q <= '0;
    end else begin
      valid_q <= dump_q & running;
      if (dump_q && running) begin
        for (int lead = 0; lead < NumLeads; lead++) begin
          value_q.value[lead] <= comb_stage[lead][Order];
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign value_o = value_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_check
    cic_value_t output_value;
    assign output_value = cic_value_t'(value_q.value[lead]);

    a_output_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q |-> output_value <= FullScale && output_value >= -FullScale);
  end

  a_dump_after_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_q |-> $past(accept));
`endif

endmodule
