// Control and unit configuration registers

module rbl_regs_config
  import rbl_pkg::*;
  import rbl_regs_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  addr_t          address_i,
    input  logic           write_ok_i,
    input  logic    [31:0] write_data_i,
    output reg2hw_t        config_o
);

  localparam int unsigned WriteBurstsWidth = 4;

  // Reset values
  localparam logic [6:0] CondSelectReset = 7'h01;
  localparam logic [3:0] BeatShiftReset = 4'd8;
  localparam logic [7:0] LeadOffDebounceReset = 8'd16;
  localparam logic [15:0] RunLimitReset = 16'd64;
  localparam logic [5:0] RsyncDelayReset = 6'(RsyncDelayMin);
  localparam logic [7:0] RsyncWidthReset = 8'd10;
  localparam logic [11:0] RefractoryReset = 12'd200;
  localparam logic [11:0] PauseReset = 12'd2000;
  localparam logic [NumLeads-1:0] LeadEnableReset = '1;
  localparam logic [7:0] PreFiducialReset = 8'(PreFiducialMin);
  localparam logic [11:0] LearnTicksReset = 12'd2560;
  localparam logic [3:0] WriteBurstsReset = 4'(Cfg.WriteBursts);

  localparam logic [23:0] FlatThresholdReset = 24'h00_2000;
  localparam logic [31:0] NoiseThresholdReset = 32'h0006_0000;

  // Limit a written field to an inclusive range
  function automatic logic [31:0] clamp(logic [31:0] value, int unsigned low, int unsigned high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  addr_t address;
  logic write_ok;
  logic [31:0] write_data;

  logic run_q;
  logic [6:0] cond_select_q;
  logic cond_select_write_q;
  logic [7:0] cond_coef_index_q;
  logic [31:0] cond_coef_data_q;
  logic cond_coef_write_q;
  logic cond_commit_q;
  logic [3:0] beat_shift_q;
  logic [7:0] lead_off_debounce_q;
  logic [15:0] run_limit_q;
  logic [23:0] flat_threshold_q;
  logic [31:0] noise_threshold_q;
  logic [5:0] rsync_delay_q;
  logic [7:0] rsync_width_q;
  logic [11:0] refractory_q;
  logic [11:0] pause_q;
  logic [NumLeads-1:0] lead_enable_q;
  logic [2*NumLeads-1:0] rsync_polarity_q;
  logic [7:0] pre_fiducial_q;
  logic [11:0] learn_ticks_q;
  logic [7:0] join_quiet_q;
  logic [31:2] model_address_q;
  logic model_load_q;
  logic [WriteBurstsWidth-1:0] write_bursts_q;
  logic pacer_enable_q;
  logic [15:0] pacer_slope_q;
  logic [7:0] pacer_width_min_q;
  logic [7:0] pacer_width_max_q;
  logic [7:0] pacer_blank_q;
  logic [NumEventKinds-1:0] event_enable_q;
  logic [7:0] heart_rate_interval_q;
  logic [7:0] run_length_q;
  logic [7:0] bigeminy_length_q;
  logic [NumClasses-1:0] snippet_class_mask_q;
  logic [7:0] snippet_every_q;
  logic snippet_request_q;

  assign address = address_i;
  assign write_ok = write_ok_i;
  assign write_data = write_data_i;

  // Control and unit configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      cond_select_q <= CondSelectReset;
      cond_coef_index_q <= '0;
      cond_coef_data_q <= '0;
      beat_shift_q <= BeatShiftReset;
      lead_off_debounce_q <= LeadOffDebounceReset;
      run_limit_q <= RunLimitReset;
      flat_threshold_q <= FlatThresholdReset;
      noise_threshold_q <= NoiseThresholdReset;
      rsync_delay_q <= RsyncDelayReset;
      rsync_width_q <= RsyncWidthReset;
      refractory_q <= RefractoryReset;
      pause_q <= PauseReset;
      lead_enable_q <= LeadEnableReset;
      rsync_polarity_q <= '0;
      pre_fiducial_q <= PreFiducialReset;
      learn_ticks_q <= LearnTicksReset;
      join_quiet_q <= JoinQuietDefault;
      model_address_q <= '0;
      write_bursts_q <= WriteBurstsReset;
      pacer_enable_q <= PacerEnableDefault;
      pacer_slope_q <= PacerSlopeDefault;
      pacer_width_min_q <= PacerWidthMinDefault;
      pacer_width_max_q <= PacerWidthMaxDefault;
      pacer_blank_q <= PacerBlankDefault;
      event_enable_q <= RhythmEnableReset;
      heart_rate_interval_q <= RhythmIntervalReset;
      run_length_q <= RhythmRunLengthReset;
      bigeminy_length_q <= RhythmBigeminyLengthReset;
      snippet_class_mask_q <= '0;
      snippet_every_q <= '0;
    end else if (write_ok) begin
      unique case (address)
        AddrCtrl: run_q <= write_data[0];
        AddrCondSelect: cond_select_q <= write_data[6:0] & 7'h77;
        AddrCondCoefIndex: cond_coef_index_q <= write_data[7:0];
        AddrCondCoefData: cond_coef_data_q <= write_data;
        AddrBeatShift: beat_shift_q <= write_data[3:0];
        AddrLeadOffDebounce: lead_off_debounce_q <= write_data[7:0];
        AddrRunLimit: run_limit_q <= write_data[15:0];
        AddrFlatThreshold: flat_threshold_q <= write_data[23:0];
        AddrNoiseThreshold: noise_threshold_q <= write_data;
        AddrRsyncDelay: begin
          rsync_delay_q <= 6'(clamp(32'(write_data[5:0]), RsyncDelayMin, RsyncDelayMax));
        end
        AddrRsyncWidth: begin
          rsync_width_q <= 8'(clamp(32'(write_data[7:0]), 1, RsyncWidthMax));
        end
        AddrRefractory: begin
          refractory_q <= 12'(clamp(32'(write_data[11:0]), RefractoryFloor, 4095));
        end
        AddrPause: begin
          pause_q <= 12'(clamp(32'(write_data[11:0]), PauseMin, PauseMax));
        end
        AddrLeadEnable: lead_enable_q <= write_data[NumLeads-1:0];
        AddrRsyncPolarity: rsync_polarity_q <= write_data[2*NumLeads-1:0];
        AddrLearnTicks: begin
          learn_ticks_q <= 12'(clamp(32'(write_data[11:0]), LearnTicksMin, 4095));
        end
        AddrJoinQuiet: join_quiet_q <= write_data[7:0];
        AddrPreFiducial: begin
          pre_fiducial_q <= 8'(clamp(32'(write_data[7:0]), PreFiducialMin, PreFiducialMax));
        end
        AddrModelAddr: model_address_q <= write_data[31:2];
        AddrWriteBursts: begin
          write_bursts_q <= 4'(clamp(32'(write_data[3:0]), 1, Cfg.WriteBursts));
        end
        AddrPacerCtrl: pacer_enable_q <= write_data[0];
        AddrPacerSlope: pacer_slope_q <= write_data[15:0];
        AddrPacerWidth: begin
          pacer_width_min_q <= 8'(clamp(32'(write_data[7:0]), 1, 255));
          pacer_width_max_q <= 8'(clamp(32'(write_data[15:8]), 0, PacerWidthMaxLimit));
        end
        AddrPacerBlank: begin
          pacer_blank_q <= 8'(clamp(32'(write_data[7:0]), 1, 255));
        end
        AddrEventEnable: event_enable_q <= write_data[NumEventKinds-1:0];
        AddrHeartRateInterval: begin
          heart_rate_interval_q <= 8'(clamp(32'(write_data[7:0]), RhythmIntervalMin, 255));
        end
        AddrRunLength: begin
          run_length_q <= 8'(clamp(32'(write_data[7:0]), RhythmRunLengthMin, 255));
        end
        AddrBigeminyLength: begin
          bigeminy_length_q <= 8'(clamp(32'(write_data[7:0]), RhythmBigeminyLengthMin, 255));
        end
        AddrSnippetPolicy: begin
          snippet_class_mask_q <= write_data[NumClasses-1:0];
          snippet_every_q <= write_data[15:8];
        end
        default: ;
      endcase
    end
  end

  // Single-cycle write pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_select_write_q <= 1'b0;
      cond_coef_write_q <= 1'b0;
      cond_commit_q <= 1'b0;
      model_load_q <= 1'b0;
      snippet_request_q <= 1'b0;
    end else begin
      cond_select_write_q <= write_ok && (address == AddrCondSelect);
      cond_coef_write_q <= write_ok && (address == AddrCondCoefData);
      cond_commit_q <= write_ok && (address == AddrCondCommit) && write_data[0];
      model_load_q <= write_ok && (address == AddrModelLoad) && write_data[0];
      snippet_request_q <= write_ok && (address == AddrSnippetRequest) && write_data[0];
    end
  end

  // Register fields to units
  always_comb begin
    config_o = '0;
    config_o.run = run_q;
    config_o.cond_select = cond_select_q;
    config_o.cond_select_write = cond_select_write_q;
    config_o.cond_coef_index = cond_coef_index_q;
    config_o.cond_coef_data = cond_coef_data_q;
    config_o.cond_coef_write = cond_coef_write_q;
    config_o.cond_commit = cond_commit_q;
    config_o.beat_shift = beat_shift_q;
    config_o.lead_off_debounce = lead_off_debounce_q;
    config_o.run_limit = run_limit_q;
    config_o.flat_threshold = flat_threshold_q;
    config_o.noise_threshold = noise_threshold_q;
    config_o.rsync_delay = rsync_delay_q;
    config_o.rsync_width = rsync_width_q;
    config_o.refractory = refractory_q;
    config_o.pause = pause_q;
    config_o.lead_enable = lead_enable_q;
    config_o.rsync_polarity = rsync_polarity_q;
    config_o.learn_ticks = learn_ticks_q;
    config_o.join_quiet = join_quiet_q;
    config_o.pre_fiducial = pre_fiducial_q;
    config_o.model_address = {model_address_q, 2'b00};
    config_o.model_load = model_load_q;
    config_o.write_bursts = write_bursts_q;
    config_o.pacer_enable = pacer_enable_q;
    config_o.pacer_slope = pacer_slope_q;
    config_o.pacer_width_min = pacer_width_min_q;
    config_o.pacer_width_max = pacer_width_max_q;
    config_o.pacer_blank = pacer_blank_q;
    config_o.event_enable = event_enable_q;
    config_o.heart_rate_interval = heart_rate_interval_q;
    config_o.run_length = run_length_q;
    config_o.bigeminy_length = bigeminy_length_q;
    config_o.snippet_class_mask = snippet_class_mask_q;
    config_o.snippet_every = snippet_every_q;
    config_o.snippet_request = snippet_request_q;
  end

  // Assertions
`ifndef SYNTHESIS
  a_pulses_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cond_commit_q |=> !cond_commit_q) and (model_load_q |=> !model_load_q)
    and (snippet_request_q |=> !snippet_request_q));

  a_learn_ticks_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) learn_ticks_q >= 12'(LearnTicksMin));

  a_join_quiet_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_quiet_q != $past(
      join_quiet_q
  ) |-> $past(
      write_ok && address == AddrJoinQuiet
  ));

  a_pulses_follow_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cond_select_write_q || cond_coef_write_q || cond_commit_q || model_load_q || snippet_request_q
    |-> $past(
      write_ok
  ));
`endif

endmodule
