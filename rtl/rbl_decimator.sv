// Modulator capture and decimation to the tick rate

module rbl_decimator
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       run_i,
    output logic                       mod_clk_o,
    input  logic        [NumLeads-1:0] mod_data_i,
    output logic                       mod_bit_valid_o,
    output logic        [NumLeads-1:0] mod_bit_o,
    output logic                       cic_valid_o,
    output cic_sample_t                cic_o,
    output logic                       sample_valid_o,
    output dec_sample_t                sample_o,
    input  logic                       mains_60_i,
    output logic                       timing_valid_o,
    output sample_t     [NumLeads-1:0] timing_o,
    output logic                       timing_mains_60_o,
    input  pacer_span_t                span_i,
    input  logic        [NumLeads-1:0] usable_i
);

  localparam int unsigned PhaseWidth = $clog2(ModClockDivide);

  if (Cfg.Leads != NumLeads) begin : g_lead_count
    $error("rbl_decimator is built for exactly %0d leads", NumLeads);
  end

  logic [PhaseWidth-1:0] phase_q;
  logic [NumLeads-1:0] mod_sync;
  logic mod_bit_valid_q;
  logic [NumLeads-1:0] mod_bit_q;
  logic delayed_valid;
  cic_sample_t delayed;

  // Modulator clock from the top bit of the phase counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign mod_clk_o = phase_q[PhaseWidth-1];

  // Synchronize the modulator bits
  rbl_sync #(
      .Width(NumLeads)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mod_data_i),
      .q_o   (mod_sync)
  );

  // Capture on the falling edge of the modulator clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_bit_valid_q <= 1'b0;
      mod_bit_q <= '0;
    end else begin
      mod_bit_valid_q <= (phase_q == '1);
      if (phase_q == '1) begin
        mod_bit_q <= mod_sync;
      end
    end
  end

  assign mod_bit_valid_o = mod_bit_valid_q;
  assign mod_bit_o = mod_bit_q;

  // CIC per lead
  rbl_cic u_cic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .run_i      (run_i),
      .bit_valid_i(mod_bit_valid_q),
      .bit_i      (mod_bit_q),
      .valid_o    (cic_valid_o),
      .value_o    (cic_o)
  );

  // Pacer pulse excision on the delay line in front of the FIR stages
  rbl_excision u_excision (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .run_i      (run_i),
      .mains_60_i (mains_60_i),
      .usable_i   (usable_i),
      .in_valid_i (cic_valid_o),
      .in_i       (cic_o),
      .span_i     (span_i),
      .out_valid_o(delayed_valid),
      .out_o      (delayed)
  );

  // FIR stages and timing branch for all leads
  rbl_fir_engine u_fir_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .run_i            (run_i),
      .in_valid_i       (delayed_valid),
      .in_i             (delayed),
      .mains_60_i       (mains_60_i),
      .out_valid_o      (sample_valid_o),
      .out_o            (sample_o),
      .timing_valid_o   (timing_valid_o),
      .timing_o         (timing_o),
      .timing_mains_60_o(timing_mains_60_o)
  );

  // Assertions
`ifndef SYNTHESIS
  typedef logic [$clog2(CyclesPerTick)+1:0] gap_t;
  gap_t tick_gap_q;
  logic tick_seen_q;

  // Count cycles between ticks of one uninterrupted run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_gap_q  <= '0;
      tick_seen_q <= 1'b0;
    end else if (!run_i || clear_i) begin
      tick_gap_q  <= '0;
      tick_seen_q <= 1'b0;
    end else if (sample_valid_o) begin
      tick_gap_q  <= 1;
      tick_seen_q <= 1'b1;
    end else if (tick_seen_q) begin
      tick_gap_q <= tick_gap_q + 1'b1;
    end
  end

  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i || clear_i)
    sample_valid_o && tick_seen_q |-> tick_gap_q == gap_t'(CyclesPerTick));

  a_no_tick_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i || clear_i)
    tick_seen_q |-> tick_gap_q <= gap_t'(CyclesPerTick));

  a_bit_every_divide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_bit_valid_q |-> mod_clk_o == 1'b0 && $past(
      mod_clk_o
  ) == 1'b1);

  a_cic_with_bit_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cic_valid_o |-> phase_q == PhaseWidth'(2));
`endif

endmodule
