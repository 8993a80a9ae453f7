// QRS detector timing samples, blanking windows and peak delay line

module rbl_qrs_timing
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    parameter  int unsigned PeakWidth  = 27,
    parameter  int unsigned LineLength = RsyncDelayMax + FitHalf,
    localparam int unsigned AgeWidth   = 8,
    localparam int unsigned SinceWidth = 16,
    localparam int unsigned IndexWidth = $clog2(LineLength)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           timing_valid_i,
    input  sample_t       [  NumLeads-1:0] timing_i,
    input  logic                           timing_mains_60_i,
    input  logic                           blank_valid_i,
    input  blank_t                         blank_i,
    input  logic                           tick_valid_i,
    input  tick_t                          tick_index_i,
    input  logic                           step_i,
    input  logic          [ PeakWidth-1:0] peak_i,
    input  logic          [IndexWidth-1:0] read_a_i,
    input  logic          [IndexWidth-1:0] read_b_i,
    output sample_t       [  NumLeads-1:0] timing_o,
    output logic                           energy_blank_o,
    output logic                           timing_blank_o,
    output logic                           mains_60_o,
    output logic                           zero_valid_o,
    output logic          [  AgeWidth-1:0] zero_low_o,
    output logic          [  AgeWidth-1:0] zero_high_o,
    output logic          [SinceWidth-1:0] since_o,
    output change_count_t                  change_count_o,
    output logic          [ PeakWidth-1:0] value_a_o,
    output logic          [ PeakWidth-1:0] value_b_o
);

  localparam change_count_t ChangeSaturated = '1;

  typedef logic signed [TickWidth:0] distance_t;

  typedef struct packed {
    sample_t [NumLeads-1:0] timing;
    logic mains_60;
    logic fresh;
    logic window_valid;
    blank_t window;
    logic force_valid;
    blank_t force_window;
    tick_t index;
    logic mains_previous_valid;
    logic mains_previous;
    change_count_t change_count;
    logic [SinceWidth-1:0] since;
    logic [LineLength-1:0][PeakWidth-1:0] line;
  } state_t;

  localparam state_t StateReset = '{change_count: ChangeSaturated, since: '1, default: '0};

  state_t state_q;
  state_t state_d;

  distance_t energy_after_last;
  distance_t timing_after_last;
  distance_t timing_after_first;
  logic [SinceWidth-1:0] energy_gap;
  logic [SinceWidth-1:0] timing_gap;
  logic [SinceWidth-1:0] since_step;
  logic [SinceWidth-1:0] since_next;

  // Blanking of the tick on the bus, from the window in force at its strobe
  function automatic logic covers(blank_window_t window, tick_t index);
    return index >= window.first && index <= window.last;
  endfunction

  assign energy_blank_o = state_q.window_valid && covers(state_q.window.energy, tick_index_i);
  assign timing_blank_o = state_q.window_valid && covers(state_q.window.timing, tick_index_i);
  assign timing_o = state_q.timing;

  // Distances of the window in force from the tick being processed
  assign energy_after_last = distance_t'(state_q.index) - distance_t'(state_q.force_window.energy.last);
  assign timing_after_last = distance_t'(state_q.index) - distance_t'(state_q.force_window.timing.last);
  assign timing_after_first = distance_t'(state_q.index)
                            - distance_t'(state_q.force_window.timing.first);

  function automatic logic [SinceWidth-1:0] gap(distance_t distance);
    if (distance[TickWidth]) begin
      return '0;
    end else if (distance > distance_t'({SinceWidth{1'b1}})) begin
      return '1;
    end
    return SinceWidth'(distance);
  endfunction

  function automatic logic [AgeWidth-1:0] age(distance_t distance);
    if (distance[TickWidth]) begin
      return '0;
    end else if (distance > distance_t'({AgeWidth{1'b1}})) begin
      return '1;
    end
    return AgeWidth'(distance);
  endfunction

  assign energy_gap   = gap(energy_after_last);
  assign timing_gap   = gap(timing_after_last);

  // Ages of the stored ticks that the timing range covers
  assign zero_valid_o = state_q.force_valid && !timing_after_first[TickWidth];
  assign zero_low_o   = age(timing_after_last);
  assign zero_high_o  = age(timing_after_first);

  // Ticks since the latest marked tick
  always_comb begin
    since_step = (state_q.since == '1) ? state_q.since : state_q.since + 1'b1;
    since_next = since_step;
    if (state_q.force_valid && state_q.index >= state_q.force_window.energy.first
        && energy_gap < since_next) begin
      since_next = energy_gap;
    end
    if (state_q.force_valid && state_q.index >= state_q.force_window.timing.first
        && timing_gap < since_next) begin
      since_next = timing_gap;
    end
  end

  assign since_o = since_next;
  assign change_count_o = state_q.change_count;
  assign mains_60_o = state_q.mains_previous;

  // Fit reads
  assign value_a_o = state_q.line[read_a_i];
  assign value_b_o = state_q.line[read_b_i];

  always_comb begin
    state_d = state_q;

    // Latch the timing sample until its tick
    if (timing_valid_i) begin
      state_d.timing = timing_i;
      state_d.mains_60 = timing_mains_60_i;
      state_d.fresh = 1'b1;
    end

    // Keep the latest window
    if (blank_valid_i) begin
      state_d.window_valid = 1'b1;
      state_d.window = blank_i;
    end

    // Take the window in force and count ticks since a mains change
    if (tick_valid_i) begin
      state_d.fresh = 1'b0;
      state_d.force_valid = state_q.window_valid;
      state_d.force_window = state_q.window;
      state_d.index = tick_index_i;
      state_d.mains_previous_valid = 1'b1;
      state_d.mains_previous = state_q.mains_60;
      if (state_q.mains_previous_valid && state_q.mains_60 != state_q.mains_previous) begin
        state_d.change_count = '0;
      end else if (state_q.mains_previous_valid && state_q.change_count != ChangeSaturated) begin
        state_d.change_count = state_q.change_count + 1'b1;
      end
    end

    // Push the peak, then zero every stored peak the window covers
    if (step_i) begin
      state_d.since   = since_next;
      state_d.line[0] = peak_i;
      for (int unsigned position = 1; position < LineLength; position++) begin
        state_d.line[position] = state_q.line[position-1];
      end
      for (int unsigned position = 0; position < LineLength; position++) begin
        if (zero_valid_o && AgeWidth'(position) >= zero_low_o && AgeWidth'(position) <= zero_high_o)
        begin
          state_d.line[position] = '0;
        end
      end
    end

    if (clear_i) begin
      state_d = StateReset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateReset;
    end else if (timing_valid_i || blank_valid_i || tick_valid_i || step_i || clear_i) begin
      state_q <= state_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;

  assign assert_off = !rst_ni || clear_i;

  a_timing_before_tick :
  assert property (@(posedge clk_i) disable iff (assert_off) tick_valid_i |-> state_q.fresh);

  a_one_timing_per_tick :
  assert property (@(posedge clk_i) disable iff (assert_off)
    timing_valid_i |-> !state_q.fresh && !tick_valid_i);

  a_window_ordered :
  assert property (@(posedge clk_i) disable iff (assert_off)
    blank_valid_i |-> blank_i.energy.first <= blank_i.energy.last
                   && blank_i.timing.first <= blank_i.timing.last);
`endif

endmodule
