// Roblin-ECG register file

module rbl_regs
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = rbl_pkg::apb_req_t,
    parameter type apb_rsp_t = rbl_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    input  logic     tick_i,
    output reg2hw_t  reg2hw_o,
    input  hw2reg_t  hw2reg_i,
    output logic     irq_o
);

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned RingSelectWidth = 2;
  localparam int unsigned WriteBurstsWidth = 4;

  typedef logic [AddrWidth-1:0] addr_t;

  // Register offsets
  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrCtrl = 12'h004;
  localparam addr_t AddrStatus = 12'h008;
  localparam addr_t AddrTimeLo = 12'h010;
  localparam addr_t AddrTimeHi = 12'h014;
  localparam addr_t AddrIrqStatus = 12'h020;
  localparam addr_t AddrIrqEnable = 12'h024;
  localparam addr_t AddrBeatCount = 12'h030;
  localparam addr_t AddrSlotOverflow = 12'h034;
  localparam addr_t AddrSearchBack = 12'h038;
  localparam addr_t AddrSearchBackDrop = 12'h03C;
  localparam addr_t AddrCondSelect = 12'h040;
  localparam addr_t AddrCondCommit = 12'h044;
  localparam addr_t AddrCondCoefIndex = 12'h048;
  localparam addr_t AddrCondCoefData = 12'h04C;
  localparam addr_t AddrBeatShift = 12'h050;
  localparam addr_t AddrLeadOffDebounce = 12'h060;
  localparam addr_t AddrRunLimit = 12'h064;
  localparam addr_t AddrFlatThreshold = 12'h068;
  localparam addr_t AddrNoiseThreshold = 12'h06C;
  localparam addr_t AddrQuality = 12'h070;
  localparam addr_t AddrRsyncDelay = 12'h080;
  localparam addr_t AddrRsyncWidth = 12'h084;
  localparam addr_t AddrRefractory = 12'h088;
  localparam addr_t AddrPause = 12'h08C;
  localparam addr_t AddrLeadEnable = 12'h090;
  localparam addr_t AddrPreFiducial = 12'h0A0;
  localparam addr_t AddrModelAddr = 12'h0C0;
  localparam addr_t AddrModelLoad = 12'h0C4;
  localparam addr_t AddrModelStatus = 12'h0C8;
  localparam addr_t AddrModelPending = 12'h0CC;
  localparam addr_t AddrWriteBursts = 12'h160;
  localparam addr_t AddrPacerCtrl = 12'h180;
  localparam addr_t AddrPacerSlope = 12'h184;
  localparam addr_t AddrPacerWidth = 12'h188;
  localparam addr_t AddrPacerBlank = 12'h18C;
  localparam addr_t AddrPacerCount = 12'h190;
  localparam addr_t AddrEventEnable = 12'h1A0;
  localparam addr_t AddrHeartRateInterval = 12'h1A4;
  localparam addr_t AddrRunLength = 12'h1A8;
  localparam addr_t AddrBigeminyLength = 12'h1AC;
  localparam addr_t AddrHeartRate = 12'h1B0;
  localparam addr_t AddrEventDrops = 12'h1B4;
  localparam addr_t AddrSnippetPolicy = 12'h1C0;
  localparam addr_t AddrSnippetRequest = 12'h1C4;
  localparam addr_t AddrSnippetTruncated = 12'h1C8;

  // Ring register block, 0x100 + 0x20 per ring
  localparam logic [3:0] RingPage = 4'h1;

  typedef enum logic [2:0] {
    RingCtrl   = 3'd0,
    RingBase   = 3'd1,
    RingSize   = 3'd2,
    RingHead   = 3'd3,
    RingTail   = 3'd4,
    RingDrops  = 3'd5,
    RingFailed = 3'd6,
    RingError  = 3'd7
  } ring_reg_e;

  // Reset values
  localparam logic [31:0] BlockId = 32'h5242_4C01;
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
  localparam logic [3:0] WriteBurstsReset = 4'(Cfg.WriteBursts);

  localparam logic [23:0] FlatThresholdReset = 24'h00_2000;
  localparam logic [31:0] NoiseThresholdReset = 32'h0006_0000;

  typedef enum logic [1:0] {
    SoftIdle,
    SoftDrain,
    SoftClear
  } soft_state_e;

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
  logic active_q;
  logic access;
  logic [2:0] unused_pprot;
  logic read_access;
  logic write_access;
  logic full_strobe;
  logic [31:0] write_data;

  logic mapped;
  logic writable;
  logic refused;
  logic error;
  logic write_ok;
  logic [31:0] read_data;

  logic ring_page;
  logic [RingSelectWidth-1:0] ring_select;
  ring_reg_e ring_reg;
  logic ring_hit;

  logic run_q;
  soft_state_e soft_state_q;
  soft_state_e soft_state_d;
  logic soft_busy;
  logic soft_done;

  tick_t timebase_q;
  logic [TickWidth-33:0] time_high_q;

  logic [IrqWidth-1:0] irq_status_q;
  logic [IrqWidth-1:0] irq_enable_q;
  logic [IrqWidth-1:0] irq_set;
  logic [IrqWidth-1:0] irq_clear;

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
  logic [7:0] pre_fiducial_q;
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

  logic [NumRings-1:0] ring_enable_q;
  logic [NumRings-1:0][31:2] ring_base_q;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_size_q;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_tail_q;
  logic [NumRings-1:0] ring_drops_clear_q;
  logic [NumRings-1:0] ring_failed_clear_q;
  logic [NumRings-1:0] ring_error_clear_q;

  // Decode the access phase
  assign address = apb_req_i.paddr;
  assign access = active_q & apb_req_i.psel & apb_req_i.penable;
  assign unused_pprot = apb_req_i.pprot;

  // Hold the port off until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end
  assign read_access = access & !apb_req_i.pwrite;
  assign write_access = access & apb_req_i.pwrite;
  assign full_strobe = (apb_req_i.pstrb == 4'hF);
  assign write_data = apb_req_i.pwdata;

  assign ring_page = (address[AddrWidth-1:8] == RingPage) && (address[1:0] == 2'b00);
  assign ring_select = address[6:5];
  assign ring_reg = ring_reg_e'(address[4:2]);
  assign ring_hit = ring_page && (address[7] == 1'b0) && (32'(ring_select) < NumRings);

  assign soft_busy = (soft_state_q != SoftIdle);

  // Select read data, access type and refusals
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b1;
    refused = 1'b0;

    unique case (address)
      AddrId: begin
        read_data = BlockId;
        writable  = 1'b0;
      end
      AddrCtrl: begin
        read_data[0] = run_q;
        read_data[1] = soft_busy;
      end
      AddrStatus: begin
        read_data[0] = soft_busy;
        read_data[1] = hw2reg_i.cond_commit_pending;
        read_data[2] = hw2reg_i.model_loading;
        read_data[3] = hw2reg_i.model_pending;
        read_data[4] = hw2reg_i.model_valid;
        read_data[5] = hw2reg_i.model_bank;
        writable = 1'b0;
      end
      AddrTimeLo: begin
        read_data = timebase_q[31:0];
        writable  = 1'b0;
      end
      AddrTimeHi: begin
        read_data[TickWidth-33:0] = time_high_q;
        writable = 1'b0;
      end
      AddrIrqStatus: begin
        read_data[IrqWidth-1:0] = irq_status_q;
      end
      AddrIrqEnable: begin
        read_data[IrqWidth-1:0] = irq_enable_q;
      end
      AddrBeatCount: begin
        read_data = hw2reg_i.beat_count;
        writable  = 1'b0;
      end
      AddrSlotOverflow: begin
        read_data[15:0] = hw2reg_i.slot_overflow_count;
        writable = 1'b0;
      end
      AddrSearchBack: begin
        read_data[15:0] = hw2reg_i.search_back_count;
        writable = 1'b0;
      end
      AddrSearchBackDrop: begin
        read_data[15:0] = hw2reg_i.search_back_drop_count;
        writable = 1'b0;
      end
      AddrCondSelect: begin
        read_data[6:0] = cond_select_q & 7'h77;
        refused = hw2reg_i.cond_commit_pending;
      end
      AddrCondCommit: begin
        refused = hw2reg_i.cond_commit_pending;
      end
      AddrCondCoefIndex: begin
        read_data[7:0] = cond_coef_index_q;
      end
      AddrCondCoefData: begin
        read_data = hw2reg_i.cond_coef_data;
        refused   = hw2reg_i.cond_commit_pending;
      end
      AddrBeatShift: begin
        read_data[3:0] = beat_shift_q;
      end
      AddrLeadOffDebounce: begin
        read_data[7:0] = lead_off_debounce_q;
      end
      AddrRunLimit: begin
        read_data[15:0] = run_limit_q;
      end
      AddrFlatThreshold: begin
        read_data[23:0] = flat_threshold_q;
      end
      AddrNoiseThreshold: begin
        read_data = noise_threshold_q;
      end
      AddrQuality: begin
        read_data[4*NumLeads-1:0] = hw2reg_i.quality;
        writable = 1'b0;
      end
      AddrRsyncDelay: begin
        read_data[5:0] = rsync_delay_q;
      end
      AddrRsyncWidth: begin
        read_data[7:0] = rsync_width_q;
      end
      AddrRefractory: begin
        read_data[11:0] = refractory_q;
      end
      AddrPause: begin
        read_data[11:0] = pause_q;
      end
      AddrLeadEnable: begin
        read_data[NumLeads-1:0] = lead_enable_q;
      end
      AddrPreFiducial: begin
        read_data[7:0] = pre_fiducial_q;
      end
      AddrModelAddr: begin
        read_data[31:2] = model_address_q;
      end
      AddrModelLoad: begin
        refused = hw2reg_i.model_loading;
      end
      AddrModelStatus: begin
        read_data[0] = hw2reg_i.model_loading;
        read_data[1] = hw2reg_i.model_pending;
        read_data[2] = hw2reg_i.model_valid;
        read_data[3] = hw2reg_i.model_bank;
        read_data[11:8] = hw2reg_i.model_reason;
        read_data[31:16] = hw2reg_i.model_version;
        writable = 1'b0;
      end
      AddrModelPending: begin
        read_data[15:0] = hw2reg_i.model_pending_version;
        writable = 1'b0;
      end
      AddrWriteBursts: begin
        read_data[WriteBurstsWidth-1:0] = write_bursts_q;
      end
      AddrPacerCtrl: begin
        read_data[0] = pacer_enable_q;
      end
      AddrPacerSlope: begin
        read_data[15:0] = pacer_slope_q;
      end
      AddrPacerWidth: begin
        read_data[7:0]  = pacer_width_min_q;
        read_data[15:8] = pacer_width_max_q;
      end
      AddrPacerBlank: begin
        read_data[7:0] = pacer_blank_q;
      end
      AddrPacerCount: begin
        read_data = hw2reg_i.pacer_count;
        writable  = 1'b0;
      end
      AddrEventEnable: begin
        read_data[NumEventKinds-1:0] = event_enable_q;
      end
      AddrHeartRateInterval: begin
        read_data[7:0] = heart_rate_interval_q;
      end
      AddrRunLength: begin
        read_data[7:0] = run_length_q;
      end
      AddrBigeminyLength: begin
        read_data[7:0] = bigeminy_length_q;
      end
      AddrHeartRate: begin
        read_data[15:0] = hw2reg_i.heart_rate;
        writable = 1'b0;
      end
      AddrEventDrops: begin
        read_data[15:0] = hw2reg_i.event_drop_count;
        writable = 1'b0;
      end
      AddrSnippetPolicy: begin
        read_data[NumClasses-1:0] = snippet_class_mask_q;
        read_data[15:8] = snippet_every_q;
      end
      AddrSnippetRequest: begin
      end
      AddrSnippetTruncated: begin
        read_data[15:0] = hw2reg_i.snippet_truncated_count;
        writable = 1'b0;
      end
      default: begin
        mapped = ring_hit;
        if (ring_hit) begin
          unique case (ring_reg)
            RingCtrl: begin
              read_data[0] = ring_enable_q[ring_select];
            end
            RingBase: begin
              read_data[31:2] = ring_base_q[ring_select];
              refused = ring_enable_q[ring_select];
            end
            RingSize: begin
              read_data[RingIndexWidth-1:0] = ring_size_q[ring_select];
              refused = ring_enable_q[ring_select];
            end
            RingHead: begin
              read_data[RingIndexWidth-1:0] = hw2reg_i.ring_head[ring_select];
              writable = 1'b0;
            end
            RingTail: begin
              read_data[RingIndexWidth-1:0] = ring_tail_q[ring_select];
              refused = (write_data[RingIndexWidth-1:0] >= ring_size_q[ring_select]);
            end
            RingDrops: begin
              read_data = hw2reg_i.ring_drops[ring_select];
            end
            RingFailed: begin
              read_data = hw2reg_i.ring_failed[ring_select];
            end
            RingError: begin
              read_data[31] = hw2reg_i.ring_error_valid[ring_select];
              read_data[RingIndexWidth-1:0] = hw2reg_i.ring_error_index[ring_select];
            end
            default: begin
              mapped = 1'b0;
            end
          endcase
        end
      end
    endcase
  end

  assign error = access & (!mapped | (apb_req_i.pwrite & (!writable | !full_strobe | refused)));
  assign write_ok = write_access & !error;

  // APB response
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = access;
    apb_rsp_o.pslverr = error;
    apb_rsp_o.prdata = (read_access & !error) ? read_data : '0;
  end

  // Timebase and its latched upper half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_q  <= '0;
      time_high_q <= '0;
    end else begin
      if (tick_i) begin
        timebase_q <= timebase_q + 1'b1;
      end
      if (read_access && address == AddrTimeLo) begin
        time_high_q <= timebase_q[TickWidth-1:32];
      end
    end
  end

  // Soft reset sequence
  always_comb begin
    soft_state_d = soft_state_q;
    unique case (soft_state_q)
      SoftIdle: begin
        if (write_ok && address == AddrCtrl && write_data[1]) begin
          soft_state_d = SoftDrain;
        end
      end
      SoftDrain: begin
        if (hw2reg_i.drained) begin
          soft_state_d = SoftClear;
        end
      end
      SoftClear: begin
        soft_state_d = SoftIdle;
      end
      default: begin
        soft_state_d = SoftIdle;
      end
    endcase
  end

  assign soft_done = (soft_state_q == SoftClear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_state_q <= SoftIdle;
    end else begin
      soft_state_q <= soft_state_d;
    end
  end

  // Interrupt status and enable
  always_comb begin
    irq_set = hw2reg_i.irq_event;
    irq_set[IrqSoftResetDone] = soft_done;
    irq_clear = '0;
    if (write_ok && address == AddrIrqStatus) begin
      irq_clear = write_data[IrqWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_ok && address == AddrIrqEnable) begin
        irq_enable_q <= write_data[IrqWidth-1:0];
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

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
      pre_fiducial_q <= PreFiducialReset;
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
          rsync_width_q <= 8'(clamp(32'(write_data[7:0]), 1, 255));
        end
        AddrRefractory: begin
          refractory_q <= 12'(clamp(32'(write_data[11:0]), RefractoryFloor, 4095));
        end
        AddrPause: begin
          pause_q <= 12'(clamp(32'(write_data[11:0]), PauseMin, PauseMax));
        end
        AddrLeadEnable: lead_enable_q <= write_data[NumLeads-1:0];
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

  // Ring registers
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    logic ring_write;

    assign ring_write = write_ok && ring_hit && (32'(ring_select) == ring);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_enable_q[ring] <= 1'b0;
        ring_base_q[ring] <= '0;
        ring_size_q[ring] <= '0;
        ring_tail_q[ring] <= '0;
        ring_drops_clear_q[ring] <= 1'b0;
        ring_failed_clear_q[ring] <= 1'b0;
        ring_error_clear_q[ring] <= 1'b0;
      end else begin
        ring_drops_clear_q[ring]  <= ring_write && (ring_reg == RingDrops);
        ring_failed_clear_q[ring] <= ring_write && (ring_reg == RingFailed);
        ring_error_clear_q[ring]  <= ring_write && (ring_reg == RingError) && write_data[31];

        if (ring_write) begin
          unique case (ring_reg)
            RingCtrl: begin
              ring_enable_q[ring] <= write_data[0];
              if (write_data[0] && !ring_enable_q[ring]) begin
                ring_tail_q[ring] <= '0;
              end
            end
            RingBase: ring_base_q[ring] <= write_data[31:2];
            RingSize: ring_size_q[ring] <= write_data[RingIndexWidth-1:0];
            RingTail: ring_tail_q[ring] <= write_data[RingIndexWidth-1:0];
            default:  ;
          endcase
        end
      end
    end
  end

  // Register fields to units
  always_comb begin
    reg2hw_o = '0;
    reg2hw_o.run = run_q;
    reg2hw_o.drain = soft_busy;
    reg2hw_o.clear = soft_done;
    reg2hw_o.timebase = timebase_q;
    reg2hw_o.cond_select = cond_select_q;
    reg2hw_o.cond_select_write = cond_select_write_q;
    reg2hw_o.cond_coef_index = cond_coef_index_q;
    reg2hw_o.cond_coef_data = cond_coef_data_q;
    reg2hw_o.cond_coef_write = cond_coef_write_q;
    reg2hw_o.cond_commit = cond_commit_q;
    reg2hw_o.beat_shift = beat_shift_q;
    reg2hw_o.lead_off_debounce = lead_off_debounce_q;
    reg2hw_o.run_limit = run_limit_q;
    reg2hw_o.flat_threshold = flat_threshold_q;
    reg2hw_o.noise_threshold = noise_threshold_q;
    reg2hw_o.rsync_delay = rsync_delay_q;
    reg2hw_o.rsync_width = rsync_width_q;
    reg2hw_o.refractory = refractory_q;
    reg2hw_o.pause = pause_q;
    reg2hw_o.lead_enable = lead_enable_q;
    reg2hw_o.pre_fiducial = pre_fiducial_q;
    reg2hw_o.model_address = {model_address_q, 2'b00};
    reg2hw_o.model_load = model_load_q;
    reg2hw_o.ring_enable = ring_enable_q;
    for (int ring = 0; ring < NumRings; ring++) begin
      reg2hw_o.ring_base[ring] = {ring_base_q[ring], 2'b00};
    end
    reg2hw_o.ring_size = ring_size_q;
    reg2hw_o.ring_tail = ring_tail_q;
    reg2hw_o.ring_drops_clear = ring_drops_clear_q;
    reg2hw_o.ring_failed_clear = ring_failed_clear_q;
    reg2hw_o.ring_error_clear = ring_error_clear_q;
    reg2hw_o.write_bursts = write_bursts_q;
    reg2hw_o.pacer_enable = pacer_enable_q;
    reg2hw_o.pacer_slope = pacer_slope_q;
    reg2hw_o.pacer_width_min = pacer_width_min_q;
    reg2hw_o.pacer_width_max = pacer_width_max_q;
    reg2hw_o.pacer_blank = pacer_blank_q;
    reg2hw_o.event_enable = event_enable_q;
    reg2hw_o.heart_rate_interval = heart_rate_interval_q;
    reg2hw_o.run_length = run_length_q;
    reg2hw_o.bigeminy_length = bigeminy_length_q;
    reg2hw_o.snippet_class_mask = snippet_class_mask_q;
    reg2hw_o.snippet_every = snippet_every_q;
    reg2hw_o.snippet_request = snippet_request_q;
  end

  // Assertions
`ifndef SYNTHESIS
  a_ready_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  a_error_only_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);

  a_error_keeps_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error |=> $stable(
      ring_base_q
  ) && $stable(
      ring_size_q
  ) && $stable(
      ring_tail_q
  ) && $stable(
      irq_enable_q
  ) && $stable(
      run_q
  ) && !cond_commit_q && !model_load_q);

  a_clear_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg2hw_o.clear |=> !reg2hw_o.clear);

  a_clear_inside_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg2hw_o.clear |-> reg2hw_o.drain);

  a_clear_after_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      reg2hw_o.clear
  ) |-> $past(
      hw2reg_i.drained
  ));

  a_pulses_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cond_commit_q |=> !cond_commit_q) and (model_load_q |=> !model_load_q)
    and (snippet_request_q |=> !snippet_request_q));

  a_timebase_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timebase_q == $past(
      timebase_q
  ) + TickWidth'($past(
      tick_i
  )));

  a_tail_below_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_ok && ring_hit && ring_reg == RingTail
    |-> write_data[RingIndexWidth-1:0] < ring_size_q[ring_select]);

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));
`endif

endmodule
