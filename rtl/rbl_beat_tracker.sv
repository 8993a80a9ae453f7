// Beat slots, feature posts and beat records

module rbl_beat_tracker
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       clear_i,
    input  logic           [                 7:0]                      pre_fiducial_i,
    input  logic           [                11:0]                      pause_i,
    input  logic                                                       lift_done_valid_i,
    input  tick_t                                                      lift_done_tick_i,
    input  logic                                                       fiducial_valid_i,
    input  fiducial_t                                                  fiducial_i,
    input  tick_t                                                      watermark_i,
    output logic                                                       read_req_o,
    output logic           [                 1:0]                      read_lead_o,
    output logic           [HistoryAddrWidth-1:0]                      read_addr_o,
    input  logic                                                       read_gnt_i,
    input  logic                                                       read_valid_i,
    input  logic           [HistoryWordWidth-1:0]                      read_data_i,
    input  logic                                                       alloc_bank_i,
    input  logic                                                       alloc_model_valid_i,
    output logic           [                 1:0]                      bank_busy_o,
    output logic                                                       desc_bank_o,
    output feature_index_t                                             desc_index_o,
    input  descriptor_t                                                desc_i,
    input  logic           [                 1:0][FeatureIndexWidth:0] feature_count_i,
    output logic                                                       alloc_valid_o,
    output alloc_t                                                     alloc_o,
    output logic                                                       post_valid_o,
    output post_t                                                      post_o,
    input  logic                                                       verdict_valid_i,
    input  verdict_t                                                   verdict_i,
    output logic                                                       beat_valid_o,
    output beat_t                                                      beat_o,
    output logic           [                31:0]                      beat_count_o,
    output logic           [                15:0]                      slot_overflow_count_o,
    output logic                                                       slot_overflow_o
);

  localparam int unsigned Slots = Cfg.Slots;
  localparam int unsigned Features = Cfg.MaxFeatures;
  localparam int unsigned Levels = 5;
  localparam int unsigned RrWidth = 16;
  localparam int unsigned RrMax = 32767;
  localparam int unsigned RelWidth = 16;
  localparam int unsigned PositionWidth = 18;
  localparam int unsigned EnergyWidth = 44;
  localparam int unsigned SquareWidth = 2 * CoefWidth - 1;
  localparam int unsigned WindowLast = 255;
  localparam int unsigned SweepWidth = 9;
  localparam int unsigned CountWidth = $clog2(Slots + 1);

  typedef logic [HistoryAddrWidth-1:0] addr_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic [RrWidth-1:0] rr_t;
  typedef logic [2:0] level_t;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseSetup,
    PhaseAllocate,
    PhaseGather,
    PhaseSweep,
    PhaseDrain,
    PhaseWalk,
    PhaseFinish
  } phase_e;

  // Tick work state besides the phase
  typedef struct packed {
    tick_t tick;
    tick_t watermark;
    logic pending;
    fiducial_t pending_fiducial;
    fiducial_t take_fiducial;
    slot_t new_slot;
    logic new_valid;
    logic [2:0] gather_item;
    logic [1:0] gather_lead;
    level_t gather_levels;
    logic [SweepWidth-1:0] sweep_position;
    logic [1:0] sweep_lead;
  } work_t;

  phase_e phase_q;
  logic take_q;
  work_t work_q;

  // Slot state
  logic [Slots-1:0] occupied;
  logic [Slots-1:0] fresh;
  fiducial_t [Slots-1:0] fiducial;
  logic [Slots-1:0][7:0] pre;
  logic [Slots-1:0][11:0] pause;
  logic [Slots-1:0] bank;
  logic [Slots-1:0] model_valid;
  rr_t [Slots-1:0] pre_rr;
  rr_t [Slots-1:0] average_rr;
  verdict_t [Slots-1:0] verdict;
  rel_t [Slots-1:0] rel;
  addr_t [Slots-1:0] start_addr;
  slot_t [Slots-1:0] order;
  logic [CountWidth-1:0] slot_count;
  logic free_found;
  slot_t free_slot;
  logic alloc_strobe;
  logic release_now;
  slot_t release_slot;

  // Post-RR per slot
  rr_t [Slots-1:0] post_rr;
  logic [Slots-1:0] post_rr_done;
  logic [Slots-1:0] post_rr_now;
  logic [Slots-1:0] pause_flag;

  // RR of the fiducial taken in this tick
  logic rr_event;
  rr_t pre_rr_new;
  rr_t average_new;

  // Gather and sweep
  logic gather_needed;
  logic [6:0] gather_back;
  logic [SweepWidth-1:0] sweep_last;
  addr_t sweep_addr;
  level_t sweep_level;
  logic sweep_detail;

  // Return path of gather and sweep reads
  logic gather_grant;
  logic sweep_grant;
  logic stream_busy;
  logic acc_valid;
  logic [Slots-1:0] acc_enable;
  position_t [Slots-1:0] acc_position;
  logic [1:0] acc_lead;
  logic acc_sample_use;
  beat_sample_t acc_sample;
  quality_t acc_flags;
  logic acc_detail_use;
  level_t acc_level;
  logic [SquareWidth-1:0] acc_square;

  // Window statistics per slot
  quality_t [Slots-1:0][NumLeads-1:0] quality;
  logic [Slots-1:0][NumLeads-1:0][Levels-1:0][EnergyWidth-1:0] energy;
  feature_t [Slots-1:0][NumLeads-1:0] amplitude;
  feature_t [Slots-1:0] width;
  logic [Slots-1:0] start_slot;

  // Descriptor walk
  logic walk_read;
  logic [1:0] walk_lead;
  addr_t walk_addr;
  logic walk_done;
  logic walk_busy;

  // Finality delay of a detail level
  function automatic logic [6:0] detail_delay(level_t level);
    logic [6:0] delay;
    unique case (level)
      3'd1: delay = 7'(DetailDelay[1]);
      3'd2: delay = 7'(DetailDelay[2]);
      3'd3: delay = 7'(DetailDelay[3]);
      3'd4: delay = 7'(DetailDelay[4]);
      3'd5: delay = 7'(DetailDelay[5]);
      default: delay = '0;
    endcase
    return delay;
  endfunction

  // Trailing zeros of the five low position bits
  function automatic level_t trailing_zeros(logic [Levels-1:0] position);
    level_t count;
    count = level_t'(Levels);
    for (int bit_index = Levels - 1; bit_index >= 0; bit_index--) begin
      if (position[bit_index]) count = level_t'(bit_index);
    end
    return count;
  endfunction

  // RR history
  assign rr_event = (phase_q == PhaseAllocate) && take_q;

  rbl_beat_rr #(
      .RrWidth(RrWidth),
      .RrMax  (RrMax)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .event_i  (rr_event),
      .tick_i   (work_q.take_fiducial.tick),
      .pre_rr_o (pre_rr_new),
      .average_o(average_new)
  );

  assign alloc_strobe = (phase_q == PhaseAllocate) && take_q && free_found;

  // Slot allocation and release
  rbl_beat_slots #(
      .Slots   (Slots),
      .RrWidth (RrWidth),
      .RelWidth(RelWidth)
  ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .pre_fiducial_i     (pre_fiducial_i),
      .pause_i            (pause_i),
      .alloc_bank_i       (alloc_bank_i),
      .alloc_model_valid_i(alloc_model_valid_i),
      .setup_i            (phase_q == PhaseSetup),
      .alloc_i            (alloc_strobe),
      .finish_i           ((phase_q == PhaseFinish) && !walk_busy),
      .idle_i             (phase_q == PhaseIdle),
      .work_tick_i        (work_q.tick),
      .fiducial_i         (work_q.take_fiducial),
      .pre_rr_i           (pre_rr_new),
      .average_rr_i       (average_new),
      .post_rr_done_i     (post_rr_done),
      .verdict_valid_i    (verdict_valid_i),
      .verdict_i          (verdict_i),
      .free_found_o       (free_found),
      .free_slot_o        (free_slot),
      .alloc_o            (alloc_o),
      .release_o          (release_now),
      .release_slot_o     (release_slot),
      .occupied_o         (occupied),
      .fresh_o            (fresh),
      .fiducial_o         (fiducial),
      .pre_o              (pre),
      .pause_o            (pause),
      .bank_o             (bank),
      .model_valid_o      (model_valid),
      .pre_rr_o           (pre_rr),
      .average_rr_o       (average_rr),
      .verdict_o          (verdict),
      .rel_o              (rel),
      .start_addr_o       (start_addr),
      .order_o            (order),
      .count_o            (slot_count),
      .bank_busy_o        (bank_busy_o)
  );

  assign alloc_valid_o = alloc_strobe;

  // Post-RR and pause per slot
  for (genvar slot = 0; slot < Slots; slot++) begin : g_post_rr
    rbl_beat_post_rr #(
        .RrWidth(RrWidth),
        .RrMax  (RrMax)
    ) u_post_rr (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .setup_i        (phase_q == PhaseSetup),
        .resolve_i      (rr_event),
        .start_i        (start_slot[slot]),
        .finish_i       ((phase_q == PhaseFinish) && !walk_busy),
        .occupied_i     (occupied[slot]),
        .fiducial_tick_i(fiducial[slot].tick),
        .pause_i        (pause[slot]),
        .watermark_i    (work_q.watermark),
        .next_tick_i    (work_q.take_fiducial.tick),
        .post_rr_o      (post_rr[slot]),
        .done_o         (post_rr_done[slot]),
        .now_o          (post_rr_now[slot]),
        .pause_o        (pause_flag[slot])
    );
  end

  // Gather reads: the sample of the tick and every detail final at it
  assign gather_needed = |(occupied & ~fresh);
  assign gather_back = (work_q.gather_item == '0) ? '0 : detail_delay(work_q.gather_item);

  // Sweep reads: the part of a new window that is already written
  assign sweep_last = (rel[work_q.new_slot] > rel_t'(WindowLast))
                    ? SweepWidth'(WindowLast) : SweepWidth'(rel[work_q.new_slot]);
  assign sweep_addr = start_addr[work_q.new_slot] + addr_t'(work_q.sweep_position);
  always_comb begin
    level_t zeros;
    zeros =
        trailing_zeros(start_addr[work_q.new_slot][Levels-1:0] + work_q.sweep_position[Levels-1:0]);
    sweep_level = zeros + 1'b1;
    sweep_detail = (zeros < level_t'(Levels))
                 && ((RelWidth'(work_q.sweep_position) + RelWidth'(detail_delay(sweep_level))) <=
        rel[work_q.new_slot]);
  end

  // Request history reads
  always_comb begin
    read_req_o  = 1'b0;
    read_lead_o = '0;
    read_addr_o = '0;
    unique case (phase_q)
      PhaseGather: begin
        read_req_o  = gather_needed;
        read_lead_o = work_q.gather_lead;
        read_addr_o = work_q.tick[HistoryAddrWidth-1:0] - addr_t'(gather_back);
      end
      PhaseSweep: begin
        read_req_o  = work_q.new_valid;
        read_lead_o = work_q.sweep_lead;
        read_addr_o = sweep_addr;
      end
      PhaseWalk: begin
        read_req_o  = walk_read;
        read_lead_o = walk_lead;
        read_addr_o = walk_addr;
      end
      default: ;
    endcase
  end

  // Tick work sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      take_q  <= 1'b0;
      work_q  <= '0;
    end else if (clear_i) begin
      phase_q <= PhaseIdle;
      take_q  <= 1'b0;
      work_q  <= '0;
    end else begin
      // Hold a fiducial until the next tick work
      if (fiducial_valid_i && !((phase_q == PhaseIdle) && lift_done_valid_i)) begin
        work_q.pending <= 1'b1;
        work_q.pending_fiducial <= fiducial_i;
      end

      unique case (phase_q)
        PhaseIdle: begin
          if (lift_done_valid_i) begin
            phase_q <= PhaseSetup;
            work_q.tick <= lift_done_tick_i;
            work_q.watermark <= watermark_i;
            take_q <= work_q.pending | fiducial_valid_i;
            work_q.take_fiducial <= fiducial_valid_i ? fiducial_i : work_q.pending_fiducial;
            work_q.pending <= 1'b0;
            work_q.gather_levels <= trailing_zeros(lift_done_tick_i[Levels-1:0] + 5'd2);
          end
        end
        PhaseSetup: phase_q <= PhaseAllocate;
        PhaseAllocate: begin
          phase_q <= PhaseGather;
          work_q.new_valid <= alloc_strobe;
          work_q.new_slot <= free_slot;
          work_q.gather_item <= '0;
          work_q.gather_lead <= '0;
        end
        PhaseGather: begin
          if (!gather_needed || read_gnt_i) begin
            if (work_q.gather_lead == 2'(NumLeads - 1) || !gather_needed) begin
              work_q.gather_lead <= '0;
              if (work_q.gather_item == 3'(work_q.gather_levels) || !gather_needed) begin
                phase_q <= PhaseSweep;
                work_q.sweep_position <= '0;
                work_q.sweep_lead <= '0;
              end else begin
                work_q.gather_item <= work_q.gather_item + 1'b1;
              end
            end else begin
              work_q.gather_lead <= work_q.gather_lead + 1'b1;
            end
          end
        end
        PhaseSweep: begin
          if (!work_q.new_valid || read_gnt_i) begin
            if (work_q.sweep_lead == 2'(NumLeads - 1) || !work_q.new_valid) begin
              work_q.sweep_lead <= '0;
              if (work_q.sweep_position == sweep_last || !work_q.new_valid) begin
                phase_q <= PhaseDrain;
              end else begin
                work_q.sweep_position <= work_q.sweep_position + 1'b1;
              end
            end else begin
              work_q.sweep_lead <= work_q.sweep_lead + 1'b1;
            end
          end
        end
        PhaseDrain: begin
          if (!stream_busy) begin
            phase_q <= (slot_count == '0) ? PhaseFinish : PhaseWalk;
          end
        end
        PhaseWalk: begin
          if (walk_done) begin
            phase_q <= PhaseFinish;
          end
        end
        PhaseFinish: begin
          if (!walk_busy) begin
            phase_q <= PhaseIdle;
            work_q.new_valid <= 1'b0;
            take_q <= 1'b0;
          end
        end
        default: phase_q <= PhaseIdle;
      endcase
    end
  end

  // Return path of gather and sweep reads
  assign gather_grant = read_gnt_i && (phase_q == PhaseGather);
  assign sweep_grant  = read_gnt_i && (phase_q == PhaseSweep);

  rbl_beat_stream #(
      .Slots        (Slots),
      .RelWidth     (RelWidth),
      .PositionWidth(PositionWidth),
      .SweepWidth   (SweepWidth),
      .SquareWidth  (SquareWidth)
  ) u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .gather_i        (gather_grant),
      .sweep_i         (sweep_grant),
      .lead_i          (gather_grant ? work_q.gather_lead : work_q.sweep_lead),
      .gather_item_i   (work_q.gather_item),
      .gather_back_i   (gather_back),
      .sweep_detail_i  (sweep_detail),
      .sweep_level_i   (sweep_level),
      .sweep_position_i(work_q.sweep_position),
      .read_data_i     (read_data_i),
      .occupied_i      (occupied),
      .fresh_i         (fresh),
      .rel_i           (rel),
      .new_slot_i      (work_q.new_slot),
      .busy_o          (stream_busy),
      .valid_o         (acc_valid),
      .enable_o        (acc_enable),
      .position_o      (acc_position),
      .lead_o          (acc_lead),
      .sample_use_o    (acc_sample_use),
      .sample_o        (acc_sample),
      .flags_o         (acc_flags),
      .detail_use_o    (acc_detail_use),
      .level_o         (acc_level),
      .square_o        (acc_square)
  );

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    assign start_slot[slot] = alloc_strobe && (free_slot == slot_t'(slot));

    rbl_feature_accumulator #(
        .Levels       (Levels),
        .EnergyWidth  (EnergyWidth),
        .SquareWidth  (SquareWidth),
        .PositionWidth(PositionWidth)
    ) u_accumulator (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .start_i        (start_slot[slot]),
        .pre_i          (pre[slot]),
        .in_valid_i     (acc_valid && acc_enable[slot]),
        .in_lead_i      (acc_lead),
        .in_position_i  (acc_position[slot]),
        .in_sample_use_i(acc_sample_use),
        .in_sample_i    (acc_sample),
        .in_flags_i     (acc_flags),
        .in_detail_use_i(acc_detail_use),
        .in_level_i     (acc_level),
        .in_square_i    (acc_square),
        .quality_o      (quality[slot]),
        .energy_o       (energy[slot]),
        .amplitude_o    (amplitude[slot]),
        .width_o        (width[slot])
    );
  end

  // Feature posts
  rbl_beat_walk #(
      .Slots        (Slots),
      .Features     (Features),
      .Levels       (Levels),
      .EnergyWidth  (EnergyWidth),
      .RelWidth     (RelWidth),
      .RrWidth      (RrWidth),
      .PositionWidth(PositionWidth)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        ((phase_q == PhaseDrain) && !stream_busy),
      .active_i       (phase_q == PhaseWalk),
      .order_i        (order),
      .count_i        (slot_count),
      .bank_i         (bank),
      .model_valid_i  (model_valid),
      .fresh_i        (fresh),
      .rel_i          (rel),
      .start_addr_i   (start_addr),
      .pre_i          (pre),
      .post_rr_now_i  (post_rr_now),
      .pre_rr_i       (pre_rr),
      .average_rr_i   (average_rr),
      .post_rr_i      (post_rr),
      .energy_i       (energy),
      .amplitude_i    (amplitude),
      .width_i        (width),
      .desc_bank_o    (desc_bank_o),
      .desc_index_o   (desc_index_o),
      .desc_i         (desc_i),
      .feature_count_i(feature_count_i),
      .read_o         (walk_read),
      .read_lead_o    (walk_lead),
      .read_addr_o    (walk_addr),
      .read_gnt_i     (read_gnt_i),
      .read_coef_i    (read_data_i[BeatSampleWidth+:CoefWidth]),
      .done_o         (walk_done),
      .busy_o         (walk_busy),
      .post_valid_o   (post_valid_o),
      .post_o         (post_o)
  );

  // Beat records
  rbl_beat_record #(
      .RrWidth(RrWidth)
  ) u_record (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .release_i       (release_now),
      .fiducial_i      (fiducial[release_slot]),
      .verdict_i       (verdict[release_slot]),
      .pre_rr_i        (pre_rr[release_slot]),
      .post_rr_i       (post_rr[release_slot]),
      .average_rr_i    (average_rr[release_slot]),
      .quality_i       (quality[release_slot]),
      .pause_i         (pause_flag[release_slot]),
      .alloc_i         (alloc_strobe),
      .overflow_i      ((phase_q == PhaseAllocate) && take_q && !free_found),
      .beat_valid_o    (beat_valid_o),
      .beat_o          (beat_o),
      .beat_count_o    (beat_count_o),
      .overflow_count_o(slot_overflow_count_o),
      .overflow_o      (slot_overflow_o)
  );

  // Assertions
`ifndef SYNTHESIS
  logic  checking_q;
  tick_t last_fiducial_q;
  logic  seen_fiducial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      last_fiducial_q <= '0;
      seen_fiducial_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
      if (clear_i) begin
        seen_fiducial_q <= 1'b0;
      end else if (fiducial_valid_i) begin
        seen_fiducial_q <= 1'b1;
        last_fiducial_q <= fiducial_i.tick;
      end
    end
  end

  a_work_done_before_next_tick :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    lift_done_valid_i |-> phase_q == PhaseIdle);

  a_one_fiducial_per_tick :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    fiducial_valid_i |-> !work_q.pending);

  a_fiducial_order :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    fiducial_valid_i && seen_fiducial_q |-> fiducial_i.tick > last_fiducial_q);

  a_fiducial_not_ahead :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    rr_event |-> work_q.take_fiducial.tick <= work_q.tick);

  a_free_slot :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i) rr_event |-> free_found);

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    read_req_o && !read_gnt_i |=> read_req_o && $stable(
      read_lead_o
  ) && $stable(
      read_addr_o
  ));

  a_read_return :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    read_req_o && read_gnt_i |=> read_valid_i);
`endif

endmodule
