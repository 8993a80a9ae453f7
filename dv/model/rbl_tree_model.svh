// Model bank and tree evaluation model

class rbl_tree_model;

  typedef struct {
    class_t class_id;
    score_t score[NumClasses];
    score_t margin;
    version_t version;
    bit no_model;
    int unsigned reads;
  } result_t;

  // Accepted model
  bit valid;
  version_t version;
  int unsigned feature_count;
  int unsigned tree_count;
  descriptor_t descriptors[$];
  tree_header_t trees[$];
  bit [31:0] lane_words[2][$];
  int unsigned lane_f[2];
  int unsigned lane_p[2];

  // Figures of the last parse
  string detail;

  function new();
    valid = 0;
    version = 0;
    lane_f = '{0, 0};
    lane_p = '{0, 0};
  endfunction

  function bit posts_rr(int unsigned feature);
    return feature < feature_count && descriptors[feature].kind == FeaturePostRr;
  endfunction

  // Walk one subtree in preorder and check it, returning its closing index
  function load_reason_e check_subtree(bit lane, int unsigned index, int unsigned tree_end, int unsigned depth,
                                       output int unsigned next, output int unsigned walk,
                                       output int unsigned post_walk);
    node_internal_t n;
    node_leaf_t leaf;
    int unsigned left_next, left_walk, left_post, right_walk, right_post;
    load_reason_e reason;
    next = index;
    walk = 0;
    post_walk = 0;
    if (index >= tree_end) begin
      detail = $sformatf("lane %0d tree runs past its node count at %0d", lane, index);
      return LoadBadChild;
    end
    n = lane_words[lane][index];
    leaf = lane_words[lane][index];

    // Check the node itself
    if (depth > MaxTreeDepth) begin
      detail = $sformatf("lane %0d node %0d at depth %0d", lane, index, depth);
      return LoadTooDeep;
    end
    if (n.leaf ? leaf.reserved != 0 : n.reserved != 0) begin
      detail = $sformatf("lane %0d node %0d reserved bits set", lane, index);
      return LoadBadChild;
    end
    if (n.leaf) begin
      next = index + 1;
      walk = 1;
      return LoadOk;
    end
    if (n.feature >= feature_count) begin
      detail = $sformatf("lane %0d node %0d feature %0d of %0d", lane, index, n.feature, feature_count);
      return LoadBadFeature;
    end

    // Left subtree, then the right offset, then the right subtree
    reason = check_subtree(lane, index + 1, tree_end, depth + 1, left_next, left_walk, left_post);
    if (reason != LoadOk) return reason;
    if (index + n.right != left_next) begin
      detail = $sformatf("lane %0d node %0d right offset %0d, left subtree closes at %0d", lane, index, n.right, left_next);
      return LoadBadChild;
    end
    reason = check_subtree(lane, left_next, tree_end, depth + 1, next, right_walk, right_post);
    if (reason != LoadOk) return reason;
    walk = 1 + (left_walk > right_walk ? left_walk : right_walk);
    post_walk = left_post > right_post ? left_post : right_post;
    if (posts_rr(n.feature)) post_walk = walk;
    return LoadOk;
  endfunction

  // Check an image in stream order as the loader does and keep it when accepted
  function load_reason_e load(bit [31:0] image[$], int unsigned active_p[2]);
    int unsigned lane_count[2];
    int unsigned lane_free[2];
    int unsigned base;
    int unsigned next, walk, post_walk;
    int unsigned f[2], p[2];
    load_reason_e reason;
    descriptor_t d;
    tree_header_t h;

    valid = 0;
    detail = "";
    descriptors.delete();
    trees.delete();
    lane_words[0].delete();
    lane_words[1].delete();

    // Header and counts
    if (image.size() < 5 || image[0] != ModelMagic || image[1][7:0] != ModelFormat) begin
      detail = "magic or format";
      return LoadBadHeader;
    end
    version = image[1][31:16];
    feature_count = image[2][7:0];
    tree_count = image[2][15:8];
    lane_count[0] = image[3][11:0];
    lane_count[1] = image[3][27:16];
    if (feature_count == 0 || feature_count > 64 || tree_count == 0 || tree_count > 64 ||
        lane_count[0] > DefaultCfg.LaneNodes || lane_count[1] > DefaultCfg.LaneNodes || lane_count[0] + lane_count[1] > 4096) begin
      detail = $sformatf("F %0d T %0d N0 %0d N1 %0d", feature_count, tree_count, lane_count[0], lane_count[1]);
      return LoadBadCounts;
    end
    if (image.size() != 5 + feature_count + tree_count + lane_count[0] + lane_count[1]) begin
      detail = $sformatf("image of %0d words", image.size());
      return LoadBadCounts;
    end

    // Feature descriptors
    for (int unsigned i = 0; i < feature_count; i++) begin
      d = image[4 + i];
      descriptors.push_back(d);
      if (d.kind > FeatureQrsAmplitude ||
          (d.kind inside {FeatureDetail, FeatureApprox, FeatureEnergy, FeatureQrsAmplitude} && d.lead > 2) ||
          (d.kind inside {FeatureDetail, FeatureApprox, FeatureEnergy} && (d.level < 1 || d.level > 5)) ||
          (d.kind == FeatureApprox && d.level != 5)) begin
        detail = $sformatf("descriptor %0d is 0x%08x", i, image[4 + i]);
        return LoadBadDescriptor;
      end
    end

    // Tree table
    lane_free = '{0, 0};
    for (int unsigned t = 0; t < tree_count; t++) begin
      h = image[4 + feature_count + t];
      trees.push_back(h);
      if (h.class_id > 4 || h.nodes == 0 || h.nodes > 127 || h.root != lane_free[h.lane]) begin
        detail = $sformatf("tree %0d header 0x%08x, lane %0d next free %0d", t, h, h.lane, lane_free[h.lane]);
        return LoadBadTreeTable;
      end
      lane_free[h.lane] += h.nodes;
    end
    for (int lane = 0; lane < 2; lane++) if (lane_free[lane] != lane_count[lane]) begin
      detail = $sformatf("lane %0d holds %0d words, trees use %0d", lane, lane_count[lane], lane_free[lane]);
      return LoadUnclosed;
    end

    // Nodes, lane by lane and tree by tree
    base = 4 + feature_count + tree_count;
    for (int unsigned i = 0; i < lane_count[0]; i++) lane_words[0].push_back(image[base + i]);
    for (int unsigned i = 0; i < lane_count[1]; i++) lane_words[1].push_back(image[base + lane_count[0] + i]);
    f = '{0, 0};
    p = '{0, 0};
    for (int lane = 0; lane < 2; lane++) begin
      for (int unsigned t = 0; t < tree_count; t++) if (trees[t].lane == lane) begin
        int unsigned tree_end = int'(trees[t].root) + int'(trees[t].nodes);
        if (tree_end > lane_count[lane]) tree_end = lane_count[lane];
        reason = check_subtree(lane, trees[t].root, tree_end, 0, next, walk, post_walk);
        if (reason != LoadOk) return reason;
        if (next != int'(trees[t].root) + int'(trees[t].nodes)) begin
          detail = $sformatf("tree %0d closes at %0d before its %0d nodes", t, next, trees[t].nodes);
          return LoadUnclosed;
        end
        f[lane] += walk;
        p[lane] += post_walk;
      end
    end

    // CRC and budget
    if (image[image.size() - 1] != rbl_image_builder::crc32_words(image, image.size() - 1)) begin
      detail = "stored CRC differs";
      return LoadBadCrc;
    end
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned worst = p[lane] > active_p[lane] ? p[lane] : active_p[lane];
      if (worst + f[lane] + TreeOverhead > VerdictBudget) begin
        detail = $sformatf("lane %0d: P %0d, active P %0d, F %0d", lane, p[lane], active_p[lane], f[lane]);
        return LoadOverBudget;
      end
    end

    valid = 1;
    lane_f = f;
    lane_p = p;
    detail = $sformatf("version %0d, F %0d/%0d, P %0d/%0d", version, f[0], f[1], p[0], p[1]);
    return LoadOk;
  endfunction

  // Walk every tree with the full feature vector
  function result_t evaluate(feature_t values[64]);
    result_t result;
    int signed sum[NumClasses];
    int signed top, second;
    node_internal_t n;
    node_leaf_t leaf;
    int unsigned index;

    result.reads = 0;
    result.version = version;
    result.no_model = !valid;
    foreach (sum[c]) sum[c] = 0;
    if (!valid) begin
      result.class_id = 3'd4;
      foreach (result.score[c]) result.score[c] = 0;
      result.margin = 0;
      result.version = 0;
      return result;
    end

    // Walk each tree to its leaf
    foreach (trees[t]) begin
      index = trees[t].root;
      forever begin
        n = lane_words[trees[t].lane][index];
        result.reads++;
        if (n.leaf) break;
        if (values[n.feature] < n.threshold) index = index + 1;
        else index = index + n.right;
      end
      leaf = lane_words[trees[t].lane][index];
      sum[trees[t].class_id] += leaf.score;
    end

    // Saturate once, then argmax with ties to the lower class
    foreach (sum[c]) result.score[c] = saturate(sum[c]);
    result.class_id = 0;
    foreach (result.score[c]) if (result.score[c] > result.score[result.class_id]) result.class_id = c;
    second = -32'sd65536;
    foreach (result.score[c]) if (c != result.class_id && result.score[c] > second) second = result.score[c];
    top = result.score[result.class_id];
    result.margin = saturate(top - second);
    return result;
  endfunction

  static function score_t saturate(int signed value);
    if (value > 32767) return 16'sh7FFF;
    if (value < -32768) return 16'sh8000;
    return value[15:0];
  endfunction

  // Verdict fields of a result for printing
  static function string format(result_t result);
    return $sformatf("class %0d scores %0d/%0d/%0d/%0d/%0d margin %0d version %0d%s", result.class_id,
                     result.score[0], result.score[1], result.score[2], result.score[3], result.score[4],
                     result.margin, result.version, result.no_model ? " no-model" : "");
  endfunction

endclass
