// Beat slot proof harness

module rbl_beat_slots_formal
  import rbl_pkg::*;
(
    input logic             clk_i,
    input logic             clear_i,
    input logic      [ 7:0] pre_fiducial_i,
    input logic      [11:0] pause_i,
    input logic             alloc_bank_i,
    input logic             alloc_model_valid_i,
    input logic             setup_i,
    input logic             alloc_i,
    input logic             finish_i,
    input logic             idle_i,
    input tick_t            work_tick_i,
    input fiducial_t        fiducial_i,
    input logic      [15:0] pre_rr_i,
    input logic      [15:0] average_rr_i,
    input logic      [ 2:0] post_rr_done_i,
    input logic             verdict_valid_i,
    input verdict_t         verdict_i
);

  localparam int unsigned Slots = 3;
  localparam int unsigned CountWidth = $clog2(Slots + 1);

  logic [1:0] cycle_q = '0;
  logic rst_ni;

  logic free_found;
  slot_t free_slot;
  alloc_t alloc;
  logic release_now;
  slot_t release_slot;
  logic [Slots-1:0] occupied;
  slot_t [Slots-1:0] order;
  logic [CountWidth-1:0] count;
  logic [1:0] bank_busy;

  // Reference slots, oldest first
  slot_t [Slots-1:0] order_q;
  logic [CountWidth-1:0] count_q;
  logic [Slots-1:0] occupied_q;
  logic [Slots-1:0] bank_q;
  logic [Slots-1:0] verdict_q;
  logic [CountWidth-1:0] awaiting;
  slot_t awaiting_slot;
  logic [1:0] busy_expected;

  // Hold reset for the first cycle
  always_ff @(posedge clk_i) begin
    if (cycle_q != 2'd3) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_ni = (cycle_q != '0);

  rbl_beat_slots #(
      .Slots(Slots)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .pre_fiducial_i     (pre_fiducial_i),
      .pause_i            (pause_i),
      .alloc_bank_i       (alloc_bank_i),
      .alloc_model_valid_i(alloc_model_valid_i),
      .setup_i            (setup_i),
      .alloc_i            (alloc_i),
      .finish_i           (finish_i),
      .idle_i             (idle_i),
      .work_tick_i        (work_tick_i),
      .fiducial_i         (fiducial_i),
      .pre_rr_i           (pre_rr_i),
      .average_rr_i       (average_rr_i),
      .post_rr_done_i     (post_rr_done_i),
      .verdict_valid_i    (verdict_valid_i),
      .verdict_i          (verdict_i),
      .free_found_o       (free_found),
      .free_slot_o        (free_slot),
      .alloc_o            (alloc),
      .release_o          (release_now),
      .release_slot_o     (release_slot),
      .occupied_o         (occupied),
      .fresh_o            (),
      .fiducial_o         (),
      .pre_o              (),
      .pause_o            (),
      .bank_o             (),
      .model_valid_o      (),
      .pre_rr_o           (),
      .average_rr_o       (),
      .verdict_o          (),
      .rel_o              (),
      .start_addr_o       (),
      .order_o            (order),
      .count_o            (count),
      .bank_busy_o        (bank_busy)
  );

  // Find the oldest beat still waiting for its verdict
  always_comb begin
    awaiting = '0;
    awaiting_slot = '0;
    for (int index = Slots - 1; index >= 0; index--) begin
      if ((index < int'(count_q)) && !verdict_q[order_q[index]]) begin
        awaiting = CountWidth'(index + 1);
        awaiting_slot = order_q[index];
      end
    end
    busy_expected = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (occupied_q[slot]) begin
        busy_expected[bank_q[slot]] = 1'b1;
      end
    end
  end

  // Constrain the tracker phases and the tree engine verdicts
  always_comb begin
    if (rst_ni) begin
      assume (32'(setup_i) + 32'(alloc_i) + 32'(finish_i) + 32'(idle_i) <= 1);
      assume (!alloc_i || free_found);
      if (verdict_valid_i) begin
        assume (awaiting != '0);
        assume (verdict_i.slot == awaiting_slot);
      end
    end
  end

  // Follow allocations, verdicts and releases
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count_q <= '0;
      occupied_q <= '0;
      verdict_q <= '0;
    end else begin
      if (verdict_valid_i) begin
        verdict_q[verdict_i.slot] <= 1'b1;
      end
      if (release_now) begin
        occupied_q[order_q[0]] <= 1'b0;
        verdict_q[order_q[0]]  <= 1'b0;
        for (int index = 0; index < Slots - 1; index++) begin
          order_q[index] <= order_q[index+1];
        end
        count_q <= count_q - 1'b1;
      end
      if (alloc_i) begin
        occupied_q[alloc.slot] <= 1'b1;
        bank_q[alloc.slot] <= alloc_bank_i;
        verdict_q[alloc.slot] <= 1'b0;
        order_q[count_q] <= alloc.slot;
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Check ownership, release order and bank use
  always_comb begin
    if (rst_ni) begin
      assert (occupied == occupied_q);
      assert (count == count_q);
      assert (bank_busy == busy_expected);
      for (int index = 0; index < Slots; index++) begin
        if (index < int'(count_q)) begin
          assert (order[index] == order_q[index]);
        end
      end
      if (alloc_i) begin
        assert (32'(alloc.slot) < Slots);
        assert (!occupied_q[alloc.slot]);
        assert (alloc.slot == free_slot);
        assert (!release_now);
      end
      if (release_now) begin
        assert (count_q != '0);
        assert (release_slot == order_q[0]);
        assert (occupied_q[release_slot]);
        assert (verdict_q[release_slot]);
      end
    end
  end

endmodule
