// QRS detector search-back and pause deadline

module rbl_qrs_search
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    parameter  rbl_cfg_t    Cfg        = DefaultCfg,
    parameter  int unsigned LevelWidth = 38,
    localparam int unsigned ShortWidth = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          step_i,
    input  logic         [ShortWidth-1:0] now_i,
    input  logic                          learning_i,
    input  logic                          learn_end_i,
    input  logic                          open_i,
    input  logic                          decide_i,
    input  logic                          candidate_new_i,
    input  logic         [LevelWidth-1:0] candidate_energy_i,
    input  logic         [ShortWidth-1:0] candidate_tick_i,
    input  logic         [ShortWidth-1:0] report_tick_i,
    input  period_t                       pause_i,
    output logic                          held_valid_o,
    output logic         [LevelWidth-1:0] held_stored_o,
    output logic                          search_back_o,
    output logic                          drop_o,
    output logic                          pause_expiry_o,
    output logic         [LevelWidth-1:0] held_energy_o,
    output logic         [ShortWidth-1:0] held_tick_o,
    output logic         [ShortWidth-1:0] elapsed_o,
    output event_count_t                  search_back_count_o,
    output event_count_t                  drop_count_o
);

  localparam int unsigned RrWidth = 12;
  localparam int unsigned RrCount = 8;
  localparam int unsigned RrSumWidth = RrWidth + 3;
  localparam int unsigned RrInitial = 1000;
  localparam int unsigned DeadlineWidth = 14;
  localparam int unsigned DropAge = Cfg.HistoryDepth - 1 - PreFiducialMax;

  typedef logic [ShortWidth-1:0] short_t;
  typedef logic [LevelWidth-1:0] level_t;

  typedef struct packed {
    logic held;
    level_t held_energy;
    short_t held_tick;
    short_t anchor;
    logic anchor_real;
    logic stage;
    logic [RrCount-1:0][RrWidth-1:0] rr;
    logic [$clog2(RrCount)-1:0] rr_pointer;
    logic [RrSumWidth-1:0] rr_sum;
    event_count_t search_back_count;
    event_count_t drop_count;
  } state_t;

  localparam state_t StateReset = '{
      rr: {RrCount{RrWidth'(RrInitial)}},
      rr_sum: RrSumWidth'(RrCount * RrInitial),
      default: '0
  };

  state_t state_q;
  state_t state_d;

  logic held;
  level_t held_energy;
  short_t held_tick;
  short_t elapsed;
  logic [RrSumWidth-4:0] rr_average;
  logic [DeadlineWidth-1:0] rr_long;
  logic [DeadlineWidth-1:0] deadline;
  logic due;
  logic drop;
  logic search_back;
  logic stage_advance;
  logic pause_expiry;
  logic report;
  short_t rr_interval;
  logic [RrWidth-1:0] rr_new;

  // Hold the largest candidate since the last report
  always_comb begin
    held = state_q.held;
    held_energy = state_q.held_energy;
    held_tick = state_q.held_tick;
    if (candidate_new_i) begin
      held = 1'b1;
      held_energy = candidate_energy_i;
      held_tick = candidate_tick_i;
    end
  end

  // Deadline from the average RR
  assign elapsed = now_i - state_q.anchor;
  assign rr_average = state_q.rr_sum[RrSumWidth-1:3];
  assign rr_long = DeadlineWidth'(rr_average) + DeadlineWidth'(rr_average >> 1)
                 + DeadlineWidth'(rr_average >> 3) + DeadlineWidth'(rr_average >> 5)
                 + DeadlineWidth'(rr_average >> 7);

  always_comb begin
    if (state_q.stage || rr_long >= DeadlineWidth'(pause_i)) begin
      deadline = DeadlineWidth'(pause_i) + DeadlineWidth'(ConfirmTicks);
    end else begin
      deadline = rr_long + DeadlineWidth'(ConfirmTicks);
    end
  end

  assign due = !learning_i && (elapsed >= ShortWidth'(deadline)) && !open_i;
  assign drop = due && held && ((now_i - held_tick) > ShortWidth'(DropAge));
  assign search_back = due && held && !drop;
  assign stage_advance = due && !search_back && !state_q.stage && (rr_long < DeadlineWidth'(pause_i));
  assign pause_expiry = due && !search_back && !stage_advance;
  assign report = decide_i || search_back;

  // RR interval of a report
  assign rr_interval = report_tick_i - state_q.anchor;
  assign rr_new = (rr_interval > ShortWidth'({RrWidth{1'b1}})) ? '1 : RrWidth'(rr_interval);

  always_comb begin
    state_d = state_q;
    if (step_i) begin
      state_d.held = held;
      state_d.held_energy = held_energy;
      state_d.held_tick = held_tick;

      if (learn_end_i) begin
        state_d.anchor = now_i;
        state_d.anchor_real = 1'b0;
      end
      if (stage_advance) begin
        state_d.stage = 1'b1;
      end
      if (drop) begin
        state_d.held = 1'b0;
        if (state_q.drop_count != '1) begin
          state_d.drop_count = state_q.drop_count + 1'b1;
        end
      end
      if (pause_expiry) begin
        state_d.anchor = state_q.anchor + ShortWidth'(pause_i);
        state_d.anchor_real = 1'b0;
        state_d.stage = 1'b0;
      end
      if (report) begin
        if (state_q.anchor_real) begin
          state_d.rr[state_q.rr_pointer] = rr_new;
          state_d.rr_pointer = state_q.rr_pointer + 1'b1;
          state_d.rr_sum = state_q.rr_sum + RrSumWidth'(rr_new)
                         - RrSumWidth'(state_q.rr[state_q.rr_pointer]);
        end
        state_d.anchor = report_tick_i;
        state_d.anchor_real = 1'b1;
        state_d.stage = 1'b0;
        state_d.held = 1'b0;
      end
      if (search_back && state_q.search_back_count != '1) begin
        state_d.search_back_count = state_q.search_back_count + 1'b1;
      end
    end
    if (clear_i) begin
      state_d = StateReset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateReset;
    end else if (step_i || clear_i) begin
      state_q <= state_d;
    end
  end

  assign held_valid_o = state_q.held;
  assign held_stored_o = state_q.held_energy;
  assign search_back_o = search_back;
  assign drop_o = drop;
  assign pause_expiry_o = pause_expiry;
  assign held_energy_o = held_energy;
  assign held_tick_o = held_tick;
  assign elapsed_o = elapsed;
  assign search_back_count_o = state_q.search_back_count;
  assign drop_count_o = state_q.drop_count;

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;

  assign assert_off = !rst_ni || clear_i;

  a_one_decision :
  assert property (@(posedge clk_i) disable iff (assert_off) step_i |-> !(decide_i && due));

  a_elapsed_short :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && !learning_i |-> elapsed < short_t'(1 << (ShortWidth - 2)));
`endif

endmodule
