// Window statistics of one beat slot

module rbl_feature_accumulator
  import rbl_pkg::*;
#(
    parameter int unsigned Levels = 5,
    parameter int unsigned EnergyWidth = 44,
    parameter int unsigned SquareWidth = 37,
    parameter int unsigned PositionWidth = 18
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          clear_i,
    input  logic                                                          start_i,
    input  logic         [              7:0]                              pre_i,
    input  logic                                                          in_valid_i,
    input  logic         [              1:0]                              in_lead_i,
    input  logic signed  [PositionWidth-1:0]                              in_position_i,
    input  logic                                                          in_sample_use_i,
    input  beat_sample_t                                                  in_sample_i,
    input  quality_t                                                      in_flags_i,
    input  logic                                                          in_detail_use_i,
    input  logic         [              2:0]                              in_level_i,
    input  logic         [  SquareWidth-1:0]                              in_square_i,
    output quality_t     [     NumLeads-1:0]                              quality_o,
    output logic         [     NumLeads-1:0][Levels-1:0][EnergyWidth-1:0] energy_o,
    output feature_t     [     NumLeads-1:0]                              amplitude_o,
    output feature_t                                                      width_o
);

  localparam int unsigned WindowLast = 255;
  localparam int unsigned QrsBefore = 32;
  localparam int unsigned QrsSpan = 64;
  localparam int unsigned OffsetWidth = 6;

  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic signed [BeatSampleWidth:0] difference_t;

  quality_t [NumLeads-1:0] quality_q;
  logic [NumLeads-1:0][Levels-1:0][EnergyWidth-1:0] energy_q;
  beat_sample_t [NumLeads-1:0] max_q;
  beat_sample_t [NumLeads-1:0] min_q;
  offset_t [NumLeads-1:0] argmax_q;
  offset_t [NumLeads-1:0] argmin_q;

  position_t qrs_offset;
  logic in_window;
  logic in_span;

  // Test window and QRS span
  assign in_window = (in_position_i >= 0) && (in_position_i <= position_t'(WindowLast));
  assign qrs_offset = in_position_i - position_t'(pre_i) + position_t'(QrsBefore);
  assign in_span = (qrs_offset >= 0) && (qrs_offset < position_t'(QrsSpan));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_q <= '0;
      energy_q <= '0;
      max_q <= '0;
      min_q <= '0;
      argmax_q <= '0;
      argmin_q <= '0;
    end else if (clear_i || start_i) begin
      quality_q <= '0;
      energy_q  <= '0;
      for (int lead = 0; lead < NumLeads; lead++) begin
        max_q[lead] <= {1'b1, {(BeatSampleWidth - 1) {1'b0}}};
        min_q[lead] <= {1'b0, {(BeatSampleWidth - 1) {1'b1}}};
      end
      argmax_q <= '0;
      argmin_q <= '0;
    end else if (in_valid_i && in_window) begin
      // Collect flags and QRS extremes
      if (in_sample_use_i) begin
        quality_q[in_lead_i] <= quality_q[in_lead_i] | in_flags_i;
        if (in_span && (in_sample_i > max_q[in_lead_i])) begin
          max_q[in_lead_i] <= in_sample_i;
          argmax_q[in_lead_i] <= offset_t'(qrs_offset);
        end
        if (in_span && (in_sample_i < min_q[in_lead_i])) begin
          min_q[in_lead_i] <= in_sample_i;
          argmin_q[in_lead_i] <= offset_t'(qrs_offset);
        end
      end

      // Add the squared detail
      if (in_detail_use_i) begin
        energy_q[in_lead_i][in_level_i-1] <= energy_q[in_lead_i][in_level_i-1]
                                           + EnergyWidth'(in_square_i);
      end
    end
  end

  // Derive amplitude and width
  always_comb begin
    offset_t widest;
    widest = '0;
    for (int lead = 0; lead < NumLeads; lead++) begin
      difference_t amplitude;
      offset_t spread;
      amplitude = difference_t'(max_q[lead]) - difference_t'(min_q[lead]);
      if (amplitude > difference_t'(32767)) amplitude_o[lead] = feature_t'(32767);
      else if (amplitude < difference_t'(-32768)) amplitude_o[lead] = feature_t'(-32768);
      else amplitude_o[lead] = feature_t'(amplitude);
      spread = (argmax_q[lead] > argmin_q[lead]) ? argmax_q[lead] - argmin_q[lead]
                                                 : argmin_q[lead] - argmax_q[lead];
      if (spread > widest) widest = spread;
    end
    width_o = feature_t'(widest);
  end

  assign quality_o = quality_q;
  assign energy_o  = energy_q;

  // Assertions
`ifndef SYNTHESIS
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  a_lead_range :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    in_valid_i |-> 32'(in_lead_i) < NumLeads);

  a_level_range :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    in_valid_i && in_detail_use_i |-> (in_level_i >= 3'd1) && (32'(in_level_i) <= Levels));

  a_energy_no_wrap :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i || start_i)
    in_valid_i && in_window && in_detail_use_i |->
      (energy_q[in_lead_i][in_level_i-1] + EnergyWidth'(in_square_i))
        >= energy_q[in_lead_i][in_level_i-1]);
`endif

endmodule
