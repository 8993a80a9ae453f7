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
  localparam int unsigned OrderWidth = $clog2(Slots);
  localparam int unsigned CoefLsb = BeatSampleWidth;

  typedef logic [HistoryAddrWidth-1:0] addr_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic signed [PositionWidth-1:0] position_t;
  typedef logic [RrWidth-1:0] rr_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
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

  // Slot state
  logic [Slots-1:0] occupied_q;
  logic [Slots-1:0] fresh_q;
  fiducial_t [Slots-1:0] fiducial_q;
  logic [Slots-1:0][7:0] pre_q;
  logic [Slots-1:0][11:0] pause_q;
  logic [Slots-1:0] bank_q;
  logic [Slots-1:0] model_valid_q;
  rr_t [Slots-1:0] pre_rr_q;
  rr_t [Slots-1:0] average_rr_q;
  rr_t [Slots-1:0] post_rr_q;
  logic [Slots-1:0] post_rr_done_q;
  logic [Slots-1:0] post_rr_now_q;
  logic [Slots-1:0] pause_flag_q;
  logic [Slots-1:0] window_done_q;
  logic [Slots-1:0] verdict_done_q;
  verdict_t [Slots-1:0] verdict_q;
  rel_t [Slots-1:0] rel_q;
  addr_t [Slots-1:0] start_addr;

  // Age order of occupied slots, oldest first
  slot_t [Slots-1:0] order_q;
  logic [CountWidth-1:0] count_q;

  // Tick work
  phase_e phase_q;
  tick_t work_tick_q;
  tick_t watermark_q;
  logic fiducial_pending_q;
  fiducial_t fiducial_pending_data_q;
  logic take_q;
  fiducial_t take_fiducial_q;
  logic free_found;
  slot_t free_slot;
  slot_t new_slot_q;
  logic new_valid_q;

  // RR of the fiducial taken in this tick
  logic rr_event;
  rr_t pre_rr_new;
  rr_t average_new;

  // Gather and sweep
  logic [2:0] gather_item_q;
  logic [1:0] gather_lead_q;
  level_t gather_levels_q;
  logic gather_needed;
  logic [6:0] gather_back;
  logic [SweepWidth-1:0] sweep_position_q;
  logic [1:0] sweep_lead_q;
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
  coef_t read_coef;

  // Window statistics per slot
  quality_t [Slots-1:0][NumLeads-1:0] quality;
  logic [Slots-1:0][NumLeads-1:0][Levels-1:0][EnergyWidth-1:0] energy;
  feature_t [Slots-1:0][NumLeads-1:0] amplitude;
  feature_t [Slots-1:0] width;
  logic [Slots-1:0] start_slot;

  // Descriptor walk
  logic [OrderWidth-1:0] walk_order_q;
  feature_index_t walk_index_q;
  slot_t walk_slot;
  logic walk_due;
  logic walk_read;
  logic walk_advance;
  logic walk_last;
  logic walk_skip;
  logic [FeatureIndexWidth:0] walk_count;
  logic walk_static;
  logic select_due;
  logic select_read;
  feature_t walk_value;
  addr_t walk_addr;
  logic [1:0] walk_lead;
  logic stage_valid_q;
  logic stage_read_q;
  slot_t stage_slot_q;
  feature_index_t stage_index_q;
  feature_t stage_value_q;

  // Outputs
  logic alloc_strobe;
  alloc_t alloc_hold_q;
  logic post_valid_q;
  post_t post_q;
  logic beat_valid_q;
  beat_t beat_q;
  logic [31:0] beat_count_q;
  logic [15:0] overflow_count_q;
  logic overflow_q;
  logic release_now;
  slot_t release_slot;

  // Clamp a register value into a range
  function automatic logic [11:0] clamp(logic [11:0] value, logic [11:0] low, logic [11:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Difference of two ticks limited to the RR range
  function automatic rr_t rr_between(tick_t later, tick_t earlier);
    tick_t difference;
    difference = later - earlier;
    return (difference > tick_t'(RrMax)) ? rr_t'(RrMax) : rr_t'(difference);
  endfunction

  // Ticks from window start to the work tick, saturated
  function automatic rel_t rel_of(tick_t work, tick_t fiducial, logic [7:0] pre);
    tick_t since;
    since = work - fiducial + tick_t'(pre);
    return (since > tick_t'({RelWidth{1'b1}})) ? '1 : rel_t'(since);
  endfunction

  // Finality delay of a detail level
  function automatic logic [6:0] detail_delay(level_t level);
    unique case (level)
      3'd1: return 7'(DetailDelay[1]);
      3'd2: return 7'(DetailDelay[2]);
      3'd3: return 7'(DetailDelay[3]);
      3'd4: return 7'(DetailDelay[4]);
      3'd5: return 7'(DetailDelay[5]);
      default: return '0;
    endcase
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

  // Saturate a signed coefficient to a feature
  function automatic feature_t saturate(coef_t value);
    if (value > coef_t'(32767)) return feature_t'(32767);
    if (value < coef_t'(-32768)) return feature_t'(-32768);
    return feature_t'(value);
  endfunction

  for (genvar slot = 0; slot < Slots; slot++) begin : g_start
    assign start_addr[slot] = fiducial_q[slot].tick[HistoryAddrWidth-1:0] - addr_t'(pre_q[slot]);
  end

  // Find the lowest free slot
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!occupied_q[slot]) begin
        free_found = 1'b1;
        free_slot  = slot_t'(slot);
      end
    end
  end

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
      .tick_i   (take_fiducial_q.tick),
      .pre_rr_o (pre_rr_new),
      .average_o(average_new)
  );

  // Release the oldest complete beat while no tick work runs
  assign release_slot = order_q[0];
  assign release_now = (phase_q == PhaseIdle) && (count_q != '0)
                     && verdict_done_q[release_slot] && window_done_q[release_slot]
                     && post_rr_done_q[release_slot];

  assign alloc_strobe = (phase_q == PhaseAllocate) && take_q && free_found;

  // Gather reads: the sample of the tick and every detail final at it
  assign gather_needed = |(occupied_q & ~fresh_q);
  assign gather_back = (gather_item_q == '0) ? '0 : detail_delay(gather_item_q);

  // Sweep reads: the part of a new window that is already written
  assign sweep_last = (rel_q[new_slot_q] > rel_t'(WindowLast)) ? SweepWidth'(WindowLast)
                                                                : SweepWidth'(rel_q[new_slot_q]);
  assign sweep_addr = start_addr[new_slot_q] + addr_t'(sweep_position_q);
  always_comb begin
    level_t zeros;
    zeros = trailing_zeros(start_addr[new_slot_q][Levels-1:0] + sweep_position_q[Levels-1:0]);
    sweep_level = zeros + 1'b1;
    sweep_detail = (zeros < level_t'(Levels))
                 && ((RelWidth'(sweep_position_q) + RelWidth'(detail_delay(sweep_level))) <=
        rel_q[new_slot_q]);
  end

  // Request history reads
  always_comb begin
    read_req_o  = 1'b0;
    read_lead_o = '0;
    read_addr_o = '0;
    unique case (phase_q)
      PhaseGather: begin
        read_req_o  = gather_needed;
        read_lead_o = gather_lead_q;
        read_addr_o = work_tick_q[HistoryAddrWidth-1:0] - addr_t'(gather_back);
      end
      PhaseSweep: begin
        read_req_o  = new_valid_q;
        read_lead_o = sweep_lead_q;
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

  // Walk the descriptors, one entry per cycle
  assign walk_slot = order_q[walk_order_q];
  assign walk_count = feature_count_i[bank_q[walk_slot]];
  assign walk_skip = !model_valid_q[walk_slot] || (walk_count == '0);
  assign walk_last = ((FeatureIndexWidth + 1)'(walk_index_q) + 1'b1 >= walk_count) || walk_skip;
  assign desc_bank_o = bank_q[walk_slot];
  assign desc_index_o = walk_index_q;

  rbl_feature_select #(
      .Levels       (Levels),
      .EnergyWidth  (EnergyWidth),
      .RelWidth     (RelWidth),
      .RrWidth      (RrWidth),
      .PositionWidth(PositionWidth)
  ) u_select (
      .desc_i       (desc_i),
      .fresh_i      (fresh_q[walk_slot]),
      .rel_i        (rel_q[walk_slot]),
      .start_addr_i (start_addr[walk_slot]),
      .pre_i        (pre_q[walk_slot]),
      .post_rr_now_i(post_rr_now_q[walk_slot]),
      .pre_rr_i     (pre_rr_q[walk_slot]),
      .average_rr_i (average_rr_q[walk_slot]),
      .post_rr_i    (post_rr_q[walk_slot]),
      .energy_i     (energy[walk_slot]),
      .amplitude_i  (amplitude[walk_slot]),
      .width_i      (width[walk_slot]),
      .due_o        (select_due),
      .read_o       (select_read),
      .static_o     (walk_static),
      .lead_o       (walk_lead),
      .addr_o       (walk_addr),
      .value_o      (walk_value)
  );

  assign walk_due = select_due && !walk_skip && (phase_q == PhaseWalk);
  assign walk_read = select_read && walk_due;

  assign walk_advance = (phase_q == PhaseWalk) && (!walk_read || read_gnt_i);

  // Tick work sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      work_tick_q <= '0;
      watermark_q <= '0;
      fiducial_pending_q <= 1'b0;
      fiducial_pending_data_q <= '0;
      take_q <= 1'b0;
      take_fiducial_q <= '0;
      new_slot_q <= '0;
      new_valid_q <= 1'b0;
      gather_item_q <= '0;
      gather_lead_q <= '0;
      gather_levels_q <= '0;
      sweep_position_q <= '0;
      sweep_lead_q <= '0;
      walk_order_q <= '0;
      walk_index_q <= '0;
    end else if (clear_i) begin
      phase_q <= PhaseIdle;
      work_tick_q <= '0;
      watermark_q <= '0;
      fiducial_pending_q <= 1'b0;
      fiducial_pending_data_q <= '0;
      take_q <= 1'b0;
      take_fiducial_q <= '0;
      new_slot_q <= '0;
      new_valid_q <= 1'b0;
      gather_item_q <= '0;
      gather_lead_q <= '0;
      gather_levels_q <= '0;
      sweep_position_q <= '0;
      sweep_lead_q <= '0;
      walk_order_q <= '0;
      walk_index_q <= '0;
    end else begin
      // Hold a fiducial until the next tick work
      if (fiducial_valid_i && !((phase_q == PhaseIdle) && lift_done_valid_i)) begin
        fiducial_pending_q <= 1'b1;
        fiducial_pending_data_q <= fiducial_i;
      end

      unique case (phase_q)
        PhaseIdle: begin
          if (lift_done_valid_i) begin
            phase_q <= PhaseSetup;
            work_tick_q <= lift_done_tick_i;
            watermark_q <= watermark_i;
            take_q <= fiducial_pending_q | fiducial_valid_i;
            take_fiducial_q <= fiducial_valid_i ? fiducial_i : fiducial_pending_data_q;
            fiducial_pending_q <= 1'b0;
            gather_levels_q <= trailing_zeros(lift_done_tick_i[Levels-1:0] + 5'd2);
          end
        end
        PhaseSetup: phase_q <= PhaseAllocate;
        PhaseAllocate: begin
          phase_q <= PhaseGather;
          new_valid_q <= alloc_strobe;
          new_slot_q <= free_slot;
          gather_item_q <= '0;
          gather_lead_q <= '0;
        end
        PhaseGather: begin
          if (!gather_needed || read_gnt_i) begin
            if (gather_lead_q == 2'(NumLeads - 1) || !gather_needed) begin
              gather_lead_q <= '0;
              if (gather_item_q == 3'(gather_levels_q) || !gather_needed) begin
                phase_q <= PhaseSweep;
                sweep_position_q <= '0;
                sweep_lead_q <= '0;
              end else begin
                gather_item_q <= gather_item_q + 1'b1;
              end
            end else begin
              gather_lead_q <= gather_lead_q + 1'b1;
            end
          end
        end
        PhaseSweep: begin
          if (!new_valid_q || read_gnt_i) begin
            if (sweep_lead_q == 2'(NumLeads - 1) || !new_valid_q) begin
              sweep_lead_q <= '0;
              if (sweep_position_q == sweep_last || !new_valid_q) begin
                phase_q <= PhaseDrain;
              end else begin
                sweep_position_q <= sweep_position_q + 1'b1;
              end
            end else begin
              sweep_lead_q <= sweep_lead_q + 1'b1;
            end
          end
        end
        PhaseDrain: begin
          if (!stream_busy) begin
            walk_order_q <= '0;
            walk_index_q <= '0;
            phase_q <= (count_q == '0) ? PhaseFinish : PhaseWalk;
          end
        end
        PhaseWalk: begin
          if (walk_advance) begin
            if (walk_last) begin
              walk_index_q <= '0;
              if (32'(walk_order_q) == 32'(count_q) - 1) begin
                phase_q <= PhaseFinish;
              end else begin
                walk_order_q <= walk_order_q + 1'b1;
              end
            end else begin
              walk_index_q <= walk_index_q + 1'b1;
            end
          end
        end
        PhaseFinish: begin
          if (!stage_valid_q) begin
            phase_q <= PhaseIdle;
            new_valid_q <= 1'b0;
            take_q <= 1'b0;
          end
        end
        default: phase_q <= PhaseIdle;
      endcase
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      fresh_q <= '0;
      fiducial_q <= '0;
      pre_q <= '0;
      pause_q <= '0;
      bank_q <= '0;
      model_valid_q <= '0;
      pre_rr_q <= '0;
      average_rr_q <= '0;
      post_rr_q <= '0;
      post_rr_done_q <= '0;
      post_rr_now_q <= '0;
      pause_flag_q <= '0;
      window_done_q <= '0;
      verdict_done_q <= '0;
      verdict_q <= '0;
      rel_q <= '0;
      order_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      occupied_q <= '0;
      fresh_q <= '0;
      fiducial_q <= '0;
      pre_q <= '0;
      pause_q <= '0;
      bank_q <= '0;
      model_valid_q <= '0;
      pre_rr_q <= '0;
      average_rr_q <= '0;
      post_rr_q <= '0;
      post_rr_done_q <= '0;
      post_rr_now_q <= '0;
      pause_flag_q <= '0;
      window_done_q <= '0;
      verdict_done_q <= '0;
      verdict_q <= '0;
      rel_q <= '0;
      order_q <= '0;
      count_q <= '0;
    end else begin
      // Accept every verdict
      if (verdict_valid_i) begin
        verdict_done_q[verdict_i.slot] <= 1'b1;
        verdict_q[verdict_i.slot] <= verdict_i;
      end

      for (int slot = 0; slot < Slots; slot++) begin
        // Age the windows and time out post-RR
        if (phase_q == PhaseSetup) begin
          rel_q[slot] <= rel_of(work_tick_q, fiducial_q[slot].tick, pre_q[slot]);
          if (occupied_q[slot] && !post_rr_done_q[slot]
              && (watermark_q >= fiducial_q[slot].tick + tick_t'(pause_q[slot]))) begin
            post_rr_q[slot] <= rr_t'(pause_q[slot]);
            post_rr_done_q[slot] <= 1'b1;
            post_rr_now_q[slot] <= 1'b1;
            pause_flag_q[slot] <= 1'b1;
          end
        end

        // Resolve a pending post-RR with the next fiducial
        if ((phase_q == PhaseAllocate) && take_q && occupied_q[slot] && !post_rr_done_q[slot]) begin
          post_rr_q[slot] <= rr_between(take_fiducial_q.tick, fiducial_q[slot].tick);
          post_rr_done_q[slot] <= 1'b1;
          post_rr_now_q[slot] <= 1'b1;
        end

        // Allocate
        if (alloc_strobe && (free_slot == slot_t'(slot))) begin
          occupied_q[slot] <= 1'b1;
          fresh_q[slot] <= 1'b1;
          fiducial_q[slot] <= take_fiducial_q;
          pre_q[slot] <= 8'(clamp(12'(pre_fiducial_i), 12'(PreFiducialMin), 12'(PreFiducialMax)));
          pause_q[slot] <= clamp(pause_i, 12'(PauseMin), 12'(PauseMax));
          bank_q[slot] <= alloc_bank_i;
          model_valid_q[slot] <= alloc_model_valid_i;
          pre_rr_q[slot] <= pre_rr_new;
          average_rr_q[slot] <= average_new;
          post_rr_q[slot] <= '0;
          post_rr_done_q[slot] <= 1'b0;
          post_rr_now_q[slot] <= 1'b0;
          pause_flag_q[slot] <= 1'b0;
          window_done_q[slot] <= 1'b0;
          verdict_done_q[slot] <= 1'b0;
          rel_q[slot] <= rel_of(
              work_tick_q,
              take_fiducial_q.tick,
              8'(clamp(
                  12'(pre_fiducial_i), 12'(PreFiducialMin), 12'(PreFiducialMax)))
          );
        end

        // Close the work
        if ((phase_q == PhaseFinish) && !stage_valid_q) begin
          fresh_q[slot] <= 1'b0;
          post_rr_now_q[slot] <= 1'b0;
          if (occupied_q[slot] && (rel_q[slot] >= rel_t'(WindowLast))) begin
            window_done_q[slot] <= 1'b1;
          end
        end
      end

      // Free the oldest slot with its record
      if (release_now) begin
        occupied_q[release_slot] <= 1'b0;
        verdict_done_q[release_slot] <= 1'b0;
        for (int index = 0; index < Slots - 1; index++) begin
          order_q[index] <= order_q[index+1];
        end
        count_q <= count_q - 1'b1;
      end else if (alloc_strobe) begin
        order_q[count_q] <= free_slot;
        count_q <= count_q + 1'b1;
      end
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
      .lead_i          (gather_grant ? gather_lead_q : sweep_lead_q),
      .gather_item_i   (gather_item_q),
      .gather_back_i   (gather_back),
      .sweep_detail_i  (sweep_detail),
      .sweep_level_i   (sweep_level),
      .sweep_position_i(sweep_position_q),
      .read_data_i     (read_data_i),
      .occupied_i      (occupied_q),
      .fresh_i         (fresh_q),
      .rel_i           (rel_q),
      .new_slot_i      (new_slot_q),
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
        .pre_i          (pre_q[slot]),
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

  // Post pipeline: the read data of a coefficient arrives in the stage cycle
  assign read_coef = coef_t'(read_data_i[CoefLsb+:CoefWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_read_q <= 1'b0;
      stage_slot_q <= '0;
      stage_index_q <= '0;
      stage_value_q <= '0;
      post_valid_q <= 1'b0;
      post_q <= '0;
    end else if (clear_i) begin
      stage_valid_q <= 1'b0;
      stage_read_q <= 1'b0;
      post_valid_q <= 1'b0;
      post_q <= '0;
    end else begin
      stage_valid_q <= walk_due && walk_advance;
      if (walk_due && walk_advance) begin
        stage_read_q  <= walk_read;
        stage_slot_q  <= walk_slot;
        stage_index_q <= walk_index_q;
        stage_value_q <= walk_value;
      end
      post_valid_q <= stage_valid_q;
      if (stage_valid_q) begin
        post_q.slot <= stage_slot_q;
        post_q.feature <= stage_index_q;
        post_q.value <= stage_read_q ? saturate(read_coef) : stage_value_q;
      end
    end
  end

  // Hold the allocation message between strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_hold_q <= '0;
    end else if (clear_i) begin
      alloc_hold_q <= '0;
    end else if (alloc_strobe) begin
      alloc_hold_q <= alloc_o;
    end
  end

  assign alloc_valid_o = alloc_strobe;
  always_comb begin
    alloc_o = alloc_hold_q;
    if (alloc_strobe) begin
      alloc_o.slot = free_slot;
      alloc_o.bank = alloc_bank_i;
      alloc_o.model_valid = alloc_model_valid_i;
    end
  end

  // Send beat records and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      beat_count_q <= '0;
      overflow_count_q <= '0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      beat_count_q <= '0;
      overflow_count_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      beat_valid_q <= release_now;
      if (release_now) begin
        beat_q.tick <= fiducial_q[release_slot].tick;
        beat_q.class_id <= verdict_q[release_slot].class_id;
        beat_q.score <= verdict_q[release_slot].score;
        beat_q.margin <= verdict_q[release_slot].margin;
        beat_q.version <= verdict_q[release_slot].version;
        beat_q.pre_rr <= pre_rr_q[release_slot];
        beat_q.post_rr <= post_rr_q[release_slot];
        beat_q.average_rr <= average_rr_q[release_slot];
        beat_q.quality <= quality[release_slot];
        beat_q.search_back <= fiducial_q[release_slot].search_back;
        beat_q.late <= fiducial_q[release_slot].late;
        beat_q.pacer <= fiducial_q[release_slot].pacer;
        beat_q.settling <= fiducial_q[release_slot].settling;
        beat_q.fraction <= fiducial_q[release_slot].fraction;
        beat_q.no_model <= verdict_q[release_slot].no_model;
        beat_q.pause <= pause_flag_q[release_slot];
      end
      if (alloc_strobe) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      overflow_q <= (phase_q == PhaseAllocate) && take_q && !free_found;
      if ((phase_q == PhaseAllocate) && take_q && !free_found && (overflow_count_q != '1)) begin
        overflow_count_q <= overflow_count_q + 1'b1;
      end
    end
  end

  // Mark banks held by beats in flight
  always_comb begin
    bank_busy_o = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (occupied_q[slot]) bank_busy_o[bank_q[slot]] = 1'b1;
    end
  end

  assign post_valid_o = post_valid_q;
  assign post_o = post_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign beat_count_o = beat_count_q;
  assign slot_overflow_count_o = overflow_count_q;
  assign slot_overflow_o = overflow_q;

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
    fiducial_valid_i |-> !fiducial_pending_q);

  a_fiducial_order :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    fiducial_valid_i && seen_fiducial_q |-> fiducial_i.tick > last_fiducial_q);

  a_fiducial_not_ahead :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    (phase_q == PhaseAllocate) && take_q |-> take_fiducial_q.tick <= work_tick_q);

  a_free_slot :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    (phase_q == PhaseAllocate) && take_q |-> free_found);

  a_static_before_next_beat :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    walk_due && walk_static |-> 32'(walk_order_q) == 32'(count_q) - 1);

  a_verdict_slot :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    verdict_valid_i |-> occupied_q[verdict_i.slot] && !verdict_done_q[verdict_i.slot]);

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

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!checking_q) 32'(count_q) == 32'($countones(
      occupied_q
  )));

  a_feature_count :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    (phase_q == PhaseWalk) |-> 32'(walk_count) <= Features);

  a_overflow_zero :
  assert property (@(posedge clk_i) disable iff (!checking_q) slot_overflow_count_o == '0);
`endif

endmodule
