// Model image builder and reference evaluator

package tb_tree_pkg;

  localparam int MaxTrees = 64;
  localparam int MaxFeatures = 64;
  localparam int NumClasses = 5;
  localparam int LaneNodes = 2112;
  localparam int Overhead = 32;
  localparam int Budget = 256;

  typedef bit [31:0] word_t;

  // Reference result of one beat
  typedef struct {
    int score[NumClasses];
    int class_id;
    int margin;
  } result_t;

  // Compute CRC-32 (IEEE 802.3) over words, byte 0 first
  function automatic word_t crc32(word_t words[$]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      for (int b = 0; b < 4; b++) begin
        bit [7:0] value;
        value = words[i][8*b+:8];
        for (int k = 0; k < 8; k++) begin
          if ((crc[0] ^ value[k]) == 1'b1) begin
            crc = (crc >> 1) ^ 32'hEDB8_8320;
          end else begin
            crc = crc >> 1;
          end
        end
      end
    end
    return ~crc;
  endfunction

  function automatic word_t internal_node(int feature, int right, int threshold);
    return {1'b0, 6'(feature), 2'b00, 7'(right), 16'(threshold)};
  endfunction

  function automatic word_t leaf_node(int score);
    return {1'b1, 15'd0, 16'(score)};
  endfunction

  function automatic int signed16(bit [15:0] value);
    return int'($signed(value));
  endfunction

  class tb_model;
    string name;
    int version;
    int features;
    word_t descriptor[MaxFeatures];
    int trees;
    int tree_lane[MaxTrees];
    int tree_class[MaxTrees];
    int tree_root[MaxTrees];
    int tree_count[MaxTrees];
    word_t lane_word[2][$];

    // Faults applied by build()
    int expect_reason;
    bit crc_flip;
    int header_word[4];
    bit header_override[4];

    function new(string name, int version, int features);
      this.name = name;
      this.version = version;
      this.features = features;
      this.trees = 0;
      this.expect_reason = 0;
      this.crc_flip = 0;
      for (int i = 0; i < 4; i++) begin
        header_override[i] = 0;
      end
      // Give every feature a valid descriptor, feature 0 is post-RR unless changed
      for (int f = 0; f < MaxFeatures; f++) begin
        descriptor[f] = detail_descriptor(f % 3, 1 + (f % 5), f % 256);
      end
    endfunction

    static function word_t detail_descriptor(int lead, int level, int position);
      return {3'd0, 5'd0, 8'(position), 7'd0, 3'(level), 2'(lead), 4'd3};
    endfunction

    static function word_t kind_descriptor(int kind);
      return {28'd0, 4'(kind)};
    endfunction

    function bit is_post_rr(int feature);
      return descriptor[feature][3:0] == 4'd1;
    endfunction

    // Append a tree given in preorder
    function void add_tree(int lane, int class_id, word_t nodes[$]);
      tree_lane[trees]  = lane;
      tree_class[trees] = class_id;
      tree_root[trees]  = lane_word[lane].size();
      tree_count[trees] = nodes.size();
      foreach (nodes[i]) begin
        lane_word[lane].push_back(nodes[i]);
      end
      trees++;
    endfunction

    function int lane_nodes(int lane);
      return lane_word[lane].size();
    endfunction

    // Build the image words with the CRC
    function void build(output word_t image[$]);
      word_t header[4];
      image = {};
      header[0] = 32'h4D4C_4252;
      header[1] = {16'(version), 8'd0, 8'd1};
      header[2] = {16'd0, 8'(trees), 8'(features)};
      header[3] = {4'd0, 12'(lane_word[1].size()), 4'd0, 12'(lane_word[0].size())};
      for (int i = 0; i < 4; i++) begin
        image.push_back(header_override[i] ? word_t'(header_word[i]) : header[i]);
      end
      for (int f = 0; f < features; f++) begin
        image.push_back(descriptor[f]);
      end
      for (int t = 0; t < trees; t++) begin
        image.push_back(
            {1'(tree_lane[t]), 3'(tree_class[t]), 12'(tree_root[t]), 8'd0, 8'(tree_count[t])});
      end
      for (int lane = 0; lane < 2; lane++) begin
        foreach (lane_word[lane][i]) begin
          image.push_back(lane_word[lane][i]);
        end
      end
      image.push_back(crc32(image) ^ (crc_flip ? 32'h0000_0100 : 32'h0));
    endfunction

    // Longest walk of a tree, and longest walk from a post-RR test
    function void tree_walks(int t, output int full, output int post);
      int depth[$];
      int pending[$];
      int post_depth[$];
      int node_depth;
      int node_post;
      full = 0;
      post = 0;
      node_depth = 0;
      node_post = -1;
      for (int i = 0; i < tree_count[t]; i++) begin
        word_t word;
        word = lane_word[tree_lane[t]][tree_root[t]+i];
        if (word[31] == 1'b0) begin
          int child_post;
          child_post = node_post;
          if (child_post < 0 && is_post_rr(int'(word[30:25]))) begin
            child_post = node_depth;
          end
          depth.push_back(node_depth + 1);
          post_depth.push_back(child_post);
          node_depth = node_depth + 1;
          node_post  = child_post;
        end else begin
          if (node_depth + 1 > full) begin
            full = node_depth + 1;
          end
          if (node_post >= 0 && node_depth - node_post + 1 > post) begin
            post = node_depth - node_post + 1;
          end
          if (depth.size() > 0) begin
            node_depth = depth.pop_back();
            node_post  = post_depth.pop_back();
          end
        end
      end
    endfunction

    // Sum the walks of each lane
    function void lane_budget(output int full[2], output int post[2]);
      full[0] = 0;
      full[1] = 0;
      post[0] = 0;
      post[1] = 0;
      for (int t = 0; t < trees; t++) begin
        int tree_full;
        int tree_post;
        tree_walks(t, tree_full, tree_post);
        full[tree_lane[t]] += tree_full;
        post[tree_lane[t]] += tree_post;
      end
    endfunction

    // Evaluate the ensemble on one set of feature values
    function result_t evaluate(int value[MaxFeatures]);
      result_t result;
      int sum[NumClasses];
      int top;
      int second;
      for (int k = 0; k < NumClasses; k++) begin
        sum[k] = 0;
      end
      for (int t = 0; t < trees; t++) begin
        int node;
        node = tree_root[t];
        forever begin
          word_t word;
          word = lane_word[tree_lane[t]][node];
          if (word[31]) begin
            sum[tree_class[t]] += signed16(word[15:0]);
            break;
          end
          if (value[word[30:25]] < signed16(word[15:0])) begin
            node = node + 1;
          end else begin
            node = node + int'(word[22:16]);
          end
        end
      end
      for (int k = 0; k < NumClasses; k++) begin
        result.score[k] = (sum[k] > 32767) ? 32767 : (sum[k] < -32768) ? -32768 : sum[k];
      end
      top = 0;
      for (int k = 1; k < NumClasses; k++) begin
        if (result.score[k] > result.score[top]) begin
          top = k;
        end
      end
      second = -100000;
      for (int k = 0; k < NumClasses; k++) begin
        if (k != top && result.score[k] > second) begin
          second = result.score[k];
        end
      end
      result.class_id = top;
      result.margin   = result.score[top] - second;
      if (result.margin > 32767) begin
        result.margin = 32767;
      end
      return result;
    endfunction
  endclass

  // Grow a tree in preorder; leaf_chance in percent, force_leaf caps the node count
  function automatic void grow_tree(int max_depth, int leaf_chance, int max_nodes, int features,
                                    int feature_pick, output word_t nodes[$]);
    int pending_parent[$];
    int pending_depth [$];
    int depth;
    nodes = {};
    depth = 0;
    forever begin
      bit internal;
      int index;
      index = nodes.size();
      internal = (depth < max_depth) && ($urandom_range(99) >= leaf_chance) &&
          (nodes.size() + 1 + pending_parent.size() + 2 <= max_nodes);
      if (internal) begin
        int feature;
        feature = (feature_pick >= 0) ? feature_pick : $urandom_range(features - 1);
        nodes.push_back(internal_node(feature, 0, int'($urandom_range(65535)) - 32768));
        pending_parent.push_back(index);
        pending_depth.push_back(depth + 1);
        depth = depth + 1;
      end else begin
        nodes.push_back(leaf_node(int'($urandom_range(4000)) - 2000));
        if (pending_parent.size() == 0) begin
          break;
        end
        begin
          int parent;
          parent = pending_parent.pop_back();
          depth = pending_depth.pop_back();
          nodes[parent][22:16] = 7'(nodes.size() - parent);
        end
      end
    end
  endfunction

  // A chain of depth d, every internal node with a leaf on its left; the lowest
  // threshold sends every walk right, down the whole chain
  function automatic void spine_tree(int depth, int features, int first_feature, bit longest,
                                     output word_t nodes[$]);
    nodes = {};
    for (int d = 0; d < depth; d++) begin
      int feature;
      feature = (d == 0 && first_feature >= 0) ? first_feature : $urandom_range(features - 1);
      nodes.push_back(internal_node(feature, 2,
                                    longest ? -32768 : int'($urandom_range(65535)) - 32768));
      nodes.push_back(leaf_node(int'($urandom_range(4000)) - 2000));
    end
    nodes.push_back(leaf_node(int'($urandom_range(4000)) - 2000));
  endfunction

  // A full tree of depth 6 with the last few depth-5 nodes made leaves
  function automatic void full_tree(int depth, int short_leaves, int features,
                                    output word_t nodes[$]);
    int pending_parent[$];
    int pending_depth[$];
    int level;
    int last_level_seen;
    nodes = {};
    level = 0;
    last_level_seen = 0;
    forever begin
      bit internal;
      int index;
      index = nodes.size();
      internal = (level < depth);
      if (level == depth - 1) begin
        last_level_seen++;
        if (last_level_seen > (1 << (depth - 1)) - short_leaves) begin
          internal = 0;
        end
      end
      if (internal) begin
        nodes.push_back(internal_node(
                        $urandom_range(features - 1), 0, int'($urandom_range(65535)) - 32768));
        pending_parent.push_back(index);
        pending_depth.push_back(level + 1);
        level = level + 1;
      end else begin
        nodes.push_back(leaf_node(int'($urandom_range(4000)) - 2000));
        if (pending_parent.size() == 0) begin
          break;
        end
        begin
          int parent;
          parent = pending_parent.pop_back();
          level = pending_depth.pop_back();
          nodes[parent][22:16] = 7'(nodes.size() - parent);
        end
      end
    end
  endfunction

endpackage
