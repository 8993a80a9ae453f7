// Beat slot allocation and release

module rbl_beat_slots
  import rbl_pkg::*;
#(
    parameter int unsigned Slots    = 3,
    parameter int unsigned RrWidth  = 16,
    parameter int unsigned RelWidth = 16
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    clear_i,
    input  logic      [                  7:0]                       pre_fiducial_i,
    input  logic      [                 11:0]                       pause_i,
    input  logic                                                    alloc_bank_i,
    input  logic                                                    alloc_model_valid_i,
    input  logic                                                    setup_i,
    input  logic                                                    alloc_i,
    input  logic                                                    finish_i,
    input  logic                                                    idle_i,
    input  tick_t                                                   work_tick_i,
    input  fiducial_t                                               fiducial_i,
    input  logic      [          RrWidth-1:0]                       pre_rr_i,
    input  logic      [          RrWidth-1:0]                       average_rr_i,
    input  logic      [            Slots-1:0]                       post_rr_done_i,
    input  logic                                                    verdict_valid_i,
    input  verdict_t                                                verdict_i,
    output logic                                                    free_found_o,
    output slot_t                                                   free_slot_o,
    output alloc_t                                                  alloc_o,
    output logic                                                    release_o,
    output slot_t                                                   release_slot_o,
    output logic      [            Slots-1:0]                       occupied_o,
    output logic      [            Slots-1:0]                       fresh_o,
    output fiducial_t [            Slots-1:0]                       fiducial_o,
    output logic      [            Slots-1:0][                 7:0] pre_o,
    output logic      [            Slots-1:0][                11:0] pause_o,
    output logic      [            Slots-1:0]                       bank_o,
    output logic      [            Slots-1:0]                       model_valid_o,
    output logic      [            Slots-1:0][         RrWidth-1:0] pre_rr_o,
    output logic      [            Slots-1:0][         RrWidth-1:0] average_rr_o,
    output verdict_t  [            Slots-1:0]                       verdict_o,
    output logic      [            Slots-1:0][        RelWidth-1:0] rel_o,
    output logic      [            Slots-1:0][HistoryAddrWidth-1:0] start_addr_o,
    output slot_t     [            Slots-1:0]                       order_o,
    output logic      [$clog2(Slots + 1)-1:0]                       count_o,
    output logic      [                  1:0]                       bank_busy_o
);

  localparam int unsigned WindowLast = 255;
  localparam int unsigned CountWidth = $clog2(Slots + 1);

  typedef logic [HistoryAddrWidth-1:0] addr_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [RrWidth-1:0] rr_t;

  typedef struct packed {
    logic occupied;
    logic fresh;
    fiducial_t fiducial;
    logic [7:0] pre;
    logic [11:0] pause;
    logic bank;
    logic model_valid;
    rr_t pre_rr;
    rr_t average_rr;
    logic window_done;
    logic verdict_done;
    verdict_t verdict;
    rel_t rel;
  } slot_state_t;

  slot_state_t [Slots-1:0] slot_q;

  // Age order of occupied slots, oldest first
  slot_t [Slots-1:0] order_q;
  logic [CountWidth-1:0] count_q;

  logic [7:0] pre_clamped;
  alloc_t alloc_hold_q;

  // Clamp a register value into a range
  function automatic logic [11:0] clamp(logic [11:0] value, logic [11:0] low, logic [11:0] high);
    logic [11:0] clamped;
    clamped = value;
    if (value > high) clamped = high;
    if (value < low) clamped = low;
    return clamped;
  endfunction

  // Ticks from window start to the work tick, saturated
  function automatic rel_t rel_of(tick_t work, tick_t fiducial, logic [7:0] pre);
    tick_t since;
    since = work - fiducial + tick_t'(pre);
    return (since > tick_t'({RelWidth{1'b1}})) ? '1 : rel_t'(since);
  endfunction

  assign pre_clamped = 8'(clamp(12'(pre_fiducial_i), 12'(PreFiducialMin), 12'(PreFiducialMax)));

  // Find the lowest free slot
  always_comb begin
    free_found_o = 1'b0;
    free_slot_o  = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_q[slot].occupied) begin
        free_found_o = 1'b1;
        free_slot_o  = slot_t'(slot);
      end
    end
  end

  // Release the oldest complete beat while no tick work runs
  assign release_slot_o = order_q[0];
  assign release_o = idle_i && (count_q != '0)
                   && slot_q[release_slot_o].verdict_done && slot_q[release_slot_o].window_done
                   && post_rr_done_i[release_slot_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      order_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      slot_q  <= '0;
      order_q <= '0;
      count_q <= '0;
    end else begin
      // Accept every verdict
      if (verdict_valid_i) begin
        slot_q[verdict_i.slot].verdict_done <= 1'b1;
        slot_q[verdict_i.slot].verdict <= verdict_i;
      end

      for (int slot = 0; slot < Slots; slot++) begin
        // Age the windows
        if (setup_i) begin
          slot_q[slot].rel <= rel_of(work_tick_i, slot_q[slot].fiducial.tick, slot_q[slot].pre);
        end

        // Allocate
        if (alloc_i && (free_slot_o == slot_t'(slot))) begin
          slot_q[slot].occupied <= 1'b1;
          slot_q[slot].fresh <= 1'b1;
          slot_q[slot].fiducial <= fiducial_i;
          slot_q[slot].pre <= pre_clamped;
          slot_q[slot].pause <= clamp(pause_i, 12'(PauseMin), 12'(PauseMax));
          slot_q[slot].bank <= alloc_bank_i;
          slot_q[slot].model_valid <= alloc_model_valid_i;
          slot_q[slot].pre_rr <= pre_rr_i;
          slot_q[slot].average_rr <= average_rr_i;
          slot_q[slot].window_done <= 1'b0;
          slot_q[slot].verdict_done <= 1'b0;
          slot_q[slot].rel <= rel_of(work_tick_i, fiducial_i.tick, pre_clamped);
        end

        // Close the work
        if (finish_i) begin
          slot_q[slot].fresh <= 1'b0;
          if (slot_q[slot].occupied && (slot_q[slot].rel >= rel_t'(WindowLast))) begin
            slot_q[slot].window_done <= 1'b1;
          end
        end
      end

      // Free the oldest slot with its record
      if (release_o) begin
        slot_q[release_slot_o].occupied <= 1'b0;
        slot_q[release_slot_o].verdict_done <= 1'b0;
        for (int index = 0; index < Slots - 1; index++) begin
          order_q[index] <= order_q[index+1];
        end
        count_q <= count_q - 1'b1;
      end else if (alloc_i) begin
        order_q[count_q] <= free_slot_o;
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Hold the allocation message between strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_hold_q <= '0;
    end else if (clear_i) begin
      alloc_hold_q <= '0;
    end else if (alloc_i) begin
      alloc_hold_q <= alloc_o;
    end
  end

  always_comb begin
    alloc_o = alloc_hold_q;
    if (alloc_i) begin
      alloc_o.slot = free_slot_o;
      alloc_o.bank = alloc_bank_i;
      alloc_o.model_valid = alloc_model_valid_i;
    end
  end

  // Unpack the slot state
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      occupied_o[slot] = slot_q[slot].occupied;
      fresh_o[slot] = slot_q[slot].fresh;
      fiducial_o[slot] = slot_q[slot].fiducial;
      pre_o[slot] = slot_q[slot].pre;
      pause_o[slot] = slot_q[slot].pause;
      bank_o[slot] = slot_q[slot].bank;
      model_valid_o[slot] = slot_q[slot].model_valid;
      pre_rr_o[slot] = slot_q[slot].pre_rr;
      average_rr_o[slot] = slot_q[slot].average_rr;
      verdict_o[slot] = slot_q[slot].verdict;
      rel_o[slot] = slot_q[slot].rel;
      start_addr_o[slot] = slot_q[slot].fiducial.tick[HistoryAddrWidth-1:0]
                         - addr_t'(slot_q[slot].pre);
    end
  end

  assign order_o = order_q;
  assign count_o = count_q;

  // Mark banks held by beats in flight
  always_comb begin
    bank_busy_o = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_q[slot].occupied) bank_busy_o[slot_q[slot].bank] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_verdict_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    verdict_valid_i |-> occupied_o[verdict_i.slot] && !slot_q[verdict_i.slot].verdict_done);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == 32'($countones(
      occupied_o
  )));

  logic order_wrong;

  // Find an age queue entry that repeats or names a free slot
  always_comb begin
    order_wrong = 1'b0;
    for (int p = 0; p < Slots; p++) begin
      if (p < int'(count_q)) begin
        if (!slot_q[order_q[p]].occupied) begin
          order_wrong = 1'b1;
        end
        for (int q = p + 1; q < Slots; q++) begin
          if ((q < int'(count_q)) && (order_q[p] == order_q[q])) begin
            order_wrong = 1'b1;
          end
        end
      end
    end
  end

  a_order_holds_occupied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_wrong);

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    alloc_i |-> free_found_o && !slot_q[free_slot_o].occupied);

  // An allocation in a release cycle would be left out of the age queue
  a_alloc_not_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) alloc_i |-> !release_o);

  a_release_frees_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) release_o |=> !slot_q[$past(
      release_slot_o
  )].occupied);

  cp_three_slots :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == Slots);
`endif

endmodule
