// Record ring model

class rbl_ring_model;

  typedef struct {
    int unsigned index;
    int unsigned sequence_number;
    bit [31:0]   words[$];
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

  // Every record produced since the enable, by sequence number, for rings checked by content
  record_t produced_records[int unsigned];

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
    produced_records.delete();
  endfunction

  // Enable from 0 to 1 restarts the indices and the sequence numbers
  function void enable(bit [31:0] base, int unsigned size);
    this.base = base;
    this.size = size;
    enabled   = 1;
    restart();
  endfunction

  function void disable_ring();
    enabled = 0;
  endfunction

  function bit has_room();
    return enabled && size > 1 && (next + 1) % size != tail;
  endfunction

  // Offer a beat record; every record takes a sequence number, dropped or not
  function bit offer(bit [31:0] words[BeatRecordWords], output record_t record);
    bit [31:0] list[$];
    foreach (words[i]) list.push_back(words[i]);
    return offer_words(list, record);
  endfunction

  // Offer a record of any length with the room rule of the records page
  function bit offer_words(bit [31:0] words[$], output record_t record);
    record = number(words);
    if (!has_room()) begin
      drops++;
      return 0;
    end
    record.index = next;
    next = (next + 1) % size;
    written.push_back(record);
    return 1;
  endfunction

  // Give a record its sequence number and keep it for a check by content
  function record_t number(bit [31:0] words[$]);
    record_t record;
    record.sequence_number = sequence_number;
    record.index = 0;
    record.words = words;
    record.words[0][15:0] = sequence_number[15:0];
    sequence_number = (sequence_number + 1) & 16'hFFFF;
    produced++;
    produced_records[record.sequence_number] = record;
    return record;
  endfunction

  function bit [31:0] address_of(int unsigned index, int unsigned word);
    return base + 4 * (record_words * index + word);
  endfunction

  // Ring and slot of a byte address, or -1 outside the ring
  function int slot_of(bit [31:0] address);
    longint offset = longint'(address) - longint'(base);
    if (!enabled && size == 0) return -1;
    if (offset < 0 || offset >= longint'(size) * record_words * 4) return -1;
    return int'(offset / (record_words * 4));
  endfunction

  // Words of a beat record
  static function void beat_words(beat_t beat, output bit [31:0] words[BeatRecordWords]);
    words[0] = {
      2'b0,
      beat.settling,
      beat.pause,
      beat.no_model,
      beat.pacer,
      beat.late,
      beat.search_back,
      8'd1,
      16'd0
    };
    words[1] = beat.tick[31:0];
    words[2] = {beat.quality, 1'b0, beat.class_id, beat.tick[47:32]};
    words[3] = {beat.score[1], beat.score[0]};
    words[4] = {beat.score[3], beat.score[2]};
    words[5] = {beat.margin, beat.score[4]};
    words[6] = {beat.pre_rr, beat.version};
    words[7] = {beat.average_rr, beat.post_rr};
    words[8] = 32'(beat.fraction);
  endfunction

  // Words of an event record
  static function void event_words(event_t value, output bit [31:0] words[$]);
    words.delete();
    words.push_back({value.kind, 8'd2, 16'd0});
    words.push_back(value.tick[31:0]);
    words.push_back({16'd0, value.tick[47:32]});
    words.push_back(value.value);
  endfunction

endclass
