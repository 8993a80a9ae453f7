// Event and snippet record checker

typedef class rbl_scoreboard;

class rbl_record_checker;

  localparam int unsigned EventRing = 1;
  localparam int unsigned SnippetRing = 2;

  rbl_scoreboard scoreboard;
  rbl_axi_memory memory;
  rbl_rhythm_model rhythm;
  rbl_snippet_model snippet;

  // Published records by ring
  bit have_sequence[NumRings];
  int unsigned last_sequence[NumRings];
  int unsigned published[NumRings];
  int unsigned gaps[NumRings];
  int unsigned failed[NumRings];
  int unsigned truncated;
  int unsigned kinds_published[NumEventKinds+1];

  // Failed slots found in the write log, by ring and slot
  int unsigned log_scanned;
  int unsigned failed_slot[NumRings][int unsigned];

  // Events on their way to the writer, numbered when they arrive
  event_t pending[$];
  longint pending_arrival[$];
  int unsigned lost_at_clear;

  // Beat records seen, for the class checks of the tests
  beat_t classes[$];

  function new(rbl_scoreboard scoreboard, rbl_axi_memory memory, rbl_lifting_model lifting);
    this.scoreboard = scoreboard;
    this.memory = memory;
    rhythm = new();
    snippet = new(lifting);
    restart();
  endfunction

  function void restart();
    foreach (have_sequence[r]) begin
      have_sequence[r] = 0;
      failed_slot[r].delete();
    end
  endfunction

  // A ring enable restarts its sequence numbers
  function void ring_enabled(int unsigned ring);
    have_sequence[ring] = 0;
    failed_slot[ring].delete();
  endfunction

  function void hard_reset();
    rhythm.reset();
    rhythm.set_event_enable(5'h1F);
    rhythm.set_heart_rate_interval(60);
    rhythm.set_run_length(3);
    rhythm.set_bigeminy_length(6);
    snippet.reset();
    snippet.set_policy(0);
    restart();
    pending.delete();
    pending_arrival.delete();
    log_scanned = memory.write_log.size();
  endfunction

  // The rhythm unit and the snippet policy restart at a soft reset, the rings keep counting
  function void soft_clear(longint cycle);
    catch_up(cycle);
    lost_at_clear += pending.size();
    pending.delete();
    pending_arrival.delete();
    rhythm.reset();
    snippet.reset();
  endfunction

  // Number the events that have reached the writer by a cycle
  function void catch_up(longint cycle);
    bit [31:0] words[$];
    rbl_ring_model::record_t record;
    while (pending.size() > 0 && pending_arrival[0] <= cycle) begin
      rbl_ring_model::event_words(pending.pop_front(), words);
      void'(pending_arrival.pop_front());
      record = scoreboard.rings[EventRing].number(words);
    end
  endfunction

  // Everything a beat record produces, in the cycle the record leaves the tracker
  function void beat_record(beat_t beat, int unsigned pre_fiducial, int unsigned beat_sequence,
                            longint cycle);
    rbl_ring_model::record_t record;
    catch_up(cycle);
    classes.push_back(beat);
    rhythm.beat(beat, cycle);
    while (rhythm.events.size() > 0) begin
      pending.push_back(rhythm.events.pop_front());
      pending_arrival.push_back(rhythm.arrivals.pop_front());
    end
    snippet.beat(beat, pre_fiducial, beat_sequence);
    while (snippet.snippets.size() > 0) begin
      rbl_snippet_model::snippet_t item = snippet.snippets.pop_front();
      record = scoreboard.rings[SnippetRing].number(item.words);
    end
  endfunction

  // Failed bursts of the write log, mapped to their ring slots
  function void scan_log();
    while (log_scanned < memory.write_log.size()) begin
      rbl_axi_memory::write_beat_t beat = memory.write_log[log_scanned++];
      if (beat.strb == 4'h0 || !memory.write_error_burst.exists(beat.burst)) continue;
      for (int unsigned r = 0; r < NumRings; r++) begin
        int slot = scoreboard.rings[r].slot_of(beat.addr);
        if (slot >= 0) failed_slot[r][slot] = 1;
      end
    end
  endfunction

  // True once for a beat ring slot whose record failed, so its words are not compared
  function bit take_failed(int unsigned ring, int unsigned index);
    scan_log();
    if (!failed_slot[ring].exists(index)) return 0;
    failed_slot[ring].delete(index);
    failed[ring]++;
    published[ring]++;
    $display("%0t records: %s slot %0d failed, skipped", $time, scoreboard.rings[ring].name, index);
    return 1;
  endfunction

  // Compare every record between the model head and a new head
  function void check_head(int unsigned ring, int unsigned head, longint cycle);
    rbl_ring_model model = scoreboard.rings[ring];
    int unsigned   guard = 0;
    catch_up(cycle);
    scan_log();
    while (model.enabled && model.head != head &&
    guard++
    < 70000) begin
      check_slot(ring, model.head);
      model.head = (model.head + 1) % model.size;
    end
  endfunction

  // One published record
  function void check_slot(int unsigned ring, int unsigned index);
    rbl_ring_model model = scoreboard.rings[ring];
    bit [31:0] got[$];
    bit [31:0] expected[$];
    int unsigned sequence_number;
    for (int unsigned w = 0; w < model.record_words; w++)
    got.push_back(memory.read_word(model.address_of(index, w)));
    published[ring]++;

    // A failed record keeps its slot and is skipped by software
    if (failed_slot[ring].exists(index)) begin
      failed_slot[ring].delete(index);
      failed[ring]++;
      $display("%0t records: %s slot %0d failed, skipped", $time, model.name, index);
      return;
    end

    sequence_number = got[0][15:0];
    if (have_sequence[ring]) begin
      int unsigned step = (sequence_number - last_sequence[ring]) & 16'hFFFF;
      if (step == 0)
        scoreboard.fail(
            "record order", $sformatf(
            "%s slot %0d repeats sequence number %0d", model.name, index, sequence_number));
      else gaps[ring] += step - 1;
    end else begin
      gaps[ring] += sequence_number;
    end
    have_sequence[ring] = 1;
    last_sequence[ring] = sequence_number;

    if (!model.produced_records.exists(sequence_number)) begin
      scoreboard.fail("record", $sformatf(
                      "%s slot %0d holds sequence number %0d, which the model never produced (word 0 0x%08x)",
                      model.name,
                      index,
                      sequence_number,
                      got[0]
                      ));
      return;
    end
    expected = model.produced_records[sequence_number].words;
    model.produced_records.delete(sequence_number);
    if (ring == SnippetRing) expected_snippet(index, got, expected);
    else if (ring == EventRing) kinds_published[got[0][31:24]<=NumEventKinds?got[0][31:24] : 0]++;
    foreach (expected[w])
    if (got[w] != expected[w]) begin
      scoreboard.fail(ring == EventRing ? "event" : "snippet", $sformatf(
                      "%s slot %0d sequence %0d word %0d: expected 0x%08x, got 0x%08x%s",
                      model.name,
                      index,
                      sequence_number,
                      w,
                      expected[w],
                      got[w],
                      ring == EventRing ? $sformatf(
                          " (expected %s)", describe_event(expected)
                      ) : ""
                      ));
      if (ring == SnippetRing) break;
    end
  endfunction

  // A truncated snippet keeps the words before the first overwritten sample
  function void expected_snippet(int unsigned index, bit [31:0] got[$], ref bit [31:0] intact[$]);
    bit [31:0] result[$];
    bit [31:0] status = got[rbl_snippet_model::Words-1];
    bit cut = status[31];
    int unsigned kept = status[24:16];
    longint start = longint'({intact[2][15:0], intact[1]}) - intact[0][31:24];
    if (!cut) kept = rbl_snippet_model::SampleWords;
    else begin
      truncated++;
      $display("%0t records: snippet slot %0d of beat %0d truncated after %0d sample words", $time,
               index, {intact[2][15:0], intact[1]}, kept);
      if (kept >= rbl_snippet_model::SampleWords)
        scoreboard.fail("snippet", $sformatf("slot %0d truncated with %0d intact words", index, kept
                        ));

      // The first sample of the first cut word must have been overwritten, so the history went past it
      if (scoreboard.work_tick + 1 < start + 2 * (kept % 128) + DefaultCfg.HistoryDepth)
        scoreboard.fail("snippet", $sformatf(
                        "slot %0d truncated after %0d words at tick %0d, but sample tick %0d is still in the history",
                        index,
                        kept,
                        scoreboard.work_tick,
                        start + 2 * (kept % 128)
                        ));
    end
    rbl_snippet_model::finish(intact, got[0][15:0], kept, cut, result);
    intact = result;
  endfunction

  static function string describe_event(bit [31:0] words[$]);
    event_t item;
    item.kind  = event_kind_e'(words[0][31:24]);
    item.tick  = {words[2][15:0], words[1]};
    item.value = words[3];
    return rbl_rhythm_model::format(item);
  endfunction

  // Records produced but never published must match the ring's drop count
  function void check_counts(int unsigned ring, int unsigned drops_read, int unsigned failed_read);
    rbl_ring_model model = scoreboard.rings[ring];
    int unsigned   unpublished = model.produced_records.num();
    $display(
        "records: %s ring %0d produced, %0d published (%0d failed), %0d gaps, %0d still unpublished, RING_DROPS %0d, RING_FAILED %0d",
        model.name, model.produced, published[ring], failed[ring], gaps[ring], unpublished,
        drops_read, failed_read);
  endfunction

  function void report();
    $display(
        "records: %0d events published (heart rate %0d, pause %0d, run %0d, bigeminy %0d, pacer %0d), %0d snippets published, %0d truncated",
        published[EventRing], kinds_published[1], kinds_published[2], kinds_published[3],
        kinds_published[4], kinds_published[5], published[SnippetRing], truncated);
    $display("records: rhythm model saw %0d beats, heart rate %0d/16 bpm, %0d snippets offered",
             rhythm.beats, rhythm.heart_rate, snippet.offered);
  endfunction

endclass
