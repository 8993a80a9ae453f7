// Snippet model

class rbl_snippet_model;

  localparam int unsigned HeaderWords = 4;
  localparam int unsigned SampleWords = NumLeads * 128;
  localparam int unsigned Words = HeaderWords + SampleWords + 1;

  typedef struct {
    tick_t tick;
    longint start;
    int unsigned pre_fiducial;
    int unsigned beat_sequence;
    bit [31:0] words[$];
  } snippet_t;

  rbl_lifting_model lifting;

  // Policy registers
  bit [NumClasses-1:0] class_mask;
  int unsigned every;
  bit request;

  // Policy state
  int unsigned count;

  // Results
  snippet_t snippets[$];
  int unsigned offered;

  function new(rbl_lifting_model lifting);
    this.lifting = lifting;
    class_mask = '0;
    every = 0;
    request = 0;
    reset();
  endfunction

  function void reset();
    count   = 0;
    request = 0;
    snippets.delete();
  endfunction

  function void set_policy(int unsigned value);
    class_mask = value[NumClasses-1:0];
    every = value[15:8];
  endfunction

  function void set_request();
    request = 1;
  endfunction

  // Pick a beat by class, by count or by a one-shot request
  virtual function bit wanted(beat_t beat);
    bit nth = every != 0 && count + 1 >= every;
    bit take = class_mask[beat.class_id] || nth || request;

    // The counter follows the Nth rule alone, whatever the class mask and the request decide
    count = (every == 0 || nth) ? 0 : count + 1;
    request = 0;
    return take;
  endfunction

  // Take one beat record with the window start and beat sequence number it got
  function void beat(beat_t beat, int unsigned pre_fiducial, int unsigned beat_sequence);
    snippet_t item;
    if (!wanted(beat)) return;
    offered++;
    item.tick = beat.tick;
    item.pre_fiducial = pre_fiducial;
    item.start = longint'(beat.tick) - pre_fiducial;
    item.beat_sequence = beat_sequence;
    words(beat, pre_fiducial, beat_sequence, item.words);
    snippets.push_back(item);
  endfunction

  // Words of an intact snippet, with the sequence number fields left at zero
  function void words(beat_t beat, int unsigned pre_fiducial, int unsigned beat_sequence,
                      output bit [31:0] result[$]);
    longint start = longint'(beat.tick) - pre_fiducial;
    result.delete();
    result.push_back({8'(pre_fiducial), 8'd3, 16'd0});
    result.push_back(beat.tick[31:0]);
    result.push_back({16'(beat_sequence), beat.tick[47:32]});
    result.push_back({13'd0, beat.class_id, 4'd0, beat.quality});
    for (int lead = 0; lead < NumLeads; lead++)
    for (int j = 0; j < 256; j += 2)
    result.push_back({sample_at(lead, start + j + 1), sample_at(lead, start + j)});
    result.push_back({1'b0, 6'd0, 9'(SampleWords), 16'd0});
  endfunction

  function bit [15:0] sample_at(int lead, longint position);
    int signed value = lifting.read_sample(lead, position);
    return value[15:0];
  endfunction

  // Expected words with the sequence number, and with the truncation that the status word reports
  static function void finish(bit [31:0] intact[$], int unsigned sequence_number, int unsigned kept,
                              bit truncated, output bit [31:0] result[$]);
    result = intact;
    result[0][15:0] = sequence_number[15:0];
    for (int unsigned w = HeaderWords + kept; w < HeaderWords + SampleWords; w++) result[w] = '0;
    result[Words-1] = {truncated, 6'd0, 9'(kept), sequence_number[15:0]};
  endfunction

endclass
