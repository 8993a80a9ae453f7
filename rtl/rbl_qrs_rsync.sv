// QRS detector R-sync pulse

module rbl_qrs_rsync
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    localparam int unsigned ShortWidth  = 16,
    localparam int unsigned OffsetWidth = FractionWidth
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           publish_i,
    input  logic         [ ShortWidth-1:0] tick_i,
    input  rsync_width_t                   width_i,
    input  logic                           schedule_i,
    input  logic         [ ShortWidth-1:0] rise_tick_i,
    input  logic         [OffsetWidth-1:0] offset_i,
    output logic                           rsync_o
);

  typedef logic [ShortWidth-1:0] short_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  // An event waits for its tick, then counts its offset down in cycles
  typedef struct packed {
    logic pending;
    short_t tick;
    offset_t offset;
    logic running;
    offset_t count;
  } event_t;

  typedef struct packed {
    event_t rise;
    event_t fall;
    short_t fall_tick;
    logic   pin;
  } state_t;

  localparam state_t StateReset = '0;

  state_t state_q;
  state_t state_d;

  event_t rise;
  logic   rise_now;
  logic   fall_now;

  // Take a newly scheduled rise together with the stored one
  always_comb begin
    rise = state_q.rise;
    if (schedule_i) begin
      rise.pending = 1'b1;
      rise.tick = rise_tick_i;
      rise.offset = offset_i;
    end
  end

  always_comb begin
    state_d = state_q;
    state_d.rise = rise;
    rise_now = 1'b0;
    fall_now = 1'b0;
    if (publish_i) begin
      // An event still counting is due by the output cycle of the next tick
      if (state_q.rise.running) begin
        rise_now = 1'b1;
        state_d.rise.running = 1'b0;
      end
      if (state_q.fall.running) begin
        fall_now = 1'b1;
        state_d.fall.running = 1'b0;
      end

      // Start the events of this tick
      if (rise.pending && rise.tick == tick_i) begin
        state_d.rise.pending = 1'b0;
        state_d.fall_tick = tick_i + short_t'(width_i);
        if (rise.offset == '0) begin
          rise_now = 1'b1;
        end else begin
          state_d.rise.running = 1'b1;
          state_d.rise.count   = rise.offset;
        end
      end
      if (state_q.fall.pending && state_q.fall.tick == tick_i) begin
        state_d.fall.pending = 1'b0;
        if (state_q.fall.offset == '0) begin
          fall_now = 1'b1;
        end else begin
          state_d.fall.running = 1'b1;
          state_d.fall.count   = state_q.fall.offset;
        end
      end
    end else begin
      if (state_q.rise.running) begin
        if (state_q.rise.count == offset_t'(1)) begin
          rise_now = 1'b1;
          state_d.rise.running = 1'b0;
        end else begin
          state_d.rise.count = state_q.rise.count - 1'b1;
        end
      end
      if (state_q.fall.running) begin
        if (state_q.fall.count == offset_t'(1)) begin
          fall_now = 1'b1;
          state_d.fall.running = 1'b0;
        end else begin
          state_d.fall.count = state_q.fall.count - 1'b1;
        end
      end
    end

    // A rise replaces any fall still due, and wins over a fall in the same cycle
    if (rise_now) begin
      state_d.pin = 1'b1;
      state_d.fall.pending = 1'b1;
      state_d.fall.tick = state_d.fall_tick;
      state_d.fall.offset = rise.offset;
      state_d.fall.running = 1'b0;

      // A rise held back to the output cycle of the fall's own tick starts the fall at once
      if (publish_i && state_d.fall_tick == tick_i) begin
        state_d.fall.pending = 1'b0;
        state_d.fall.running = 1'b1;
        state_d.fall.count   = rise.offset;
      end
    end else if (fall_now) begin
      state_d.pin = 1'b0;
    end

    if (clear_i) begin
      state_d = StateReset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateReset;
    end else if (publish_i || state_q.rise.running || state_q.fall.running || clear_i) begin
      state_q <= state_d;
    end
  end

  assign rsync_o = state_q.pin;

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;

  assign assert_off = !rst_ni || clear_i;

  a_one_rise_pending :
  assert property (@(posedge clk_i) disable iff (assert_off)
    schedule_i |-> !state_q.rise.pending && !state_q.rise.running);

  a_schedule_on_publish :
  assert property (@(posedge clk_i) disable iff (assert_off) schedule_i |-> publish_i);

`endif

endmodule
