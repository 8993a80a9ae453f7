// Snippet policy and history reader

module rbl_snippet_reader
  import rbl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic  [      NumClasses-1:0] class_mask_i,
    input  logic  [                 7:0] every_i,
    input  logic                         request_i,
    input  logic  [                 7:0] pre_fiducial_i,
    input  logic                         tick_valid_i,
    input  tick_t                        tick_index_i,
    input  logic                         beat_valid_i,
    input  beat_t                        beat_i,
    input  logic  [                15:0] beat_sequence_i,
    output logic                         snippet_valid_o,
    input  logic                         snippet_accept_i,
    input  logic  [                15:0] snippet_sequence_i,
    output logic                         read_req_o,
    output logic  [                 1:0] read_lead_o,
    output logic  [HistoryAddrWidth-1:0] read_addr_o,
    input  logic                         read_gnt_i,
    input  logic                         read_rvalid_i,
    input  logic  [HistoryWordWidth-1:0] read_rdata_i,
    output logic                         word_valid_o,
    output logic  [                31:0] word_o,
    input  logic                         word_taken_i,
    output logic  [                15:0] truncated_count_o
);

  localparam int unsigned WordIndexWidth = $clog2(SnippetRecordWords + 1);
  localparam int unsigned CreditWidth = $clog2(SnippetFifoDepth + 1);
  localparam int unsigned ChunkWords = 16;
  localparam int unsigned LeadWords = SnippetSamples / 2;
  localparam int unsigned LeadShift = $clog2(LeadWords);
  localparam int unsigned SampleIndexWidth = $clog2(SnippetSamples);
  localparam int unsigned StatusWord = SnippetRecordWords - 1;
  localparam int unsigned HistoryTicks = 1 << HistoryAddrWidth;
  localparam int unsigned CountWidth = 16;
  localparam logic [7:0] SnippetRecordType = 8'd3;

  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [CreditWidth-1:0] credit_t;

  // Header fields of the offered beat
  typedef struct packed {
    tick_t fiducial;
    tick_t start;
    logic [15:0] beat_sequence;
    quality_t [NumLeads-1:0] quality;
    class_t class_id;
    logic [7:0] pre_fiducial;
  } header_t;

  // Progress through one record
  typedef struct packed {
    logic busy;
    logic [15:0] sequence_number;
    word_index_t claimed;
    word_index_t issue;
    logic half;
    logic truncated;
    word_index_t intact;
    logic [BeatSampleWidth-1:0] low;
  } record_t;

  // Read granted in the previous cycle
  typedef struct packed {
    logic valid;
    logic half;
    logic stale;
  } flight_t;

  // Policy
  logic class_hit;
  logic every_hit;
  logic picked;
  logic [7:0] beat_count_q;
  logic [7:0] beat_count_d;
  logic request_pending_q;
  logic request_pending_d;
  logic offer_q;
  logic capture;
  logic admit;
  logic [7:0] pre_clamped;
  header_t header_q;
  header_t header_d;

  // History position
  tick_t newest_q;
  logic newest_valid_q;

  // Record progress
  record_t record_q;
  record_t record_d;
  flight_t flight_q;
  flight_t flight_d;
  credit_t credit_q;
  credit_t credit_d;
  logic [CountWidth-1:0] truncated_count_q;

  logic claim;
  word_index_t chunk;
  word_index_t remaining;
  logic in_samples;
  logic direct;
  logic direct_push;
  logic sample_push;
  word_index_t sample_word;
  logic [SampleIndexWidth-1:0] sample_index;
  tick_t sample_tick;
  tick_t behind;
  logic stale;
  logic found_stale;
  logic [31:0] direct_word;
  logic [BeatSampleWidth-1:0] read_sample;

  // Pick beats by the policy
  assign class_hit = (32'(beat_i.class_id) < NumClasses) && class_mask_i[beat_i.class_id];
  assign every_hit = (every_i != '0) && ({1'b0, beat_count_q} + 9'd1 >= {1'b0, every_i});
  assign picked = beat_valid_i && (class_hit || every_hit || request_pending_q || request_i);

  always_comb begin
    beat_count_d = beat_count_q;
    if (clear_i || (every_i == '0)) begin
      beat_count_d = '0;
    end else if (beat_valid_i) begin
      beat_count_d = every_hit ? '0 : beat_count_q + 1'b1;
    end

    request_pending_d = request_pending_q | request_i;
    if (clear_i || beat_valid_i) begin
      request_pending_d = 1'b0;
    end
  end

  // Take the header of a picked beat unless a record is running or starts now
  assign admit   = offer_q && snippet_accept_i;
  assign capture = picked && !record_q.busy && !admit;

  always_comb begin
    pre_clamped = pre_fiducial_i;
    if (pre_fiducial_i < 8'(PreFiducialMin)) begin
      pre_clamped = 8'(PreFiducialMin);
    end else if (pre_fiducial_i > 8'(PreFiducialMax)) begin
      pre_clamped = 8'(PreFiducialMax);
    end

    header_d = header_q;
    if (capture) begin
      header_d.fiducial = beat_i.tick;
      header_d.start = beat_i.tick - tick_t'(pre_clamped);
      header_d.beat_sequence = beat_sequence_i;
      header_d.quality = beat_i.quality;
      header_d.class_id = beat_i.class_id;
      header_d.pre_fiducial = pre_clamped;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      request_pending_q <= 1'b0;
      offer_q <= 1'b0;
      header_q <= '0;
    end else begin
      beat_count_q <= beat_count_d;
      request_pending_q <= request_pending_d;
      offer_q <= picked && !clear_i;
      header_q <= header_d;
    end
  end

  // Track the newest tick written to the history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
      newest_valid_q <= 1'b0;
    end else if (tick_valid_i) begin
      newest_q <= tick_index_i;
      newest_valid_q <= 1'b1;
    end
  end

  // Claim a chunk once a burst's worth of FIFO space is free
  assign remaining = word_index_t'(SnippetRecordWords) - record_q.claimed;
  assign chunk = (remaining > word_index_t'(ChunkWords)) ? word_index_t'(ChunkWords) : remaining;
  assign claim = record_q.busy && (record_q.issue == record_q.claimed) && (remaining != '0)
      && (credit_q >= credit_t'(ChunkWords));

  // Locate the sample of the next read
  assign in_samples = (record_q.issue >= word_index_t'(SnippetHeaderWords))
      && (record_q.issue < word_index_t'(StatusWord));
  assign sample_word = record_q.issue - word_index_t'(SnippetHeaderWords);
  assign sample_index = {sample_word[LeadShift-1:0], record_q.half};
  assign sample_tick = header_q.start + tick_t'(sample_index);

  assign read_req_o = record_q.busy && (record_q.issue < record_q.claimed) && in_samples
      && !record_q.truncated && !clear_i;
  assign read_lead_o = 2'(sample_word >> LeadShift);
  assign read_addr_o = header_q.start[HistoryAddrWidth-1:0] + HistoryAddrWidth'(sample_index);

  // Compare with the newest tick modulo 2^48, a wrapped difference counts as negative
  assign behind = newest_q - sample_tick;
  assign stale = newest_valid_q && !behind[TickWidth-1]
      && (behind[TickWidth-2:0] >= (TickWidth - 1)'(HistoryTicks));
  assign found_stale = read_req_o && read_gnt_i && stale;

  // Header, status and zero words go straight in when no read returns
  assign direct = record_q.busy && (record_q.issue < record_q.claimed)
      && (!in_samples || record_q.truncated) && !flight_q.valid;

  always_comb begin
    direct_word = '0;
    unique case (record_q.issue)
      word_index_t'(0): begin
        direct_word = {header_q.pre_fiducial, SnippetRecordType, record_q.sequence_number};
      end
      word_index_t'(1): direct_word = header_q.fiducial[31:0];
      word_index_t'(2): direct_word = {header_q.beat_sequence, header_q.fiducial[47:32]};
      word_index_t'(3): direct_word = {13'd0, header_q.class_id, 4'd0, header_q.quality};
      word_index_t'(StatusWord): begin
        direct_word = {
          record_q.truncated,
          6'd0,
          (record_q.truncated ? record_q.intact : word_index_t'(SnippetSampleWords)),
          record_q.sequence_number
        };
      end
      default: direct_word = '0;
    endcase
  end

  // Join the two samples of a word as they return
  assign read_sample = read_rdata_i[BeatSampleWidth-1:0];
  assign sample_push = flight_q.valid && (flight_q.stale || flight_q.half);
  assign direct_push = direct && !clear_i;

  assign word_valid_o = (sample_push || direct_push) && !clear_i;
  assign word_o = direct_push ? direct_word :
      (flight_q.stale ? 32'd0 : {read_sample, record_q.low});

  // Step through the record
  always_comb begin
    record_d = record_q;
    flight_d = '0;
    credit_d = credit_q + credit_t'(word_taken_i);

    if (claim) begin
      record_d.claimed = record_q.claimed + chunk;
      credit_d = credit_d - credit_t'(chunk);
    end

    if (read_req_o && read_gnt_i) begin
      flight_d.valid = 1'b1;
      flight_d.half  = record_q.half;
      flight_d.stale = stale;
      if (stale) begin
        record_d.truncated = 1'b1;
        record_d.intact = sample_word;
        record_d.half = 1'b0;
        record_d.issue = record_q.issue + 1'b1;
      end else if (record_q.half) begin
        record_d.half  = 1'b0;
        record_d.issue = record_q.issue + 1'b1;
      end else begin
        record_d.half = 1'b1;
      end
    end

    if (flight_q.valid && !flight_q.half && !flight_q.stale) begin
      record_d.low = read_sample;
    end

    if (direct_push) begin
      record_d.issue = record_q.issue + 1'b1;
      if (record_q.issue == word_index_t'(StatusWord)) begin
        record_d.busy = 1'b0;
      end
    end

    if (admit) begin
      record_d = '0;
      record_d.busy = 1'b1;
      record_d.sequence_number = snippet_sequence_i;
    end

    if (clear_i) begin
      record_d = '0;
      credit_d = credit_t'(SnippetFifoDepth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      flight_q <= '0;
      credit_q <= credit_t'(SnippetFifoDepth);
    end else begin
      record_q <= record_d;
      flight_q <= flight_d;
      credit_q <= credit_d;
    end
  end

  // Count overtaken snippets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      truncated_count_q <= '0;
    end else if (found_stale && (truncated_count_q != '1)) begin
      truncated_count_q <= truncated_count_q + 1'b1;
    end
  end

  assign snippet_valid_o   = offer_q;
  assign truncated_count_o = truncated_count_q;

  logic unused_inputs;
  assign unused_inputs = ^{read_rdata_i[HistoryWordWidth-1:BeatSampleWidth], beat_i};

  // Assertions
`ifndef SYNTHESIS
  a_credit_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= SnippetFifoDepth);

  a_credit_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    claim |-> 32'(credit_q) + 32'(word_taken_i) >= 32'(chunk));

  a_words_within_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    record_q.busy |-> record_q.issue <= record_q.claimed
      && 32'(record_q.claimed) <= SnippetRecordWords);

  a_one_word_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sample_push && direct_push));

  a_return_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_rvalid_i == flight_q.valid);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    read_req_o && !read_gnt_i |=> read_req_o && $stable(
      read_lead_o
  ) && $stable(
      read_addr_o
  ));

  a_no_admission_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !record_q.busy);

  a_record_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    record_q.busy && !(direct_push && (record_q.issue == word_index_t'(StatusWord)))
      |=> record_q.busy);

  a_lead_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_req_o |-> 32'(read_lead_o) < NumLeads);
`endif

endmodule
