// Tree engine and model store test scenarios

// Put each tree in the lane with fewer nodes
function automatic int lighter_lane(tb_model model);
  return (model.lane_nodes(0) <= model.lane_nodes(1)) ? 0 : 1;
endfunction

// Expected budget result of a model against the reference active model
function automatic int budget_reason(tb_model model);
  int full[2];
  int post[2];
  int active_full[2];
  int active_post[2];
  model.lane_budget(full, post);
  active_post = '{0, 0};
  if (ref_valid) begin
    models[ref_bank_model[ref_active]].lane_budget(active_full, active_post);
  end
  for (int lane = 0; lane < 2; lane++) begin
    int worst;
    worst = (post[lane] > active_post[lane]) ? post[lane] : active_post[lane];
    if (worst + full[lane] + Overhead > Budget) begin
      return 11;
    end
  end
  return 0;
endfunction

function automatic int add_model(tb_model model);
  models.push_back(model);
  return models.size() - 1;
endfunction

// Random model within the node limits, post-RR on one descriptor when asked
function automatic int random_model(string name, int version, int trees, int features,
                                    int max_depth, int post_rr_feature);
  tb_model model;
  model = new(name, version, features);
  if (post_rr_feature >= 0) begin
    model.descriptor[post_rr_feature] = tb_model::kind_descriptor(1);
  end
  for (int t = 0; t < trees; t++) begin
    word_t nodes[$];
    grow_tree($urandom_range(max_depth), 25, 127, features, -1, nodes);
    // Keep within the lane capacity
    if (model.lane_nodes(lighter_lane(model)) + nodes.size() > LaneNodes) begin
      break;
    end
    model.add_tree(lighter_lane(model), $urandom_range(4), nodes);
  end
  return add_model(model);
endfunction

// Spine model: per lane, count trees of depth 6, the first post_trees with post-RR at the root
function automatic int spine_model(string name, int version, int count, int post_trees,
                                   int root_feature, int extra_leaves);
  tb_model model;
  model = new(name, version, 4);
  model.descriptor[0] = tb_model::kind_descriptor(1);
  model.descriptor[1] = tb_model::kind_descriptor(0);
  model.descriptor[2] = tb_model::kind_descriptor(2);
  model.descriptor[3] = tb_model::kind_descriptor(6);
  for (int t = 0; t < count; t++) begin
    for (int lane = 0; lane < 2; lane++) begin
      word_t nodes[$];
      spine_tree(6, 4, (t < post_trees) ? 0 : root_feature, 1, nodes);
      // Keep the walk away from post-RR below the root
      for (int i = 2; i < nodes.size(); i += 2) begin
        if (nodes[i][31] == 1'b0 && nodes[i][30:25] == 6'd0) begin
          nodes[i][30:25] = 6'(root_feature);
        end
      end
      model.add_tree(lane, (t + lane) % 5, nodes);
    end
  end
  for (int i = 0; i < extra_leaves; i++) begin
    model.add_tree(0, 0, '{leaf_node(7)});
  end
  return add_model(model);
endfunction

// Random deep trees, half with post-RR at the root, filled with chains so that
// max(P new, P active) + F reaches exactly 224 on both lanes, or one read more
function automatic int edge_model(string name, int version, bit over);
  tb_model model;
  int full[2];
  int post[2];
  int active_full[2];
  int active_post[2];
  model = new(name, version, 8);
  model.descriptor[7] = tb_model::kind_descriptor(1);
  for (int t = 0; t < 16; t++) begin
    word_t nodes[$];
    grow_tree(6, 10, 127, 7, -1, nodes);
    if ((t / 2) % 2 == 0 && nodes[0][31] == 1'b0) begin
      nodes[0][30:25] = 6'd7;
    end
    model.add_tree(t % 2, $urandom_range(4), nodes);
  end
  active_post = '{0, 0};
  if (ref_valid) begin
    models[ref_bank_model[ref_active]].lane_budget(active_full, active_post);
  end
  model.lane_budget(full, post);
  for (int lane = 0; lane < 2; lane++) begin
    int need;
    need = Budget - Overhead - full[lane] - ((post[lane] > active_post[lane]) ? post[lane] : active_post[lane]);
    if (need < 0) begin
      fail($sformatf("%s: random trees already over the budget", name));
    end
    while (need > 0) begin
      word_t nodes[$];
      int reads;
      reads = (need >= 7) ? 7 : need;
      spine_tree(reads - 1, 7, -1, 1, nodes);
      model.add_tree(lane, $urandom_range(4), nodes);
      need -= reads;
    end
  end
  if (over) begin
    model.add_tree(0, 0, '{leaf_node(3)});
  end
  return add_model(model);
endfunction

task automatic load_and_check(int model_index, int error_word = -1);
  int expected;
  expected = models[model_index].expect_reason;
  if (expected == 0) begin
    expected = budget_reason(models[model_index]);
  end
  if (error_word >= 0) begin
    expected = 1;
  end
  start_load(model_index, expected, error_word, $urandom_range(3) == 0);
  wait_result();
  check_tables(model_index);
endtask

// Read back the descriptors of an accepted bank
task automatic check_tables(int model_index);
  tb_model model;
  int bank;
  model = models[model_index];
  if (last_result != 0) begin
    return;
  end
  bank = 1 - ref_active;
  desc_bank = 1'(bank);
  for (int f = 0; f < model.features; f++) begin
    desc_index = feature_index_t'(f);
    #1;
    if (desc != model.descriptor[f]) begin
      fail($sformatf("descriptor %0d of bank %0d reads %h, expected %h", f, bank, desc,
                     model.descriptor[f]));
    end
  end
  if (int'(tree_count[bank]) != model.trees || int'(feature_count[bank]) != model.features || int'(bank_version[bank]) != model.version
      || !bank_valid[bank] || int'(pending_version) != model.version) begin
    fail("bank status after accept");
  end
  @(negedge clk);
endtask

// Run beats one tick apart, with a share of features posted late
task automatic run_beats(int count, int tick, int catch_up_percent);
  for (int i = 0; i < count; i++) begin
    allocate(catch_up_percent, i % 41);
    repeat (tick) @(negedge clk);
  end
endtask

// Check the reason of the last load against a fixed value
function automatic void expect_last(int reason_code);
  if (last_result != reason_code) begin
    fail($sformatf("last load ended with %0d, the budget rule gives %0d", last_result, reason_code));
  end
endfunction

task automatic do_clear();
  @(negedge clk);
  clear = 1'b1;
  if (ref_loading) begin
    expect_reason = 12;
  end
  ref_pending = 0;
  post_queue.delete();
  order.delete();
  for (int s = 0; s < Slots; s++) begin
    beats[s].in_use = 0;
    beats[s].posts_left = 0;
  end
  @(negedge clk);
  clear = 1'b0;
  repeat (2) @(negedge clk);
endtask

task automatic test_no_model();
  int model_index;
  $display("beats before any model");
  for (int i = 0; i < 8; i++) begin
    allocate();
    repeat ($urandom_range(1, 4)) @(negedge clk);
  end
  finish_beats();
  model_index = random_model("small", 17, 6, 5, 3, 4);
  load_and_check(model_index);
  $display("beats after the first model");
  run_beats(12, 60, 70);
  finish_beats();
endtask

task automatic test_basic();
  int model_index;
  model_index = random_model("basic", 3, 24, 16, 6, 2);
  load_and_check(model_index);
  run_beats(40, 80, 60);
  finish_beats();
endtask

task automatic test_random();
  int rounds;
  u_memory.ar_stall = 30;
  u_memory.r_stall = 30;
  post_gap = 20;
  rounds = 9;
  for (int r = 0; r < rounds; r++) begin
    int model_index;
    int trees;
    int features;
    trees = $urandom_range(1, 64);
    features = $urandom_range(1, 64);
    model_index = random_model($sformatf("random%0d", r), 100 + r, trees, features, 6,
                               ($urandom_range(1) == 1) ? $urandom_range(features - 1) : -1);
    $display("round %0d: %0d trees, %0d features", r, trees, features);
    // Inject an error response into every third image
    if (r % 3 == 2) begin
      word_t image[$];
      models[model_index].build(image);
      load_and_check(model_index, $urandom_range(image.size() - 1));
    end else begin
      load_and_check(model_index);
    end
    run_beats(30, $urandom_range(30, 300), $urandom_range(30, 100));
  end
  finish_beats();
endtask

task automatic test_budget_edge();
  int edge_post;
  int over_post;
  int edge_plain;
  int over_plain;
  int full_plain;
  // Four post-RR roots and 28 trees per lane: P 28 plus F 196 is exactly the edge
  edge_post = spine_model("edge post-RR", 1, 28, 4, 1, 0);
  over_post = spine_model("one read over", 2, 28, 4, 1, 1);
  edge_plain = spine_model("edge beside post-RR", 3, 28, 0, 1, 0);
  over_plain = spine_model("over beside post-RR", 4, 28, 0, 1, 1);
  full_plain = spine_model("full without post-RR", 5, 32, 0, 1, 0);
  load_and_check(over_post);
  expect_last(11);
  load_and_check(edge_post);
  expect_last(0);
  run_beats(6, 300, 100);
  finish_beats();
  load_and_check(over_plain);
  expect_last(11);
  load_and_check(full_plain);
  expect_last(11);
  load_and_check(edge_plain);
  expect_last(0);
  run_beats(6, 300, 100);
  finish_beats();
  // With no post-RR active, a model of 224 reads per lane fits
  load_and_check(full_plain);
  expect_last(0);
  run_beats(4, 300, 100);
  finish_beats();
  load_and_check(edge_post);
  expect_last(0);
  run_beats(4, 300, 100);
  finish_beats();

  // Random trees at the edge and one read over, against the active model's P
  for (int round = 0; round < 4; round++) begin
    int over;
    int at_edge;
    over = edge_model($sformatf("random one read over %0d", round), 20 + round, 1);
    load_and_check(over);
    expect_last(11);
    at_edge = edge_model($sformatf("random at the edge %0d", round), 30 + round, 0);
    load_and_check(at_edge);
    expect_last(0);
    run_beats(6, 300, 100);
    finish_beats();
  end
endtask

// Older beat's post-RR and a newer beat's features in one tick, across a swap
task automatic test_latency();
  int with_post;
  int without_post;
  with_post = spine_model("post-RR heavy", 11, 28, 4, 1, 0);
  without_post = spine_model("no post-RR", 12, 28, 0, 3, 0);
  load_and_check(with_post);
  for (int round = 0; round < 4; round++) begin
    allocate(100, 0);
    repeat (400) @(negedge clk);
    allocate(100, 0);
    repeat (400) @(negedge clk);
    load_and_check((round % 2 == 0) ? without_post : with_post);
    allocate(100, 0);
    repeat (600) @(negedge clk);
    finish_beats();
    $display("round %0d: max cycles from last post to verdict %0d (budget 256, reads 224)",
             round, max_latency);
  end
  if (max_latency < 200) begin
    fail("the worst case was not reached");
  end
endtask

// One fault per image, each rejected with its reason and no swap
task automatic test_malformed();
  int good;
  good = random_model("good", 40, 8, 6, 4, 5);
  load_and_check(good);
  run_beats(3, 100, 100);
  for (int fault = 0; fault < 25; fault++) begin
    tb_model model;
    int index;
    int error_word;
    word_t nodes[$];
    error_word = -1;
    model = new($sformatf("fault%0d", fault), 50 + fault, 6);
    model.descriptor[5] = tb_model::kind_descriptor(1);
    for (int t = 0; t < 5; t++) begin
      grow_tree(3, 0, 127, 6, 2, nodes);
      model.add_tree(t % 2, t, nodes);
    end
    case (fault)
      0: begin
        model.name = "self loop";
        model.lane_word[0][0][22:16] = 7'd0;
        model.expect_reason = 6;
      end
      1: begin
        model.name = "pointer into the next tree";
        model.lane_word[0][0][22:16] = 7'(model.tree_count[0]);
        model.expect_reason = 6;
      end
      2: begin
        model.name = "wrong right offset";
        model.lane_word[0][0][22:16] = model.lane_word[0][0][22:16] - 7'd1;
        model.expect_reason = 6;
      end
      3: begin
        model.name = "depth 7";
        spine_tree(7, 6, -1, 0, nodes);
        model.add_tree(1, 1, nodes);
        model.expect_reason = 7;
      end
      4: begin
        model.name = "feature index not below F";
        model.lane_word[1][0][30:25] = 6'd6;
        model.expect_reason = 8;
      end
      5: begin
        model.name = "bad CRC";
        model.crc_flip = 1;
        model.expect_reason = 10;
      end
      6: begin
        model.name = "undefined descriptor kind";
        model.descriptor[3] = tb_model::kind_descriptor(9);
        model.expect_reason = 4;
      end
      7: begin
        model.name = "lead 3";
        model.descriptor[2] = tb_model::detail_descriptor(3, 2, 10);
        model.expect_reason = 4;
      end
      8: begin
        model.name = "level 0";
        model.descriptor[2] = tb_model::detail_descriptor(1, 0, 10);
        model.expect_reason = 4;
      end
      9: begin
        model.name = "level 6";
        model.descriptor[1] = tb_model::detail_descriptor(1, 6, 10);
        model.expect_reason = 4;
      end
      10: begin
        model.name = "class 5";
        model.tree_class[3] = 5;
        model.expect_reason = 5;
      end
      11: begin
        model.name = "level-2 approximation";
        model.descriptor[0] = {3'd0, 5'd0, 8'd40, 7'd0, 3'd2, 2'd1, 4'd4};
        model.expect_reason = 4;
      end
      12: begin
        model.name = "bad magic";
        model.header_override[0] = 1;
        model.header_word[0] = 32'h4D4C_4253;
        model.expect_reason = 2;
      end
      13: begin
        model.name = "format 2";
        model.header_override[1] = 1;
        model.header_word[1] = {16'(model.version), 8'd0, 8'd2};
        model.expect_reason = 2;
      end
      14: begin
        model.name = "65 trees";
        model.header_override[2] = 1;
        model.header_word[2] = {16'd0, 8'd65, 8'd6};
        model.expect_reason = 3;
      end
      15: begin
        model.name = "lane over 2112 nodes";
        model.header_override[3] = 1;
        model.header_word[3] = {4'd0, 12'(model.lane_nodes(1)), 4'd0, 12'd2113};
        model.expect_reason = 3;
      end
      16: begin
        model.name = "root not the next free index";
        model.tree_root[2] = model.tree_root[2] + 1;
        model.expect_reason = 5;
      end
      17: begin
        model.name = "node count 0";
        model.tree_count[4] = 0;
        model.expect_reason = 5;
      end
      18: begin
        model.name = "lane words not used by its trees";
        model.lane_word[1].push_back(leaf_node(5));
        model.expect_reason = 9;
      end
      19: begin
        model.name = "tree closes before its count";
        model.tree_count[4] = model.tree_count[4] + 1;
        model.lane_word[0].push_back(leaf_node(5));
        model.expect_reason = 9;
      end
      20: begin
        model.name = "reserved node bits";
        model.lane_word[1][model.tree_root[1]+1][24] = 1'b1;
        model.expect_reason = 6;
      end
      21: begin
        model.name = "tree runs past its count";
        model.tree_count[4] = model.tree_count[4] - 1;
        void'(model.lane_word[0].pop_back());
        model.expect_reason = 6;
      end
      22: begin
        model.name = "read error";
        error_word = 4 + 6 + 2;
      end
      23: begin
        model.name = "empty feature table";
        model.features = 0;
        model.expect_reason = 3;
      end
      24: begin
        model.name = "reserved bits in the last leaf";
        model.lane_word[1][model.lane_word[1].size()-1][20] = 1'b1;
        model.expect_reason = 6;
      end
      default: ;
    endcase
    index = add_model(model);
    load_and_check(index, error_word);
    if (pending || last_result == 0) begin
      fail($sformatf("%s was not rejected", model.name));
    end
    allocate(100, 0);
    repeat (150) @(negedge clk);
  end
  finish_beats();
endtask

// 33 trees of 121 nodes and 31 single-leaf trees
task automatic test_large();
  tb_model model;
  int index;
  int full[2];
  int post[2];
  model = new("4,024 nodes", 77, 64);
  for (int t = 0; t < 33; t++) begin
    word_t nodes[$];
    full_tree(6, 3, 64, nodes);
    if (nodes.size() != 121) begin
      fail($sformatf("tree of %0d nodes", nodes.size()));
    end
    model.add_tree(lighter_lane(model), t % 5, nodes);
  end
  for (int t = 0; t < 31; t++) begin
    model.add_tree(lighter_lane(model), t % 5, '{leaf_node(t * 3 - 40)});
  end
  model.lane_budget(full, post);
  $display("lanes hold %0d and %0d nodes, F %0d and %0d", model.lane_nodes(0),
           model.lane_nodes(1), full[0], full[1]);
  index = add_model(model);
  load_and_check(index);
  if (last_result != 0) begin
    fail("large model rejected");
  end
  run_beats(12, 200, 100);
  finish_beats();
endtask

// Second load before any fiducial, fiducials during it, and a CRC failure on it
task automatic test_reload();
  int first;
  int second;
  int third;
  first = random_model("first", 201, 10, 8, 5, 7);
  second = random_model("second", 202, 12, 8, 5, 7);
  models[second].crc_flip = 1;
  models[second].expect_reason = 10;
  third = random_model("third", 203, 12, 8, 5, -1);
  load_and_check(first);
  u_memory.r_stall = 85;
  start_load(second, 10);
  for (int i = 0; i < 6; i++) begin
    allocate(100, 0);
    repeat (40) @(negedge clk);
  end
  wait_result();
  u_memory.r_stall = 0;
  run_beats(4, 100, 100);
  if (model_valid) begin
    fail("a model became active from a cleared pending bank");
  end
  load_and_check(third);
  run_beats(6, 100, 80);
  finish_beats();
endtask

// Swap while beats are in flight, then a load that waits for the old bank
task automatic test_swap();
  int first;
  int second;
  int third;
  first = random_model("first", 301, 40, 20, 6, 0);
  second = random_model("second", 302, 30, 20, 6, 1);
  third = random_model("third", 303, 20, 20, 6, -1);
  load_and_check(first);
  post_gap = 60;
  for (int round = 0; round < 3; round++) begin
    allocate(40, 30);
    allocate(40, 30);
    load_and_check((round % 2 == 0) ? second : first);
    allocate(40, 30);
    // The old bank stays busy, so this load must wait for its beats
    start_load(third, budget_reason(models[third]));
    repeat (20) @(negedge clk);
    if (!loading) begin
      fail("load did not wait for the busy bank");
    end
    allocate(100, 0);
    finish_beats();
    wait_result();
    run_beats(3, 200, 100);
    finish_beats();
  end
endtask

// Drain and clear in the middle of a load
task automatic test_drain_clear();
  int first;
  int second;
  first = random_model("first", 401, 20, 10, 5, 3);
  second = random_model("second", 402, 30, 10, 6, -1);
  load_and_check(first);
  run_beats(3, 100, 100);
  finish_beats();

  $display("drain in mid-load");
  u_memory.r_stall = 80;
  start_load(second, 12);
  repeat (60) @(negedge clk);
  drain = 1'b1;
  while (!drained) begin
    @(negedge clk);
  end
  wait_result();
  if (u_memory.outstanding() != 0) begin
    fail("drained with bursts outstanding");
  end
  do_clear();
  drain = 1'b0;
  run_beats(3, 100, 100);
  finish_beats();

  $display("clear in mid-load without a drain");
  start_load(second, 12);
  repeat (80) @(negedge clk);
  do_clear();
  wait_result(10);
  u_memory.r_stall = 20;
  load_and_check(second);

  $display("clear with a pending bank");
  do_clear();
  if (pending || bank_valid[1-active_bank]) begin
    fail("pending bank survived the clear");
  end
  run_beats(3, 100, 100);
  finish_beats();
  load_and_check(second);
  run_beats(3, 100, 100);
  finish_beats();
endtask

// Soft reset drain that rises in the cycle of the last image word, one cycle before it, or after it
task automatic test_drain_last_word();
  int first;
  int second;
  int words;
  int fired;
  word_t image[$];
  first = random_model("first", 601, 12, 8, 4, 2);
  second = random_model("second", 602, 16, 8, 5, -1);
  load_and_check(first);
  models[second].build(image);
  words = image.size();

  for (int offset = -1; offset <= 1; offset++) begin
    $display("%0d drain at word %0d of %0d", cycle, words + offset, words);
    u_memory.r_stall = 0;
    // A drain before or with the last word aborts the load, one after it leaves an accepted bank
    start_load(second, (offset <= 0) ? 12 : budget_reason(models[second]));
    fired = 0;
    while (fired < words + offset - 1 || !(axi_rsp.r_valid && axi_req.r_ready)) begin
      @(posedge clk);
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        fired++;
      end
      @(negedge clk);
      if (results != results_at_start) begin
        break;
      end
    end
    drain = 1'b1;
    while (!drained) begin
      @(negedge clk);
    end
    wait_result();
    if (u_memory.outstanding() != 0) begin
      fail("drained with bursts outstanding");
    end
    if ((offset <= 0) && (pending || loading)) begin
      fail("an aborted load left a pending bank");
    end
    do_clear();
    drain = 1'b0;
    if (pending || bank_valid[1-active_bank]) begin
      fail("pending bank survived the clear");
    end
    run_beats(2, 100, 100);
    finish_beats();
  end
  load_and_check(second);
  run_beats(3, 100, 100);
  finish_beats();
endtask

// Hard reset in mid-load and mid-walk, then a load and a beat right after it
task automatic test_reset();
  int first;
  int second;
  first = random_model("first", 501, 30, 12, 6, 4);
  second = random_model("second", 502, 20, 12, 6, -1);
  for (int round = 0; round < 3; round++) begin
    u_memory.r_stall = 50;
    start_load(first, 0);
    repeat (40 + 30 * round) @(negedge clk);
    $display("%0d reset in mid-load", cycle);
    reset_all();
    u_memory.r_stall = 0;
    if (loading || pending || model_valid || bank_valid != '0) begin
      fail("state survived the reset");
    end
    // Start a load in the first cycle after reset
    start_load(second, 0, -1, 0, 1);
    wait_result();
    run_beats(3, 50, 50);
    allocate(30, 5);
    repeat (3 + round) @(negedge clk);
    $display("%0d reset with beats in flight", cycle);
    reset_all();
    // Allocate in the first cycle after reset, before any model
    allocate();
    finish_beats();
  end
endtask

task automatic run_test(string test);
  case (test)
    "no_model": test_no_model();
    "basic": test_basic();
    "random": test_random();
    "budget_edge": test_budget_edge();
    "latency": test_latency();
    "malformed": test_malformed();
    "large": test_large();
    "reload": test_reload();
    "swap": test_swap();
    "drain_clear": test_drain_clear();
    "drain_last_word": test_drain_last_word();
    "reset": test_reset();
    default: fail($sformatf("unknown test %s", test));
  endcase
endtask
