// Excision tail slots and hand-over

module rbl_excision_tails
  import rbl_pkg::*;
#(
    localparam int unsigned WordWidth    = CicWidth,
    localparam int unsigned TailWidth    = ExcisionTailWidth,
    localparam int unsigned FactorWidth  = 18,
    localparam int unsigned ProductWidth = 55,
    localparam int unsigned MulAWidth    = 36,
    localparam int unsigned MulBWidth    = 19
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             running_i,
    input  logic        [SpanIndexWidth-1:0] newest_i,
    input  logic        [      NumLeads-1:0] usable_i,
    input  logic        [               1:0] slot_lead_i,
    input  logic signed [     WordWidth-1:0] input_value_i,
    input  logic                             store_i,
    input  logic                             step_first_i,
    input  logic                             step_second_i,
    input  logic                             slot_end_i,
    input  logic signed [  ProductWidth-1:0] product_i,
    input  logic                             start_i,
    input  logic        [               1:0] start_lead_i,
    input  logic signed [     TailWidth-1:0] start_tail_i,
    input  logic        [   FactorWidth-1:0] start_factor_i,
    input  logic        [SpanIndexWidth-1:0] start_first_i,
    input  logic                             arm_i,
    input  logic                             loop_issue_i,
    input  logic                             loop_step_i,
    input  logic        [               1:0] loop_lead_i,
    input  logic signed [     WordWidth-1:0] loop_read_i,
    output logic signed [     WordWidth-1:0] input_word_o,
    output logic signed [     WordWidth-1:0] loop_word_o,
    output logic        [SpanIndexWidth-1:0] loop_index_o,
    output logic        [      NumLeads-1:0] loop_ready_o,
    output logic        [               1:0] loop_pick_o,
    output logic signed [     MulAWidth-1:0] mul_a_o,
    output logic signed [     MulBWidth-1:0] mul_b_o,
    output logic                             handover_armed_o,
    output logic        [      NumLeads-1:0] pending_work_o
);

  localparam int unsigned IndexWidth = SpanIndexWidth;
  localparam int unsigned LevelWidth = ExcisionLevelWidth;
  localparam int unsigned AgeWidth = 15;
  localparam int unsigned TailFraction = 8;
  localparam int unsigned TailLimit = 16384;
  localparam int unsigned TailHandover = 4;

  typedef logic signed [WordWidth-1:0] word_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [TailWidth-1:0] tail_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [MulAWidth-1:0] mul_a_t;
  typedef logic signed [MulBWidth-1:0] mul_b_t;
  typedef logic [FactorWidth-1:0] factor_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [1:0] lead_t;

  // Running tails, two slots per lead
  tail_t [NumLeads-1:0][1:0] tail_q;
  factor_t [NumLeads-1:0][1:0] factor_q;
  age_t [NumLeads-1:0][1:0] age_q;

  // Tail of the latest measurement until its hand-over, with the words it still has to correct
  tail_t [NumLeads-1:0] pending_tail_q;
  factor_t [NumLeads-1:0] pending_factor_q;
  age_t [NumLeads-1:0] pending_age_q;
  index_t [NumLeads-1:0] pending_next_q;
  index_t [NumLeads-1:0] pending_end_q;
  logic [NumLeads-1:0] pending_work_q;
  logic [NumLeads-1:0] pending_keep_q;
  index_t handover_q;
  logic handover_armed_q;

  logic clear;
  logic handover_now;
  tail_t [1:0] input_tail;
  factor_t input_factor;
  logic [1:0] take_slot;
  tail_t stepped_first;
  tail_t stepped_second;
  tail_t stepped_pending;
  tail_t stepped_start;

  function automatic level_t round_tail(tail_t value);
    return level_t'((value + tail_t'(1 << (TailFraction - 1))) >>> TailFraction);
  endfunction

  // Step a tail from the product of its magnitude and factor, rounding the magnitude down
  function automatic tail_t step_tail(tail_t value, product_t product, age_t age_next);
    tail_t step_magnitude;
    step_magnitude = tail_t'(product >>> FactorWidth);
    if (step_magnitude < tail_t'(1 << TailFraction) || age_next >= age_t'(TailLimit)) return '0;
    return value[TailWidth-1] ? -step_magnitude : step_magnitude;
  endfunction

  // Clear an unusable lead, or hand the new tail over to a free slot or one freed by a merge
  assign clear = !usable_i[slot_lead_i];
  assign handover_now = handover_armed_q && newest_i == handover_q;

  always_comb begin
    tail_t first;
    tail_t second;
    first = tail_q[slot_lead_i][0];
    second = tail_q[slot_lead_i][1];
    take_slot = 2'b00;
    if (clear) begin
      first  = '0;
      second = '0;
    end else if (handover_now && pending_keep_q[slot_lead_i]) begin
      if (first == '0) begin
        take_slot = 2'b01;
        first = pending_tail_q[slot_lead_i];
      end else if (second == '0) begin
        take_slot = 2'b10;
        second = pending_tail_q[slot_lead_i];
      end else if (tail_magnitude(first) < tail_magnitude(second)) begin
        take_slot = 2'b01;
        second = second + first;
        first = pending_tail_q[slot_lead_i];
      end else begin
        take_slot = 2'b10;
        first = first + second;
        second = pending_tail_q[slot_lead_i];
      end
    end
    input_tail[0] = first;
    input_tail[1] = second;
    input_factor  = take_slot[0] ? pending_factor_q[slot_lead_i] : factor_q[slot_lead_i][0];
  end

  // Sum the input word with each slot rounded on its own
  assign input_word_o = clamp_word(
      level_t'(input_value_i) - round_tail(input_tail[0]) - round_tail(input_tail[1])
  );

  assign stepped_first = step_tail(tail_q[slot_lead_i][0], product_i, age_q[slot_lead_i][0] + 1'b1);
  assign stepped_second = step_tail(
      tail_q[slot_lead_i][1], product_i, age_q[slot_lead_i][1] + 1'b1
  );
  assign stepped_pending = step_tail(
      pending_tail_q[loop_lead_i], product_i, pending_age_q[loop_lead_i] + 1'b1
  );
  assign stepped_start = step_tail(start_tail_i, product_i, age_t'(1));

  // Multiplier operands: the magnitude of the tail the next step needs, and its factor
  always_comb begin
    mul_a_o = mul_a_t'(tail_magnitude(input_tail[0]));
    mul_b_o = mul_b_t'({1'b0, input_factor});
    if (step_first_i) begin
      mul_a_o = mul_a_t'(tail_magnitude(tail_q[slot_lead_i][1]));
      mul_b_o = mul_b_t'({1'b0, factor_q[slot_lead_i][1]});
    end else if (loop_issue_i) begin
      mul_a_o = mul_a_t'(tail_magnitude(pending_tail_q[loop_lead_i]));
      mul_b_o = mul_b_t'({1'b0, pending_factor_q[loop_lead_i]});
    end
  end

  // Words a new tail still has to correct before its hand-over
  always_comb begin
    loop_ready_o = '0;
    for (int lead = 0; lead < NumLeads; lead++) begin
      loop_ready_o[lead] = pending_work_q[lead] && ahead(newest_i, pending_next_q[lead]) >= 0 &&
          ahead(pending_end_q[lead], pending_next_q[lead]) >= 0;
    end
    loop_pick_o = '0;
    for (int lead = NumLeads - 1; lead >= 0; lead--) begin
      if (loop_ready_o[lead]) loop_pick_o = lead_t'(lead);
    end
  end

  assign loop_index_o = pending_next_q[loop_lead_i];
  assign loop_word_o  = clamp_word(level_t'(loop_read_i) - round_tail(pending_tail_q[loop_lead_i]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      factor_q <= '0;
      age_q <= '0;
      pending_tail_q <= '0;
      pending_factor_q <= '0;
      pending_age_q <= '0;
      pending_next_q <= '0;
      pending_end_q <= '0;
      pending_work_q <= '0;
      pending_keep_q <= '0;
      handover_q <= '0;
      handover_armed_q <= 1'b0;
    end else if (!running_i) begin
      tail_q <= '0;
      age_q <= '0;
      pending_tail_q <= '0;
      pending_work_q <= '0;
      pending_keep_q <= '0;
      handover_armed_q <= 1'b0;
    end else begin
      // Take the cleared or handed-over slots with the input word
      if (store_i) begin
        tail_q[slot_lead_i] <= input_tail;
        if (take_slot[0]) begin
          factor_q[slot_lead_i][0] <= pending_factor_q[slot_lead_i];
          age_q[slot_lead_i][0] <= pending_age_q[slot_lead_i];
        end
        if (take_slot[1]) begin
          factor_q[slot_lead_i][1] <= pending_factor_q[slot_lead_i];
          age_q[slot_lead_i][1] <= pending_age_q[slot_lead_i];
        end
        if (handover_now || clear) begin
          pending_keep_q[slot_lead_i] <= 1'b0;
        end

        // A clear ends the corrections before this word, and those already due still run
        if (clear && ahead(pending_end_q[slot_lead_i], newest_i) >= 0) begin
          pending_end_q[slot_lead_i] <= newest_i - 1'b1;
          if (ahead(newest_i - 1'b1, pending_next_q[slot_lead_i]) < 0) begin
            pending_work_q[slot_lead_i] <= 1'b0;
          end
        end
      end

      // Step the running tails after the input word
      if (step_first_i && tail_q[slot_lead_i][0] != '0) begin
        tail_q[slot_lead_i][0] <= stepped_first;
        age_q[slot_lead_i][0]  <= age_q[slot_lead_i][0] + 1'b1;
      end
      if (step_second_i && tail_q[slot_lead_i][1] != '0) begin
        tail_q[slot_lead_i][1] <= stepped_second;
        age_q[slot_lead_i][1]  <= age_q[slot_lead_i][1] + 1'b1;
      end
      if (slot_end_i && handover_now) begin
        handover_armed_q <= 1'b0;
      end

      // Start a measured tail, stepped once, to correct the words after the span end
      if (start_i) begin
        pending_tail_q[start_lead_i] <= stepped_start;
        pending_factor_q[start_lead_i] <= start_factor_i;
        pending_age_q[start_lead_i] <= age_t'(1);
        pending_next_q[start_lead_i] <= start_first_i;
        pending_end_q[start_lead_i] <= newest_i + index_t'(TailHandover - 1);
        pending_work_q[start_lead_i] <= stepped_start != '0;
        pending_keep_q[start_lead_i] <= stepped_start != '0;
      end
      if (arm_i) begin
        handover_q <= newest_i + index_t'(TailHandover);
        handover_armed_q <= 1'b1;
      end

      // Correct one word and step the tail
      if (loop_step_i) begin
        pending_tail_q[loop_lead_i] <= stepped_pending;
        pending_age_q[loop_lead_i]  <= pending_age_q[loop_lead_i] + 1'b1;
        pending_next_q[loop_lead_i] <= pending_next_q[loop_lead_i] + 1'b1;
        if (stepped_pending == '0 || ahead(
                pending_end_q[loop_lead_i], pending_next_q[loop_lead_i] + 1'b1
            ) < 0) begin
          pending_work_q[loop_lead_i] <= 1'b0;
        end
        if (stepped_pending == '0) begin
          pending_keep_q[loop_lead_i] <= 1'b0;
        end
      end
    end
  end

  assign handover_armed_o = handover_armed_q;
  assign pending_work_o   = pending_work_q;

  // Assertions
`ifndef SYNTHESIS
  // Every word of a new tail is corrected before the tail joins the input sum
  a_handover_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_i && handover_now |-> !pending_work_q[slot_lead_i]);

  a_loop_word_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_step_i |-> loop_ready_o[loop_lead_i]);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !handover_armed_q && !pending_work_q[start_lead_i]);

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {store_i, step_first_i, step_second_i, start_i, loop_step_i}
  ));
`endif

endmodule
