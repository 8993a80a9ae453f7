// Record writer testbench

`timescale 1ns / 1ps

module tb_record_writer;
  import rbl_pkg::*;

  localparam realtime ClockPeriod = 122ns;
  localparam int unsigned ModelRings = 2;
  localparam int unsigned BeatFifoDepth = DefaultCfg.BeatFifoDepth;
  localparam int unsigned EventFifoDepth = DefaultCfg.EventFifoDepth;
  localparam int unsigned RingWords[NumRings] = '{8, 4, 388};
  localparam int unsigned FifoDepths[ModelRings] = '{BeatFifoDepth, EventFifoDepth};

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
    int unsigned produced;
    int unsigned accepted;
    int unsigned published;
    int unsigned total_drops;
    int unsigned published_failed;
    int unsigned room_drops;
    int unsigned full_drops;
    int unsigned held_cycles;
    int unsigned stale;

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
    endfunction
  endclass

  // One accepted address burst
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

  logic clk;
  logic rst_n;
  logic clear;
  logic drain;
  logic drained;
  logic beat_valid;
  beat_t beat;
  logic event_valid;
  event_t event_record;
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
  logic [NumRings-1:0] ring_record;
  logic ring_drop;
  logic ring_error;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic memory_aw_ready;
  logic memory_w_ready;
  logic memory_b_valid;
  logic [1:0] memory_b_resp;

  rbl_record_writer #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .drain_i           (drain),
      .drained_o         (drained),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .event_valid_i     (event_valid),
      .event_i           (event_record),
      .ring_enable_i     (ring_enable),
      .ring_base_i       (ring_base),
      .ring_size_i       (ring_size),
      .ring_tail_i       (ring_tail),
      .drops_clear_i     (drops_clear),
      .failed_clear_i    (failed_clear),
      .error_clear_i     (error_clear),
      .write_bursts_i    (write_bursts),
      .ring_head_o       (ring_head),
      .ring_drops_o      (ring_drops),
      .ring_failed_o     (ring_failed),
      .ring_error_valid_o(ring_error_valid),
      .ring_error_index_o(ring_error_index),
      .ring_record_o     (ring_record),
      .ring_drop_o       (ring_drop),
      .ring_error_o      (ring_error),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp)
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

  // Run state
  ring_model rings[ModelRings];
  logic [31:0] memory[logic [31:0]];
  burst_t aw_queue[$];
  beat_word_t w_queue[$];
  response_t b_queue[$];
  longint unsigned cycle;
  int errors;
  bit traffic_on;
  bit force_beat;
  bit force_event;
  int unsigned stale_discards;
  bit model_on;
  bit software_on;
  int w_ring;
  int unsigned w_words_left;
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned page_splits;
  int unsigned tail_with_head;
  int unsigned drains_done;
  int unsigned drains_mid_burst;
  int unsigned drains_cutting_record;
  int unsigned error_responses;
  int unsigned drain_state;
  int unsigned drain_cycles;
  bit [NumRings-1:0] clear_drops_pending;
  bit [NumRings-1:0] clear_failed_pending;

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

  // Ring and slot that own a byte address
  function automatic bit locate(logic [31:0] address, output int ring, output int unsigned slot,
                                output int unsigned word);
    for (int index = 0; index < ModelRings; index++) begin
      longint unsigned start;
      longint unsigned bytes;
      start = ring_base[index];
      bytes = RingWords[index] * 4;
      if (address >= start && address < start + bytes * ring_size[index]) begin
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
    for (int index = 0; index < ModelRings; index++) begin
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
    end
    if (ring_head[2] != 0 || ring_drops[2] != 0 || ring_record[2]) begin
      fail("snippet ring changed without a producer");
    end
  endtask

  // Admission of records produced in this cycle
  task automatic model_arrivals(output bit dropped);
    dropped = 0;
    for (int index = 0; index < ModelRings; index++) begin
      ring_model model;
      bit produced;
      bit room;
      model = rings[index];
      produced = (index == 0) ? beat_valid : event_valid;
      if (ring_enable[index] && !model.enable_previous) begin
        model.restart();
        model.stale = model.occupancy;
      end
      model.enable_previous = ring_enable[index];
      if (!produced) continue;
      model.produced++;
      room = ring_size[index] > 1 &&
          model.next(model.reserve, ring_size[index]) != ring_tail[index];
      if (ring_enable[index] && !drain && !clear && model.occupancy < model.depth && room) begin
        logic [31:0] words[$];
        if (index == 0) beat_record(beat, model.sequence_number, words);
        else event_words(event_record, model.sequence_number, words);
        model.expected[model.reserve] = words;
        model.covered[model.reserve] = 0;
        model.slot_failed[model.reserve] = 0;
        model.reserve = model.next(model.reserve, ring_size[index]);
        model.occupancy++;
        model.accepted++;
      end else begin
        if (ring_enable[index] && !room) model.room_drops++;
        if (ring_enable[index] && room && model.occupancy >= model.depth) model.full_drops++;
        model.drops++;
        model.total_drops++;
        dropped = 1;
      end
      model.sequence_number = (model.sequence_number + 1) & 16'hFFFF;
    end
  endtask

  // Data beats sent, and the FIFO entry each record frees
  task automatic model_w_beat();
    if (!(axi_req.w_valid && axi_rsp.w_ready)) return;
    w_queue.push_back('{axi_req.w.data, axi_req.w.strb, axi_req.w.last});
    if (w_words_left == 0) begin
      logic [7:0] record_type;
      record_type = axi_req.w.data[23:16];
      if (record_type == 8'd1) w_ring = 0;
      else if (record_type == 8'd2) w_ring = 1;
      else begin
        fail($sformatf("record starts with type %0d", record_type));
        w_ring = 0;
      end
      w_words_left = RingWords[w_ring];
    end
    if (axi_req.w.strb != 4'hF) begin
      fail($sformatf("write strobe 0x%0h", axi_req.w.strb));
    end
    w_words_left--;
    if (w_words_left == 0) begin
      rings[w_ring].occupancy--;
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
      inject = ($urandom_range(0, 999) < error_rate);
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
    if (response.resp != AxiRespOkay) error_responses++;
    if (!locate(response.address, ring, slot, word)) begin
      fail($sformatf("response for 0x%08h outside every ring", response.address));
      return;
    end
    model = rings[ring];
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
  task automatic model_publish(output bit [ModelRings-1:0] latched);
    latched = '0;
    for (int index = 0; index < ModelRings; index++) begin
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
      end else begin
        logic [31:0] address;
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
      model.published++;
      model.head = model.next(model.head, ring_size[index]);
    end
  endtask

  // Cycle model, run on the values present before each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && model_on) begin
      bit dropped;
      bit failed_completion;
      bit [ModelRings-1:0] latched;
      compare_state();

      // Counter clears come before this edge's increments
      for (int index = 0; index < ModelRings; index++) begin
        if (drops_clear[index]) rings[index].drops = 0;
        if (failed_clear[index]) rings[index].failed = 0;
      end

      model_arrivals(dropped);
      if (clear) begin
        for (int index = 0; index < ModelRings; index++) begin
          if (rings[index].occupancy != 0) dropped = 1;
          rings[index].drops += rings[index].occupancy;
          rings[index].total_drops += rings[index].occupancy;
          rings[index].occupancy = 0;
          rings[index].reserve   = rings[index].complete;
        end
        w_words_left = 0;
      end

      // Records left from before an enable leave the FIFO as drops
      if (ring_drop && !dropped) begin
        for (int index = 0; index < ModelRings; index++) begin
          if (!dropped && rings[index].stale != 0) begin
            rings[index].stale--;
            rings[index].occupancy--;
            rings[index].drops++;
            rings[index].total_drops++;
            stale_discards++;
            dropped = 1;
          end
        end
      end
      if (ring_drop != dropped) begin
        fail($sformatf("drop pulse %0d, model %0d", ring_drop, dropped));
      end

      model_w_beat();
      model_aw();
      model_publish(latched);
      for (int index = 0; index < ModelRings; index++) begin
        if (error_clear[index] && !latched[index]) rings[index].error_valid = 0;
      end
      model_b(failed_completion);
      if (ring_error != failed_completion) begin
        fail($sformatf("error pulse %0d, model %0d", ring_error, failed_completion));
      end
      memory_write();

      // Saturate the model counters like the 32-bit registers
      for (int index = 0; index < ModelRings; index++) begin
        if (rings[index].drops > 32'hFFFF_FFFF) rings[index].drops = 32'hFFFF_FFFF;
        if (rings[index].failed > 32'hFFFF_FFFF) rings[index].failed = 32'hFFFF_FFFF;
      end

      // Offer the oldest response once its delay has passed
      if (!memory_b_valid || axi_req.b_ready) begin
        if (b_queue.size() > 0 && b_queue[0].ready_cycle <= cycle) begin
          memory_b_valid <= 1'b1;
          memory_b_resp  <= b_queue[0].resp;
        end else begin
          memory_b_valid <= 1'b0;
        end
      end
    end else begin
      memory_b_valid <= 1'b0;
      memory_b_resp  <= AxiRespOkay;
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

  // Memory ready stalls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_aw_ready <= 1'b0;
      memory_w_ready  <= 1'b0;
    end else begin
      memory_aw_ready <= ($urandom_range(0, 99) < aw_ready_rate);
      memory_w_ready  <= ($urandom_range(0, 99) < w_ready_rate);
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
    if (rst_n && traffic_on) begin
      beat_valid <= ($urandom_range(0, 999) < beat_rate) || force_beat;
      beat <= random_beat();
      event_valid <= ($urandom_range(0, 999) < event_rate) || force_event;
      event_record <= random_event();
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
    if (rst_n && software_on) begin
      for (int index = 0; index < ModelRings; index++) begin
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
    return (word + int'(axi_req.aw.len) + 1 < RingWords[ring]) && ($urandom_range(0, 3) == 0);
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
          if (traffic_on && drain_rate > 0 && (cuts_record() || $urandom_range(
                  0, 99999
              ) < drain_rate)) begin
            if (axi_req.w_valid || outstanding != 0) drains_mid_burst++;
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
                outstanding != 0) begin
              fail($sformatf(
                   "drained with %0d bursts, %0d beats, %0d responses open",
                   aw_queue.size(),
                   w_queue.size(),
                   b_queue.size()
                   ));
            end
            if (w_words_left != 0) drains_cutting_record++;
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
    ring_size = '0;
    ring_size[0] = 16'd16;
    ring_size[1] = 16'd8;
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
      "reset": begin
        beat_rate = 60;
        event_rate = 40;
        aw_ready_rate = 50;
        w_ready_rate = 50;
        b_delay_max = 20;
        error_rate = 20;
        traffic_cycles = 20000;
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
    w_queue.delete();
    b_queue.delete();
    outstanding  = 0;
    w_words_left = 0;
    for (int index = 0; index < ModelRings; index++) begin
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
    ring_base[2] <= 32'h0004_0000;
    ring_tail <= '0;
    @(posedge clk);
    ring_enable <= 3'b011;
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

  // Run out the traffic and wait for every record to settle
  task automatic finish_traffic();
    int wait_cycles;
    traffic_on = 0;
    software_on = 1;
    error_clear_rate = 200;
    read_rate = 500;
    wait_cycles = 0;
    while (wait_cycles < 20000) begin
      bit settled;
      @(posedge clk);
      wait_cycles++;
      settled = (drain_state == 0) && aw_queue.size() == 0 && w_queue.size() == 0 &&
          b_queue.size() == 0 && outstanding == 0;
      for (int index = 0; index < ModelRings; index++) begin
        settled &= rings[index].occupancy == 0 && rings[index].head == rings[index].reserve;
      end
      if (settled) break;
    end
    if (wait_cycles >= 20000) fail("records did not settle");
    repeat (20) @(posedge clk);
  endtask

  // Account for every record produced
  task automatic final_checks();
    for (int index = 0; index < ModelRings; index++) begin
      ring_model model;
      model = rings[index];
      $display(
          "ring %0d: %0d produced, %0d published (%0d failed), %0d dropped (%0d for room, %0d for a full FIFO), %0d cycles held",
          index, model.produced, model.published, model.published_failed, model.total_drops,
          model.room_drops, model.full_drops, model.held_cycles);
      if (model.produced != model.published + model.total_drops) begin
        fail($sformatf(
             "ring %0d produced %0d, published %0d, dropped %0d",
             index,
             model.produced,
             model.published,
             model.total_drops
             ));
      end
      if (model.published == 0) fail($sformatf("ring %0d published nothing", index));
    end
    $display(
        "%0d error responses, %0d bursts ending on a 4 KB boundary, %0d bursts outstanding at most (limit %0d), %0d drains, %0d tail writes with a head update",
        error_responses, page_splits, max_outstanding, burst_limit, drains_done, tail_with_head);
    if (page_splits == 0) fail("no burst was split at a 4 KB boundary");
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
      default: ;
    endcase
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    force_beat = 0;
    force_event = 0;
    stale_discards = 0;
    reset_edges = 0;
    max_outstanding = 0;
    page_splits = 0;
    tail_with_head = 0;
    drains_done = 0;
    drains_mid_burst = 0;
    drains_cutting_record = 0;
    error_responses = 0;
    w_ring = 0;
    traffic_on = 0;
    software_on = 0;
    model_on = 0;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    event_valid = 1'b0;
    ring_enable = '0;
    ring_base = '0;
    ring_tail = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("tb_record_writer test %s", test_name);
    configure();
    hard_reset();
    model_on = 1;
    enable_rings();
    traffic_on  = 1;
    software_on = (test_name != "full_ring");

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
      $display("%0d cycles: ring 0 %0d published, ring 1 %0d published, %0d errors so far",
               done + 5000, rings[0].published, rings[1].published, errors);
      if (test_name == "full_ring" && done + 5000 >= traffic_cycles / 2) software_on = 1;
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
