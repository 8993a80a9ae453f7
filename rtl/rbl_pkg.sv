// Roblin-ECG shared definitions

package rbl_pkg;

  // Configuration
  typedef struct packed {
    int unsigned Leads;
    int unsigned WindowTicks;
    int unsigned HistoryDepth;
    int unsigned Slots;
    int unsigned MaxTrees;
    int unsigned LaneNodes;
    int unsigned MaxFeatures;
    int unsigned BeatFifoDepth;
    int unsigned EventFifoDepth;
    int unsigned WriteBursts;
    int unsigned ReadBursts;
  } rbl_cfg_t;

  localparam rbl_cfg_t DefaultCfg = '{
      Leads: 3,
      WindowTicks: 256,
      HistoryDepth: 4096,
      Slots: 3,
      MaxTrees: 64,
      LaneNodes: 2112,
      MaxFeatures: 64,
      BeatFifoDepth: 4,
      EventFifoDepth: 4,
      WriteBursts: 4,
      ReadBursts: 2
  };

  // Fixed widths
  localparam int unsigned NumLeads = 3;
  localparam int unsigned TickWidth = 48;
  localparam int unsigned SampleWidth = 24;
  localparam int unsigned BeatSampleWidth = 16;
  localparam int unsigned CicWidth = 22;
  localparam int unsigned FeatureWidth = 16;
  localparam int unsigned FeatureIndexWidth = 6;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned NumClasses = 5;
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned ScoreWidth = 16;
  localparam int unsigned VersionWidth = 16;
  localparam int unsigned TreeIndexWidth = 6;
  localparam int unsigned NodeIndexWidth = 12;
  localparam int unsigned NodeWidth = 32;
  localparam int unsigned CoefWidth = 19;
  localparam int unsigned HistoryWordWidth = 39;
  localparam int unsigned HistoryAddrWidth = 12;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned NumRings = 3;
  localparam int unsigned IrqWidth = 12;

  // Schedule
  localparam int unsigned ModClockDivide = 16;
  localparam int unsigned CyclesPerTick = 8192;

  // Decimator filter lengths and the timing branch, delays in ticks per mains setting (50, 60 Hz)
  localparam int unsigned CicDecimation = 32;
  localparam int unsigned FirDecimation = 4;
  localparam int unsigned FirStage1Taps = 31;
  localparam int unsigned FirStage2Taps = 63;
  localparam int unsigned TimingTaps = 21;
  localparam int unsigned TimingDelay[2] = '{(TimingTaps - 1) / 2, (TimingTaps - 1) / 2};

  // Pacer blanking offsets from the decimator kernel, in 16 kHz samples
  localparam int unsigned SamplesPerTick = FirDecimation * FirDecimation;
  localparam int unsigned DecimatorCentre =
      (FirStage1Taps - 1) / 2 + (FirStage2Taps - 1) / 2 * FirDecimation;
  localparam int unsigned PacerKernelReach = 86;
  localparam int unsigned PacerOnsetLead = 3;

  // Pacer pulse excision delay line in front of the FIR stages, in 16 kHz samples, and the sample
  // numbers that the pacer detector and the decimator exchange, modulo 128
  localparam int unsigned ExcisionDepth = 64;
  localparam int unsigned SpanIndexWidth = 7;

  // Pacer blanking offsets in ticks after the mark's tick
  localparam int unsigned PacerBlankStart =
      (DecimatorCentre + ExcisionDepth - PacerKernelReach - PacerOnsetLead) / SamplesPerTick;
  localparam int unsigned PacerTimingExtra = TimingTaps - 1;

  // Pacer detector constants, in 16 kHz samples
  localparam int unsigned PacerRailLevel = 1 << (CicWidth - 3);
  localparam int unsigned PacerGuardSamples = 64;
  localparam int unsigned PacerGatherSamples = 3;
  localparam int unsigned PacerHoldoffSamples = 48;
  localparam int unsigned PacerWidthMaxLimit = 40;
  localparam int unsigned PacerSettleSamples = 4;

  // Pacer noise threshold, a multiple of the mean |difference| over a short and a long span
  localparam int unsigned PacerNoiseShortShift = 5;
  localparam int unsigned PacerNoiseLongShift = 7;
  localparam int unsigned PacerNoiseMultiple = 7;

  // A mark is final at least PacerSettleSamples + 1 samples after its onset, so its window can
  // arrive up to 122 samples and 285 cycles before its first tick, while the latest window's last
  // ticks are still on their way. Windows merge across gaps shorter than this plus one tick.
  localparam int unsigned PacerMergeTicks =
      (SamplesPerTick * (PacerBlankStart + 1) - PacerSettleSamples - 1 + SamplesPerTick - 1)
      / SamplesPerTick + 1;

  // Pacer detector register reset values
  localparam logic PacerEnableDefault = 1'b1;
  localparam logic [15:0] PacerSlopeDefault = 16'd2200;
  localparam logic [7:0] PacerWidthMinDefault = 8'd2;
  localparam logic [7:0] PacerWidthMaxDefault = 8'd36;
  localparam logic [7:0] PacerBlankDefault = 8'd24;

  // Detector and beat timing, in ticks
  localparam int unsigned ConfirmTicks = 24;
  localparam int unsigned RsyncDelayMin = ConfirmTicks + 1;
  // Largest D that keeps the R-sync latency under 50 ms with margin for the apex error, counting the
  // excision delay line in half ticks
  localparam int unsigned RsyncDelayMax =
      (84 - 2 * ExcisionDepth / SamplesPerTick - TimingTaps) / 2 - 2;
  localparam int unsigned RsyncWidthMax = 191;
  localparam int unsigned FitHalf = 6;
  localparam int unsigned RefractoryFloor = 198;
  localparam int unsigned PauseMin = 400;
  localparam int unsigned PauseMax = 3000;
  localparam int unsigned LearnTicksMin = 674;
  localparam int unsigned PreFiducialMin = 96;
  localparam int unsigned PreFiducialMax = 128;

  // Lead return: restore delay after the usable value returns, and the detector join rule
  localparam int unsigned RestoreDelay = 22;
  localparam int unsigned JoinTicks = 255;
  localparam int unsigned JoinWaitTicks = 4095;
  localparam int unsigned JoinQuietShift = 5;
  localparam logic [7:0] JoinQuietDefault = 8'd64;

  // Verdict budget
  localparam int unsigned VerdictBudget = 256;
  localparam int unsigned TreeOverhead = 32;
  localparam int unsigned MaxTreeDepth = 6;

  // Lifting finality delays, in ticks after the coefficient's own position
  localparam int unsigned DetailDelay[1:5] = '{1, 4, 10, 22, 46};
  localparam int unsigned ApproxDelay5 = 62;

  // Rhythm unit registers, resets and clamps
  localparam logic [4:0] RhythmEnableReset = 5'h1F;
  localparam logic [7:0] RhythmIntervalReset = 8'd60;
  localparam logic [7:0] RhythmRunLengthReset = 8'd3;
  localparam logic [7:0] RhythmBigeminyLengthReset = 8'd6;
  localparam int unsigned RhythmIntervalMin = 1;
  localparam int unsigned RhythmRunLengthMin = 2;
  localparam int unsigned RhythmBigeminyLengthMin = 4;
  localparam int unsigned RhythmEventSpacing = 8;

  // Quality flags that make a beat poor quality for the rhythm unit (lead-off, saturation)
  localparam logic [3:0] RhythmPoorQuality = 4'b0011;

  typedef logic [TickWidth-1:0] tick_t;
  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [BeatSampleWidth-1:0] beat_sample_t;
  typedef logic signed [FeatureWidth-1:0] feature_t;
  typedef logic signed [ScoreWidth-1:0] score_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [FeatureIndexWidth-1:0] feature_index_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [VersionWidth-1:0] version_t;
  typedef logic [NodeIndexWidth-1:0] node_index_t;
  typedef logic [NodeWidth-1:0] node_t;

  // Quality flags of one lead and tick
  typedef struct packed {
    logic noise;
    logic flat;
    logic saturation;
    logic lead_off;
  } quality_t;

  // Decimator to conditioning engine, one per tick
  typedef struct packed {
    sample_t [NumLeads-1:0] sample;
    logic [NumLeads-1:0] saturated;
  } dec_sample_t;

  // Decimator 16 kHz CIC output
  typedef struct packed {logic signed [NumLeads-1:0][CicWidth-1:0] value;} cic_sample_t;

  // Conditioning engine to signal quality, one per tick
  typedef struct packed {
    tick_t index;
    sample_t [NumLeads-1:0] sample;
    beat_sample_t [NumLeads-1:0] beat_sample;
    logic [NumLeads-1:0] saturated;
  } cond_sample_t;

  // Tick bus
  typedef struct packed {
    tick_t index;
    sample_t [NumLeads-1:0] sample;
    beat_sample_t [NumLeads-1:0] beat_sample;
    quality_t [NumLeads-1:0] quality;
  } tick_bus_t;

  // Sub-tick R apex position in clock cycles, -4096..4095 around the fiducial tick
  localparam int unsigned FractionWidth = 13;
  typedef logic signed [FractionWidth-1:0] fraction_t;

  // Detector to beat tracker
  typedef struct packed {
    tick_t tick;
    fraction_t fraction;
    logic search_back;
    logic late;
    logic pacer;
    logic settling;
  } fiducial_t;

  // Pacer detector to detector: inclusive tick range of one blanking window
  typedef struct packed {
    tick_t first;
    tick_t last;
  } blank_window_t;

  // Blanking window in the conditioned tick bus and in the timing branch
  typedef struct packed {
    blank_window_t energy;
    blank_window_t timing;
  } blank_t;

  // Pacer detector to rhythm unit, one per detected pulse
  typedef struct packed {
    tick_t tick;
    logic [3:0] phase;
    logic [NumLeads-1:0] leads;
  } pacer_mark_t;

  // Pacer detector to decimator, one cycle after a CIC strobe: the first hit of a mark with its
  // onset, and the emitted mark with its onset and last edge
  typedef logic [SpanIndexWidth-1:0] span_index_t;

  typedef struct packed {
    logic open;
    logic close;
    span_index_t onset;
    span_index_t last_edge;
  } pacer_span_t;

  // Excision line words, levels and tails
  localparam int unsigned ExcisionLevelWidth = 30;
  localparam int unsigned ExcisionTailWidth = 32;
  localparam int unsigned ExcisionWordLimit = 1 << (CicWidth - 2);

  typedef logic signed [CicWidth-1:0] excision_word_t;
  typedef logic signed [ExcisionLevelWidth-1:0] excision_level_t;
  typedef logic signed [ExcisionTailWidth-1:0] excision_tail_t;

  // Signed distance of two span sample numbers, modulo 128
  function automatic logic signed [SpanIndexWidth-1:0] ahead(span_index_t later,
                                                             span_index_t earlier);
    return $signed(later - earlier);
  endfunction

  // Clamp a level to a line word
  function automatic excision_word_t clamp_word(excision_level_t value);
    if (value > excision_level_t'(ExcisionWordLimit)) return excision_word_t'(ExcisionWordLimit);
    if (value < -excision_level_t'(ExcisionWordLimit)) return -excision_word_t'(ExcisionWordLimit);
    return excision_word_t'(value);
  endfunction

  // Magnitude of a tail, in the width of the tail, so the most negative value stays negative
  function automatic excision_tail_t tail_magnitude(excision_tail_t value);
    return value[ExcisionTailWidth-1] ? -value : value;
  endfunction

  // Beat tracker to tree engine
  typedef struct packed {
    slot_t slot;
    logic  bank;
    logic  model_valid;
  } alloc_t;

  typedef struct packed {
    slot_t slot;
    feature_index_t feature;
    feature_t value;
  } post_t;

  // Tree engine to beat tracker
  typedef struct packed {
    slot_t slot;
    class_t class_id;
    score_t [NumClasses-1:0] score;
    score_t margin;
    version_t version;
    logic no_model;
  } verdict_t;

  // Beat tracker to record writer and rhythm unit
  typedef struct packed {
    tick_t tick;
    class_t class_id;
    score_t [NumClasses-1:0] score;
    score_t margin;
    version_t version;
    logic [15:0] pre_rr;
    logic [15:0] post_rr;
    logic [15:0] average_rr;
    quality_t [NumLeads-1:0] quality;
    fraction_t fraction;
    logic search_back;
    logic late;
    logic pacer;
    logic settling;
    logic no_model;
    logic pause;
  } beat_t;

  // Rhythm and pacer units to record writer
  typedef enum logic [7:0] {
    EventHeartRate = 8'd1,
    EventPause = 8'd2,
    EventVentricularRun = 8'd3,
    EventBigeminy = 8'd4,
    EventPacer = 8'd5
  } event_kind_e;

  localparam int unsigned NumEventKinds = 5;

  typedef struct packed {
    event_kind_e kind;
    tick_t tick;
    logic [31:0] value;
  } event_t;

  // Model image
  localparam logic [31:0] ModelMagic = 32'h4D4C_4252;
  localparam logic [7:0] ModelFormat = 8'd1;

  typedef enum logic [3:0] {
    FeaturePreRr = 4'd0,
    FeaturePostRr = 4'd1,
    FeatureAverageRr = 4'd2,
    FeatureDetail = 4'd3,
    FeatureApprox = 4'd4,
    FeatureEnergy = 4'd5,
    FeatureQrsWidth = 4'd6,
    FeatureQrsAmplitude = 4'd7
  } feature_kind_e;

  typedef struct packed {
    logic [2:0] reserved_high;
    logic [4:0] shift;
    logic [7:0] position;
    logic [6:0] reserved_low;
    logic [2:0] level;
    logic [1:0] lead;
    logic [3:0] kind;
  } descriptor_t;

  typedef struct packed {
    logic lane;
    class_t class_id;
    node_index_t root;
    logic [7:0] reserved_low;
    logic [7:0] nodes;
  } tree_header_t;

  typedef struct packed {
    logic leaf;
    feature_index_t feature;
    logic [1:0] reserved;
    logic [6:0] right;
    feature_t threshold;
  } node_internal_t;

  typedef struct packed {
    logic leaf;
    logic [14:0] reserved;
    score_t score;
  } node_leaf_t;

  typedef enum logic [3:0] {
    LoadOk = 4'd0,
    LoadReadError = 4'd1,
    LoadBadHeader = 4'd2,
    LoadBadCounts = 4'd3,
    LoadBadDescriptor = 4'd4,
    LoadBadTreeTable = 4'd5,
    LoadBadChild = 4'd6,
    LoadTooDeep = 4'd7,
    LoadBadFeature = 4'd8,
    LoadUnclosed = 4'd9,
    LoadBadCrc = 4'd10,
    LoadOverBudget = 4'd11,
    LoadAborted = 4'd12
  } load_reason_e;

  // Record sizes in 32-bit words
  localparam int unsigned BeatRecordWords = 9;
  localparam int unsigned EventRecordWords = 4;
  localparam int unsigned SnippetHeaderWords = 4;
  localparam int unsigned SnippetSamples = 256;
  localparam int unsigned SnippetSampleWords = (NumLeads * SnippetSamples) / 2;
  localparam int unsigned SnippetRecordWords = SnippetHeaderWords + SnippetSampleWords + 1;
  localparam int unsigned SnippetFifoDepth = 32;

  // Interrupt bits
  typedef enum int unsigned {
    IrqBeatRecord = 0,
    IrqEventRecord = 1,
    IrqSnippetRecord = 2,
    IrqRingDrop = 3,
    IrqRingError = 4,
    IrqModelAccepted = 5,
    IrqModelRejected = 6,
    IrqModelSwapped = 7,
    IrqSlotOverflow = 8,
    IrqSearchBackDrop = 9,
    IrqSoftResetDone = 10,
    IrqCondCommitted = 11
  } irq_bit_e;

  // Register fields to units
  typedef struct packed {
    logic run;
    logic drain;
    logic clear;
    tick_t timebase;
    logic [6:0] cond_select;
    logic cond_select_write;
    logic [7:0] cond_coef_index;
    logic [31:0] cond_coef_data;
    logic cond_coef_write;
    logic cond_commit;
    logic [3:0] beat_shift;
    logic [7:0] lead_off_debounce;
    logic [15:0] run_limit;
    logic [23:0] flat_threshold;
    logic [31:0] noise_threshold;
    logic [5:0] rsync_delay;
    logic [7:0] rsync_width;
    logic [11:0] refractory;
    logic [11:0] pause;
    logic [NumLeads-1:0] lead_enable;
    logic [2*NumLeads-1:0] rsync_polarity;
    logic [11:0] learn_ticks;
    logic [7:0] join_quiet;
    logic [7:0] pre_fiducial;
    logic [31:0] model_address;
    logic model_load;
    logic [NumRings-1:0] ring_enable;
    logic [NumRings-1:0][31:0] ring_base;
    logic [NumRings-1:0][RingIndexWidth-1:0] ring_size;
    logic [NumRings-1:0][RingIndexWidth-1:0] ring_tail;
    logic [NumRings-1:0] ring_drops_clear;
    logic [NumRings-1:0] ring_failed_clear;
    logic [NumRings-1:0] ring_error_clear;
    logic [3:0] write_bursts;
    logic pacer_enable;
    logic [15:0] pacer_slope;
    logic [7:0] pacer_width_min;
    logic [7:0] pacer_width_max;
    logic [7:0] pacer_blank;
    logic [NumEventKinds-1:0] event_enable;
    logic [7:0] heart_rate_interval;
    logic [7:0] run_length;
    logic [7:0] bigeminy_length;
    logic [NumClasses-1:0] snippet_class_mask;
    logic [7:0] snippet_every;
    logic snippet_request;
  } reg2hw_t;

  // Unit status to registers
  typedef struct packed {
    logic drained;
    logic cond_commit_pending;
    logic [31:0] cond_coef_data;
    quality_t [NumLeads-1:0] quality;
    logic [31:0] beat_count;
    logic [15:0] slot_overflow_count;
    logic [15:0] search_back_count;
    logic [15:0] search_back_drop_count;
    logic [15:0] rsync_late_count;
    logic [NumLeads-1:0] lead_joined;
    logic [NumLeads-1:0][7:0] lead_restore_count;
    logic model_loading;
    logic model_pending;
    logic model_valid;
    logic model_bank;
    load_reason_e model_reason;
    version_t model_version;
    version_t model_pending_version;
    logic [NumRings-1:0][RingIndexWidth-1:0] ring_head;
    logic [NumRings-1:0][31:0] ring_drops;
    logic [NumRings-1:0][31:0] ring_failed;
    logic [NumRings-1:0] ring_error_valid;
    logic [NumRings-1:0][RingIndexWidth-1:0] ring_error_index;
    logic [NumRings-1:0] ring_busy;
    logic [IrqWidth-1:0] irq_event;
    logic [31:0] pacer_count;
    logic [15:0] heart_rate;
    logic [15:0] event_drop_count;
    logic [15:0] snippet_truncated_count;
  } hw2reg_t;

  // APB4 completer
  typedef struct packed {
    logic [11:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // AXI4 manager, one ID per channel
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 32;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [AxiAddrWidth-1:0] axi_addr_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;

  typedef struct packed {
    axi_id_t id;
    axi_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    logic [AxiDataWidth/8-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    axi_data_t data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

endpackage
