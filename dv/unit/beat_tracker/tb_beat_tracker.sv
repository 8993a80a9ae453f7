// Beat tracker testbench

`timescale 1ns / 1ps

module tb_beat_tracker;
  import rbl_pkg::*;
  import lifting_model_pkg::*;
  import beat_model_pkg::*;

  localparam rbl_cfg_t Cfg = DefaultCfg;
  localparam int MinTickCycles = 64;
  localparam int WorkLimit = 1024;
  localparam int WatermarkLag = 30;

  logic clk;
  logic rst_n;
  logic clear;
  logic tick_valid;
  tick_bus_t tick;
  logic lift_done_valid;
  tick_t lift_done_tick;
  logic read_req;
  logic [1:0] read_lead;
  logic [HistoryAddrWidth-1:0] read_addr;
  logic read_gnt;
  logic read_valid;
  logic [HistoryWordWidth-1:0] read_data;
  logic snippet_gnt;
  logic snippet_valid;
  logic [HistoryWordWidth-1:0] snippet_data;
  logic [7:0] pre_fiducial;
  logic [11:0] pause;
  logic fiducial_valid;
  fiducial_t fiducial;
  tick_t watermark;
  logic alloc_bank;
  logic alloc_model_valid;
  logic [1:0] bank_busy;
  logic desc_bank;
  feature_index_t desc_index;
  descriptor_t desc;
  logic alloc_valid;
  alloc_t alloc;
  logic post_valid;
  post_t post;
  logic verdict_valid;
  verdict_t verdict;
  logic beat_valid;
  beat_t beat;
  logic [31:0] beat_count;
  logic [15:0] overflow_count;
  logic overflow;

  tracker_model model;
  longint cycle;
  string test_name;

  rbl_lifting_engine #(
      .Cfg(Cfg)
  ) u_lifting (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .tick_valid_i    (tick_valid),
      .tick_i          (tick),
      .done_valid_o    (lift_done_valid),
      .done_tick_o     (lift_done_tick),
      .feature_req_i   (read_req),
      .feature_lead_i  (read_lead),
      .feature_addr_i  (read_addr),
      .feature_gnt_o   (read_gnt),
      .feature_rvalid_o(read_valid),
      .feature_rdata_o (read_data),
      .snippet_req_i   (1'b0),
      .snippet_lead_i  (2'd0),
      .snippet_addr_i  ('0),
      .snippet_gnt_o   (snippet_gnt),
      .snippet_rvalid_o(snippet_valid),
      .snippet_rdata_o (snippet_data)
  );

  rbl_beat_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (clear),
      .pre_fiducial_i       (pre_fiducial),
      .pause_i              (pause),
      .lift_done_valid_i    (lift_done_valid),
      .lift_done_tick_i     (lift_done_tick),
      .fiducial_valid_i     (fiducial_valid),
      .fiducial_i           (fiducial),
      .watermark_i          (watermark),
      .read_req_o           (read_req),
      .read_lead_o          (read_lead),
      .read_addr_o          (read_addr),
      .read_gnt_i           (read_gnt),
      .read_valid_i         (read_valid),
      .read_data_i          (read_data),
      .alloc_bank_i         (alloc_bank),
      .alloc_model_valid_i  (alloc_model_valid),
      .bank_busy_o          (bank_busy),
      .desc_bank_o          (desc_bank),
      .desc_index_o         (desc_index),
      .desc_i               (desc),
      .feature_count_i      (feature_count),
      .alloc_valid_o        (alloc_valid),
      .alloc_o              (alloc),
      .post_valid_o         (post_valid),
      .post_o               (post),
      .verdict_valid_i      (verdict_valid),
      .verdict_i            (verdict),
      .beat_valid_o         (beat_valid),
      .beat_o               (beat),
      .beat_count_o         (beat_count),
      .slot_overflow_count_o(overflow_count),
      .slot_overflow_o      (overflow)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Model store stand-in, copied from the model at each tick
  descriptor_t descriptors[2][64];
  logic active_bank;
  logic [1:0] bank_valid;
  logic [1:0][FeatureIndexWidth:0] feature_count;

  assign desc = descriptors[desc_bank][desc_index];
  assign alloc_bank = active_bank;
  assign alloc_model_valid = bank_valid[active_bank];

  // Observe everything the tracker sees or sends at each clock edge
  longint work_start;
  int work_cycles;
  bit quiet;
  initial begin
    cycle = 0;
    work_start = -1;
    quiet = 1'b1;
    forever begin
      @(posedge clk);
      cycle++;

      // Outputs read zero in the first cycle after a reset or clear
      if (rst_n && !clear && quiet) begin
        if (post_valid || post != '0 || beat_valid || beat != '0 || alloc_valid || alloc != '0
            || beat_count != '0 || bank_busy != '0 || read_req) begin
          model.fail("tracker outputs not at rest after reset or clear");
        end
        model.rest_checks++;
      end
      quiet = !rst_n || clear;

      if (rst_n && !clear) begin
        // A record leaves one cycle after its slot is freed, so take it first
        if (beat_valid) model.recorded(beat, cycle);
        if (fiducial_valid) model.fiducial_arrived(fiducial);
        if (lift_done_valid) begin
          model.work_start(longint'(lift_done_tick), longint'(watermark), cycle, bank_busy);
          work_start = cycle;
        end
        if (alloc_valid) model.allocated(alloc, cycle, bank_busy);
        if (post_valid) model.posted(post, cycle);
        if (overflow) model.fail("slot overflow pulse");
        if (overflow_count != '0) model.fail($sformatf("slot overflow count %0d", overflow_count));
        if (work_start >= 0 && dut.phase_q == 3'd0 && !lift_done_valid) begin
          work_cycles = int'(cycle - work_start);
          if (work_cycles > model.max_work_cycles) model.max_work_cycles = work_cycles;
          work_start = -1;
        end
      end
    end
  end

  // Tree engine stand-in: verdicts in fiducial order after each beat's last post
  initial begin
    verdict_valid = 1'b0;
    verdict = '0;
    forever begin
      @(negedge clk);
      verdict_valid = 1'b0;
      if (rst_n && !clear && model.verdict_due(cycle, verdict)) verdict_valid = 1'b1;
    end
  end

  // Drive one fiducial for a cycle from the current negedge
  function automatic void drive_fiducial(fiducial_plan_t plan);
    fiducial_valid = 1'b1;
    fiducial.tick = tick_t'(plan.tick);
    fiducial.search_back = plan.search_back;
    fiducial.late = plan.late;
    fiducial.pacer = plan.pacer;
    model.fiducial_driven(plan);
  endfunction

  // Drive the tick bus, fiducials, the watermark and clear, one tick at a time
  task automatic run_ticks(input longint count);
    for (longint index = 0; index < count; index++) begin
      int fiducial_offset = -1;
      int clear_offset = -1;
      int reset_offset = -1;
      int last_event;
      int offset;
      bit work_seen = 1'b0;
      fiducial_plan_t plan;
      longint tick_index = model.next_tick;

      @(negedge clk);
      tick_valid = 1'b1;
      tick = '0;
      tick.index = tick_t'(tick_index);
      for (int lead = 0; lead < NumLeads; lead++) begin
        tick.beat_sample[lead] = beat_sample_t'(model.sample_of(lead, tick_index));
        tick.quality[lead] = quality_t'(model.flags_of(lead, tick_index));
        tick.sample[lead] = sample_t'($urandom);
      end
      watermark = tick_t'(model.next_watermark(tick_index, WatermarkLag));
      active_bank = 1'(model.active_bank);
      bank_valid = {model.bank_valid[1], model.bank_valid[0]};
      pre_fiducial = 8'(model.pre_register);
      pause = 12'(model.pause_register);
      if (model.fiducial_to_report(tick_index, plan)) fiducial_offset = plan.offset;
      if (model.clear_tick == tick_index) clear_offset = model.clear_offset;
      if (model.reset_tick == tick_index) reset_offset = model.reset_offset;
      if (fiducial_offset == 0) drive_fiducial(plan);
      model.next_tick++;

      // The tick ends a few cycles after the work and the last driven event
      last_event = (fiducial_offset > clear_offset + 1) ? fiducial_offset : clear_offset + 1;
      if (reset_offset + 2 > last_event) last_event = reset_offset + 2;
      offset = 0;
      while (offset < MinTickCycles || offset <= last_event || dut.phase_q != 3'd0
             || !work_seen) begin
        @(negedge clk);
        if (dut.phase_q != 3'd0) work_seen = 1'b1;
        offset++;
        tick_valid = 1'b0;
        fiducial_valid = 1'b0;
        if (offset == clear_offset) begin
          clear = 1'b1;
          model.cleared("clear_i");
          @(negedge clk);
          clear = 1'b0;
          offset++;
        end
        if (offset == reset_offset) begin
          rst_n = 1'b0;
          model.cleared("rst_ni");
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          offset += 2;
        end
        if (offset == fiducial_offset) drive_fiducial(plan);
        if (offset > 200 && !work_seen) work_seen = 1'b1;
      end
      repeat ($urandom_range(40)) @(negedge clk);
      tick_valid = 1'b0;
      fiducial_valid = 1'b0;
    end
  endtask

  initial begin
    int errors;
    // Start high so the reset has an edge even from a random initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    tick_valid = 1'b0;
    tick = '0;
    fiducial_valid = 1'b0;
    fiducial = '0;
    watermark = '0;
    pre_fiducial = 8'd96;
    pause = 12'd2000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    model = new(test_name);
    descriptors = model.descriptors;
    feature_count[0] = (FeatureIndexWidth + 1)'(model.feature_count[0]);
    feature_count[1] = (FeatureIndexWidth + 1)'(model.feature_count[1]);
    active_bank = 1'b0;
    bank_valid = 2'b00;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("test %s: %0d fiducials over %0d ticks from tick %0d", test_name, model.plans.size(),
             model.total_ticks, model.next_tick);
    for (longint done = 0; done < model.total_ticks; done += 500) begin
      longint chunk;
      chunk = (model.total_ticks - done > 500) ? 500 : model.total_ticks - done;
      run_ticks(chunk);
      $display("  tick %0d: %0d beats allocated, %0d records, %0d posts checked", done + chunk,
               model.allocations, model.records, model.posts_checked);
    end
    repeat (2000) @(negedge clk);
    model.finish(beat_count, overflow_count);
    errors = model.errors;
    $display("tick work at most %0d cycles, %0d beats in flight at most", model.max_work_cycles,
             model.max_in_flight);
    if (model.max_work_cycles > WorkLimit) begin
      $display("ERROR tick work over %0d cycles", WorkLimit);
      errors++;
    end
    $display(
        "%0d posts (%0d at a saturation limit, coefficients %0d low and %0d high), %0d records, %0d errors",
        model.posts_checked, model.saturated_posts, model.low_limit_coefs, model.high_limit_coefs,
        model.records, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
