// Model store and beat slot proof harness

module rbl_model_store_formal
  import rbl_pkg::*;
  import rbl_formal_pkg::*;
(
    input logic             clk_i,
    input logic             clear_i,
    input logic             drain_i,
    input logic      [31:0] address_i,
    input logic             load_i,
    input axi_rsp_t         axi_rsp_i,
    input logic             setup_i,
    input logic             alloc_i,
    input logic             finish_i,
    input logic             idle_i,
    input tick_t            work_tick_i,
    input fiducial_t        fiducial_i,
    input logic      [ 7:0] pre_fiducial_i,
    input logic      [ 2:0] post_rr_done_i,
    input logic             verdict_valid_i,
    input slot_t            verdict_slot_i
);

  localparam rbl_cfg_t Cfg = FormalCfg;
  localparam int unsigned Slots = Cfg.Slots;
  localparam int unsigned CountWidth = $clog2(Slots + 1);

  logic [1:0] cycle_q = '0;
  logic rst_ni;

  axi_req_t axi_req;
  logic drained;
  logic alloc_bank;
  logic alloc_model_valid;
  logic [1:0] bank_busy;
  logic [1:0] bank_valid;
  logic [1:0][VersionWidth-1:0] bank_version;
  logic bank;
  logic valid;
  logic pending;
  logic free_found;
  alloc_t alloc;
  logic release_now;
  slot_t release_slot;
  logic [Slots-1:0] occupied;
  logic [Slots-1:0] slot_bank;
  logic [Slots-1:0] slot_model_valid;
  slot_t [Slots-1:0] order;
  logic [CountWidth-1:0] count;
  verdict_t verdict;

  // Beats still waiting for a verdict, and the versions they were allocated with
  logic [Slots-1:0] verdict_q;
  version_t [Slots-1:0] version_q;
  logic [CountWidth-1:0] awaiting;
  slot_t awaiting_slot;

  // Read bursts accepted and not yet answered in full
  logic [1:0] reads_q;

  logic bank_write;

  // Hold reset for the first cycle
  always_ff @(posedge clk_i) begin
    if (cycle_q != 2'd3) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_ni = (cycle_q != '0);

  rbl_model_store #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .drain_i            (drain_i),
      .drained_o          (drained),
      .address_i          (address_i),
      .load_i             (load_i),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp_i),
      .loading_o          (),
      .pending_o          (pending),
      .valid_o            (valid),
      .bank_o             (bank),
      .reason_o           (),
      .version_o          (),
      .pending_version_o  (),
      .accepted_o         (),
      .rejected_o         (),
      .swapped_o          (),
      .alloc_i            (alloc_i),
      .alloc_bank_o       (alloc_bank),
      .alloc_model_valid_o(alloc_model_valid),
      .bank_busy_i        (bank_busy),
      .desc_bank_i        (1'b0),
      .desc_index_i       ('0),
      .desc_o             (),
      .feature_count_o    (),
      .bank_valid_o       (bank_valid),
      .bank_version_o     (bank_version),
      .tree_count_o       (),
      .tree_table_o       (),
      .node_req_i         ('0),
      .node_bank_i        ('0),
      .node_addr_i        ('0),
      .node_data_o        ()
  );

  assign verdict = '{slot: verdict_slot_i, default: '0};

  rbl_beat_slots #(
      .Slots(Slots)
  ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .pre_fiducial_i     (pre_fiducial_i),
      .pause_i            ('0),
      .alloc_bank_i       (alloc_bank),
      .alloc_model_valid_i(alloc_model_valid),
      .setup_i            (setup_i),
      .alloc_i            (alloc_i),
      .finish_i           (finish_i),
      .idle_i             (idle_i),
      .work_tick_i        (work_tick_i),
      .fiducial_i         (fiducial_i),
      .pre_rr_i           ('0),
      .average_rr_i       ('0),
      .post_rr_done_i     (post_rr_done_i),
      .verdict_valid_i    (verdict_valid_i),
      .verdict_i          (verdict),
      .free_found_o       (free_found),
      .free_slot_o        (),
      .alloc_o            (alloc),
      .release_o          (release_now),
      .release_slot_o     (release_slot),
      .occupied_o         (occupied),
      .fresh_o            (),
      .fiducial_o         (),
      .pre_o              (),
      .pause_o            (),
      .bank_o             (slot_bank),
      .model_valid_o      (slot_model_valid),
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
      if ((index < int'(count)) && !verdict_q[order[index]]) begin
        awaiting = CountWidth'(index + 1);
        awaiting_slot = order[index];
      end
    end
  end

  // Constrain the tracker phases, the verdicts and the AXI read side
  always_comb begin
    if (rst_ni) begin
      assume (32'(setup_i) + 32'(alloc_i) + 32'(finish_i) + 32'(idle_i) <= 1);
      assume (!alloc_i || free_found);
      if (verdict_valid_i) begin
        assume (awaiting != '0);
        assume (verdict_slot_i == awaiting_slot);
      end
      assume (!axi_rsp_i.r_valid || dut.u_loader.length_valid);
      assume (axi_rsp_i.r.last == (dut.u_loader.beat_q == dut.u_loader.length_head));
      assume (axi_rsp_i.r.id == '0);
    end
  end

  // Follow verdicts, versions and read bursts
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      verdict_q <= '0;
    end else begin
      if (verdict_valid_i) begin
        verdict_q[verdict_slot_i] <= 1'b1;
      end
      if (release_now) begin
        verdict_q[release_slot] <= 1'b0;
      end
      if (alloc_i) begin
        verdict_q[alloc.slot] <= 1'b0;
        version_q[alloc.slot] <= bank_version[alloc_bank];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 2'(axi_req.ar_valid && axi_rsp_i.ar_ready)
               - 2'(axi_rsp_i.r_valid && axi_req.r_ready && axi_rsp_i.r.last);
    end
  end

  assign bank_write = dut.desc_write || dut.tree_write || (dut.node_write != '0);

  // Check bank ownership
  always_comb begin
    if (rst_ni) begin
      // A bank is written only while no beat holds it and it is neither active nor pending
      if (bank_write) begin
        assert (!bank_busy[dut.target_q]);
        assert (dut.target_q != bank);
        assert (!pending);
      end

      // An allocation with a model names a valid bank
      if (alloc_i && alloc_model_valid) begin
        assert (bank_valid[alloc_bank]);
      end

      // Every beat keeps its valid bank and its version until its slot is freed
      for (int slot = 0; slot < Slots; slot++) begin
        if (occupied[slot] && slot_model_valid[slot]) begin
          assert (bank_valid[slot_bank[slot]]);
          assert (bank_version[slot_bank[slot]] == version_q[slot]);
        end
      end

      // A drained loader owes no read data
      if (drained) begin
        assert (reads_q == '0);
      end
    end
  end

  // State the loader, bank and slot invariants that the induction needs
  logic [1:0] lengths_distance;

  assign lengths_distance = 2'((32'(dut.u_loader.u_lengths.write_pointer_q) + 2
                                - 32'(dut.u_loader.u_lengths.read_pointer_q)) % 2);

  always_comb begin
    if (rst_ni) begin
      if (dut.u_loader.state_q != 2'd0) begin
        assert (dut.target_q != bank);
        assert (!pending);
      end
      if (dut.u_loader.state_q == 2'd2) begin
        assert (!bank_busy[dut.target_q]);
      end
      assert (dut.u_loader.state_q != 2'd3);
      if (pending) begin
        assert (bank_valid[!bank]);
        assert (!bank_busy[!bank]);
      end
      if (valid) begin
        assert (bank_valid[bank]);
      end
      assert (reads_q == 2'(dut.u_loader.outstanding));
      assert (32'(dut.u_loader.outstanding) + 32'(axi_req.ar_valid) <= 2);
      assert (32'(lengths_distance) == 32'(dut.u_loader.outstanding) % 2);
      assert (32'(count) == 32'(occupied[0]) + 32'(occupied[1]) + 32'(occupied[2]));
      for (int index = 0; index < Slots; index++) begin
        if (index < int'(count)) begin
          assert (32'(order[index]) < Slots);
          assert (occupied[order[index]]);
          for (int later = index + 1; later < Slots; later++) begin
            if (later < int'(count)) begin
              assert (order[index] != order[later]);
            end
          end
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (verdict_q[slot]) begin
          assert (occupied[slot]);
        end
      end
    end
  end

endmodule
