// Ring pointers, counters and publication

module rbl_ring_state
  import rbl_pkg::*;
#(
    parameter int unsigned FailedDepth = 5,
    parameter int unsigned FlushWidth = 3,
    parameter int unsigned HeldDepth = 9,
    localparam int unsigned SequenceWidth = 16,
    localparam int unsigned CounterWidth = 32
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      drain_i,
    input  logic                      enable_i,
    input  logic [RingIndexWidth-1:0] size_i,
    input  logic [RingIndexWidth-1:0] tail_i,
    input  logic                      arrival_i,
    input  logic                      fifo_ready_i,
    output logic                      accept_o,
    output logic [ SequenceWidth-1:0] sequence_o,
    output logic [RingIndexWidth-1:0] slot_o,
    output logic                      restart_o,
    output logic                      start_ready_o,
    input  logic                      start_i,
    input  logic                      discard_i,
    input  logic [    FlushWidth-1:0] flush_count_i,
    input  logic                      complete_i,
    input  logic                      complete_failed_i,
    input  logic                      drops_clear_i,
    input  logic                      failed_clear_i,
    input  logic                      error_clear_i,
    output logic [RingIndexWidth-1:0] head_o,
    output logic [  CounterWidth-1:0] drops_o,
    output logic [  CounterWidth-1:0] failed_o,
    output logic                      error_valid_o,
    output logic [RingIndexWidth-1:0] error_index_o,
    output logic                      busy_o,
    output logic                      record_o,
    output logic                      drop_o,
    output logic                      error_o
);

  localparam int unsigned FailedCountWidth = $clog2(FailedDepth + 1);
  localparam int unsigned InflightWidth = FailedCountWidth + 1;
  localparam int unsigned HeldWidth = $clog2(HeldDepth + 1);

  typedef logic [RingIndexWidth-1:0] index_t;

  logic enable_q;
  logic enable_rise;
  logic [SequenceWidth-1:0] sequence_q;
  index_t reserve_q;
  index_t complete_q;
  index_t head_q;
  index_t reserve_now;
  index_t complete_now;
  index_t head_now;
  index_t complete_d;
  index_t head_d;
  logic room;
  logic accept;
  logic arrival_drop;
  logic complete_valid;
  logic failed_record;
  logic [InflightWidth-1:0] inflight_q;

  logic pending;
  logic at_failed;
  logic publish;
  logic latch_error;

  logic failed_push;
  logic failed_ready;
  logic failed_valid;
  index_t failed_index;
  logic [FailedCountWidth-1:0] failed_count;

  logic [CounterWidth-1:0] drops_q;
  logic [CounterWidth-1:0] failed_q;
  logic [CounterWidth-1:0] drop_increment;
  logic error_valid_q;
  logic error_valid_d;
  index_t error_index_q;

  logic [HeldWidth-1:0] held_q;
  logic [HeldWidth-1:0] held_d;
  logic [HeldWidth-1:0] earlier_q;
  logic [HeldWidth-1:0] earlier_d;
  logic complete_earlier;
  logic busy_q;

  // Step an index with wrap at the ring size
  function automatic index_t next_index(index_t index, index_t size);
    return (32'(index) + 1 >= 32'(size)) ? '0 : index + 1'b1;
  endfunction

  // Add to a counter and stop at its maximum
  function automatic logic [CounterWidth-1:0] saturate_add(logic [CounterWidth-1:0] count,
                                                           logic [CounterWidth-1:0] increment);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  // A rising enable restarts the ring in this cycle
  assign enable_rise = enable_i & !enable_q;
  assign restart_o = enable_rise;
  assign reserve_now = enable_rise ? '0 : reserve_q;
  assign complete_now = enable_rise ? '0 : complete_q;
  assign head_now = enable_rise ? '0 : head_q;

  // Admit a new record if its slot is free
  assign room = (size_i > index_t'(1)) && (next_index(reserve_now, size_i) != tail_i);
  assign accept = arrival_i & enable_i & !drain_i & !clear_i & fifo_ready_i & room;
  assign arrival_drop = arrival_i & !accept;
  assign accept_o = accept;
  assign sequence_o = enable_rise ? '0 : sequence_q;
  assign slot_o = reserve_now;

  // Completions of an earlier enable are absorbed
  assign complete_earlier = complete_i & (enable_rise | (earlier_q != '0));
  assign complete_valid = complete_i & !complete_earlier;
  assign failed_record = complete_valid & complete_failed_i;

  // Publish in ring order, holding before a failed record while the error register is full
  assign pending = (head_q != complete_q);
  assign at_failed = failed_valid && (failed_index == head_q);
  assign publish = !enable_rise && pending && (!at_failed || !error_valid_q);
  assign latch_error = publish & at_failed;

  assign failed_push = failed_record;

  rbl_fifo #(
      .data_t(index_t),
      .Depth (FailedDepth)
  ) u_failed_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (enable_rise),
      .in_valid_i (failed_push),
      .in_ready_o (failed_ready),
      .in_data_i  (complete_now),
      .out_valid_o(failed_valid),
      .out_ready_i(latch_error),
      .out_data_o (failed_index),
      .count_o    (failed_count)
  );

  // Every record in flight may still fail, so keep room for its index
  assign start_ready_o = (32'(inflight_q) + 32'(failed_count) < FailedDepth) && !enable_rise;

  always_comb begin
    drop_increment = CounterWidth'(arrival_drop) + CounterWidth'(discard_i);
    if (clear_i) begin
      drop_increment = drop_increment + CounterWidth'(flush_count_i);
    end
  end

  // Pointers and sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      sequence_q <= '0;
      reserve_q <= '0;
      complete_q <= '0;
      head_q <= '0;
    end else begin
      enable_q <= enable_i;

      if (arrival_i) begin
        sequence_q <= sequence_o + 1'b1;
      end else if (enable_rise) begin
        sequence_q <= '0;
      end

      if (clear_i) begin
        reserve_q <= complete_now;
      end else if (accept) begin
        reserve_q <= next_index(reserve_now, size_i);
      end else begin
        reserve_q <= reserve_now;
      end

      complete_q <= complete_d;
      head_q <= head_d;
    end
  end

  // Next completion and head
  assign complete_d = complete_valid ? next_index(complete_now, size_i) : complete_now;
  assign head_d = publish ? next_index(head_now, size_i) : head_now;

  // Records started and not yet answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (clear_i) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightWidth'(start_i) - InflightWidth'(complete_i);
    end
  end

  // Counters and the error register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
      failed_q <= '0;
      error_valid_q <= 1'b0;
      error_index_q <= '0;
    end else begin
      drops_q <= saturate_add(drops_clear_i ? '0 : drops_q, drop_increment);
      failed_q <= saturate_add(failed_clear_i ? '0 : failed_q, CounterWidth'(failed_record));
      error_valid_q <= error_valid_d;
      if (latch_error) begin
        error_index_q <= head_q;
      end
    end
  end

  assign error_valid_d = latch_error || (error_valid_q && !error_clear_i);

  // Admitted records not yet completed or discarded, of either enable
  always_comb begin
    held_d = held_q + HeldWidth'(accept) - HeldWidth'(complete_i) - HeldWidth'(discard_i);
    if (clear_i) begin
      held_d = '0;
    end
  end

  // Records of earlier enables leave in admission order, ahead of every later record, so a count
  // of them tells each completion apart however many enables have passed. A discard is always of
  // an earlier enable.
  always_comb begin
    earlier_d = earlier_q - HeldWidth'(complete_earlier) - HeldWidth'(discard_i);
    if (clear_i) begin
      earlier_d = '0;
    end else if (enable_rise) begin
      earlier_d = held_d - HeldWidth'(accept);
    end
  end

  // Busy is registered from the next state so the register read path sees a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      earlier_q <= '0;
      busy_q <= 1'b0;
    end else begin
      held_q <= held_d;
      earlier_q <= earlier_d;
      busy_q <= (held_d != '0) || (head_d != complete_d) || error_valid_d;
    end
  end

  assign head_o = head_q;
  assign drops_o = drops_q;
  assign failed_o = failed_q;
  assign error_valid_o = error_valid_q;
  assign error_index_o = error_index_q;
  assign busy_o = busy_q;
  assign record_o = publish;
  assign drop_o = (drop_increment != '0);
  assign error_o = failed_record;

  // Assertions
`ifndef SYNTHESIS
  a_failed_fifo_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_push |-> failed_ready);

  a_inflight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_q) + 32'(failed_count) <= FailedDepth);

  a_no_completion_without_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_i |-> inflight_q != '0);

  a_head_held_only_for_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending && !publish && !enable_rise |-> at_failed && error_valid_q);

  a_failed_index_unpublished :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_valid |-> pending);

  a_start_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> start_ready_o);

  a_head_in_ring_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_rise |=> head_q == $past(
      head_q
  ) || head_q == next_index(
      $past(head_q), $past(size_i)
  ));

  a_publish_only_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) publish |-> head_q != complete_q);

  a_held_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |-> 32'(complete_i) + 32'(discard_i) <= 32'(held_q));

  a_held_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q) <= HeldDepth);

  a_held_empty_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> held_q == '0);

  a_no_completion_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !complete_i);

  a_busy_matches_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q == ((held_q != '0) || (head_q != complete_q) || error_valid_q));

  a_idle_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i && !pending && !error_valid_d |=> !busy_q);

  a_busy_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> busy_q);

  a_earlier_within_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) earlier_q <= held_q);

  a_discard_only_earlier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    discard_i && !enable_rise |-> 32'(earlier_q) >= 32'(discard_i) + 32'(complete_i));

  a_no_start_at_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_rise |-> !start_i);

  // Count the records started under this enable apart from the earlier count, and check every
  // completion against it, because in-order responses answer the earlier records first
  logic [InflightWidth-1:0] started_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_now_q <= '0;
    end else if (clear_i || enable_rise) begin
      started_now_q <= '0;
    end else begin
      started_now_q <= started_now_q + InflightWidth'(start_i) - InflightWidth'(complete_valid);
    end
  end

  a_started_now_within_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_now_q <= inflight_q);

  a_completion_of_its_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_i && !enable_rise |-> complete_valid == (started_now_q == inflight_q));

  a_earlier_completion_moves_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_i && (started_now_q != inflight_q) && !enable_rise
    |=> complete_q == $past(
      complete_q
  ) && !$past(
      failed_record
  ));
`endif

endmodule
