// Tree engine and model store testbench

module tb_tree_engine;
  import rbl_pkg::*;
  import tb_tree_pkg::*;

  localparam rbl_cfg_t Cfg = DefaultCfg;
  localparam int Slots = Cfg.Slots;

  // Beat in flight as the beat tracker sees it
  typedef struct {
    bit in_use;
    bit model_valid;
    int bank;
    int model_index;
    int value[MaxFeatures];
    bit queued[MaxFeatures];
    int posts_left;
    result_t reference;
    int version;
    bit verdict_seen;
    longint last_post;
    int beat_id;
  } beat_t;

  typedef struct {
    int slot;
    int feature;
    int value;
  } post_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  // Tracker side
  logic alloc_valid;
  alloc_t alloc;
  logic post_valid;
  post_t post;
  logic [1:0] bank_busy;
  logic desc_bank;
  feature_index_t desc_index;
  descriptor_t desc;
  logic verdict_valid;
  verdict_t verdict;

  // Registers side
  logic clear;
  logic drain;
  logic drained;
  logic [31:0] address;
  logic load;
  logic loading;
  logic pending;
  logic model_valid;
  logic active_bank;
  load_reason_e reason;
  version_t version;
  version_t pending_version;
  logic accepted;
  logic rejected;
  logic swapped;
  logic alloc_bank;
  logic alloc_model_valid;

  // Between the units
  logic [1:0] bank_valid;
  logic [1:0][VersionWidth-1:0] bank_version;
  logic [1:0][TreeIndexWidth:0] tree_count;
  logic [1:0][FeatureIndexWidth:0] feature_count;
  tree_header_t [1:0][Cfg.MaxTrees-1:0] tree_table;
  logic [1:0] node_req;
  logic [1:0] node_bank;
  logic [1:0][NodeIndexWidth-1:0] node_addr;
  logic [1:0][NodeWidth-1:0] node_data;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  rbl_tree_engine #(
      .Cfg(Cfg)
  ) u_tree_engine (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .alloc_valid_i  (alloc_valid),
      .alloc_i        (alloc),
      .post_valid_i   (post_valid),
      .post_i         (post),
      .bank_valid_i   (bank_valid),
      .bank_version_i (bank_version),
      .tree_count_i   (tree_count),
      .tree_table_i   (tree_table),
      .node_req_o     (node_req),
      .node_bank_o    (node_bank),
      .node_addr_o    (node_addr),
      .node_data_i    (node_data),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict)
  );

  rbl_model_store #(
      .Cfg(Cfg)
  ) u_model_store (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clear_i            (clear),
      .drain_i            (drain),
      .drained_o          (drained),
      .address_i          (address),
      .load_i             (load),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .loading_o          (loading),
      .pending_o          (pending),
      .valid_o            (model_valid),
      .bank_o             (active_bank),
      .reason_o           (reason),
      .version_o          (version),
      .pending_version_o  (pending_version),
      .accepted_o         (accepted),
      .rejected_o         (rejected),
      .swapped_o          (swapped),
      .alloc_i            (alloc_valid),
      .alloc_bank_o       (alloc_bank),
      .alloc_model_valid_o(alloc_model_valid),
      .bank_busy_i        (bank_busy),
      .desc_bank_i        (desc_bank),
      .desc_index_i       (desc_index),
      .desc_o             (desc),
      .feature_count_o    (feature_count),
      .bank_valid_o       (bank_valid),
      .bank_version_o     (bank_version),
      .tree_count_o       (tree_count),
      .tree_table_o       (tree_table),
      .node_req_i         (node_req),
      .node_bank_i        (node_bank),
      .node_addr_i        (node_addr),
      .node_data_o        (node_data)
  );

  tb_axi_memory #(
      .ReadBursts(Cfg.ReadBursts)
  ) u_memory (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // Reference state
  tb_model models[$];
  beat_t beats[Slots];
  int order[$];
  post_item_t post_queue[$];
  int errors = 0;
  int verdicts = 0;
  int no_model_verdicts = 0;
  int beat_count = 0;
  longint max_latency = 0;
  int post_gap = 0;

  int ref_active = 0;
  bit ref_valid = 0;
  bit ref_pending = 0;
  bit ref_loading = 0;
  int ref_target = 1;
  int ref_bank_model[2] = '{-1, -1};
  int expect_reason = 0;
  int results = 0;
  int results_at_start = 0;
  int last_result = -1;

  // Print and count a mismatch
  function automatic void fail(string text);
    $display("%0d ERROR %s", cycle, text);
    errors++;
  endfunction

  // Beat tracker's view of the banks in use
  always_comb begin
    bank_busy = '0;
    for (int s = 0; s < Slots; s++) begin
      if (beats[s].in_use && beats[s].model_valid) begin
        bank_busy[beats[s].bank] = 1'b1;
      end
    end
  end

  // Drive one queued post per cycle, with optional random gaps
  always @(negedge clk) begin
    if (!rst_n || post_queue.size() == 0 || (post_gap > 0 && $urandom_range(99) < post_gap)) begin
      post_valid <= 1'b0;
    end else begin
      post_item_t item;
      item = post_queue.pop_front();
      post_valid <= 1'b1;
      post.slot <= slot_t'(item.slot);
      post.feature <= feature_index_t'(item.feature);
      post.value <= feature_t'(item.value);
      beats[item.slot].last_post = cycle;
      beats[item.slot].posts_left--;
    end
  end

  // Check verdicts in allocation order against the reference evaluator
  always @(posedge clk) begin
    if (rst_n && !clear && verdict_valid) begin
      int slot;
      if (order.size() == 0) begin
        fail("verdict with no beat in flight");
      end else begin
        slot = order.pop_front();
        check_verdict(slot);
      end
    end
  end

  function automatic void check_verdict(int slot);
    beat_t  beat;
    longint latency;
    beat = beats[slot];
    verdicts++;
    if (int'(verdict.slot) != slot) begin
      fail($sformatf("verdict slot %0d, expected %0d", verdict.slot, slot));
      return;
    end
    if (!beat.model_valid) begin
      no_model_verdicts++;
      if (!verdict.no_model || verdict.class_id != 3'd4 || verdict.score != '0
          || verdict.margin != '0 || verdict.version != '0) begin
        fail($sformatf("beat %0d: bad no-model verdict", beat.beat_id));
      end
    end else begin
      if (verdict.no_model || int'(verdict.version) != beat.version) begin
        fail($sformatf(
             "beat %0d: version %0d no_model %0d, expected %0d",
             beat.beat_id,
             verdict.version,
             verdict.no_model,
             beat.version
             ));
      end
      for (int k = 0; k < NumClasses; k++) begin
        score_t score;
        score = verdict.score[k];
        if (signed16(score) != beat.reference.score[k]) begin
          fail($sformatf("beat %0d: score %0d is %0d, expected %0d", beat.beat_id, k,
                         signed16(score), beat.reference.score[k]));
        end
      end
      if (int'(verdict.class_id) != beat.reference.class_id
          || int'(verdict.margin) != beat.reference.margin) begin
        fail($sformatf(
             "beat %0d: class %0d margin %0d, expected %0d and %0d",
             beat.beat_id,
             verdict.class_id,
             verdict.margin,
             beat.reference.class_id,
             beat.reference.margin
             ));
      end
    end
    // Measure from the last post before the verdict, which covers every feature the beat read
    latency = cycle - beat.last_post;
    if (latency > max_latency) begin
      max_latency = latency;
    end
    if (latency > Budget) begin
      fail($sformatf("beat %0d: verdict %0d cycles after its last post", beat.beat_id, latency));
    end
    beats[slot].verdict_seen = 1;
  endfunction

  // Free a tracker slot once its verdict and every post are done
  always @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (beats[s].in_use && beats[s].verdict_seen && beats[s].posts_left == 0) begin
        beats[s].in_use = 0;
      end
    end
  end

  // Check load results and the status outputs
  always @(posedge clk) begin
    if (rst_n && (accepted || rejected)) begin
      results++;
      last_result = int'(reason);
      if (accepted && rejected) begin
        fail("accepted and rejected together");
      end
      if (int'(reason) != expect_reason) begin
        fail($sformatf("load ended with reason %0d, expected %0d", reason, expect_reason));
      end
      if (accepted != (expect_reason == 0)) begin
        fail("accept pulse does not match the reason");
      end
      if (loading) begin
        fail("loading still high with the result pulse");
      end
      ref_loading = 0;
      if (accepted) begin
        ref_pending = 1;
      end
    end
    if (rst_n && swapped) begin
      if (!ref_valid || ref_active != int'(active_bank)) begin
        fail("swap pulse without the expected swap");
      end
    end
    // Skip allocation and load cycles, where the reference is already updated
    if (rst_n && !clear && !alloc_valid && !load) begin
      if (pending != ref_pending || model_valid != ref_valid || int'(active_bank) != ref_active) begin
        fail($sformatf("status pending %0d valid %0d bank %0d, expected %0d %0d %0d", pending,
                       model_valid, active_bank, ref_pending, ref_valid, ref_active));
      end
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    clear = 1'b0;
    drain = 1'b0;
    load = 1'b0;
    address = '0;
    desc_bank = 1'b0;
    desc_index = '0;
    post_queue.delete();
    order.delete();
    for (int s = 0; s < Slots; s++) begin
      beats[s].in_use = 0;
      beats[s].posts_left = 0;
      beats[s].verdict_seen = 0;
    end
    ref_active = 0;
    ref_valid = 0;
    ref_pending = 0;
    ref_loading = 0;
    ref_bank_model = '{-1, -1};
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Place an image in memory and start a load; returns at once
  task automatic start_load(int model_index, int reason_expected, int error_word = -1,
                            bit near_page = 0, bit at_once = 0);
    word_t image[$];
    bit [31:0] base;
    models[model_index].build(image);
    base = near_page ? 32'h0002_0000 + 4096 - 4 * $urandom_range(1, 6) :
        32'h0001_0000 + 4 * $urandom_range(0, 2047);
    u_memory.write_words(base, image);
    u_memory.clear_errors();
    if (error_word >= 0) begin
      u_memory.error_word[(base>>2)+error_word] = 1;
    end
    if (!at_once) begin
      @(negedge clk);
    end
    while (alloc_valid) begin
      @(negedge clk);
    end
    address = base;
    load = 1'b1;
    expect_reason = reason_expected;
    ref_pending = 0;
    ref_loading = 1;
    ref_target = 1 - ref_active;
    results_at_start = results;
    if (reason_expected == 0) begin
      ref_bank_model[ref_target] = model_index;
    end
    $display("%0d load %s (%0d words at %h), expecting reason %0d", cycle,
             models[model_index].name, image.size(), base, reason_expected);
    @(negedge clk);
    load = 1'b0;
  endtask

  task automatic wait_result(int timeout = 200000);
    for (int i = 0; i < timeout && results == results_at_start; i++) begin
      @(negedge clk);
    end
    if (results == results_at_start) begin
      fail("load result never came");
    end
  endtask

  // Allocate the next beat like the beat tracker and queue its catch-up posts
  task automatic allocate(int catch_up_percent = 100, int later_delay = 0);
    int slot;
    int model_index;
    tb_model model;

    // Post the older beats' post-RR first, as the next fiducial does
    queue_post_rr();

    slot = -1;
    for (int wait_cycles = 0; slot < 0; wait_cycles++) begin
      if (wait_cycles == 50000) begin
        fail("no free slot for 50,000 cycles");
        dump_state();
        $finish;
      end
      for (int s = Slots - 1; s >= 0; s--) begin
        if (!beats[s].in_use) begin
          slot = s;
        end
      end
      if (slot < 0) begin
        @(negedge clk);
      end
    end
    alloc_valid = 1'b1;
    alloc.slot  = slot_t'(slot);
    #1;

    // Expect a swap when a bank is pending and no load runs
    if (ref_pending && !ref_loading) begin
      ref_active  = 1 - ref_active;
      ref_valid   = 1;
      ref_pending = 0;
    end
    if (int'(alloc_bank) != ref_active || alloc_model_valid != ref_valid) begin
      fail($sformatf(
           "allocation bank %0d valid %0d, expected %0d %0d",
           alloc_bank,
           alloc_model_valid,
           ref_active,
           ref_valid
           ));
    end
    alloc.bank = alloc_bank;
    alloc.model_valid = alloc_model_valid;
    beats[slot].in_use = 1;
    beats[slot].model_valid = alloc_model_valid;
    beats[slot].bank = ref_active;
    beats[slot].verdict_seen = 0;
    beats[slot].beat_id = beat_count++;
    beats[slot].last_post = cycle;
    beats[slot].posts_left = 0;
    for (int f = 0; f < MaxFeatures; f++) begin
      beats[slot].queued[f] = 0;
    end
    order.push_back(slot);

    if (alloc_model_valid) begin
      int later[$];
      model_index = ref_bank_model[ref_active];
      model = models[model_index];
      beats[slot].model_index = model_index;
      beats[slot].version = model.version;
      for (int f = 0; f < MaxFeatures; f++) begin
        beats[slot].value[f] = (f < model.features) ? int'($urandom_range(65535)) - 32768 : 0;
      end
      beats[slot].reference  = model.evaluate(beats[slot].value);
      beats[slot].posts_left = model.features;
      for (int f = 0; f < model.features; f++) begin
        if (model.is_post_rr(f)) begin
          continue;
        end
        if ($urandom_range(99) < catch_up_percent) begin
          queue_post(slot, f);
        end else begin
          later.push_back(f);
        end
      end
      if (later.size() > 0) begin
        fork
          post_later(slot, beats[slot].beat_id, later, later_delay);
        join_none
      end
    end
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // Print the engine's view of every slot
  task automatic dump_state();
    for (int s = 0; s < Slots; s++) begin
      $display("slot %0d: tb in_use %0d verdict %0d posts_left %0d, engine active %0d", s,
               beats[s].in_use, beats[s].verdict_seen, beats[s].posts_left,
               u_tree_engine.active_q[s]);
      $display("  ready %h busy %h blocked %h", u_tree_engine.ready_q[s], u_tree_engine.busy_q[s],
               u_tree_engine.blocked_q[s]);
    end
  endtask

  // Queue every post-RR still owed by the beats in flight, oldest first
  function automatic void queue_post_rr();
    int slots[$];
    for (int s = 0; s < Slots; s++) begin
      if (beats[s].in_use && beats[s].model_valid) begin
        slots.push_back(s);
      end
    end
    slots.sort() with (beats[item].beat_id);
    foreach (slots[p]) begin
      tb_model model;
      model = models[beats[slots[p]].model_index];
      for (int f = 0; f < model.features; f++) begin
        if (model.is_post_rr(f) && !beats[slots[p]].queued[f]) begin
          queue_post(slots[p], f);
        end
      end
    end
  endfunction

  task automatic post_later(int slot, int beat_id, int features[$], int delay);
    repeat (delay) @(negedge clk);
    foreach (features[i]) begin
      // Stop if a clear ended the beat
      if (!beats[slot].in_use || beats[slot].beat_id != beat_id) begin
        return;
      end
      queue_post(slot, features[i]);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(12)) @(negedge clk);
      end
    end
  endtask

  function automatic void queue_post(int slot, int feature);
    post_item_t item;
    item.slot = slot;
    item.feature = feature;
    item.value = beats[slot].value[feature];
    beats[slot].queued[feature] = 1;
    post_queue.push_back(item);
  endfunction

  // Post every remaining post-RR and wait for every verdict
  task automatic finish_beats(int timeout = 100000);
    queue_post_rr();
    for (int i = 0; i < timeout; i++) begin
      bit busy;
      @(negedge clk);
      busy = order.size() > 0;
      for (int s = 0; s < Slots; s++) begin
        busy |= beats[s].in_use;
      end
      if (!busy) begin
        break;
      end
    end
    if (order.size() > 0) begin
      fail($sformatf("%0d beats never got a verdict", order.size()));
    end
  endtask

  `include "tb_tree_tests.svh"
  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    $display("test %s", test);
    reset_all();
    run_test(test);
    repeat (20) @(negedge clk);
    errors += u_memory.errors;
    $display("verdicts %0d (no model %0d), max cycles from last post to verdict %0d", verdicts,
             no_model_verdicts, max_latency);
    $display("AXI bursts %0d, beats %0d, most outstanding %0d", u_memory.bursts_total,
             u_memory.beats_total, u_memory.max_outstanding);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #200ms;
    $display("TEST FAILED by timeout");
    $finish;
  end

endmodule
