// History words of the tick work to the slot windows

module rbl_beat_stream
  import rbl_pkg::*;
#(
    parameter int unsigned Slots = 3,
    parameter int unsigned RelWidth = 16,
    parameter int unsigned PositionWidth = 18,
    parameter int unsigned SweepWidth = 9,
    parameter int unsigned SquareWidth = 37
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   clear_i,
    input  logic                                                   gather_i,
    input  logic                                                   sweep_i,
    input  logic         [                 1:0]                    lead_i,
    input  logic         [                 2:0]                    gather_item_i,
    input  logic         [                 6:0]                    gather_back_i,
    input  logic                                                   sweep_detail_i,
    input  logic         [                 2:0]                    sweep_level_i,
    input  logic         [      SweepWidth-1:0]                    sweep_position_i,
    input  logic         [HistoryWordWidth-1:0]                    read_data_i,
    input  logic         [           Slots-1:0]                    occupied_i,
    input  logic         [           Slots-1:0]                    fresh_i,
    input  logic         [           Slots-1:0][     RelWidth-1:0] rel_i,
    input  slot_t                                                  new_slot_i,
    output logic                                                   busy_o,
    output logic                                                   valid_o,
    output logic         [           Slots-1:0]                    enable_o,
    output logic         [           Slots-1:0][PositionWidth-1:0] position_o,
    output logic         [                 1:0]                    lead_o,
    output logic                                                   sample_use_o,
    output beat_sample_t                                           sample_o,
    output quality_t                                               flags_o,
    output logic                                                   detail_use_o,
    output logic         [                 2:0]                    level_o,
    output logic         [     SquareWidth-1:0]                    square_o
);

  localparam int unsigned CoefLsb = BeatSampleWidth;
  localparam int unsigned FlagsLsb = BeatSampleWidth + CoefWidth;

  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic signed [CoefWidth-1:0] coef_t;

  logic pending_q;
  logic sweep_q;
  logic [1:0] lead_q;
  logic sample_use_q;
  logic detail_use_q;
  logic [2:0] level_q;
  logic [6:0] back_q;
  logic [SweepWidth-1:0] sweep_position_q;
  coef_t coef;

  // Tag each granted read for its return cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      sweep_q <= 1'b0;
      lead_q <= '0;
      sample_use_q <= 1'b0;
      detail_use_q <= 1'b0;
      level_q <= '0;
      back_q <= '0;
      sweep_position_q <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= gather_i | sweep_i;
      if (gather_i) begin
        sweep_q <= 1'b0;
        lead_q <= lead_i;
        sample_use_q <= (gather_item_i == '0);
        detail_use_q <= (gather_item_i != '0);
        level_q <= gather_item_i;
        back_q <= gather_back_i;
      end
      if (sweep_i) begin
        sweep_q <= 1'b1;
        lead_q <= lead_i;
        sample_use_q <= 1'b1;
        detail_use_q <= sweep_detail_i;
        level_q <= sweep_level_i;
        sweep_position_q <= sweep_position_i;
      end
    end
  end

  // Square the coefficient and place the word in every slot window
  assign coef = coef_t'(read_data_i[CoefLsb+:CoefWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      lead_o <= '0;
      sample_use_o <= 1'b0;
      detail_use_o <= 1'b0;
      level_o <= '0;
      sample_o <= '0;
      flags_o <= '0;
      square_o <= '0;
      enable_o <= '0;
      position_o <= '0;
    end else if (clear_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= pending_q;
      if (pending_q) begin
        lead_o <= lead_q;
        sample_use_o <= sample_use_q;
        detail_use_o <= detail_use_q;
        level_o <= level_q;
        sample_o <= beat_sample_t'(read_data_i[BeatSampleWidth-1:0]);
        flags_o <= quality_t'(read_data_i[FlagsLsb+:4]);
        square_o <= SquareWidth'(coef * coef);
        for (int slot = 0; slot < Slots; slot++) begin
          if (sweep_q) begin
            enable_o[slot]   <= (new_slot_i == slot_t'(slot));
            position_o[slot] <= position_t'(sweep_position_q);
          end else begin
            enable_o[slot]   <= occupied_i[slot] && !fresh_i[slot];
            position_o[slot] <= position_t'(rel_i[slot]) - position_t'(back_q);
          end
        end
      end
    end
  end

  assign busy_o = pending_q | valid_o;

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

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i) !(gather_i && sweep_i));
`endif

endmodule
