// Record writer testbench

`timescale 1ns / 1ps

module tb_record_writer;
  import rbl_pkg::*;

  localparam realtime ClockPeriod = 122ns;
  localparam int unsigned BeatFifoDepth = DefaultCfg.BeatFifoDepth;
  localparam int unsigned EventFifoDepth = DefaultCfg.EventFifoDepth;
  localparam int unsigned SnippetWords = 389;
  localparam int unsigned RingWords[NumRings] = '{9, 4, SnippetWords};
  localparam int unsigned FifoDepths[NumRings] = '{BeatFifoDepth, EventFifoDepth, 1};
  localparam int unsigned HistoryTicks = 4096;
  localparam int unsigned SnippetReads = 768;
  localparam int unsigned SnippetFifoWords = 32;
  localparam int unsigned BurstWords = 16;
  localparam longint unsigned TickMask = 64'hFFFF_FFFF_FFFF;
  localparam longint unsigned FirstTick = 64'h0000_FFFF_FE00;

  // Behavioural ring written from the record and ring rules
  class ring_model;
    int unsigned ring;
    int unsigned words;
    int unsigned depth;
    bit enable_previous;
    int unsigned sequence_number;
    int unsigned reserve;
    int unsigned complete;
    int unsigned head;
    int unsigned occupancy;
    longint unsigned drops;
    longint unsigned failed;
    bit error_valid;
    int unsigned error_index;
    logic [31:0] expected[int][$];
    int unsigned covered[int];
    bit slot_failed[int];
    int unsigned issued[int];
    int unsigned produced;
    int unsigned accepted;
    int unsigned published;
    int unsigned total_drops;
    int unsigned published_failed;
    int unsigned room_drops;
    int unsigned full_drops;
    int unsigned held_cycles;
    int unsigned stale;
    int unsigned error_responses;
    int unsigned old_inflight;
    int unsigned abandoned;
    int unsigned old_covered[int];
    bit old_failed[int];
    logic [31:0] old_expected[int][$];

    function new(int unsigned ring, int unsigned words, int unsigned depth);
      this.ring  = ring;
      this.words = words;
      this.depth = depth;
    endfunction

    function automatic int unsigned next(int unsigned index, int unsigned size);
      return (index + 1 >= size) ? 0 : index + 1;
    endfunction

    function automatic void restart();
      sequence_number = 0;
      reserve = 0;
      complete = 0;
      head = 0;
      expected.delete();
      covered.delete();
      slot_failed.delete();
      issued.delete();
    endfunction

    function automatic int unsigned distance(int unsigned from, int unsigned to, int unsigned size);
      return (to >= from) ? to - from : to + size - from;
    endfunction

    // Keep the records of the earlier enable whose data is all sent, they finish on the bus
    function automatic void abandon(int unsigned size);
      int unsigned open;
      int unsigned sent;
      int unsigned index;
      open = distance(complete, reserve, size);
      sent = (occupancy - stale < open) ? open - (occupancy - stale) : 0;
      abandoned += distance(head, complete, size) + sent;
      index = complete;
      for (int unsigned count = 0; count < sent; count++) begin
        old_covered[index]  = covered.exists(index) ? covered[index] : 0;
        old_failed[index]   = slot_failed.exists(index) ? slot_failed[index] : 0;
        old_expected[index] = expected[index];
        old_inflight++;
        index = next(index, size);
      end
      stale = occupancy;
    endfunction

    // Admitted records not yet past the head, a held failure, or records of an earlier enable
    function automatic bit busy();
      return reserve != head || error_valid || stale != 0 || old_inflight != 0;
    endfunction

    // A completed failed record waits for the head
    function automatic bit failed_waiting(int unsigned size);
      int unsigned index;
      index = head;
      while (index != complete) begin
        if (slot_failed.exists(index) && slot_failed[index]) return 1;
        index = next(index, size);
      end
      return 0;
    endfunction
  endclass

  // Expected contents of one snippet, built from the reads it makes
  class snippet_model;
    int unsigned slot;
    int unsigned sequence_number;
    int unsigned beat_sequence;
    longint unsigned fiducial;
    longint unsigned start;
    int unsigned pre_fiducial;
    logic [11:0] quality;
    logic [2:0] class_id;
    int unsigned reads;
    bit truncated;
    int unsigned intact;
    bit finished;
    bit dropped;
    longint unsigned last_grant;
    longint unsigned longest_gap;
  endclass

  // One address burst presented or accepted
  typedef struct {
    logic [31:0] address;
    int unsigned beats;
  } burst_t;

  // One burst waiting for its response
  typedef struct {
    logic [31:0] address;
    int unsigned beats;
    logic [1:0] resp;
    longint unsigned ready_cycle;
  } response_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0] strb;
    logic last;
  } beat_word_t;

  // A beat or event record watched for snippet bursts ahead of it
  typedef struct {
    int ring;
    int unsigned slot;
    int unsigned seen;
    longint unsigned last_burst;
    bit exempt;
    longint unsigned since;
  } watch_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic drain;
  logic drained;
  logic beat_valid;
  beat_t beat;
  logic [15:0] beat_sequence;
  logic event_valid;
  event_t event_record;
  logic snippet_valid;
  logic snippet_accept;
  logic [15:0] snippet_sequence;
  logic snippet_word_valid;
  logic [31:0] snippet_word;
  logic snippet_word_taken;
  logic [NumRings-1:0] ring_enable;
  logic [NumRings-1:0][31:0] ring_base;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_size;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_tail;
  logic [NumRings-1:0] drops_clear;
  logic [NumRings-1:0] failed_clear;
  logic [NumRings-1:0] error_clear;
  logic [3:0] write_bursts;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_head;
  logic [NumRings-1:0][31:0] ring_drops;
  logic [NumRings-1:0][31:0] ring_failed;
  logic [NumRings-1:0] ring_error_valid;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_error_index;
  logic [NumRings-1:0] ring_busy;
  logic [NumRings-1:0] ring_record;
  logic ring_drop;
  logic ring_error;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic memory_aw_ready;
  logic memory_w_ready;
  logic memory_b_valid;
  logic [1:0] memory_b_resp;

  // Snippet reader and its history
  logic [NumClasses-1:0] class_mask;
  logic [7:0] every;
  logic request;
  logic [7:0] pre_fiducial;
  logic tick_valid;
  tick_t tick_index;
  logic read_req;
  logic [1:0] read_lead;
  logic [HistoryAddrWidth-1:0] read_addr;
  logic read_gnt;
  logic read_rvalid;
  logic [HistoryWordWidth-1:0] read_rdata;
  logic [15:0] truncated_count;

  rbl_snippet_reader u_reader (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .class_mask_i      (class_mask),
      .every_i           (every),
      .request_i         (request),
      .pre_fiducial_i    (pre_fiducial),
      .tick_valid_i      (tick_valid),
      .tick_index_i      (tick_index),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .beat_sequence_i   (beat_sequence),
      .snippet_valid_o   (snippet_valid),
      .snippet_accept_i  (snippet_accept),
      .snippet_sequence_i(snippet_sequence),
      .read_req_o        (read_req),
      .read_lead_o       (read_lead),
      .read_addr_o       (read_addr),
      .read_gnt_i        (read_gnt),
      .read_rvalid_i     (read_rvalid),
      .read_rdata_i      (read_rdata),
      .word_valid_o      (snippet_word_valid),
      .word_o            (snippet_word),
      .word_taken_i      (snippet_word_taken),
      .truncated_count_o (truncated_count)
  );

  rbl_record_writer #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clear_i             (clear),
      .drain_i             (drain),
      .drained_o           (drained),
      .beat_valid_i        (beat_valid),
      .beat_i              (beat),
      .beat_sequence_o     (beat_sequence),
      .event_valid_i       (event_valid),
      .event_i             (event_record),
      .snippet_valid_i     (snippet_valid),
      .snippet_accept_o    (snippet_accept),
      .snippet_sequence_o  (snippet_sequence),
      .snippet_word_valid_i(snippet_word_valid),
      .snippet_word_i      (snippet_word),
      .snippet_word_taken_o(snippet_word_taken),
      .ring_enable_i       (ring_enable),
      .ring_base_i         (ring_base),
      .ring_size_i         (ring_size),
      .ring_tail_i         (ring_tail),
      .drops_clear_i       (drops_clear),
      .failed_clear_i      (failed_clear),
      .error_clear_i       (error_clear),
      .write_bursts_i      (write_bursts),
      .ring_head_o         (ring_head),
      .ring_drops_o        (ring_drops),
      .ring_failed_o       (ring_failed),
      .ring_error_valid_o  (ring_error_valid),
      .ring_error_index_o  (ring_error_index),
      .ring_busy_o         (ring_busy),
      .ring_record_o       (ring_record),
      .ring_drop_o         (ring_drop),
      .ring_error_o        (ring_error),
      .axi_req_o           (axi_req),
      .axi_rsp_i           (axi_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Test knobs
  string test_name;
  int beat_rate;
  int event_rate;
  int aw_ready_rate;
  int w_ready_rate;
  int b_delay_max;
  int error_rate;
  int read_rate;
  int error_clear_rate;
  int counter_clear_rate;
  int drain_rate;
  int traffic_cycles;
  int unsigned burst_limit;
  bit snippets_on;
  int tick_spacing;
  int grant_rate;
  int stall_rate;
  int stall_min;
  int stall_max;
  int request_rate;
  int near_horizon_rate;
  int snippet_drain_rate;

  // Run state
  ring_model rings[NumRings];
  logic [31:0] memory[logic [31:0]];
  burst_t aw_queue[$];
  burst_t issued_queue[$];
  beat_word_t w_queue[$];
  response_t b_queue[$];
  watch_t watches[$];
  longint unsigned cycle;
  int errors;
  bit traffic_on;
  bit force_beat;
  bit force_event;
  int unsigned stale_discards;
  int unsigned forced_errors;
  bit hold_responses;
  int unsigned responses_released;
  int unsigned reenable_checks;
  bit drain_request;
  bit [NumRings-1:0] force_error_clear;
  int unsigned old_records_written;
  int unsigned busy_checks;
  bit model_on;
  bit software_on;
  int unsigned w_burst_left;
  int unsigned w_burst_word;
  bit aw_waiting;
  bit w_waiting;
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned page_splits;
  int unsigned tail_with_head;
  int unsigned drains_done;
  int unsigned drains_mid_burst;
  int unsigned drains_cutting_record;
  int unsigned drains_in_snippet;
  int unsigned error_responses;
  int unsigned drain_state;
  int unsigned drain_cycles;
  int unsigned stall_left;
  int unsigned stalls;
  int unsigned last_word_of[NumRings];
  longint unsigned burst_serial;

  // Snippet model state
  int unsigned beat_counter;
  bit request_pending;
  bit offer_next;
  snippet_model offer_header;
  snippet_model current_snippet;
  snippet_model published_snippets[int];
  int unsigned offers;
  int unsigned snippets_admitted;
  int unsigned snippets_published;
  int unsigned snippets_truncated;
  int unsigned snippets_failed;
  int unsigned snippet_held_drops;
  int unsigned snippet_clear_drops;
  int unsigned truncated_model;
  int unsigned zero_strobe_beats;
  int unsigned fifo_words;
  int unsigned snippet_pops;
  bit snippet_discarding;
  int unsigned snippet_discards;
  int unsigned max_fifo_words;
  longint unsigned longest_read_gap;
  int unsigned watched_idle;
  int unsigned watched_queued;
  int unsigned max_snippet_bursts_ahead;
  int unsigned snippet_grants;

  // History as the lifting engine holds it
  longint unsigned ram_tick[HistoryTicks];
  longint unsigned next_tick;
  longint unsigned newest;
  bit newest_valid;
  bit strobe_previous;
  longint unsigned strobe_tick_previous;
  int unsigned tick_wait;
  int unsigned lift_busy;
  bit grant_ok;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0d ERROR %s", cycle, message);
  endtask

  // Clamp of the write burst limit
  function automatic int unsigned limit_of(logic [3:0] value);
    if (value == 0) return 1;
    if (value > DefaultCfg.WriteBursts) return DefaultCfg.WriteBursts;
    return value;
  endfunction

  // Beat-path sample of a lead and tick, as the history model stores it
  function automatic logic [15:0] sample_of(int unsigned lead, longint unsigned tick);
    longint unsigned mixed;
    mixed = (tick * 64'd2654435761) ^ (64'(lead + 1) * 64'd40503) ^ (tick >> 7);
    return mixed[20:5];
  endfunction

  // Expected beat record words
  function automatic void beat_record(beat_t source, int unsigned sequence_number,
                                      ref logic [31:0] words[$]);
    logic [31:0] word;
    words.delete();
    word = 32'(sequence_number & 16'hFFFF) | (32'd1 << 16);
    word[24] = source.search_back;
    word[25] = source.late;
    word[26] = source.pacer;
    word[27] = source.no_model;
    word[28] = source.pause;
    word[29] = source.settling;
    words.push_back(word);
    words.push_back(source.tick[31:0]);
    word = {16'h0, source.tick[47:32]};
    word[18:16] = source.class_id;
    for (int lead = 0; lead < NumLeads; lead++) begin
      word[20+4*lead+:4] = source.quality[lead];
    end
    words.push_back(word);
    words.push_back({source.score[1], source.score[0]});
    words.push_back({source.score[3], source.score[2]});
    words.push_back({source.margin, source.score[4]});
    words.push_back({source.pre_rr, source.version});
    words.push_back({source.average_rr, source.post_rr});
    words.push_back({{(32 - FractionWidth) {source.fraction[FractionWidth-1]}}, source.fraction});
  endfunction

  // Expected event record words
  function automatic void event_words(event_t source, int unsigned sequence_number,
                                      ref logic [31:0] words[$]);
    words.delete();
    words.push_back({source.kind, 8'd2, 16'(sequence_number)});
    words.push_back(source.tick[31:0]);
    words.push_back({16'h0, source.tick[47:32]});
    words.push_back(source.value);
  endfunction

  // Expected snippet words once its reads are known
  function automatic void snippet_words(snippet_model snippet, ref logic [31:0] words[$]);
    int unsigned intact;
    words.delete();
    words.push_back({8'(snippet.pre_fiducial), 8'd3, 16'(snippet.sequence_number)});
    words.push_back(snippet.fiducial[31:0]);
    words.push_back({16'(snippet.beat_sequence), snippet.fiducial[47:32]});
    words.push_back({13'd0, snippet.class_id, 4'd0, snippet.quality});
    intact = snippet.truncated ? snippet.intact : 384;
    for (int unsigned index = 0; index < 384; index++) begin
      int unsigned lead;
      int unsigned sample;
      lead   = index / 128;
      sample = 2 * (index % 128);
      if (index < intact) begin
        words.push_back({
                        sample_of(lead, (snippet.start + sample + 1) & TickMask),
                        sample_of(lead, (snippet.start + sample) & TickMask)
                        });
      end else begin
        words.push_back(32'h0);
      end
    end
    words.push_back({snippet.truncated, 6'd0, 9'(intact), 16'(snippet.sequence_number)});
  endfunction

  // Ring and slot that own a byte address
  function automatic bit locate(logic [31:0] address, output int ring, output int unsigned slot,
                                output int unsigned word);
    for (int index = 0; index < NumRings; index++) begin
      longint unsigned start;
      longint unsigned bytes;
      start = ring_base[index];
      bytes = RingWords[index] * 4;
      if (ring_size[index] != 0 && address >= start &&
          address < start + bytes * ring_size[index]) begin
        ring = index;
        slot = int'((address - start) / bytes);
        word = int'(((address - start) % bytes) / 4);
        return 1;
      end
    end
    return 0;
  endfunction

  // Random payloads
  function automatic beat_t random_beat();
    beat_t value;
    for (int bit_index = 0; bit_index < $bits(beat_t); bit_index += 32) begin
      value = (value << 32) | $bits(beat_t)'($urandom);
    end
    value.class_id = class_t'($urandom_range(0, 4));
    if (snippets_on) begin
      longint unsigned back;
      if ($urandom_range(0, 99) < near_horizon_rate) begin
        back = HistoryTicks - longint'($urandom_range(20, 150)) - 96;
      end else begin
        back = 160 + longint'($urandom_range(0, 2500));
      end
      value.tick = tick_t'((newest - back) & TickMask);
    end
    return value;
  endfunction

  function automatic event_t random_event();
    event_t value;
    value.kind  = event_kind_e'($urandom_range(1, 5));
    value.tick  = {16'($urandom), 32'($urandom)};
    value.value = $urandom;
    return value;
  endfunction

  // Compare the outputs with the model before this edge's updates
  task automatic compare_state();
    for (int index = 0; index < NumRings; index++) begin
      ring_model model;
      model = rings[index];
      if (ring_head[index] != 16'(model.head)) begin
        fail($sformatf("ring %0d head %0d, model %0d", index, ring_head[index], model.head));
      end
      if (ring_drops[index] != 32'(model.drops)) begin
        fail($sformatf("ring %0d drops %0d, model %0d", index, ring_drops[index], model.drops));
      end
      if (ring_failed[index] != 32'(model.failed)) begin
        fail($sformatf("ring %0d failed %0d, model %0d", index, ring_failed[index], model.failed));
      end
      if (ring_error_valid[index] != model.error_valid ||
          (model.error_valid && ring_error_index[index] != 16'(model.error_index))) begin
        fail($sformatf(
             "ring %0d error register %0d/%0d, model %0d/%0d",
             index,
             ring_error_valid[index],
             ring_error_index[index],
             model.error_valid,
             model.error_index
             ));
      end
      if (ring_busy[index] !== model.busy()) begin
        fail($sformatf("ring %0d busy %0d, model %0d", index, ring_busy[index], model.busy()));
      end
    end
    if (snippet_valid != offer_next) begin
      fail($sformatf("snippet offer %0d, model %0d", snippet_valid, offer_next));
    end
    if (truncated_count != 16'(truncated_model)) begin
      fail($sformatf("truncated count %0d, model %0d", truncated_count, truncated_model));
    end
  endtask

  // Pick beats by the snippet policy, offered in the next cycle
  task automatic model_policy(int unsigned beat_sequence_number);
    bit every_hit;
    bit class_hit;
    bit picked;
    class_hit = beat.class_id < NumClasses && class_mask[beat.class_id];
    every_hit = every != 0 && beat_counter + 1 >= every;
    picked = beat_valid && (class_hit || every_hit || request_pending || request);
    if (clear || every == 0) beat_counter = 0;
    else if (beat_valid) beat_counter = every_hit ? 0 : beat_counter + 1;
    if (clear || beat_valid) request_pending = 0;
    else if (request) request_pending = 1;
    offer_next = picked && !clear;
    if (offer_next) begin
      int unsigned pre;
      pre = pre_fiducial;
      if (pre < 96) pre = 96;
      if (pre > 128) pre = 128;
      offer_header = new();
      offer_header.fiducial = beat.tick;
      offer_header.pre_fiducial = pre;
      offer_header.start = (longint'(beat.tick) - pre) & TickMask;
      offer_header.beat_sequence = beat_sequence_number;
      offer_header.quality = beat.quality;
      offer_header.class_id = beat.class_id;
    end
  endtask

  // Admission of records produced in this cycle
  task automatic model_arrivals(output bit dropped, output int unsigned beat_sequence_number);
    bit offered;
    dropped = 0;
    beat_sequence_number = 0;
    offered = offer_next;
    for (int index = 0; index < NumRings; index++) begin
      ring_model model;
      bit produced;
      bit room;
      model = rings[index];
      produced = (index == 0) ? beat_valid : (index == 1) ? event_valid : offered;
      if (ring_enable[index] && !model.enable_previous) begin
        model.abandon(ring_size[index]);
        model.restart();
      end
      model.enable_previous = ring_enable[index];
      if (index == 0) beat_sequence_number = model.sequence_number;
      if (!produced) continue;
      model.produced++;
      room = ring_size[index] > 1 &&
          model.next(model.reserve, ring_size[index]) != ring_tail[index];
      if (ring_enable[index] && !drain && !clear && model.occupancy < model.depth && room) begin
        logic [31:0] words[$];
        if (index == 0) beat_record(beat, model.sequence_number, words);
        else if (index == 1) event_words(event_record, model.sequence_number, words);
        else begin
          current_snippet = offer_header;
          current_snippet.slot = model.reserve;
          current_snippet.sequence_number = model.sequence_number;
          current_snippet.last_grant = cycle;
          snippets_admitted++;
          for (int word = 0; word < SnippetWords; word++) words.push_back(32'hX);
        end
        if (index < 2) begin
          watches.push_back('{index, model.reserve, 0, 0, 0, cycle});
          if (rings[0].occupancy + rings[1].occupancy == 0) watched_idle++;
          else watched_queued++;
        end else begin
          published_snippets[model.reserve] = current_snippet;
          snippet_pops = 0;
        end
        model.expected[model.reserve] = words;
        model.covered[model.reserve] = 0;
        model.slot_failed[model.reserve] = 0;
        model.issued[model.reserve] = 0;
        model.reserve = model.next(model.reserve, ring_size[index]);
        model.occupancy++;
        model.accepted++;
      end else begin
        if (ring_enable[index] && !room) model.room_drops++;
        if (ring_enable[index] && room && model.occupancy >= model.depth) begin
          model.full_drops++;
          if (index == 2) snippet_held_drops++;
        end
        model.drops++;
        model.total_drops++;
        dropped = 1;
      end
      model.sequence_number = (model.sequence_number + 1) & 16'hFFFF;
    end
  endtask

  // Address bursts as they are first presented, so data can be matched to them
  task automatic model_aw_issue();
    int ring;
    int unsigned slot;
    int unsigned word;
    if (axi_req.aw_valid && !aw_waiting) begin
      burst_t burst;
      burst.address = axi_req.aw.addr;
      burst.beats   = int'(axi_req.aw.len) + 1;
      issued_queue.push_back(burst);
      if (locate(burst.address, ring, slot, word)) begin
        if (!rings[ring].issued.exists(slot)) rings[ring].issued[slot] = 0;
        rings[ring].issued[slot] += burst.beats;
      end
    end
    aw_waiting = axi_req.aw_valid && !axi_rsp.aw_ready;
  endtask

  // Data beats sent, the strobe rule and the FIFO entry each record frees
  task automatic model_w_beat();
    int ring;
    int unsigned slot;
    int unsigned word;
    bit known;
    longint unsigned beat_burst;
    if (!axi_req.w_valid) begin
      w_waiting = 0;
      return;
    end
    if (issued_queue.size() == 0) begin
      fail("data beat without an address burst");
      w_waiting = !axi_rsp.w_ready;
      return;
    end
    known = locate(issued_queue[0].address + 32'(4 * w_burst_word), ring, slot, word);
    if (!known) begin
      fail($sformatf("data beat for 0x%08h outside every ring", issued_queue[0].address));
    end

    // Check the strobes when a beat is first presented
    if (!w_waiting && known) begin
      bit doomed;
      doomed = drain && rings[ring].issued.exists(slot) &&
          rings[ring].issued[slot] < RingWords[ring];
      if (axi_req.w.strb != (doomed ? 4'h0 : 4'hF)) begin
        fail($sformatf(
             "ring %0d slot %0d word %0d strobe 0x%0h, doomed %0d",
             ring,
             slot,
             word,
             axi_req.w.strb,
             doomed
             ));
      end
      if (doomed) zero_strobe_beats++;
    end
    w_waiting = !axi_rsp.w_ready;
    if (!axi_rsp.w_ready) return;

    w_queue.push_back('{axi_req.w.data, axi_req.w.strb, axi_req.w.last});
    if (known) last_word_of[ring] = word;
    beat_burst = burst_serial;
    w_burst_word++;
    if (w_burst_word == issued_queue[0].beats) begin
      void'(issued_queue.pop_front());
      w_burst_word = 0;
      burst_serial++;
    end
    if (!known) return;

    if (ring == 2) begin
      foreach (watches[index]) begin
        if (cycle > watches[index].since && watches[index].last_burst != beat_burst) begin
          watches[index].seen++;
          watches[index].last_burst = beat_burst;
        end
      end
    end
    if (ring < 2 && word == RingWords[ring] - 1) begin
      rings[ring].occupancy--;
      if (ring < 2) begin
        for (int index = 0; index < watches.size(); index++) begin
          if (watches[index].ring == ring && watches[index].slot == slot) begin
            if (!watches[index].exempt && watches[index].seen > 1) begin
              fail(
                  $sformatf(
                  "ring %0d slot %0d waited for %0d snippet bursts", ring, slot, watches[index].seen
                  ));
            end
            if (!watches[index].exempt && watches[index].seen > max_snippet_bursts_ahead) begin
              max_snippet_bursts_ahead = watches[index].seen;
            end
            watches.delete(index);
            break;
          end
        end

        // The records still waiting count again from this one
        foreach (watches[index]) begin
          watches[index].seen = 0;
          watches[index].last_burst = 0;
        end
      end
    end
  endtask

  // Address bursts accepted by the memory
  task automatic model_aw();
    logic [31:0] address;
    int unsigned beats;
    if (!(axi_req.aw_valid && axi_rsp.aw_ready)) return;
    address = axi_req.aw.addr;
    beats   = int'(axi_req.aw.len) + 1;
    if (axi_req.aw.id != 0 || axi_req.aw.size != 3'd2 || axi_req.aw.burst != AxiBurstIncr) begin
      fail($sformatf(
           "address burst with id %0d size %0d burst %0d",
           axi_req.aw.id,
           axi_req.aw.size,
           axi_req.aw.burst
           ));
    end
    if (beats > 16) fail($sformatf("burst of %0d beats", beats));
    if (address[1:0] != 0) fail($sformatf("unaligned burst address 0x%08h", address));
    if ((int'(address[11:0]) + 4 * beats) > 4096) begin
      fail($sformatf("burst at 0x%08h of %0d beats crosses 4 KB", address, beats));
    end
    if ((int'(address[11:0]) + 4 * beats) == 4096) page_splits++;
    aw_queue.push_back('{address, beats});
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > burst_limit) begin
      fail($sformatf("%0d bursts outstanding, limit %0d", outstanding, burst_limit));
    end
  endtask

  // Join bursts with their data and write the memory
  task automatic memory_write();
    while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
      burst_t burst;
      response_t response;
      bit inject;
      burst  = aw_queue.pop_front();
      inject = ($urandom_range(0, 999) < error_rate) || (forced_errors != 0);
      if (forced_errors != 0) forced_errors--;
      for (int index = 0; index < burst.beats; index++) begin
        beat_word_t word;
        word = w_queue.pop_front();
        if (word.last != (index == burst.beats - 1)) begin
          fail($sformatf("WLAST %0d on beat %0d of %0d", word.last, index, burst.beats));
        end
        if (!inject) begin
          logic [31:0] address;
          logic [31:0] old;
          address = burst.address + 32'(4 * index);
          old = memory.exists(address) ? memory[address] : 32'h0;
          for (int lane = 0; lane < 4; lane++) begin
            if (word.strb[lane]) old[8*lane+:8] = word.data[8*lane+:8];
          end
          memory[address] = old;
        end
      end
      response.address = burst.address;
      response.beats = burst.beats;
      response.resp = inject ? AxiRespSlvErr : AxiRespOkay;
      response.ready_cycle = cycle + longint'($urandom_range(0, b_delay_max));
      b_queue.push_back(response);
    end
  endtask

  // A record of an earlier enable finishes in its slot without a head step
  task automatic model_old_response(ring_model model, int unsigned slot, int unsigned word,
                                    response_t response);
    logic [31:0] address;
    if (word != model.old_covered[slot]) begin
      fail($sformatf(
           "ring %0d earlier slot %0d burst at word %0d, expected %0d",
           model.ring,
           slot,
           word,
           model.old_covered[slot]
           ));
    end
    model.old_covered[slot] += response.beats;
    if (response.resp != AxiRespOkay) model.old_failed[slot] = 1;
    if (model.old_covered[slot] < model.words) return;
    model.old_inflight--;
    old_records_written++;
    address = ring_base[model.ring] + 32'(slot * model.words * 4);

    // Skip the data once a record of the newer enable has been addressed to the same slot
    if (!model.old_failed[slot] && !(model.issued.exists(slot) && model.issued[slot] != 0)) begin
      foreach (model.old_expected[slot][index]) begin
        logic [31:0] got;
        got = memory.exists(address + 32'(4 * index)) ? memory[address+32'(4*index)] : 32'hX;
        if (got !== model.old_expected[slot][index]) begin
          fail($sformatf(
               "ring %0d earlier slot %0d word %0d is 0x%08h, expected 0x%08h",
               model.ring,
               slot,
               index,
               got,
               model.old_expected[slot][index]
               ));
        end
      end
    end
    model.old_covered.delete(slot);
    model.old_expected.delete(slot);
  endtask

  // Responses taken by the writer and the records they complete
  task automatic model_b(output bit failed_completion);
    response_t response;
    int ring;
    int unsigned slot;
    int unsigned word;
    ring_model model;
    failed_completion = 0;
    if (!(axi_rsp.b_valid && axi_req.b_ready)) return;
    response = b_queue.pop_front();
    outstanding--;
    if (!locate(response.address, ring, slot, word)) begin
      fail($sformatf("response for 0x%08h outside every ring", response.address));
      return;
    end
    model = rings[ring];
    if (response.resp != AxiRespOkay) begin
      error_responses++;
      model.error_responses++;
    end
    if (model.old_inflight != 0 && model.old_covered.exists(slot)) begin
      model_old_response(model, slot, word, response);
      return;
    end
    if (!model.covered.exists(slot)) begin
      fail($sformatf("ring %0d burst for slot %0d that holds no record", ring, slot));
      return;
    end
    if (word != model.covered[slot]) begin
      fail(
          $sformatf(
          "ring %0d slot %0d burst at word %0d, expected %0d", ring, slot, word, model.covered[slot]
          ));
    end
    model.covered[slot] += response.beats;
    if (response.resp != AxiRespOkay) model.slot_failed[slot] = 1;
    if (model.covered[slot] == model.words) begin
      if (slot != model.complete) begin
        fail($sformatf("ring %0d slot %0d completed before slot %0d", ring, slot, model.complete));
      end
      model.complete = model.next(model.complete, ring_size[ring]);
      if (model.slot_failed[slot]) begin
        model.failed++;
        failed_completion = 1;
      end
    end
  endtask

  // Publication seen at the head
  task automatic model_publish(output bit [NumRings-1:0] latched);
    latched = '0;
    for (int index = 0; index < NumRings; index++) begin
      ring_model   model;
      int unsigned slot;
      model = rings[index];
      slot  = model.head;
      if (model.head != model.complete && model.slot_failed[slot] && model.error_valid) begin
        model.held_cycles++;
      end
      if (!ring_record[index]) continue;
      if (model.head == model.complete) begin
        fail($sformatf("ring %0d published slot %0d before its responses", index, slot));
        continue;
      end
      if (model.slot_failed[slot]) begin
        if (model.error_valid) begin
          fail($sformatf(
               "ring %0d moved past failed slot %0d while RING_ERROR held %0d",
               index,
               slot,
               model.error_index
               ));
        end
        model.error_valid = 1;
        model.error_index = slot;
        latched[index] = 1'b1;
        model.published_failed++;
        if (index == 2) snippets_failed++;
      end else begin
        logic [31:0] address;
        if (index == 2 && published_snippets.exists(slot)) begin
          snippet_model snippet;
          snippet = published_snippets[slot];
          if (!snippet.finished) begin
            fail($sformatf("snippet in slot %0d published before its reads finished", slot));
          end
          if (snippet.truncated) snippets_truncated++;
        end
        address = ring_base[index] + 32'(slot * model.words * 4);
        foreach (model.expected[slot][word]) begin
          logic [31:0] got;
          got = memory.exists(address + 32'(4 * word)) ? memory[address+32'(4*word)] : 32'hX;
          if (got !== model.expected[slot][word]) begin
            fail($sformatf(
                 "ring %0d slot %0d word %0d is 0x%08h, expected 0x%08h",
                 index,
                 slot,
                 word,
                 got,
                 model.expected[slot][word]
                 ));
          end
        end
      end
      if (index == 2) snippets_published++;
      model.published++;
      model.head = model.next(model.head, ring_size[index]);
    end
  endtask

  // Snippet reads as the lifting engine grants them
  task automatic model_reads();
    snippet_model snippet;
    int unsigned lead;
    int unsigned sample;
    longint unsigned tick;
    longint unsigned behind;
    if (snippet_word_valid) begin
      fifo_words++;
      if (fifo_words > max_fifo_words) max_fifo_words = fifo_words;
      if (fifo_words > SnippetFifoWords)
        fail($sformatf("%0d snippet words in the FIFO", fifo_words));
    end
    if (!(read_req && read_gnt)) return;
    snippet_grants++;
    snippet = current_snippet;
    if (snippet == null || snippet.finished || snippet.dropped) begin
      fail("history read with no snippet being read");
      return;
    end
    if (cycle - snippet.last_grant > snippet.longest_gap) begin
      snippet.longest_gap = cycle - snippet.last_grant;
      if (snippet.longest_gap > longest_read_gap) longest_read_gap = snippet.longest_gap;
    end
    snippet.last_grant = cycle;
    lead = snippet.reads / 256;
    sample = snippet.reads % 256;
    tick = (snippet.start + sample) & TickMask;
    if (read_lead != 2'(lead) || read_addr != 12'(tick)) begin
      fail($sformatf(
           "read %0d of lead %0d at 0x%03h, expected lead %0d at 0x%03h",
           snippet.reads,
           read_lead,
           read_addr,
           lead,
           12'(tick)
           ));
    end
    behind = (newest - tick) & TickMask;
    if (newest_valid && behind < 64'h8000_0000_0000 && behind >= HistoryTicks) begin
      snippet.truncated = 1;
      snippet.intact = snippet.reads / 2;
      truncated_model = (truncated_model < 16'hFFFF) ? truncated_model + 1 : truncated_model;
    end else begin
      snippet.reads++;
    end
    if (snippet.truncated || snippet.reads == SnippetReads) begin
      logic [31:0] words[$];
      snippet.finished = 1;
      snippet_words(snippet, words);
      rings[2].expected[snippet.slot] = words;
    end
  endtask

  // Lifting engine history: sample writes, grants and returned words
  always @(posedge clk) begin
    if (strobe_previous) ram_tick[strobe_tick_previous[11:0]] = strobe_tick_previous;
    read_rvalid <= read_req && read_gnt;
    if (read_req && read_gnt) begin
      read_rdata <= {23'($urandom), sample_of(read_lead, ram_tick[read_addr])};
    end
    strobe_previous <= tick_valid;
    strobe_tick_previous <= tick_index;
    if (tick_valid) lift_busy <= 31;
    else if (lift_busy != 0) lift_busy <= lift_busy - 1;
    grant_ok   <= ($urandom_range(0, 99) < grant_rate);

    // Strobe a tick every few cycles
    tick_valid <= 1'b0;
    if (tick_wait + 1 >= tick_spacing) begin
      tick_wait  <= 0;
      tick_valid <= 1'b1;
      tick_index <= tick_t'(next_tick);
      next_tick = (next_tick + 1) & TickMask;
    end else begin
      tick_wait <= tick_wait + 1;
    end
  end

  assign read_gnt = read_req && grant_ok && (lift_busy == 0) && !clear;

  // Cycle model, run on the values present before each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && model_on) begin
      bit dropped;
      bit failed_completion;
      bit [NumRings-1:0] latched;
      int unsigned beat_sequence_number;
      compare_state();

      // Counter clears come before this edge's increments
      for (int index = 0; index < NumRings; index++) begin
        if (drops_clear[index]) rings[index].drops = 0;
        if (failed_clear[index]) rings[index].failed = 0;
      end

      model_arrivals(dropped, beat_sequence_number);
      model_policy(beat_sequence_number);
      if (clear) begin
        for (int index = 0; index < NumRings; index++) begin
          if (rings[index].occupancy != 0) dropped = 1;
          rings[index].drops += rings[index].occupancy;
          rings[index].total_drops += rings[index].occupancy;
          if (index == 2) begin
            rings[index].drops -= snippet_discarding;
            rings[index].total_drops -= snippet_discarding;
            snippet_clear_drops += rings[index].occupancy - snippet_discarding;
          end
          rings[index].occupancy = 0;
          rings[index].stale     = 0;
          rings[index].reserve   = rings[index].complete;
        end
        if (current_snippet != null) current_snippet.dropped = 1;
        current_snippet = null;
        fifo_words = 0;
        w_burst_word = 0;
        snippet_pops = 0;
        snippet_discarding = 0;
        watches.delete();
      end else if (snippet_word_taken) begin
        // A snippet is held until its last word leaves the FIFO, sent or discarded
        if (fifo_words == 0) fail("snippet word taken from an empty FIFO");
        else fifo_words--;
        snippet_pops++;
        if (snippet_pops == SnippetWords) begin
          if (rings[2].occupancy == 0) fail("snippet words with no snippet held");
          else rings[2].occupancy--;
          snippet_pops = 0;
          snippet_discarding = 0;
        end
      end

      // Records left from before an enable leave the FIFO as drops
      if (ring_drop && !dropped) begin
        for (int index = 0; index < NumRings; index++) begin
          if (!dropped && rings[index].stale != 0) begin
            rings[index].stale--;
            if (index == 2) snippet_discarding = 1;
            else rings[index].occupancy--;
            rings[index].drops++;
            rings[index].total_drops++;
            stale_discards++;
            if (index == 2) snippet_discards++;
            dropped = 1;
          end
        end
      end
      if (ring_drop != dropped) begin
        fail($sformatf("drop pulse %0d, model %0d", ring_drop, dropped));
      end

      // Exempt records whose own ring holds them for a failed record
      foreach (watches[index]) begin
        int ring;
        ring = watches[index].ring;
        if (rings[ring].failed_waiting(ring_size[ring])) watches[index].exempt = 1;
      end

      model_aw_issue();
      model_w_beat();
      model_aw();
      model_publish(latched);
      for (int index = 0; index < NumRings; index++) begin
        if (error_clear[index] && !latched[index]) rings[index].error_valid = 0;
      end
      model_b(failed_completion);
      if (ring_error != failed_completion) begin
        fail($sformatf("error pulse %0d, model %0d", ring_error, failed_completion));
      end
      memory_write();
      model_reads();

      // Saturate the model counters like the 32-bit registers
      for (int index = 0; index < NumRings; index++) begin
        if (rings[index].drops > 32'hFFFF_FFFF) rings[index].drops = 32'hFFFF_FFFF;
        if (rings[index].failed > 32'hFFFF_FFFF) rings[index].failed = 32'hFFFF_FFFF;
      end

      // Offer the oldest response once its delay has passed
      if (!memory_b_valid || axi_req.b_ready) begin
        if (b_queue.size() > 0 && b_queue[0].ready_cycle <= cycle &&
            (!hold_responses || responses_released != 0)) begin
          memory_b_valid <= 1'b1;
          memory_b_resp  <= b_queue[0].resp;
          if (hold_responses) responses_released--;
        end else begin
          memory_b_valid <= 1'b0;
        end
      end
    end else begin
      memory_b_valid <= 1'b0;
      memory_b_resp  <= AxiRespOkay;
      offer_next = 0;
    end

    // Newest tick written before the next cycle
    if (tick_valid && rst_n) begin
      newest = tick_index;
      newest_valid = 1;
    end
  end

  // No valid or ready while in reset, once the first edge has reset the flops
  int reset_edges;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= 0;
    end else begin
      reset_edges <= reset_edges + 1;
      if (reset_edges > 0 && (axi_req.aw_valid || axi_req.w_valid || axi_req.b_ready)) begin
        fail("AXI valid or ready high in reset");
      end
    end
  end

  // Memory ready stalls, with long data stalls in the snippet tests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_aw_ready <= 1'b0;
      memory_w_ready <= 1'b0;
      stall_left <= 0;
    end else begin
      memory_aw_ready <= ($urandom_range(0, 99) < aw_ready_rate);
      if (stall_left != 0) begin
        stall_left <= stall_left - 1;
        memory_w_ready <= 1'b0;
      end else if (traffic_on && stall_rate > 0 && $urandom_range(0, 99999) < stall_rate) begin
        stall_left <= $urandom_range(stall_min, stall_max);
        stalls <= stalls + 1;
        memory_w_ready <= 1'b0;
      end else begin
        memory_w_ready <= ($urandom_range(0, 99) < w_ready_rate);
      end
    end
  end

  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = memory_aw_ready;
    axi_rsp.w_ready = memory_w_ready;
    axi_rsp.b_valid = memory_b_valid;
    axi_rsp.b.resp = memory_b_resp;
  end

  // Producers
  always @(posedge clk) begin
    request <= 1'b0;
    if (rst_n && traffic_on) begin
      beat_valid <= ($urandom_range(0, 999) < beat_rate) || force_beat;
      beat <= random_beat();
      event_valid <= ($urandom_range(0, 999) < event_rate) || force_event;
      event_record <= random_event();
      pre_fiducial <= 8'($urandom_range(90, 135));
      if (snippets_on && $urandom_range(0, 99999) < request_rate) request <= 1'b1;
      if (snippets_on && $urandom_range(0, 99999) < 20) begin
        class_mask <= NumClasses'($urandom);
        every <= 8'($urandom_range(0, 4));
      end
    end else begin
      beat_valid  <= 1'b0;
      event_valid <= 1'b0;
    end
  end

  // Software that reads records and clears registers
  always @(posedge clk) begin
    drops_clear  <= '0;
    failed_clear <= '0;
    error_clear  <= '0;
    if (rst_n && !software_on) begin
      for (int index = 0; index < NumRings; index++) begin
        if (force_error_clear[index]) error_clear[index] <= 1'b1;
      end
    end
    if (rst_n && software_on) begin
      for (int index = 0; index < NumRings; index++) begin
        if (ring_tail[index] != ring_head[index] && $urandom_range(0, 999) < read_rate) begin
          int unsigned available;
          int unsigned step;
          available = (ring_head[index] + ring_size[index] - ring_tail[index]) % ring_size[index];
          step = $urandom_range(1, available);
          ring_tail[index] <= 16'((ring_tail[index] + step) % ring_size[index]);
          if (ring_record[index]) tail_with_head++;
        end
        if (ring_error_valid[index] && $urandom_range(0, 999) < error_clear_rate) begin
          error_clear[index] <= 1'b1;
        end
        if (force_error_clear[index]) error_clear[index] <= 1'b1;
        if ($urandom_range(0, 99999) < counter_clear_rate) begin
          drops_clear[index] <= 1'b1;
        end
        if ($urandom_range(0, 99999) < counter_clear_rate) begin
          failed_clear[index] <= 1'b1;
        end
      end
    end
  end

  // An address burst that leaves part of its record for a later burst
  function automatic bit cuts_record();
    int ring;
    int unsigned slot;
    int unsigned word;
    if (!(axi_req.aw_valid && axi_rsp.aw_ready)) return 0;
    if (!locate(axi_req.aw.addr, ring, slot, word)) return 0;
    if (word + int'(axi_req.aw.len) + 1 >= RingWords[ring]) return 0;
    if (ring == 2) return $urandom_range(0, 999) < snippet_drain_rate;
    return $urandom_range(0, 3) == 0;
  endfunction

  // A held snippet with some of its bursts issued and some not
  function automatic bit snippet_in_flight();
    int unsigned issued;
    if (rings[2].occupancy == 0 || current_snippet == null) return 0;
    if (!rings[2].issued.exists(current_snippet.slot)) return 0;
    issued = rings[2].issued[current_snippet.slot];
    return issued != 0 && issued < SnippetWords;
  endfunction

  // Soft reset drain as the registers run it
  always @(posedge clk) begin
    if (!rst_n) begin
      drain <= 1'b0;
      clear <= 1'b0;
      drain_state <= 0;
    end else begin
      unique case (drain_state)
        0: begin
          if (traffic_on && (drain_request || (drain_rate > 0 && (cuts_record() || $urandom_range(
                  0, 99999
              ) < drain_rate)))) begin
            drain_request = 0;
            if (axi_req.w_valid || outstanding != 0) drains_mid_burst++;
            if (snippet_in_flight()) drains_in_snippet++;
            drain <= 1'b1;
            drain_state <= 1;
            drain_cycles <= 0;
          end
        end
        1: begin
          drain_cycles <= drain_cycles + 1;
          if (drain_cycles > 2000) begin
            fail("drain did not finish");
            drain_state <= 2;
            clear <= 1'b1;
          end
          if (drained) begin
            if (aw_queue.size() != 0 || w_queue.size() != 0 || b_queue.size() != 0 ||
                outstanding != 0 || issued_queue.size() != 0) begin
              fail($sformatf(
                   "drained with %0d bursts, %0d beats, %0d responses open",
                   aw_queue.size(),
                   w_queue.size(),
                   b_queue.size()
                   ));
            end
            for (int index = 0; index < NumRings; index++) begin
              if (rings[index].occupancy != 0 && last_word_of[index] != RingWords[index] - 1) begin
                drains_cutting_record++;
              end
            end
            clear <= 1'b1;
            drain_state <= 2;
          end
        end
        default: begin
          clear <= 1'b0;
          drain <= 1'b0;
          drain_state <= 0;
          drains_done++;
        end
      endcase
    end
  end

  // Set a test's knobs
  task automatic configure();
    int bursts;
    beat_rate = 20;
    event_rate = 10;
    aw_ready_rate = 100;
    w_ready_rate = 100;
    b_delay_max = 0;
    error_rate = 0;
    read_rate = 200;
    error_clear_rate = 50;
    counter_clear_rate = 0;
    drain_rate = 0;
    traffic_cycles = 20000;
    write_bursts = 4'(DefaultCfg.WriteBursts);
    snippets_on = 0;
    tick_spacing = 200;
    grant_rate = 70;
    stall_rate = 0;
    stall_min = 200;
    stall_max = 800;
    request_rate = 0;
    near_horizon_rate = 0;
    snippet_drain_rate = 0;
    ring_size = '0;
    ring_size[0] = 16'd16;
    ring_size[1] = 16'd8;
    ring_size[2] = 16'd8;
    case (test_name)
      "basic": ;
      "random": begin
        beat_rate = 30;
        event_rate = 20;
        aw_ready_rate = 60;
        w_ready_rate = 60;
        b_delay_max = 20;
        error_rate = 40;
        read_rate = 40;
        error_clear_rate = 20;
        counter_clear_rate = 20;
        traffic_cycles = 60000;
      end
      "errors": begin
        beat_rate = 30;
        event_rate = 20;
        aw_ready_rate = 80;
        w_ready_rate = 80;
        b_delay_max = 10;
        error_rate = 300;
        read_rate = 100;
        error_clear_rate = 3;
        traffic_cycles = 40000;
      end
      "full_ring": begin
        ring_size[0] = 16'd5;
        ring_size[1] = 16'd3;
        read_rate = 5;
        beat_rate = 40;
        event_rate = 40;
        traffic_cycles = 30000;
      end
      "fifo_full": begin
        beat_rate = 300;
        event_rate = 200;
        aw_ready_rate = 10;
        w_ready_rate = 20;
        b_delay_max = 40;
        read_rate = 500;
        ring_size[0] = 16'd64;
        ring_size[1] = 16'd64;
        traffic_cycles = 20000;
      end
      "burst_limit": begin
        beat_rate   = 200;
        event_rate  = 100;
        b_delay_max = 60;
        read_rate   = 500;
        if ($value$plusargs("bursts=%d", bursts)) write_bursts = 4'(bursts);
        else write_bursts = 4'($urandom_range(0, 15));
        traffic_cycles = 20000;
      end
      "drain": begin
        beat_rate = 60;
        event_rate = 40;
        aw_ready_rate = 50;
        w_ready_rate = 40;
        b_delay_max = 30;
        error_rate = 50;
        read_rate = 100;
        error_clear_rate = 20;
        drain_rate = 40;
        traffic_cycles = 60000;
      end
      "enable": begin
        beat_rate = 30;
        event_rate = 30;
        aw_ready_rate = 80;
        w_ready_rate = 80;
        b_delay_max = 10;
        traffic_cycles = 10000;
      end
      "busy", "busy_error", "busy_drain": begin
        beat_rate = 0;
        event_rate = 0;
        read_rate = 500;
        error_clear_rate = 0;
        traffic_cycles = 5000;
      end
      "reenable_held", "reenable_many", "reenable_queued_beat", "reenable_queued_event": begin
        beat_rate = 0;
        event_rate = 0;
        read_rate = 500;
        error_clear_rate = 0;
        ring_size[1] = 16'd6;
        traffic_cycles = 5000;
      end
      "reenable_snippet": begin
        snippets_on = 1;
        beat_rate = 4;
        event_rate = 4;
        aw_ready_rate = 80;
        w_ready_rate = 80;
        b_delay_max = 10;
        request_rate = 10;
        traffic_cycles = 10000;
      end
      "reset": begin
        beat_rate = 60;
        event_rate = 40;
        aw_ready_rate = 50;
        w_ready_rate = 50;
        b_delay_max = 20;
        error_rate = 20;
        traffic_cycles = 20000;
      end
      "snippet_stall": begin
        snippets_on = 1;
        beat_rate = 3;
        event_rate = 3;
        aw_ready_rate = 90;
        w_ready_rate = 90;
        b_delay_max = 10;
        stall_rate = 150;
        request_rate = 10;
        traffic_cycles = 200000;
      end
      "snippet_full": begin
        snippets_on = 1;
        ring_size[2] = 16'd3;
        beat_rate = 4;
        event_rate = 4;
        read_rate = 2;
        request_rate = 10;
        traffic_cycles = 120000;
      end
      "snippet_truncate": begin
        snippets_on = 1;
        tick_spacing = 40;
        beat_rate = 2;
        event_rate = 2;
        aw_ready_rate = 90;
        w_ready_rate = 90;
        stall_rate = 100;
        stall_min = 100;
        stall_max = 1500;
        near_horizon_rate = 60;
        traffic_cycles = 200000;
      end
      "snippet_busy": begin
        snippets_on = 1;
        beat_rate = 25;
        event_rate = 20;
        aw_ready_rate = 50;
        w_ready_rate = 50;
        b_delay_max = 40;
        error_rate = 5;
        read_rate = 60;
        error_clear_rate = 100;
        grant_rate = 40;
        request_rate = 20;
        traffic_cycles = 150000;
      end
      "snippet_enable": begin
        snippets_on = 1;
        beat_rate = 4;
        event_rate = 4;
        aw_ready_rate = 80;
        w_ready_rate = 80;
        b_delay_max = 10;
        request_rate = 10;
        traffic_cycles = 60000;
      end
      "snippet_drain": begin
        snippets_on = 1;
        beat_rate = 20;
        event_rate = 10;
        aw_ready_rate = 60;
        w_ready_rate = 50;
        b_delay_max = 30;
        error_rate = 10;
        read_rate = 100;
        error_clear_rate = 100;
        drain_rate = 5;
        snippet_drain_rate = 20;
        request_rate = 10;
        traffic_cycles = 150000;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
    burst_limit = limit_of(write_bursts);
  endtask

  // Reset the writer and the memory together
  task automatic hard_reset();
    @(negedge clk);
    rst_n = 1'b0;
    aw_queue.delete();
    issued_queue.delete();
    w_queue.delete();
    b_queue.delete();
    watches.delete();
    outstanding = 0;
    w_burst_word = 0;
    aw_waiting = 0;
    w_waiting = 0;
    fifo_words = 0;
    snippet_pops = 0;
    snippet_discarding = 0;
    beat_counter = 0;
    request_pending = 0;
    offer_next = 0;
    newest_valid = 0;
    truncated_model = 0;
    if (current_snippet != null) current_snippet.dropped = 1;
    current_snippet = null;
    for (int index = 0; index < NumRings; index++) begin
      rings[index] = new(index, RingWords[index], FifoDepths[index]);
      rings[index].restart();
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Enable the rings from a clean state
  task automatic enable_rings();
    @(posedge clk);
    ring_base[0] <= 32'h0000_0F10;
    ring_base[1] <= 32'h0002_0FF8;
    ring_base[2] <= 32'h0004_0A00;
    ring_tail <= '0;
    @(posedge clk);
    ring_enable <= snippets_on ? 3'b111 : 3'b011;
  endtask

  // Wait until the event ring holds nothing in flight
  task automatic wait_event_ring_idle();
    int count;
    count = 0;
    while (!(rings[1].occupancy == 0 && rings[1].head == rings[1].reserve && outstanding == 0)) begin
      @(posedge clk);
      count++;
      if (count > 5000) begin
        fail("event ring did not go idle");
        return;
      end
    end
  endtask

  // Disable and enable the event ring, idle and with records queued
  task automatic enable_sequence();
    int saved_event_rate;
    int count;
    repeat (3000) @(posedge clk);
    saved_event_rate = event_rate;

    $display("%0d disable the event ring while events arrive", cycle);
    @(posedge clk);
    ring_enable[1] <= 1'b0;
    repeat (2000) @(posedge clk);

    $display("%0d enable the idle event ring with an event in the same cycle", cycle);
    event_rate  = 0;
    software_on = 0;
    wait_event_ring_idle();
    @(negedge clk);
    force_event = 1;
    @(posedge clk);
    ring_enable[1] <= 1'b1;
    ring_tail[1]   <= '0;
    #1;
    force_event = 0;
    software_on = 1;
    event_rate  = saved_event_rate;
    repeat (2000) @(posedge clk);

    $display("%0d enable the event ring again with events queued behind a stalled beat", cycle);
    event_rate  = 0;
    beat_rate   = 0;
    software_on = 0;
    wait_event_ring_idle();
    while (rings[0].occupancy != 0) @(posedge clk);
    aw_ready_rate = 0;
    w_ready_rate  = 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    force_beat = 1;
    @(negedge clk);
    force_beat = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    force_event = 1;
    repeat (8) @(negedge clk);
    force_event = 0;
    repeat (2) @(posedge clk);
    if (rings[1].occupancy != EventFifoDepth) begin
      fail($sformatf("event FIFO holds %0d records", rings[1].occupancy));
    end
    ring_enable[1] <= 1'b0;
    @(posedge clk);
    ring_enable[1] <= 1'b1;
    ring_tail[1]   <= '0;
    repeat (2) @(posedge clk);
    aw_ready_rate = 60;
    w_ready_rate = 60;
    count = 0;
    while (rings[1].stale != 0 && count < 2000) begin
      @(posedge clk);
      count++;
    end
    if (rings[1].stale != 0) fail($sformatf("%0d queued events never left", rings[1].stale));
    $display("%0d %0d queued events dropped after the enable", cycle, stale_discards);
    software_on = 1;
    event_rate  = saved_event_rate;
    beat_rate   = 30;
  endtask

  // Enable the snippet ring again right after each of five admissions
  task automatic snippet_enable_sequence();
    for (int round = 0; round < 5; round++) begin
      int unsigned admitted;
      repeat (5000) @(posedge clk);
      admitted = snippets_admitted;
      while (snippets_admitted == admitted) @(posedge clk);
      $display("%0d enable the snippet ring again with a snippet held and unstarted", cycle);
      software_on = 0;
      ring_enable[2] <= 1'b0;
      @(posedge clk);
      ring_enable[2] <= 1'b1;
      ring_tail[2]   <= '0;
      @(posedge clk);
      software_on = 1;
    end
  endtask

  // Enable a ring again several times in a row, a few cycles apart
  task automatic reenable_ring(int ring, int unsigned enables, int unsigned gap);
    for (int unsigned count = 0; count < enables; count++) begin
      @(posedge clk);
      ring_enable[ring] <= 1'b0;
      @(posedge clk);
      ring_enable[ring] <= 1'b1;
      ring_tail[ring]   <= '0;
      repeat (gap) @(posedge clk);
    end
  endtask

  // Release the held responses one at a time, checking the head after each against the rule
  // that a response of an earlier enable moves nothing and every answered record steps it once
  task automatic answer_one_by_one(int ring, int unsigned earlier, int unsigned records);
    int unsigned earlier_left;
    int unsigned answered;
    int count;
    earlier_left = earlier;
    answered = 0;
    while (answered < records) begin
      int owner;
      int unsigned slot;
      int unsigned word;
      bit last;
      count = 0;
      while (b_queue.size() == 0 && count < 5000) begin
        @(negedge clk);
        count++;
      end
      if (count >= 5000) begin
        fail($sformatf("ring %0d: only %0d of %0d records answered", ring, answered, records));
        return;
      end
      if (!locate(b_queue[0].address, owner, slot, word)) owner = -1;
      last = (owner == ring) && (word + b_queue[0].beats == RingWords[ring]);
      responses_released = 1;
      wait_response();
      @(negedge clk);
      @(negedge clk);
      if (last && earlier_left != 0) begin
        earlier_left--;
        expect_head(ring, 0, "after the response of a record of an earlier enable");
      end else if (last) begin
        answered++;
        $display("%0d ring %0d record %0d of the new enable answered, head %0d", cycle, ring,
                 answered, ring_head[ring]);
        expect_head(ring, answered % ring_size[ring], "after a record of the new enable");
      end
      reenable_checks++;
    end
    if (earlier_left != 0) fail($sformatf("%0d earlier records never answered", earlier_left));
  endtask

  // The first event's response owed across many enables, then five events of the newest
  task automatic reenable_held_sequence(int unsigned enables, int unsigned gap);
    int unsigned earlier;
    repeat (50) @(posedge clk);
    software_on = 0;
    wait_until_idle(1);
    expect_head(1, 0, "before the first event");

    $display("%0d one event written with its response held", cycle);
    hold_responses = 1;
    produce(1);
    while (!(rings[1].occupancy == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
             !axi_req.aw_valid && !axi_req.w_valid && b_queue.size() != 0)) begin
      @(negedge clk);
    end
    earlier = 1;

    $display("%0d enable the event ring %0d times with that response owed", cycle, enables);
    reenable_ring(1, enables, gap);
    @(negedge clk);
    expect_busy(1, 1, "with the earlier record still owed");
    expect_head(1, 0, "after the enables");

    $display("%0d five events of the newest enable", cycle);
    for (int record = 0; record < 5; record++) begin
      produce(1);
      repeat (3) @(negedge clk);
    end
    if (rings[1].accepted != 6) fail($sformatf("%0d events admitted", rings[1].accepted));
    answer_one_by_one(1, earlier, 5);
    hold_responses = 0;
    expect_busy_fall(1, 5, "after the five events");
  endtask

  // A record queued behind a stalled record of the other ring across two enables of its ring
  task automatic reenable_queued_sequence(int ring);
    int other;
    longint unsigned drops;
    int count;
    other = 1 - ring;
    repeat (50) @(posedge clk);
    software_on = 0;
    wait_until_idle(0);
    wait_until_idle(1);
    drops = ring_drops[ring];

    $display("%0d ring %0d record queued behind a stalled record of ring %0d", cycle, ring, other);
    aw_ready_rate = 0;
    w_ready_rate  = 0;
    repeat (2) @(posedge clk);
    produce(other);
    repeat (5) @(posedge clk);
    produce(ring);
    repeat (3) @(negedge clk);
    if (rings[ring].occupancy != 1 || rings[ring].issued[0] != 0) begin
      fail($sformatf(
           "ring %0d holds %0d records, %0d words of slot 0 addressed",
           ring,
           rings[ring].occupancy,
           rings[ring].issued[0]
           ));
    end

    $display("%0d enable ring %0d twice with the record queued", cycle, ring);
    reenable_ring(ring, 2, 20);
    aw_ready_rate = 100;
    w_ready_rate = 100;
    count = 0;
    while (rings[ring].stale != 0 && count < 2000) begin
      @(negedge clk);
      count++;
    end
    if (rings[ring].stale != 0) fail("the queued record never left");
    wait_until_idle(ring);
    repeat (5) @(negedge clk);
    expect_head(ring, 0, "after the queued record left");
    if (ring_drops[ring] != 32'(drops + 1)) begin
      fail($sformatf("ring %0d drops %0d, expected %0d", ring, ring_drops[ring], drops + 1));
    end

    $display("%0d three records of the newest enable", cycle);
    for (int record = 0; record < 3; record++) begin
      produce(ring);
      repeat (3) @(negedge clk);
    end
    expect_busy_fall(ring, 3, "after three records of the newest enable");
    reenable_checks++;
  endtask

  // Enable the snippet ring twice right after each of three admissions
  task automatic reenable_snippet_sequence();
    for (int round = 0; round < 3; round++) begin
      int unsigned admitted;
      int unsigned slot;
      repeat (3000) @(posedge clk);
      admitted = snippets_admitted;
      while (snippets_admitted == admitted) @(posedge clk);
      slot = current_snippet.slot;
      $display("%0d enable the snippet ring twice with a snippet held and unstarted", cycle);
      software_on = 0;
      reenable_ring(2, 2, 0);
      if (rings[2].issued.exists(slot) && rings[2].issued[slot] != 0) begin
        fail("the snippet was addressed before the second enable");
      end
      @(posedge clk);
      software_on = 1;
      reenable_checks++;
    end
  endtask

  // Busy of a ring at this falling edge against the value the rules give
  task automatic expect_busy(int ring, bit expected, string what);
    busy_checks++;
    if (ring_busy[ring] !== expected) begin
      fail($sformatf("ring %0d busy %0d %s, expected %0d", ring, ring_busy[ring], what, expected));
    end
  endtask

  task automatic expect_head(int ring, int unsigned expected, string what);
    if (ring_head[ring] != 16'(expected)) begin
      fail($sformatf("ring %0d head %0d %s, expected %0d", ring, ring_head[ring], what, expected));
    end
  endtask

  // Falling edge of the next write response handshake
  task automatic wait_response();
    int count;
    count = 0;
    do begin
      @(negedge clk);
      count++;
    end while (!(axi_rsp.b_valid && axi_req.b_ready) && count < 5000);
    if (count >= 5000) fail("no write response");
  endtask

  // Falling edge of the handshake of the last response owed
  task automatic wait_last_response();
    do
      wait_response();
    while (!(b_queue.size() == 1 && aw_queue.size() == 0 && w_queue.size() == 0 && !axi_req.aw_valid
             && !axi_req.w_valid && rings[0].occupancy == 0 && rings[1].occupancy == 0));
  endtask

  task automatic wait_until_idle(int ring);
    int count;
    count = 0;
    while (!(rings[ring].occupancy == 0 && rings[ring].head == rings[ring].reserve &&
             outstanding == 0 && b_queue.size() == 0)) begin
      @(negedge clk);
      count++;
      if (count > 5000) begin
        fail($sformatf("ring %0d did not go idle", ring));
        return;
      end
    end
  endtask

  // Produce one record of ring 0 or 1 in the cycle after the next rising edge
  task automatic produce(int ring);
    @(negedge clk);
    if (ring == 0) force_beat = 1;
    else force_event = 1;
    @(posedge clk);
    #1;
    force_beat  = 0;
    force_event = 0;
  endtask

  // Error clear pulse in the cycle after the next rising edge
  task automatic pulse_error_clear(int ring);
    @(negedge clk);
    force_error_clear[ring] = 1'b1;
    @(posedge clk);
    #1;
    force_error_clear[ring] = 1'b0;
  endtask

  task automatic wait_error_valid(int ring);
    int count;
    count = 0;
    while (!ring_error_valid[ring] && count < 5000) begin
      @(negedge clk);
      count++;
    end
    if (count >= 5000) fail($sformatf("ring %0d never latched an error", ring));
  endtask

  // Check that busy falls in the first cycle with the final head and a clear error register
  task automatic expect_busy_fall(int ring, int unsigned final_head, string what);
    bit previous_final;
    int count;
    previous_final = 0;
    count = 0;
    @(negedge clk);
    while (ring_busy[ring] && count < 5000) begin
      previous_final = (ring_head[ring] == 16'(final_head)) && !ring_error_valid[ring];
      @(negedge clk);
      count++;
    end
    busy_checks++;
    if (count >= 5000) fail($sformatf("ring %0d busy never fell %s", ring, what));
    if (ring_head[ring] != 16'(final_head) || ring_error_valid[ring]) begin
      fail($sformatf(
           "ring %0d busy fell %s with head %0d and error %0d, expected head %0d",
           ring,
           what,
           ring_head[ring],
           ring_error_valid[ring],
           final_head
           ));
    end
    if (previous_final) fail($sformatf("ring %0d busy fell one cycle late %s", ring, what));
  endtask

  // Rise at the disabling write, fall with the final head, and an enable over a record in flight
  task automatic busy_sequence();
    int unsigned head;
    int unsigned accepted;
    int unsigned published;
    repeat (50) @(posedge clk);
    wait_until_idle(1);

    $display("%0d an event arrives in the cycle its ring is disabled", cycle);
    head = ring_head[1];
    accepted = rings[1].accepted;
    @(negedge clk);
    expect_busy(1, 0, "with the ring idle");
    produce(1);
    @(posedge clk);
    ring_enable[1] <= 1'b0;
    @(negedge clk);
    if (rings[1].accepted != accepted + 1)
      fail("the event of the disabling cycle was not admitted");
    expect_busy(1, 1, "in the cycle after the admission");
    wait_last_response();
    expect_busy(1, 1, "in the response cycle");
    @(negedge clk);
    expect_busy(1, 1, "in the cycle after the response");
    expect_head(1, head, "in the cycle after the response");
    @(negedge clk);
    expect_busy(1, 0, "two cycles after the response");
    expect_head(1, (head + 1) % ring_size[1], "two cycles after the response");
    repeat (20) begin
      @(negedge clk);
      expect_busy(1, 0, "with the ring disabled and idle");
    end

    $display("%0d enable the event ring again over a record awaiting its response", cycle);
    ring_enable[1] <= 1'b1;
    ring_tail[1]   <= '0;
    repeat (5) @(posedge clk);
    hold_responses = 1;
    produce(1);
    while (!(rings[1].occupancy == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
             b_queue.size() != 0)) begin
      @(negedge clk);
    end
    published = rings[1].published;
    @(posedge clk);
    ring_enable[1] <= 1'b0;
    @(posedge clk);
    ring_enable[1] <= 1'b1;
    ring_tail[1]   <= '0;
    @(negedge clk);
    expect_busy(1, 1, "after the enable with a record in flight");
    expect_head(1, 0, "after the enable");
    repeat (30) begin
      @(negedge clk);
      expect_busy(1, 1, "while the earlier record waits for its response");
    end
    hold_responses = 0;
    wait_last_response();
    expect_busy(1, 1, "in the response cycle of the earlier record");
    @(negedge clk);
    expect_busy(1, 0, "in the cycle after the response of the earlier record");
    expect_head(1, 0, "after the earlier record");
    repeat (5) @(negedge clk);
    if (rings[1].published != published) fail("the record of the earlier enable was published");
    if (old_records_written != 1) fail("the record of the earlier enable was not written");
  endtask

  // A failed record keeps the ring busy until its error is cleared
  task automatic busy_error_sequence();
    int unsigned head;
    int unsigned first;
    repeat (50) @(posedge clk);
    wait_until_idle(1);

    $display("%0d one failed event with the ring disabled", cycle);
    head = ring_head[1];
    forced_errors = 1;
    produce(1);
    @(posedge clk);
    ring_enable[1] <= 1'b0;
    wait_last_response();
    @(negedge clk);
    @(negedge clk);
    expect_head(1, (head + 1) % ring_size[1], "after the failed record");
    if (!ring_error_valid[1]) fail("the failed record was not latched");
    repeat (100) begin
      expect_busy(1, 1, "with the failure latched");
      @(negedge clk);
    end
    pulse_error_clear(1);
    @(negedge clk);
    expect_busy(1, 1, "in the cycle of the clear pulse");
    @(negedge clk);
    expect_busy(1, 0, "in the cycle after the clear pulse");
    if (ring_error_valid[1]) fail("RING_ERROR still set after its clear");

    $display("%0d a failed event held at the head with three events behind it", cycle);
    ring_enable[1] <= 1'b1;
    ring_tail[1]   <= '0;
    repeat (5) @(posedge clk);
    forced_errors = 1;
    produce(1);
    wait_error_valid(1);
    wait_until_idle(1);
    hold_responses = 1;
    forced_errors = 1;
    first = ring_head[1];
    @(negedge clk);
    force_event = 1;
    repeat (4) @(posedge clk);
    #1;
    force_event = 0;
    @(posedge clk);
    ring_enable[1] <= 1'b0;
    @(negedge clk);
    expect_busy(1, 1, "with four events admitted");
    hold_responses = 0;
    while (!(rings[1].occupancy == 0 && outstanding == 0 && b_queue.size() == 0)) begin
      @(negedge clk);
      expect_busy(1, 1, "while the events are written");
    end
    repeat (10) @(negedge clk);
    expect_head(1, first, "held before the failed event");
    expect_busy(1, 1, "with the head held");
    pulse_error_clear(1);
    @(negedge clk);
    @(negedge clk);
    wait_error_valid(1);
    pulse_error_clear(1);
    expect_busy_fall(1, (first + 4) % ring_size[1], "after the held failure is cleared");
  endtask

  // Start a drain with responses held, release them and wait for the cycle after the clear
  task automatic drain_past_held_responses();
    int count;
    drain_request = 1;
    repeat (30) @(negedge clk);
    if (drained) fail("drained with responses held");
    hold_responses = 0;
    count = 0;
    while (!clear && count < 5000) begin
      @(negedge clk);
      count++;
    end
    @(negedge clk);
  endtask

  // Soft resets with and without a failure latched, responses held past the drain start
  task automatic busy_drain_sequence();
    int unsigned first;
    int count;
    repeat (50) @(posedge clk);
    wait_until_idle(0);
    wait_until_idle(1);

    $display("%0d soft reset with beats and events on the bus", cycle);
    hold_responses = 1;
    produce(0);
    produce(1);
    produce(0);
    produce(1);
    repeat (40) @(negedge clk);
    drain_past_held_responses();
    expect_busy(0, 0, "in the cycle after the clear");
    expect_busy(1, 0, "in the cycle after the clear");

    $display("%0d soft reset with a failure latched, one held at the head and bursts held", cycle);
    forced_errors = 1;
    produce(0);
    wait_error_valid(0);
    wait_until_idle(0);
    first = ring_head[0];
    hold_responses = 1;
    forced_errors = 1;
    @(negedge clk);
    force_beat = 1;
    repeat (6) @(posedge clk);
    #1;
    force_beat = 0;
    count = 0;
    while (outstanding < DefaultCfg.WriteBursts && count < 200) begin
      @(negedge clk);
      count++;
    end
    if (outstanding != DefaultCfg.WriteBursts)
      fail($sformatf("%0d bursts outstanding", outstanding));
    drain_past_held_responses();
    expect_busy(0, 1, "after the clear with a failure latched");
    if (!ring_error_valid[0]) fail("the soft reset cleared RING_ERROR");
    expect_head(0, first, "held before the failed beat after the clear");
    pulse_error_clear(0);
    @(negedge clk);
    @(negedge clk);
    wait_error_valid(0);
    pulse_error_clear(0);
    expect_busy_fall(0, rings[0].reserve, "after the soft reset and the error clears");
  endtask

  // Run out the traffic and wait for every record to settle
  task automatic finish_traffic();
    int wait_cycles;
    traffic_on = 0;
    software_on = 1;
    error_clear_rate = 200;
    read_rate = 500;
    wait_cycles = 0;
    while (wait_cycles < 40000) begin
      bit settled;
      @(posedge clk);
      wait_cycles++;
      settled = (drain_state == 0) && aw_queue.size() == 0 && w_queue.size() == 0 &&
          b_queue.size() == 0 && outstanding == 0;
      for (int index = 0; index < NumRings; index++) begin
        settled &= rings[index].occupancy == 0 && rings[index].head == rings[index].reserve;
      end
      if (settled) break;
    end
    if (wait_cycles >= 40000) fail("records did not settle");
    repeat (20) @(posedge clk);
  endtask

  // Account for every record produced
  task automatic final_checks();
    int unsigned rings_checked;
    rings_checked = snippets_on ? NumRings : 2;
    for (int index = 0; index < NumRings; index++) begin
      ring_model model;
      model = rings[index];
      $display(
          "ring %0d: %0d produced, %0d published (%0d failed), %0d dropped (%0d for room, %0d for a full FIFO), %0d cycles held, %0d error responses",
          index, model.produced, model.published, model.published_failed, model.total_drops,
          model.room_drops, model.full_drops, model.held_cycles, model.error_responses);
      if (model.produced != model.published + model.total_drops + model.abandoned) begin
        fail($sformatf(
             "ring %0d produced %0d, published %0d, dropped %0d, abandoned by an enable %0d",
             index,
             model.produced,
             model.published,
             model.total_drops,
             model.abandoned
             ));
      end
      if (index < rings_checked && model.published == 0) begin
        fail($sformatf("ring %0d published nothing", index));
      end
    end
    if (!snippets_on && rings[2].produced != 0) fail("snippet offered with the policy off");
    $display(
        "%0d error responses, %0d bursts ending on a 4 KB boundary, %0d bursts outstanding at most (limit %0d), %0d drains, %0d tail writes with a head update",
        error_responses, page_splits, max_outstanding, burst_limit, drains_done, tail_with_head);
    if (page_splits == 0) fail("no burst was split at a 4 KB boundary");
    if (snippets_on) begin
      $display(
          "snippets: %0d admitted, %0d published (%0d truncated, %0d failed), %0d dropped while one was held, %0d dropped by clear",
          snippets_admitted, snippets_published, snippets_truncated, snippets_failed,
          snippet_held_drops, snippet_clear_drops);
      $display(
          "%0d history reads, %0d snippet words in the FIFO at most, longest pause between reads %0d cycles, %0d stalls",
          snippet_grants, max_fifo_words, longest_read_gap, stalls);
      $display(
          "%0d beat and event records watched from an idle writer, %0d behind other records, at most %0d snippet bursts ahead of one, %0d zero-strobe beats",
          watched_idle, watched_queued, max_snippet_bursts_ahead, zero_strobe_beats);
      if (snippets_published == 0) fail("no snippet published");
      if (watched_idle == 0) fail("no record arrived at an idle writer");
    end
    case (test_name)
      "random": begin
        if (tail_with_head == 0) fail("no tail write in a head update cycle");
        if (error_responses == 0) fail("no error response");
      end
      "errors": begin
        if (ring_failed[0] != 32'hFFFF_FFFF) fail("RING_FAILED did not saturate");
        if (rings[0].held_cycles == 0 && rings[1].held_cycles == 0) begin
          fail("the head was never held by a second failure");
        end
        if (rings[0].published_failed + rings[1].published_failed < 2) begin
          fail("fewer than two failed records");
        end
      end
      "full_ring": begin
        if (rings[0].room_drops == 0 || rings[1].room_drops == 0) fail("no drop for room");
        if (ring_drops[0] != 32'hFFFF_FFFF) fail("RING_DROPS did not saturate");
      end
      "fifo_full": begin
        if (rings[0].full_drops == 0) fail("no drop for a full FIFO");
      end
      "burst_limit": begin
        if (max_outstanding != burst_limit) begin
          fail($sformatf("at most %0d bursts outstanding, limit %0d", max_outstanding, burst_limit
               ));
        end
      end
      "enable": begin
        if (stale_discards != EventFifoDepth) begin
          fail($sformatf("%0d queued events dropped, expected %0d", stale_discards, EventFifoDepth
               ));
        end
      end
      "drain": begin
        $display("%0d drains started with a burst open, %0d cut a record short", drains_mid_burst,
                 drains_cutting_record);
        if (drains_done < 3) fail($sformatf("only %0d drains", drains_done));
        if (drains_mid_burst == 0) fail("no drain started with a burst open");
        if (drains_cutting_record == 0) fail("no drain left a record partly written");
      end
      "snippet_stall": begin
        if (max_fifo_words < 17) fail("the snippet FIFO never filled past one burst");
        if (longest_read_gap < 200) fail("history reads never paused for a stall");
        if (stalls < 10) fail("fewer than ten long data stalls");
      end
      "snippet_full": begin
        if (rings[2].room_drops == 0) fail("no snippet dropped for room");
        if (snippet_held_drops == 0) fail("no snippet dropped while one was held");
      end
      "snippet_truncate": begin
        if (snippets_truncated < 3) fail("fewer than three truncated snippets published");
        if (snippets_published < snippets_truncated + 3) fail("fewer than three whole snippets");
      end
      "snippet_busy": begin
        for (int index = 0; index < NumRings; index++) begin
          if (rings[index].error_responses == 0) begin
            fail($sformatf("no error response on ring %0d", index));
          end
        end
        if (snippets_failed == 0) fail("no failed snippet published");
      end
      "snippet_enable": begin
        if (snippet_discards != 5) begin
          fail($sformatf("%0d held snippets discarded after an enable, expected 5", snippet_discards
               ));
        end
      end
      "reenable_held", "reenable_many": begin
        if (reenable_checks < 6) fail($sformatf("%0d directed head checks", reenable_checks));
        if (old_records_written != 1) fail("the record of the first enable was not written");
      end
      "reenable_queued_beat", "reenable_queued_event": begin
        if (reenable_checks != 1) fail("the directed sequence did not finish");
        if (stale_discards != 1) fail($sformatf("%0d queued records dropped", stale_discards));
      end
      "reenable_snippet": begin
        if (reenable_checks != 3) fail("the directed sequence did not finish");
        if (snippet_discards != 3) begin
          fail($sformatf("%0d held snippets discarded, expected 3", snippet_discards));
        end
      end
      "busy", "busy_error", "busy_drain": begin
        $display("%0d busy checks, %0d records of an earlier enable written", busy_checks,
                 old_records_written);
        if (busy_checks < 4) fail("fewer than four directed busy checks");
      end
      "snippet_drain": begin
        $display("%0d drains, %0d with a snippet burst in flight", drains_done, drains_in_snippet);
        if (drains_in_snippet < 3) fail("fewer than three drains with a snippet burst in flight");
        if (zero_strobe_beats == 0) fail("no beat sent with zero strobes");
        if (snippet_clear_drops == 0) fail("no snippet dropped by a soft reset");
      end
      default: ;
    endcase
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    force_beat = 0;
    force_event = 0;
    stale_discards = 0;
    forced_errors = 0;
    hold_responses = 0;
    responses_released = 0;
    reenable_checks = 0;
    drain_request = 0;
    force_error_clear = '0;
    old_records_written = 0;
    busy_checks = 0;
    snippet_discards = 0;
    reset_edges = 0;
    max_outstanding = 0;
    page_splits = 0;
    tail_with_head = 0;
    drains_done = 0;
    drains_mid_burst = 0;
    drains_cutting_record = 0;
    drains_in_snippet = 0;
    error_responses = 0;
    traffic_on = 0;
    software_on = 0;
    model_on = 0;
    stalls = 0;
    burst_serial = 1;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    event_valid = 1'b0;
    ring_enable = '0;
    ring_base = '0;
    ring_tail = '0;
    class_mask = '0;
    every = '0;
    request = 1'b0;
    pre_fiducial = 8'd110;
    tick_valid = 1'b0;
    tick_index = '0;
    tick_wait = 0;
    lift_busy = 0;
    grant_ok = 1'b0;
    strobe_previous = 1'b0;
    strobe_tick_previous = 0;
    read_rvalid = 1'b0;
    read_rdata = '0;
    newest = FirstTick - 1;
    newest_valid = 0;
    next_tick = FirstTick;
    for (int unsigned index = 0; index < HistoryTicks; index++) begin
      longint unsigned tick;
      tick = FirstTick - HistoryTicks + index;
      ram_tick[tick[11:0]] = tick;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("tb_record_writer test %s", test_name);
    configure();
    if (snippets_on) begin
      class_mask = 5'b00101;
      every = 8'd3;
    end
    hard_reset();
    model_on = 1;
    enable_rings();
    traffic_on  = 1;
    software_on = (test_name != "full_ring" && test_name != "snippet_full");

    if (test_name == "reset") begin
      // Reset in mid-traffic, then produce in the first cycle after it
      for (int round = 0; round < 3; round++) begin
        repeat ($urandom_range(2000, 5000)) @(posedge clk);
        $display("%0d hard reset in mid-traffic with %0d bursts open", cycle, outstanding);
        model_on = 0;
        traffic_on = 0;
        software_on = 0;
        ring_enable = '0;
        hard_reset();
        model_on = 1;
        enable_rings();
        traffic_on  = 1;
        software_on = 1;
      end
    end

    if (test_name == "enable") enable_sequence();
    if (test_name == "busy") busy_sequence();
    if (test_name == "busy_error") busy_error_sequence();
    if (test_name == "busy_drain") busy_drain_sequence();
    if (test_name.substr(0, 3) == "busy") begin
      $display("%0d directed busy checks done, %0d errors, random traffic follows", cycle, errors);
      if (!ring_enable[1]) begin
        ring_enable[1] <= 1'b1;
        ring_tail[1]   <= '0;
      end
      beat_rate = 20;
      event_rate = 10;
      error_rate = 20;
      error_clear_rate = 50;
    end
    if (test_name == "snippet_enable") snippet_enable_sequence();
    if (test_name == "reenable_held") reenable_held_sequence(2, 200);
    if (test_name == "reenable_many") reenable_held_sequence(300, 2);
    if (test_name == "reenable_queued_beat") reenable_queued_sequence(0);
    if (test_name == "reenable_queued_event") reenable_queued_sequence(1);
    if (test_name == "reenable_snippet") reenable_snippet_sequence();
    if (test_name.substr(0, 7) == "reenable" && test_name != "reenable_snippet") begin
      $display("%0d directed enable checks done, %0d errors, random traffic follows", cycle,
               errors);
      software_on = 1;
      beat_rate = 20;
      event_rate = 10;
      error_rate = 20;
      error_clear_rate = 50;
    end

    // Start the counters just below saturation
    if (test_name == "full_ring" || test_name == "errors") begin
      @(negedge clk);
      $display("%0d force RING_DROPS and RING_FAILED of ring 0 near their maximum", cycle);
      force dut.g_ring[0].u_ring_state.drops_q = 32'hFFFF_FFF0;
      force dut.g_ring[0].u_ring_state.failed_q = 32'hFFFF_FFFE;
      rings[0].drops  = 32'hFFFF_FFF0;
      rings[0].failed = 32'hFFFF_FFFE;
      @(negedge clk);
      release dut.g_ring[0].u_ring_state.drops_q;
      release dut.g_ring[0].u_ring_state.failed_q;
    end

    for (int done = 0; done < traffic_cycles; done += 5000) begin
      repeat (5000) @(posedge clk);
      $display(
          "%0d cycles: ring 0 %0d published, ring 1 %0d published, ring 2 %0d published, %0d errors so far",
          done + 5000, rings[0].published, rings[1].published, rings[2].published, errors);
      if ((test_name == "full_ring" || test_name == "snippet_full") &&
          done + 5000 >= traffic_cycles / 2) begin
        software_on = 1;
      end
    end
    finish_traffic();
    final_checks();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1s;
    $display("TEST FAILED on timeout");
    $finish;
  end

endmodule
