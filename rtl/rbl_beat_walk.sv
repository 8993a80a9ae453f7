// Descriptor walk and feature posts

module rbl_beat_walk
  import rbl_pkg::*;
#(
    parameter int unsigned Slots = 3,
    parameter int unsigned Features = 32,
    parameter int unsigned Levels = 5,
    parameter int unsigned EnergyWidth = 44,
    parameter int unsigned RelWidth = 16,
    parameter int unsigned RrWidth = 16,
    parameter int unsigned PositionWidth = 18
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,
    input logic active_i,
    input slot_t [Slots-1:0] order_i,
    input logic [$clog2(Slots + 1)-1:0] count_i,
    input logic [Slots-1:0] bank_i,
    input logic [Slots-1:0] model_valid_i,
    input logic [Slots-1:0] fresh_i,
    input logic [Slots-1:0][RelWidth-1:0] rel_i,
    input logic [Slots-1:0][HistoryAddrWidth-1:0] start_addr_i,
    input logic [Slots-1:0][7:0] pre_i,
    input logic [Slots-1:0] post_rr_now_i,
    input logic [Slots-1:0][RrWidth-1:0] pre_rr_i,
    input logic [Slots-1:0][RrWidth-1:0] average_rr_i,
    input logic [Slots-1:0][RrWidth-1:0] post_rr_i,
    input logic [Slots-1:0][NumLeads-1:0][Levels-1:0][EnergyWidth-1:0] energy_i,
    input feature_t [Slots-1:0][NumLeads-1:0] amplitude_i,
    input feature_t [Slots-1:0] width_i,
    output logic desc_bank_o,
    output feature_index_t desc_index_o,
    input descriptor_t desc_i,
    input logic [1:0][FeatureIndexWidth:0] feature_count_i,
    output logic read_o,
    output logic [1:0] read_lead_o,
    output logic [HistoryAddrWidth-1:0] read_addr_o,
    input logic read_gnt_i,
    input logic signed [CoefWidth-1:0] read_coef_i,
    output logic done_o,
    output logic busy_o,
    output logic post_valid_o,
    output post_t post_o
);

  localparam int unsigned OrderWidth = $clog2(Slots);

  typedef logic signed [CoefWidth-1:0] coef_t;

  typedef struct packed {
    logic stage_valid;
    logic stage_read;
    slot_t stage_slot;
    feature_index_t stage_index;
    feature_t stage_value;
    logic post_valid;
    post_t post;
  } pipe_t;

  logic [OrderWidth-1:0] walk_order_q;
  feature_index_t walk_index_q;
  slot_t walk_slot;
  logic walk_due;
  logic walk_read;
  logic walk_advance;
  logic walk_last;
  logic walk_skip;
  logic [FeatureIndexWidth:0] walk_count;
  logic walk_static;
  logic select_due;
  logic select_read;
  feature_t walk_value;
  pipe_t pipe_q;

  // Saturate a signed coefficient to a feature
  function automatic feature_t saturate(coef_t value);
    feature_t saturated;
    saturated = feature_t'(value);
    if (value > coef_t'(32767)) saturated = feature_t'(32767);
    if (value < coef_t'(-32768)) saturated = feature_t'(-32768);
    return saturated;
  endfunction

  // Walk the descriptors, one entry per cycle
  assign walk_slot = order_i[walk_order_q];
  assign walk_count = feature_count_i[bank_i[walk_slot]];
  assign walk_skip = !model_valid_i[walk_slot] || (walk_count == '0);
  assign walk_last = ((FeatureIndexWidth + 1)'(walk_index_q) + 1'b1 >= walk_count) || walk_skip;
  assign desc_bank_o = bank_i[walk_slot];
  assign desc_index_o = walk_index_q;

  rbl_feature_select #(
      .Levels       (Levels),
      .EnergyWidth  (EnergyWidth),
      .RelWidth     (RelWidth),
      .RrWidth      (RrWidth),
      .PositionWidth(PositionWidth)
  ) u_select (
      .desc_i       (desc_i),
      .fresh_i      (fresh_i[walk_slot]),
      .rel_i        (rel_i[walk_slot]),
      .start_addr_i (start_addr_i[walk_slot]),
      .pre_i        (pre_i[walk_slot]),
      .post_rr_now_i(post_rr_now_i[walk_slot]),
      .pre_rr_i     (pre_rr_i[walk_slot]),
      .average_rr_i (average_rr_i[walk_slot]),
      .post_rr_i    (post_rr_i[walk_slot]),
      .energy_i     (energy_i[walk_slot]),
      .amplitude_i  (amplitude_i[walk_slot]),
      .width_i      (width_i[walk_slot]),
      .due_o        (select_due),
      .read_o       (select_read),
      .static_o     (walk_static),
      .lead_o       (read_lead_o),
      .addr_o       (read_addr_o),
      .value_o      (walk_value)
  );

  assign walk_due = select_due && !walk_skip && active_i;
  assign walk_read = select_read && walk_due;
  assign read_o = walk_read;

  assign walk_advance = active_i && (!walk_read || read_gnt_i);
  assign done_o = walk_advance && walk_last && (32'(walk_order_q) == 32'(count_i) - 1);

  // Step through the slots in age order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_order_q <= '0;
      walk_index_q <= '0;
    end else if (clear_i || start_i) begin
      walk_order_q <= '0;
      walk_index_q <= '0;
    end else if (walk_advance) begin
      if (walk_last) begin
        walk_index_q <= '0;
        if (32'(walk_order_q) != 32'(count_i) - 1) begin
          walk_order_q <= walk_order_q + 1'b1;
        end
      end else begin
        walk_index_q <= walk_index_q + 1'b1;
      end
    end
  end

  // Post pipeline: the read data of a coefficient arrives in the stage cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else if (clear_i) begin
      pipe_q <= '0;
    end else begin
      pipe_q.stage_valid <= walk_due && walk_advance;
      if (walk_due && walk_advance) begin
        pipe_q.stage_read  <= walk_read;
        pipe_q.stage_slot  <= walk_slot;
        pipe_q.stage_index <= walk_index_q;
        pipe_q.stage_value <= walk_value;
      end
      pipe_q.post_valid <= pipe_q.stage_valid;
      if (pipe_q.stage_valid) begin
        pipe_q.post.slot <= pipe_q.stage_slot;
        pipe_q.post.feature <= pipe_q.stage_index;
        pipe_q.post.value <= pipe_q.stage_read ? saturate(read_coef_i) : pipe_q.stage_value;
      end
    end
  end

  assign busy_o = pipe_q.stage_valid;
  assign post_valid_o = pipe_q.post_valid;
  assign post_o = pipe_q.post;

  // Assertions
`ifndef SYNTHESIS
  a_static_before_next_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    walk_due && walk_static |-> 32'(walk_order_q) == 32'(count_i) - 1);

  a_feature_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    active_i |-> 32'(walk_count) <= Features);
`endif

endmodule
