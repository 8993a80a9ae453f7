// Model image builder

class rbl_image_builder;

  typedef enum int {
    MalformedNone,
    MalformedMagic,
    MalformedFeatureCount,
    MalformedKind,
    MalformedLead,
    MalformedLevel,
    MalformedApproxLevel,
    MalformedClass,
    MalformedRoot,
    MalformedSelfLoop,
    MalformedCrossTree,
    MalformedRightOffset,
    MalformedReserved,
    MalformedDepth,
    MalformedFeatureIndex,
    MalformedUnclosed,
    MalformedCrc
  } malformed_e;

  // Model content
  bit [15:0] version;
  bit [31:0] descriptors[$];
  bit [31:0] nodes[$];
  int unsigned tree_first[$];
  int unsigned tree_size[$];
  int unsigned tree_class[$];
  int tree_lane_request[$];
  bit tree_lane[$];
  int unsigned tree_root[$];
  int unsigned lane_nodes[2];

  // Generation knobs
  int unsigned leaf_percent = 25;
  int unsigned score_range = 2000;
  bit extreme_scores = 0;

  function new(bit [15:0] version = 1);
    clear(version);
  endfunction

  function void clear(bit [15:0] version);
    this.version = version;
    descriptors.delete();
    nodes.delete();
    tree_first.delete();
    tree_size.delete();
    tree_class.delete();
    tree_lane_request.delete();
    tree_lane.delete();
    tree_root.delete();
  endfunction

  // CRC-32 as in IEEE 802.3, reflected, over bytes
  static function bit [31:0] crc32_byte(bit [31:0] crc, bit [7:0] data);
    crc ^= {24'h0, data};
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  static function bit [31:0] crc32_bytes(bit [7:0] data[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) crc = crc32_byte(crc, data[i]);
    return ~crc;
  endfunction

  // Words go in little-endian memory order
  static function bit [31:0] crc32_words(bit [31:0] words[$], int unsigned count);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < count; i++)
      for (int b = 0; b < 4; b++) crc = crc32_byte(crc, words[i][8*b+:8]);
    return ~crc;
  endfunction

  // Field packing
  static function bit [31:0] descriptor(int unsigned kind, int unsigned lead = 0, int unsigned level = 0,
                                        int unsigned position = 0, int unsigned shift = 0);
    descriptor_t d;
    d = '0;
    d.kind = kind[3:0];
    d.lead = lead[1:0];
    d.level = level[2:0];
    d.position = position[7:0];
    d.shift = shift[4:0];
    return d;
  endfunction

  static function bit [31:0] internal_node(int unsigned feature, int unsigned right, int threshold);
    node_internal_t n;
    n = '0;
    n.feature = feature[5:0];
    n.right = right[6:0];
    n.threshold = threshold[15:0];
    return n;
  endfunction

  static function bit [31:0] leaf_node(int score);
    node_leaf_t n;
    n = '0;
    n.leaf = 1'b1;
    n.score = score[15:0];
    return n;
  endfunction

  function int unsigned feature_count();
    return descriptors.size();
  endfunction

  function int unsigned tree_count();
    return tree_first.size();
  endfunction

  function int add_feature(bit [31:0] word);
    descriptors.push_back(word);
    return descriptors.size() - 1;
  endfunction

  // Add a tree given in preorder; lane -1 places it in the lighter lane
  function int add_tree(int unsigned class_id, bit [31:0] tree[$], int lane = -1);
    tree_first.push_back(nodes.size());
    tree_size.push_back(tree.size());
    tree_class.push_back(class_id);
    tree_lane_request.push_back(lane);
    foreach (tree[i]) nodes.push_back(tree[i]);
    return tree_first.size() - 1;
  endfunction

  // Pick a threshold near the values the feature takes
  function int random_threshold(int unsigned feature);
    descriptor_t d;
    d = descriptors[feature];
    case (d.kind)
      FeaturePreRr, FeaturePostRr, FeatureAverageRr: return $urandom_range(1400, 200);
      FeatureDetail: return int'($urandom_range(800)) - 400;
      FeatureApprox: return int'($urandom_range(4000)) - 2000;
      FeatureEnergy: return $urandom_range(3000);
      FeatureQrsWidth: return $urandom_range(120);
      default: return $urandom_range(6000);
    endcase
  endfunction

  function int random_score();
    if (extreme_scores) return $urandom_range(1) ? 32767 : -32768;
    return int'($urandom_range(2 * score_range)) - int'(score_range);
  endfunction

  // Append one random subtree in preorder
  function void grow(ref bit [31:0] tree[$], input int unsigned depth, input int unsigned max_depth,
                     input bit full, input int unsigned forced_depth);
    int unsigned here;
    int unsigned feature;
    bit leaf;
    leaf = depth >= max_depth || (!full && depth > 0 && forced_depth <= depth && $urandom_range(99) < leaf_percent);
    if (leaf) begin
      tree.push_back(leaf_node(random_score()));
      return;
    end
    here = tree.size();
    feature = $urandom_range(descriptors.size() - 1);
    tree.push_back(internal_node(feature, 0, random_threshold(feature)));
    grow(tree, depth + 1, max_depth, full, forced_depth);
    tree[here] = internal_node(feature, tree.size() - here, random_threshold(feature));
    grow(tree, depth + 1, max_depth, full, 0);
  endfunction

  // Make a random tree whose leftmost path reaches reach_depth
  function void random_tree(int unsigned class_id, int unsigned max_depth, bit full = 0,
                            int lane = -1, int unsigned reach_depth = 0);
    bit [31:0] tree[$];
    grow(tree, 0, max_depth, full, reach_depth);
    void'(add_tree(class_id, tree, lane));
  endfunction

  // Append a subtree of exactly count nodes, deepest on the left
  function void shape(ref bit [31:0] tree[$], input int unsigned count, input int unsigned depth,
                      input int unsigned max_depth);
    int unsigned capacity;
    int unsigned left;
    int unsigned here;
    int unsigned feature;
    if (count <= 1) begin
      tree.push_back(leaf_node(random_score()));
      return;
    end
    capacity = (1 << (max_depth - depth)) - 1;
    left = count - 2;
    if (left > capacity) left = capacity;
    here = tree.size();
    feature = $urandom_range(descriptors.size() - 1);
    tree.push_back(internal_node(feature, 0, random_threshold(feature)));
    shape(tree, left, depth + 1, max_depth);
    tree[here] = internal_node(feature, tree.size() - here, random_threshold(feature));
    shape(tree, count - 1 - left, depth + 1, max_depth);
  endfunction

  // Make a tree of an odd node count that fits the depth
  function void shaped_tree(int unsigned class_id, int unsigned count, int unsigned max_depth, int lane = -1);
    bit [31:0] tree[$];
    shape(tree, count | 1, 0, max_depth);
    void'(add_tree(class_id, tree, lane));
  endfunction

  // Make random descriptors; kinds is a bit mask of allowed kinds
  function void random_features(int unsigned count, bit [7:0] kinds = 8'hFF);
    int unsigned kind;
    int unsigned level;
    for (int unsigned i = 0; i < count; i++) begin
      do kind = $urandom_range(7); while (!kinds[kind]);
      level = $urandom_range(5, 1);
      if (kind == FeatureApprox) level = 5;
      void'(add_feature(descriptor(kind, $urandom_range(2), level, $urandom_range(255), $urandom_range(12))));
    end
  endfunction

  function void random_model(int unsigned features, int unsigned trees, int unsigned max_depth,
                             bit [7:0] kinds = 8'hFF);
    random_features(features, kinds);
    for (int unsigned t = 0; t < trees; t++) random_tree($urandom_range(4), $urandom_range(max_depth));
  endfunction

  // Measure the longest walk and the longest post-RR walk of a subtree
  function void measure(int unsigned first, output int unsigned walk, output int unsigned post_walk,
                        output int unsigned next);
    node_internal_t n;
    descriptor_t d;
    int unsigned left_walk, left_post, right_walk, right_post, left_next;
    n = nodes[first];
    if (n.leaf) begin
      walk = 1;
      post_walk = 0;
      next = first + 1;
      return;
    end
    measure(first + 1, left_walk, left_post, left_next);
    measure(left_next, right_walk, right_post, next);
    walk = 1 + (left_walk > right_walk ? left_walk : right_walk);
    post_walk = left_post > right_post ? left_post : right_post;
    d = n.feature < descriptors.size() ? descriptors[n.feature] : '0;
    if (n.feature < descriptors.size() && d.kind == FeaturePostRr) post_walk = walk;
  endfunction

  function int unsigned tree_walk(int unsigned t);
    int unsigned walk, post_walk, next;
    measure(tree_first[t], walk, post_walk, next);
    return walk;
  endfunction

  // Budget figures of a lane after placement
  function int unsigned lane_f(bit lane);
    int unsigned total = 0;
    int unsigned walk, post_walk, next;
    foreach (tree_first[t]) if (tree_lane[t] == lane) begin
      measure(tree_first[t], walk, post_walk, next);
      total += walk;
    end
    return total;
  endfunction

  function int unsigned lane_p(bit lane);
    int unsigned total = 0;
    int unsigned walk, post_walk, next;
    foreach (tree_first[t]) if (tree_lane[t] == lane) begin
      measure(tree_first[t], walk, post_walk, next);
      total += post_walk;
    end
    return total;
  endfunction

  // Budget check of the loader, with the active model's P per lane
  function bit within_budget(int unsigned active_p[2]);
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned p = lane_p(lane);
      if (active_p[lane] > p) p = active_p[lane];
      if (p + lane_f(lane) + TreeOverhead > VerdictBudget) return 0;
    end
    return 1;
  endfunction

  // Place each tree in the lighter lane unless it asks for one
  function void place();
    lane_nodes = '{0, 0};
    tree_lane.delete();
    tree_root.delete();
    foreach (tree_first[t]) begin
      bit lane;
      if (tree_lane_request[t] >= 0) lane = tree_lane_request[t][0];
      else lane = lane_nodes[1] < lane_nodes[0];
      tree_lane.push_back(lane);
      tree_root.push_back(lane_nodes[lane]);
      lane_nodes[lane] += tree_size[t];
    end
  endfunction

  function int unsigned word_count();
    return 5 + descriptors.size() + tree_first.size() + nodes.size();
  endfunction

  // Serialize the model with its CRC
  function void build(output bit [31:0] image[$]);
    tree_header_t header;
    image.delete();
    place();
    image.push_back(ModelMagic);
    image.push_back({version, 8'h0, ModelFormat});
    image.push_back({16'h0, 8'(tree_first.size()), 8'(descriptors.size())});
    image.push_back({4'h0, 12'(lane_nodes[1]), 4'h0, 12'(lane_nodes[0])});
    foreach (descriptors[i]) image.push_back(descriptors[i]);
    foreach (tree_first[t]) begin
      header = '0;
      header.lane = tree_lane[t];
      header.class_id = tree_class[t][2:0];
      header.root = tree_root[t][11:0];
      header.nodes = tree_size[t][7:0];
      image.push_back(header);
    end
    for (int lane = 0; lane < 2; lane++)
      foreach (tree_first[t]) if (tree_lane[t] == lane)
        for (int unsigned i = 0; i < tree_size[t]; i++) image.push_back(nodes[tree_first[t] + i]);
    image.push_back(crc32_words(image, image.size()));
  endfunction

  // Recompute the trailing CRC after an edit
  static function void seal(ref bit [31:0] image[$]);
    image[image.size() - 1] = crc32_words(image, image.size() - 1);
  endfunction

  // Find an internal node of a tree with a left subtree, or -1
  function int find_internal(int unsigned t);
    for (int unsigned i = 0; i < tree_size[t]; i++) begin
      node_internal_t n;
      n = nodes[tree_first[t] + i];
      if (!n.leaf) return tree_first[t] + i;
    end
    return -1;
  endfunction

  // Build the image with one fault and return the reason the loader must give
  function load_reason_e build_malformed(malformed_e kind, output bit [31:0] image[$]);
    int unsigned t;
    int node;
    node_internal_t n;
    descriptor_t d;
    tree_header_t header;
    int unsigned header_base;
    load_reason_e reason;
    bit [31:0] saved_nodes[$];
    bit [31:0] saved_descriptors[$];

    saved_nodes = nodes;
    saved_descriptors = descriptors;
    t = $urandom_range(tree_first.size() - 1);
    node = find_internal(t);
    if (node < 0) begin
      foreach (tree_first[k]) if (find_internal(k) >= 0) t = k;
      node = find_internal(t);
    end
    reason = LoadOk;

    // Faults in the model content
    case (kind)
      MalformedKind: begin
        d = descriptors[0];
        d.kind = $urandom_range(15, 8);
        descriptors[0] = d;
        reason = LoadBadDescriptor;
      end
      MalformedLead: begin
        descriptors[descriptors.size() - 1] = descriptor(FeatureDetail, 3, 2, 100);
        reason = LoadBadDescriptor;
      end
      MalformedLevel: begin
        descriptors[descriptors.size() - 1] = descriptor(FeatureEnergy, 1, $urandom_range(1) ? 0 : $urandom_range(7, 6));
        reason = LoadBadDescriptor;
      end
      MalformedApproxLevel: begin
        descriptors[descriptors.size() - 1] = descriptor(FeatureApprox, 0, 2, 120);
        reason = LoadBadDescriptor;
      end
      MalformedSelfLoop, MalformedCrossTree, MalformedRightOffset, MalformedReserved, MalformedFeatureIndex: begin
        int unsigned correct, walk, post_walk;
        n = nodes[node];
        measure(node + 1, walk, post_walk, correct);
        correct = correct - node;
        case (kind)
          MalformedSelfLoop: n.right = 0;
          MalformedCrossTree: begin
            int unsigned beyond = tree_first[t] + tree_size[t] - node + $urandom_range(3);
            n.right = beyond > 127 ? 127 : beyond;
          end
          MalformedRightOffset: n.right = $urandom_range(1) ? correct - 1 : correct + 1;
          MalformedReserved: n.reserved = 2'b01;
          default: n.feature = descriptors.size() < 64 ? $urandom_range(63, descriptors.size()) : 6'd0;
        endcase
        nodes[node] = n;
        reason = kind == MalformedFeatureIndex ? LoadBadFeature : LoadBadChild;
      end
      default: ;
    endcase

    build(image);
    nodes = saved_nodes;
    descriptors = saved_descriptors;

    // Faults in the serialized image
    header_base = 4 + descriptors.size();
    case (kind)
      MalformedMagic: begin
        image[0] ^= 32'h0000_0100;
        reason = LoadBadHeader;
      end
      MalformedFeatureCount: begin
        image[2][7:0] = $urandom_range(1) ? 8'd0 : 8'd65;
        reason = LoadBadCounts;
      end
      MalformedClass: begin
        header = image[header_base + t];
        header.class_id = $urandom_range(7, 5);
        image[header_base + t] = header;
        reason = LoadBadTreeTable;
      end
      MalformedRoot: begin
        // Pick a tree that is not first in its lane
        for (int unsigned k = 1; k < tree_first.size(); k++) if (tree_root[k] != 0) t = k;
        header = image[header_base + t];
        header.root = header.root + 1;
        image[header_base + t] = header;
        reason = LoadBadTreeTable;
      end
      MalformedUnclosed: begin
        // Claim one node more in the last tree and give its lane a spare leaf
        int unsigned last = tree_first.size() - 1;
        header = image[header_base + last];
        header.nodes = header.nodes + 1;
        image[header_base + last] = header;
        if (tree_lane[last]) begin
          image[3][27:16] = image[3][27:16] + 1;
          image.insert(image.size() - 1, leaf_node(0));
        end else begin
          image[3][11:0] = image[3][11:0] + 1;
          image.insert(header_base + tree_first.size() + lane_nodes[0], leaf_node(0));
        end
        reason = LoadUnclosed;
      end
      MalformedCrc: begin
        image[image.size() - 1] ^= 32'h1 << $urandom_range(31);
        reason = LoadBadCrc;
      end
      default: ;
    endcase
    if (kind != MalformedCrc) seal(image);
    return reason;
  endfunction

  // Add one tree that reaches depth 7, which the loader must reject
  function void add_deep_tree();
    shaped_tree($urandom_range(4), 2 * $urandom_range(20, 7) + 1, 7);
  endfunction

  function string describe();
    return $sformatf("version %0d, %0d features, %0d trees, lanes %0d/%0d nodes, F %0d/%0d, P %0d/%0d",
                     version, descriptors.size(), tree_first.size(), lane_nodes[0], lane_nodes[1],
                     lane_f(0), lane_f(1), lane_p(0), lane_p(1));
  endfunction

endclass
