// Pacer path and R-sync edge checker

typedef class rbl_scoreboard;

class rbl_pacer_checker;

  // The probe modules bound into the design reach the checker through this handle
  static rbl_pacer_checker active;

  rbl_scoreboard scoreboard;

  // Counts
  int unsigned marks;
  int unsigned windows;
  int unsigned timing_samples;
  int unsigned edges;
  int unsigned count_expected;
  longint blanked_energy;
  longint blanked_timing;

  // Strobe cycles of the detector's ticks, for the R-sync edge cycles
  longint tick_cycle[tick_t];

  // Every mark and window seen, for scoring against the stimulus
  pacer_mark_t mark_log[$];
  blank_t blank_log[$];

  function new(rbl_scoreboard scoreboard);
    this.scoreboard = scoreboard;
    active = this;
  endfunction

  // rst_ni or clear_i at the pacer detector
  function void pacer_reset();
    count_expected = 0;
  endfunction

  // Cycle in which clear_i forces rsync_o low
  longint clear_fall_cycle = -1;

  // rst_ni or clear_i at the detector
  function void detector_reset(bit clear, longint cycle);

    // Cancel the edges still pending, which the model queued at their tick
    foreach (scoreboard.signal.rsync_edge_queue[i]) begin
      rbl_qrs_model::edge_t expected = scoreboard.signal.rsync_edge_queue[i];
      longint due = tick_cycle.exists(expected.tick) ? tick_cycle[expected.tick] + 28 + expected.offset : -1;
      if (due >= 0 && due < cycle)
        scoreboard.fail("rsync", $sformatf("expected edge to %0d at tick %0d offset %0d (cycle %0d) never came before the reset in cycle %0d",
                        expected.level, expected.tick, expected.offset, due, cycle));
    end
    scoreboard.signal.rsync_edge_queue.delete();
    tick_cycle.delete();
    clear_fall_cycle = clear ? cycle + 1 : -1;
  endfunction

  function void check_mark(pacer_mark_t got, logic [31:0] count);
    pacer_mark_t expected;
    marks++;
    mark_log.push_back(got);
    if (scoreboard.signal.mark_queue.size() == 0) begin
      scoreboard.fail("pacer mark", $sformatf("unexpected mark at tick %0d phase %0d leads %b", got.tick, got.phase, got.leads));
      return;
    end
    expected = scoreboard.signal.mark_queue.pop_front();
    count_expected++;
    if (got != expected)
      scoreboard.fail("pacer mark", $sformatf("expected tick %0d phase %0d leads %b, got tick %0d phase %0d leads %b",
                      expected.tick, expected.phase, expected.leads, got.tick, got.phase, got.leads));
    if (count != 32'(count_expected))
      scoreboard.fail("pacer mark", $sformatf("count %0d, expected %0d", count, count_expected));
  endfunction

  function void check_blank(blank_t got);
    blank_t expected;
    windows++;
    blank_log.push_back(got);
    if (scoreboard.signal.blank_queue.size() == 0) begin
      scoreboard.fail("pacer window", "unexpected blanking window");
      return;
    end
    expected = scoreboard.signal.blank_queue.pop_front();
    if (got != expected)
      scoreboard.fail("pacer window", $sformatf("expected energy %0d..%0d timing %0d..%0d, got energy %0d..%0d timing %0d..%0d",
                      expected.energy.first, expected.energy.last, expected.timing.first, expected.timing.last,
                      got.energy.first, got.energy.last, got.timing.first, got.timing.last));
  endfunction

  function void check_timing(sample_t got[NumLeads], bit mains_60);
    rbl_signal_model::timing_t expected;
    timing_samples++;
    if (scoreboard.signal.timing_queue.size() == 0) begin
      scoreboard.fail("timing", "unexpected timing branch sample");
      return;
    end
    expected = scoreboard.signal.timing_queue.pop_front();
    if (got != expected.sample || mains_60 != expected.mains_60)
      scoreboard.fail("timing", $sformatf("tick %0d: expected %0d/%0d/%0d mains %0d, got %0d/%0d/%0d mains %0d",
                      expected.index, expected.sample[0], expected.sample[1], expected.sample[2], expected.mains_60,
                      got[0], got[1], got[2], mains_60));
  endfunction

  // Detector tick strobe, with the blanking the model applied to it
  function void detector_tick(tick_t index, longint cycle);
    tick_cycle[index] = cycle;
    if (tick_cycle.size() > 600) tick_cycle.delete(index - 600);
    if (scoreboard.signal.qrs.window_valid) begin
      if (index >= scoreboard.signal.qrs.window.energy.first && index <= scoreboard.signal.qrs.window.energy.last)
        blanked_energy++;
      if (index >= scoreboard.signal.qrs.window.timing.first && index <= scoreboard.signal.qrs.window.timing.last)
        blanked_timing++;
    end
  endfunction

  // Every edge of rsync_o in the cycle the model gives, from the strobe of the edge's tick
  function void rsync_edge(bit level, longint cycle);
    rbl_qrs_model::edge_t expected;
    longint due;
    edges++;

    // Take the fall that clear_i forces in the next cycle
    if (level == 1'b0 && cycle == clear_fall_cycle) return;

    if (scoreboard.signal.rsync_edge_queue.size() == 0) begin
      scoreboard.fail("rsync", $sformatf("unexpected R-sync edge to %b", level));
      return;
    end
    expected = scoreboard.signal.rsync_edge_queue.pop_front();
    due = tick_cycle.exists(expected.tick) ? tick_cycle[expected.tick] + 28 + expected.offset : -1;
    if (level != expected.level || cycle != due)
      scoreboard.fail("rsync", $sformatf("expected edge to %0d at tick %0d offset %0d (cycle %0d), got %b at cycle %0d",
                      expected.level, expected.tick, expected.offset, due, level, cycle));
  endfunction

  // rsync_o must be low from the cycle after clear_i
  function void rsync_high(longint cycle);
    if (cycle == clear_fall_cycle) scoreboard.fail("rsync", $sformatf("rsync_o still high in cycle %0d, after clear_i", cycle));
  endfunction

  function void report();
    $display("pacer checker: %0d marks, %0d windows, %0d timing samples, %0d R-sync edges, %0d energy-blanked and %0d timing-blanked ticks",
             marks, windows, timing_samples, edges, blanked_energy, blanked_timing);
    if (scoreboard.signal.mark_queue.size() > 0)
      scoreboard.fail("pacer mark", $sformatf("%0d expected marks never came", scoreboard.signal.mark_queue.size()));
  endfunction

endclass
