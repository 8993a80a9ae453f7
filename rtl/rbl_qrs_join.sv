// QRS detector lead join

module rbl_qrs_join
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    parameter int unsigned SquareWidth = 32,
    parameter int unsigned LevelWidth  = 33
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic        [   NumLeads-1:0] in_use_i,
    input  logic        [   NumLeads-1:0] joined_before_i,
    input  logic                          allowed_i,
    input  logic                          track_i,
    input  logic                          energy_blank_i,
    input  logic                          near_blank_i,
    input  quiet_span_t                   span_i,
    input  logic        [ LevelWidth-1:0] level_i,
    input  lead_index_t                   lead_a_i,
    output logic                          running_o,
    input  logic                          step_i,
    input  lead_index_t                   lead_b_i,
    input  logic        [SquareWidth-1:0] square_i,
    output logic                          join_o,
    output logic        [   NumLeads-1:0] joined_o
);

  localparam int unsigned CountWidth = 12;
  localparam int unsigned QuietWidth = $bits(quiet_span_t);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [QuietWidth-1:0] quiet_t;

  count_t [NumLeads-1:0] use_count_q;
  quiet_t [NumLeads-1:0] quiet_count_q;
  logic [NumLeads-1:0] joined_q;

  logic [NumLeads-1:0] rule;
  logic use_now;
  count_t use_count;
  count_t use_count_next;
  quiet_t quiet_count;
  quiet_t quiet_count_next;
  logic quiet;
  logic settled;
  logic join_now;

  // Apply the quiet rule only while another lead detects
  always_comb begin
    for (int unsigned lead = 0; lead < NumLeads; lead++) begin
      logic [NumLeads-1:0] others;
      others = joined_before_i;
      others[lead] = 1'b0;
      rule[lead] = allowed_i && (others != '0);
    end
  end

  // Let the low-pass run once the lead joins or waits under the rule. A count of 254 before the
  // tick is enough, because the tick itself brings it to the join count.
  assign running_o = in_use_i[lead_a_i]
                   && (rule[lead_a_i] || use_count_q[lead_a_i] >= count_t'(JoinTicks - 1));

  // Count ticks in use, saturating at the wait limit
  assign use_now = in_use_i[lead_b_i];
  assign use_count = use_count_q[lead_b_i];
  assign quiet_count = quiet_count_q[lead_b_i];

  always_comb begin
    if (!use_now) begin
      use_count_next = '0;
    end else if (use_count != count_t'(JoinWaitTicks)) begin
      use_count_next = use_count + 1'b1;
    end else begin
      use_count_next = use_count;
    end
  end

  // Count quiet ticks while the lead waits
  assign quiet = {1'b0, square_i} <= level_i;

  always_comb begin
    if (!use_now || joined_q[lead_b_i] || !rule[lead_b_i]) begin
      quiet_count_next = '0;
    end else if (energy_blank_i) begin
      quiet_count_next = quiet_count;
    end else if (!quiet) begin
      quiet_count_next = '0;
    end else if (quiet_count != '1) begin
      quiet_count_next = quiet_count + 1'b1;
    end else begin
      quiet_count_next = quiet_count;
    end
  end

  // Join on the use count alone, or under the rule on a quiet span or the wait limit
  assign settled = track_i && !near_blank_i
                 && (quiet_count_next >= span_i || use_count_next == count_t'(JoinWaitTicks));
  assign join_now = use_now && (joined_q[lead_b_i] || (use_count_next >= count_t'(JoinTicks)
                                                       && (!rule[lead_b_i] || settled)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_count_q <= '0;
      quiet_count_q <= '0;
      joined_q <= '0;
    end else if (clear_i) begin
      use_count_q <= '0;
      quiet_count_q <= '0;
      joined_q <= '0;
    end else if (step_i) begin
      use_count_q[lead_b_i] <= use_count_next;
      quiet_count_q[lead_b_i] <= quiet_count_next;
      joined_q[lead_b_i] <= join_now;
    end
  end

  assign join_o   = join_now;
  assign joined_o = joined_q;

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;

  assign assert_off = !rst_ni || clear_i;

  a_lead_in_range :
  assert property (@(posedge clk_i) disable iff (assert_off) step_i |-> 32'(lead_b_i) < NumLeads);

  a_join_in_use :
  assert property (@(posedge clk_i) disable iff (assert_off) step_i && join_now |-> use_now);

  a_join_after_count :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && join_now |-> use_count_next >= count_t'(JoinTicks));

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_lead
    a_joined_counted :
    assert property (@(posedge clk_i) disable iff (assert_off)
      joined_q[lead] |-> use_count_q[lead] >= count_t'(JoinTicks));

    a_quiet_in_use :
    assert property (@(posedge clk_i) disable iff (assert_off)
      quiet_count_q[lead] != '0 |-> use_count_q[lead] != '0);
  end
`endif

endmodule
