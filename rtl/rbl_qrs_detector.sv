// QRS detector

module rbl_qrs_detector
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          timing_valid_i,
    input  sample_t        [NumLeads-1:0] timing_i,
    input  logic                          timing_mains_60_i,
    input  logic                          tick_valid_i,
    input  tick_bus_t                     tick_i,
    input  logic           [NumLeads-1:0] usable_i,
    input  logic                          blank_valid_i,
    input  blank_t                        blank_i,
    input  logic           [NumLeads-1:0] lead_enable_i,
    input  polarity_mode_t                polarity_mode_i,
    input  rsync_delay_t                  rsync_delay_i,
    input  rsync_width_t                  rsync_width_i,
    input  period_t                       refractory_i,
    input  period_t                       pause_i,
    input  period_t                       learn_ticks_i,
    input  quiet_span_t                   join_quiet_i,
    output logic                          fiducial_valid_o,
    output fiducial_t                     fiducial_o,
    output tick_t                         watermark_o,
    output logic                          rsync_o,
    output event_count_t                  search_back_count_o,
    output event_count_t                  search_back_drop_count_o,
    output logic                          search_back_drop_o,
    output logic           [NumLeads-1:0] joined_o,
    output event_count_t                  late_count_o
);

  localparam int unsigned SmoothWidth = 38;
  localparam int unsigned PeakWidth = 27;
  localparam int unsigned LevelWidth = SmoothWidth - JoinQuietShift;
  localparam int unsigned ZeroWidth = 8;
  localparam int unsigned SinceWidth = 16;
  localparam int unsigned LineLength = RsyncDelayMax + FitHalf;
  localparam int unsigned LineIndexWidth = $clog2(LineLength);
  localparam int unsigned MinTickSpacing = 32;
  localparam int unsigned SpacingWidth = 6;
  localparam int unsigned ShortWidth = 16;

  typedef logic [SmoothWidth-1:0] level_t;
  typedef logic [PeakWidth-1:0] peak_t;
  typedef logic [ShortWidth-1:0] short_t;

  logic [NumLeads-1:0] in_use;

  // Front end, timing branch and fit
  logic front_done;
  level_t smooth;
  peak_t peak;
  logic [NumLeads-1:0] joined;
  sample_t [NumLeads-1:0] timing_sample;
  logic energy_blank;
  logic timing_blank;
  logic mains_60;
  logic zero_valid;
  logic [ZeroWidth-1:0] zero_low;
  logic [ZeroWidth-1:0] zero_high;
  logic [SinceWidth-1:0] since;
  change_count_t change_count;
  logic [LineIndexWidth-1:0] read_a;
  logic [LineIndexWidth-1:0] read_b;
  peak_t value_a;
  peak_t value_b;
  logic fit_busy;
  fraction_t fraction;

  // Span and search-back
  logic span_valid;
  peak_t span_value;
  short_t span_tick;
  logic held_valid;
  level_t held_stored;
  logic search_back;
  logic drop;
  logic pause_expiry;
  level_t held_energy;
  short_t held_tick;
  short_t elapsed;
  event_count_t search_back_count;
  event_count_t drop_count;

  // Levels and decision
  short_t now;
  logic eligible;
  logic track;
  logic settled;
  logic join_allowed;
  logic [LevelWidth-1:0] join_level;
  logic polarity_learn;
  logic polarity_vote;
  logic polarity_forget;
  logic learning;
  logic learn_end;
  logic open_now;
  logic decide;
  logic candidate_new;
  level_t candidate_energy;
  short_t report_tick;
  period_t pause;
  logic span_empty;
  logic fit_start;
  logic [LineIndexWidth-1:0] fit_age;
  logic report;
  fiducial_t result;
  logic fit;
  logic pulse;
  short_t rise_tick;
  logic watermark_valid;
  tick_t watermark;
  rsync_width_t width;

  // Beat-path samples and quality flags reach the detector only through usable_i
  logic unused_tick;
  assign unused_tick = ^{tick_i.beat_sample, tick_i.quality};

  // Lead selection
  assign in_use = usable_i & lead_enable_i;

  rbl_qrs_timing #(
      .PeakWidth (PeakWidth),
      .LineLength(LineLength)
  ) u_timing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .timing_valid_i   (timing_valid_i),
      .timing_i         (timing_i),
      .timing_mains_60_i(timing_mains_60_i),
      .blank_valid_i    (blank_valid_i),
      .blank_i          (blank_i),
      .tick_valid_i     (tick_valid_i),
      .tick_index_i     (tick_i.index),
      .step_i           (front_done),
      .peak_i           (peak),
      .read_a_i         (read_a),
      .read_b_i         (read_b),
      .timing_o         (timing_sample),
      .energy_blank_o   (energy_blank),
      .timing_blank_o   (timing_blank),
      .mains_60_o       (mains_60),
      .zero_valid_o     (zero_valid),
      .zero_low_o       (zero_low),
      .zero_high_o      (zero_high),
      .since_o          (since),
      .change_count_o   (change_count),
      .value_a_o        (value_a),
      .value_b_o        (value_b)
  );

  rbl_qrs_front u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .tick_valid_i   (tick_valid_i),
      .sample_i       (tick_i.sample),
      .timing_i       (timing_sample),
      .in_use_i       (in_use),
      .polarity_mode_i(polarity_mode_i),
      .track_i        (track),
      .settled_i      (settled),
      .energy_blank_i (energy_blank),
      .timing_blank_i (timing_blank),
      .join_allowed_i (join_allowed),
      .join_span_i    (join_quiet_i),
      .join_level_i   (join_level),
      .learn_end_i    (polarity_learn),
      .vote_i         (polarity_vote),
      .forget_i       (polarity_forget),
      .done_o         (front_done),
      .smooth_o       (smooth),
      .peak_o         (peak),
      .joined_o       (joined)
  );

  rbl_qrs_decision #(
      .SmoothWidth(SmoothWidth),
      .PeakWidth  (PeakWidth),
      .IndexWidth (LineIndexWidth)
  ) u_decision (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .tick_valid_i      (tick_valid_i),
      .tick_index_i      (tick_i.index),
      .rsync_delay_i     (rsync_delay_i),
      .rsync_width_i     (rsync_width_i),
      .refractory_i      (refractory_i),
      .pause_i           (pause_i),
      .learn_ticks_i     (learn_ticks_i),
      .join_quiet_i      (join_quiet_i),
      .energy_blank_i    (energy_blank),
      .mains_60_i        (mains_60),
      .zero_valid_i      (zero_valid),
      .zero_low_i        (zero_low),
      .zero_high_i       (zero_high),
      .since_i           (since),
      .change_count_i    (change_count),
      .step_i            (front_done),
      .smooth_i          (smooth),
      .joined_i          (joined),
      .peak_i            (peak),
      .span_valid_i      (span_valid),
      .span_value_i      (span_value),
      .span_tick_i       (span_tick),
      .held_valid_i      (held_valid),
      .held_stored_i     (held_stored),
      .search_back_i     (search_back),
      .pause_expiry_i    (pause_expiry),
      .held_energy_i     (held_energy),
      .held_tick_i       (held_tick),
      .elapsed_i         (elapsed),
      .now_o             (now),
      .eligible_o        (eligible),
      .track_o           (track),
      .settled_o         (settled),
      .join_allowed_o    (join_allowed),
      .join_level_o      (join_level),
      .polarity_learn_o  (polarity_learn),
      .polarity_vote_o   (polarity_vote),
      .polarity_forget_o (polarity_forget),
      .learning_o        (learning),
      .learn_end_o       (learn_end),
      .open_o            (open_now),
      .decide_o          (decide),
      .candidate_new_o   (candidate_new),
      .candidate_energy_o(candidate_energy),
      .report_tick_o     (report_tick),
      .pause_o           (pause),
      .span_empty_o      (span_empty),
      .fit_start_o       (fit_start),
      .fit_age_o         (fit_age),
      .report_o          (report),
      .fiducial_o        (result),
      .fit_o             (fit),
      .pulse_o           (pulse),
      .rise_tick_o       (rise_tick),
      .watermark_valid_o (watermark_valid),
      .watermark_o       (watermark),
      .width_o           (width)
  );

  rbl_qrs_fit #(
      .PeakWidth (PeakWidth),
      .IndexWidth(LineIndexWidth)
  ) u_fit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .start_i   (fit_start),
      .age_i     (fit_age),
      .read_a_o  (read_a),
      .read_b_o  (read_b),
      .value_a_i (value_a),
      .value_b_i (value_b),
      .busy_o    (fit_busy),
      .fraction_o(fraction)
  );

  rbl_qrs_span #(
      .PeakWidth(PeakWidth)
  ) u_span (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .step_i      (front_done),
      .now_i       (now),
      .eligible_i  (eligible),
      .peak_i      (peak),
      .zero_valid_i(zero_valid),
      .zero_low_i  (zero_low),
      .zero_high_i (zero_high),
      .empty_i     (span_empty),
      .span_valid_o(span_valid),
      .span_value_o(span_value),
      .span_tick_o (span_tick)
  );

  rbl_qrs_search #(
      .Cfg       (Cfg),
      .LevelWidth(SmoothWidth)
  ) u_search (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .step_i             (front_done),
      .now_i              (now),
      .learning_i         (learning),
      .learn_end_i        (learn_end),
      .open_i             (open_now),
      .decide_i           (decide),
      .candidate_new_i    (candidate_new),
      .candidate_energy_i (candidate_energy),
      .candidate_tick_i   (span_tick),
      .report_tick_i      (report_tick),
      .pause_i            (pause),
      .held_valid_o       (held_valid),
      .held_stored_o      (held_stored),
      .search_back_o      (search_back),
      .drop_o             (drop),
      .pause_expiry_o     (pause_expiry),
      .held_energy_o      (held_energy),
      .held_tick_o        (held_tick),
      .elapsed_o          (elapsed),
      .search_back_count_o(search_back_count),
      .drop_count_o       (drop_count)
  );

  rbl_qrs_output u_output (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .clear_i                 (clear_i),
      .tick_valid_i            (tick_valid_i),
      .step_i                  (front_done),
      .now_i                   (now),
      .report_i                (report),
      .fiducial_i              (result),
      .fit_i                   (fit),
      .pulse_i                 (pulse),
      .rise_tick_i             (rise_tick),
      .watermark_valid_i       (watermark_valid),
      .watermark_i             (watermark),
      .drop_i                  (drop),
      .fraction_i              (fraction),
      .fit_busy_i              (fit_busy),
      .width_i                 (width),
      .search_back_count_i     (search_back_count),
      .drop_count_i            (drop_count),
      .joined_i                (joined),
      .fiducial_valid_o        (fiducial_valid_o),
      .fiducial_o              (fiducial_o),
      .watermark_o             (watermark_o),
      .rsync_o                 (rsync_o),
      .search_back_count_o     (search_back_count_o),
      .search_back_drop_count_o(search_back_drop_count_o),
      .search_back_drop_o      (search_back_drop_o),
      .joined_o                (joined_o),
      .late_count_o            (late_count_o)
  );

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;
  logic [SpacingWidth-1:0] spacing_q;
  logic seen_q;
  tick_t last_index_q;

  assign assert_off = !rst_ni || clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      seen_q <= 1'b0;
      last_index_q <= '0;
    end else if (clear_i) begin
      seen_q <= 1'b0;
    end else if (tick_valid_i) begin
      spacing_q <= SpacingWidth'(1);
      seen_q <= 1'b1;
      last_index_q <= tick_i.index;
    end else if (spacing_q != '1) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i && seen_q |-> spacing_q >= SpacingWidth'(MinTickSpacing));

  a_tick_index_step :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i && seen_q |-> tick_i.index == last_index_q + 1'b1);

  a_expiry_idle :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && pause_expiry |-> !fit_busy && !rsync_o);

  // Check the end of every learning period, because a learning restart leaves the fit and R-sync
  // alone
  a_learn_end_idle :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && learn_end |-> !fit_busy && !rsync_o);
`endif

endmodule
