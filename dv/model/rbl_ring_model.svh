// Record ring model

class rbl_ring_model;

  typedef struct {
    int unsigned index;
    int unsigned sequence_number;
    bit [31:0] words[BeatRecordWords];
  } record_t;

  string name;
  int unsigned record_words;
  bit enabled;
  bit [31:0] base;
  int unsigned size;
  int unsigned head;
  int unsigned tail;
  int unsigned next;
  int unsigned sequence_number;
  int unsigned drops;
  int unsigned produced;
  record_t written[$];
  record_t orphans[$];

  function new(string name, int unsigned record_words);
    this.name = name;
    this.record_words = record_words;
    enabled = 0;
    base = 0;
    size = 0;
    restart();
  endfunction

  function void restart();
    head = 0;
    tail = 0;
    next = 0;
    sequence_number = 0;
    written.delete();
    orphans.delete();
  endfunction

  // Enable from 0 to 1 restarts indices and sequence_number numbers
  function void enable(bit [31:0] base, int unsigned size);
    this.base = base;
    this.size = size;
    enabled = 1;
    restart();
  endfunction

  function void disable_ring();
    enabled = 0;
  endfunction

  function bit has_room();
    return enabled && size > 1 && (next + 1) % size != tail;
  endfunction

  // Offer a record; every record takes a sequence_number number, dropped or not
  function bit offer(bit [31:0] words[BeatRecordWords], output record_t record);
    record.sequence_number = sequence_number;
    record.words = words;
    record.words[0][15:0] = sequence_number[15:0];
    sequence_number = (sequence_number + 1) & 16'hFFFF;
    produced++;
    if (!has_room()) begin
      drops++;
      return 0;
    end
    record.index = next;
    next = (next + 1) % size;
    written.push_back(record);
    return 1;
  endfunction

  function bit [31:0] address_of(int unsigned index, int unsigned word);
    return base + 4 * (record_words * index + word);
  endfunction

  // Words of a beat record
  static function void beat_words(beat_t beat, output bit [31:0] words[BeatRecordWords]);
    words[0] = {2'b0, beat.settling, beat.pause, beat.no_model, beat.pacer, beat.late, beat.search_back, 8'd1, 16'd0};
    words[1] = beat.tick[31:0];
    words[2] = {beat.quality, 1'b0, beat.class_id, beat.tick[47:32]};
    words[3] = {beat.score[1], beat.score[0]};
    words[4] = {beat.score[3], beat.score[2]};
    words[5] = {beat.margin, beat.score[4]};
    words[6] = {beat.pre_rr, beat.version};
    words[7] = {beat.average_rr, beat.post_rr};
    words[8] = 32'(beat.fraction);
  endfunction

endclass
