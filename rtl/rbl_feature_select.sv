// Finality and value of one feature descriptor

module rbl_feature_select
  import rbl_pkg::*;
#(
    parameter int unsigned Levels = 5,
    parameter int unsigned EnergyWidth = 44,
    parameter int unsigned RelWidth = 16,
    parameter int unsigned RrWidth = 16,
    parameter int unsigned PositionWidth = 18
) (
    input  descriptor_t                                                     desc_i,
    input  logic                                                            fresh_i,
    input  logic        [        RelWidth-1:0]                              rel_i,
    input  logic        [HistoryAddrWidth-1:0]                              start_addr_i,
    input  logic        [                 7:0]                              pre_i,
    input  logic                                                            post_rr_now_i,
    input  logic        [         RrWidth-1:0]                              pre_rr_i,
    input  logic        [         RrWidth-1:0]                              average_rr_i,
    input  logic        [         RrWidth-1:0]                              post_rr_i,
    input  logic        [        NumLeads-1:0][Levels-1:0][EnergyWidth-1:0] energy_i,
    input  feature_t    [        NumLeads-1:0]                              amplitude_i,
    input  feature_t                                                        width_i,
    output logic                                                            due_o,
    output logic                                                            read_o,
    output logic                                                            static_o,
    output logic        [                 1:0]                              lead_o,
    output logic        [HistoryAddrWidth-1:0]                              addr_o,
    output feature_t                                                        value_o
);

  localparam int unsigned WindowLast = 255;
  localparam int unsigned QrsAfter = 31;
  localparam int unsigned FeatureMax = 32767;

  typedef logic [HistoryAddrWidth-1:0] addr_t;
  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic [2:0] level_t;

  feature_kind_e kind;
  level_t level;
  logic [Levels-1:0] mask;
  logic [Levels-1:0] half;
  addr_t coef_base;
  logic [Levels-1:0] coef_offset;
  position_t coef_position;
  logic [Levels-1:0] last_low;
  logic [Levels-1:0] last_offset;
  position_t final_position;
  logic [EnergyWidth-1:0] shifted;

  // Finality delay of a detail level
  function automatic position_t detail_delay(level_t detail_level);
    position_t delay;
    unique case (detail_level)
      3'd1: delay = position_t'(DetailDelay[1]);
      3'd2: delay = position_t'(DetailDelay[2]);
      3'd3: delay = position_t'(DetailDelay[3]);
      3'd4: delay = position_t'(DetailDelay[4]);
      3'd5: delay = position_t'(DetailDelay[5]);
      default: delay = '0;
    endcase
    return delay;
  endfunction

  // Reserved descriptor bits carry nothing
  logic unused_reserved;
  assign unused_reserved = ^{desc_i.reserved_high, desc_i.reserved_low};

  // Limit descriptor fields to what the loader admits
  assign kind = feature_kind_e'(desc_i.kind);
  always_comb begin
    if (kind == FeatureApprox) level = 3'd5;
    else if (desc_i.level == '0) level = 3'd1;
    else if (desc_i.level > 3'd5) level = 3'd5;
    else level = desc_i.level;
  end
  assign lead_o = (desc_i.lead > 2'd2) ? 2'd2 : desc_i.lead;
  assign mask = Levels'((6'd1 << level) - 1'b1);
  assign half = (kind == FeatureApprox) ? '0 : Levels'(6'd1 << (level - 1'b1));

  // Snap the coefficient position down to the level grid
  assign coef_base = start_addr_i + addr_t'(desc_i.position);
  assign coef_offset = (coef_base[Levels-1:0] - half) & mask;
  assign coef_position = position_t'(desc_i.position) - position_t'(coef_offset);
  assign addr_o = coef_base - addr_t'(coef_offset);

  // Find the last detail of the level inside the window
  assign last_low = start_addr_i[Levels-1:0] + Levels'(WindowLast);
  assign last_offset = (last_low - half) & mask;

  assign shifted = energy_i[lead_o][level-1] >> desc_i.shift;

  always_comb begin
    static_o = 1'b0;
    due_o = 1'b0;
    value_o = '0;
    final_position = '0;
    unique case (kind)
      FeaturePreRr: begin
        due_o   = fresh_i;
        value_o = feature_t'(pre_rr_i);
      end
      FeatureAverageRr: begin
        due_o   = fresh_i;
        value_o = feature_t'(average_rr_i);
      end
      FeaturePostRr: begin
        due_o   = post_rr_now_i;
        value_o = feature_t'(post_rr_i);
      end
      FeatureDetail: begin
        static_o = 1'b1;
        final_position = coef_position + detail_delay(level);
      end
      FeatureApprox: begin
        static_o = 1'b1;
        final_position = coef_position + position_t'(ApproxDelay5);
      end
      FeatureEnergy: begin
        static_o = 1'b1;
        final_position = position_t'(WindowLast) - position_t'(last_offset) + detail_delay(level);
        value_o = (shifted > EnergyWidth'(FeatureMax)) ? feature_t'(FeatureMax)
                                                       : feature_t'(shifted);
      end
      FeatureQrsWidth: begin
        static_o = 1'b1;
        final_position = position_t'(pre_i) + position_t'(QrsAfter);
        value_o = width_i;
      end
      FeatureQrsAmplitude: begin
        static_o = 1'b1;
        final_position = position_t'(pre_i) + position_t'(QrsAfter);
        value_o = amplitude_i[lead_o];
      end
      default: ;
    endcase

    // Catch-up takes everything final so far, later ticks only what turns final now
    if (static_o) begin
      due_o = fresh_i ? (final_position <= position_t'(rel_i))
                      : (final_position == position_t'(rel_i));
    end
  end

  assign read_o = due_o && ((kind == FeatureDetail) || (kind == FeatureApprox));

endmodule
