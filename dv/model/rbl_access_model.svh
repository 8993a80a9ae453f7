// Guarded register access model

class rbl_access_model;

  // A BUSY value seen with ENABLE clear, as a RING_CTRL read or a refused or accepted ring move write
  typedef struct {
    longint cycle;
    bit busy;
    string what;
  } observation_t;

  // Ring registers as the block holds them
  bit enabled[NumRings];
  bit [31:0] base[NumRings];
  bit [15:0] size[NumRings];

  // Soft reset busy from the cycle after its write up to and including the clear
  bit soft_reset_running;
  longint soft_reset_from = -1;
  longint soft_reset_write_cycle = -1;
  longint clear_cycle = -1;

  // Loads from the pulse to the result
  bit load_running;
  longint load_result_cycle = -1;
  longint load_pulse_due = -1;
  longint load_write_cycle = -1;
  bit load_write_refused;

  // BUSY values whose head move or final head is still to come, by ring
  observation_t waiting[NumRings][$];
  longint head_cycle[NumRings];

  // Enables of each ring, with the first write burst that can belong to a record of the current one
  rbl_axi_memory memory;
  int unsigned enables[NumRings];
  longint enable_cycle[NumRings];
  int unsigned first_burst[NumRings];

  // Head up to which the published slots were checked, and the last burst that wrote each word
  int unsigned published_head[NumRings];
  int unsigned slots_checked[NumRings];
  int unsigned word_burst[bit [29:0]];
  int unsigned log_scanned;

  // Last accepted CTRL write, for tests that place RUN against a strobe
  longint run_write_cycle = -1;
  bit run_written;

  // Mismatches for the scoreboard, each a short case
  string problems[$];

  // Counts for the report
  int unsigned busy_reads[NumRings];
  int unsigned idle_reads[NumRings];
  int unsigned moves_refused[NumRings];
  int unsigned moves_accepted[NumRings];
  int unsigned loads_refused_in_soft_reset;
  int unsigned loads_refused_in_load;
  int unsigned loads_accepted;
  int unsigned unpredicted;
  int unsigned load_pulses;

  function new();
    hard_reset();
  endfunction

  function void hard_reset();
    foreach (enabled[r]) begin
      // A hard reset makes BUSY 0, so nothing seen before it can be judged any more
      if (waiting[r].size() > 0) unpredicted += waiting[r].size();
      waiting[r].delete();
      enabled[r] = 0;
      base[r] = 0;
      size[r] = 0;
      head_cycle[r] = -1;
      enable_cycle[r] = -1;
      first_burst[r] = 0;
      published_head[r] = 0;
    end
    word_burst.delete();
    if (memory != null) log_scanned = memory.write_log.size();
    soft_reset_running = 0;
    load_running = 0;
    load_pulse_due = -1;
  endfunction

  function void problem(string message);
    problems.push_back(message);
  endfunction

  // Ring and register of an address in the ring page, or -1
  static function int ring_of(logic [11:0] address);
    if (address < 12'h100 || address >= 12'h100 + 12'h20 * NumRings) return -1;
    return int'((address - 12'h100) >> 5);
  endfunction

  function bit soft_reset_busy(longint cycle);
    return soft_reset_running && cycle >= soft_reset_from;
  endfunction

  // One completed APB access, seen in its access-phase cycle
  function void access(longint cycle, apb_req_t request, apb_rsp_t response, logic [NumRings-1:0] error_valid,
                       logic [NumRings-1:0][RingIndexWidth-1:0] head, int unsigned unpublished[NumRings]);
    bit write = request.pwrite;
    bit whole = request.pstrb == 4'hF;
    int ring = ring_of(request.paddr);
    string where = $sformatf("%s 0x%03h in cycle %0d", write ? $sformatf("write of 0x%08x to", request.pwdata) :
                             "read of", request.paddr, cycle);

    // Soft reset status and start
    if (!write && (request.paddr == 12'h008 || request.paddr == 12'h004)) begin
      bit busy = request.paddr == 12'h008 ? response.prdata[0] : response.prdata[1];
      if (busy != soft_reset_busy(cycle))
        problem($sformatf("%s: soft reset busy bit %0d, expected %0d", where, busy, soft_reset_busy(cycle)));
    end
    if (write && whole && request.paddr == 12'h004 && !response.pslverr && request.pwdata[1] && !soft_reset_running)
    begin
      soft_reset_running = 1;
      soft_reset_from = cycle + 1;
      soft_reset_write_cycle = cycle;
    end

    if (write && whole && request.paddr == 12'h004 && !response.pslverr) begin
      run_write_cycle = cycle;
      run_written = request.pwdata[0];
    end

    // Model loads
    if (write && whole && request.paddr == 12'h0C4) model_load(cycle, request.pwdata[0], response.pslverr, where);

    if (ring < 0) return;
    case (request.paddr[4:2])
      3'd0: begin
        if (write) begin
          if (response.pslverr) problem($sformatf("%s: RING_CTRL write refused", where));
          else if (whole) enable_write(ring, cycle, request.pwdata[0]);
        end else begin
          if (response.prdata[0] != enabled[ring] || response.prdata[31:2] != 0)
            problem($sformatf("%s: RING_CTRL reads 0x%08x, expected ENABLE %0d and zero above BUSY", where,
                              response.prdata, enabled[ring]));
          if (!enabled[ring]) observe(ring, cycle, response.prdata[1], where, error_valid, unpublished);
        end
      end
      3'd1, 3'd2: begin
        bit is_base = request.paddr[4:2] == 3'd1;
        if (write && whole) begin
          if (enabled[ring] && !response.pslverr)
            problem($sformatf("%s: accepted while ENABLE of ring %0d is 1", where, ring));
          if (!enabled[ring]) observe(ring, cycle, response.pslverr, where, error_valid, unpublished);
          if (response.pslverr) moves_refused[ring]++;
          else begin
            moves_accepted[ring]++;
            if (is_base) base[ring] = {request.pwdata[31:2], 2'b00};
            else size[ring] = request.pwdata[15:0];
          end
        end else if (!write) begin
          bit [31:0] expected = is_base ? base[ring] : {16'd0, size[ring]};
          if (response.prdata != expected || response.pslverr)
            problem($sformatf("%s: reads 0x%08x%s, expected 0x%08x", where, response.prdata,
                              response.pslverr ? " with pslverr" : "", expected));
        end
      end
      // The rules above take head moves from the probe, which must show what RING_HEAD reads in the same cycle
      3'd3: begin
        if (!write && response.prdata != 32'(head[ring]))
          problem($sformatf("%s: RING_HEAD reads %0d, the head probe shows %0d", where, response.prdata, head[ring]));
      end
      default: ;
    endcase
  endfunction

  // A MODEL_LOAD write is refused while a soft reset or a load runs
  function void model_load(longint cycle, bit start, bit refused, string where);
    bit expected;
    if (!start) begin
      if (refused) problem($sformatf("%s: a write of 0 was refused", where));
      return;
    end

    // Loading falls with the result or just after it, so a write there is not predicted
    if (!soft_reset_busy(cycle) && !load_running && load_result_cycle >= 0 && cycle <= load_result_cycle + 1) begin
      unpredicted++;
      if (!refused) load_pulse_due = cycle + 1;
      return;
    end
    expected = soft_reset_busy(cycle) || load_running;
    load_write_cycle = cycle;
    load_write_refused = refused;
    if (refused != expected)
      problem($sformatf("%s: pslverr %0d, expected %0d (soft reset busy %0d, load running %0d)", where, refused,
                        expected, soft_reset_busy(cycle), load_running));
    if (refused && soft_reset_busy(cycle)) loads_refused_in_soft_reset++;
    else if (refused) loads_refused_in_load++;
    else loads_accepted++;
    if (!refused) load_pulse_due = cycle + 1;
  endfunction

  // Every cycle: the load pulse must follow an accepted write and nothing else
  function void step(longint cycle, bit load_pulse, bit load_result);
    if (load_pulse) begin
      load_pulses++;
      if (load_pulse_due != cycle)
        problem($sformatf("load pulse in cycle %0d without an accepted MODEL_LOAD write in the cycle before", cycle));
      load_running = 1;
    end else if (load_pulse_due == cycle) begin
      problem($sformatf("no load pulse in cycle %0d after the accepted MODEL_LOAD write", cycle));
    end
    if (load_pulse_due <= cycle) load_pulse_due = -1;
    if (load_result) begin
      load_running = 0;
      load_result_cycle = cycle;
    end
  endfunction

  function void enable_write(int unsigned ring, longint cycle, bit value);
    if (value && !enabled[ring]) begin
      settle(ring, $sformatf("ENABLE set in cycle %0d", cycle));
      start_enable(ring, cycle);
    end
    enabled[ring] = value;
  endfunction

  // Head and tail restart at 0. An address already valid in the access phase belongs to a record of
  // the earlier enable, so the bursts of the new enable start after it.
  function void start_enable(int unsigned ring, longint cycle);
    enables[ring]++;
    enable_cycle[ring] = cycle;
    published_head[ring] = 0;
    if (memory != null) first_burst[ring] = memory.write_bursts + (memory.req_prev.aw_valid ? 1 : 0);
  endfunction

  static function int unsigned ring_words(int unsigned ring);
    case (ring)
      0: return BeatRecordWords;
      1: return EventRecordWords;
      default: return SnippetRecordWords;
    endcase
  endfunction

  // Follow the data beats that the memory has matched to their bursts
  function void scan_writes();
    while (log_scanned < memory.write_log.size()) begin
      rbl_axi_memory::write_beat_t beat = memory.write_log[log_scanned++];
      if (beat.strb != 4'h0) word_burst[beat.addr[31:2]] = beat.burst;
    end
  endfunction

  // Every slot that the head passes holds a record written and answered under the current enable
  function void check_published(int unsigned ring, longint cycle, int unsigned head);
    int unsigned slot = published_head[ring];
    int unsigned steps = 0;
    published_head[ring] = head;
    if (memory == null || size[ring] < 2) return;
    scan_writes();
    while (slot != head && steps < size[ring]) begin
      check_slot(ring, slot, cycle);
      slot = (slot + 1) % size[ring];
      steps++;
    end
  endfunction

  // Responses return in issue order, so every burst below the count of responses taken is answered
  function void check_slot(int unsigned ring, int unsigned slot, longint cycle);
    int unsigned words = ring_words(ring);
    int unsigned answered = memory.write_bursts - memory.writes_open;
    slots_checked[ring]++;
    for (int unsigned w = 0; w < words; w++) begin
      bit [31:0] address = base[ring] + 4 * (words * slot + w);
      if (!word_burst.exists(address[31:2]) || word_burst[address[31:2]] < first_burst[ring]) begin
        problem($sformatf("RING_HEAD of ring %0d passed slot %0d in cycle %0d, but word %0d at 0x%08x holds no write of the enable in cycle %0d",
                          ring, slot, cycle, w, address, enable_cycle[ring]));
        return;
      end
      if (word_burst[address[31:2]] >= answered) begin
        problem($sformatf("RING_HEAD of ring %0d passed slot %0d in cycle %0d before the response to write burst %0d, which wrote word %0d (%0d responses taken)",
                          ring, slot, cycle, word_burst[address[31:2]], w, answered));
        return;
      end
    end
  endfunction

  // BUSY with ENABLE clear: 0 means every admitted record is published and RING_ERROR is clear
  function void observe(int unsigned ring, longint cycle, bit busy, string where, logic [NumRings-1:0] error_valid,
                        int unsigned unpublished[NumRings]);
    observation_t item;
    if (busy) busy_reads[ring]++;
    else idle_reads[ring]++;
    if (!busy && error_valid[ring])
      problem($sformatf("%s: BUSY of ring %0d is 0 while RING_ERROR holds a failed index", where, ring));
    if (!busy && unpublished[ring] > 0)
      problem($sformatf("%s: BUSY of ring %0d is 0 with %0d admitted records not yet published", where, ring,
                        unpublished[ring]));
    if (busy && error_valid[ring]) return;
    item.cycle = cycle;
    item.busy = busy;
    item.what = where;
    waiting[ring].push_back(item);
  endfunction

  // The head moved, so BUSY was 1 in every earlier cycle with ENABLE clear
  function void head_moved(int unsigned ring, longint cycle, int unsigned head);
    check_published(ring, cycle, head);
    head_cycle[ring] = cycle;
    foreach (waiting[ring][i])
      if (!waiting[ring][i].busy && waiting[ring][i].cycle < cycle)
        problem($sformatf("%s: BUSY of ring %0d was 0, but RING_HEAD moved later, in cycle %0d", waiting[ring][i].what,
                          ring, cycle));
    keep(ring, cycle, 0);
  endfunction

  // Keep the observations from a cycle on, or only the zeros
  function void keep(int unsigned ring, longint from, bit zeros_only);
    observation_t kept[$];
    foreach (waiting[ring][i])
      if (waiting[ring][i].cycle >= from && !(zeros_only && waiting[ring][i].busy)) kept.push_back(waiting[ring][i]);
    waiting[ring] = kept;
  endfunction

  // The soft reset clear drops queued records, so a BUSY of 1 before it is explained
  function void clear(longint cycle);
    soft_reset_running = 0;
    clear_cycle = cycle;
    for (int unsigned r = 0; r < NumRings; r++) keep(r, 0, 1);
  endfunction

  // A BUSY of 1 is wrong when a later 0 follows with no head move between, because RING_HEAD was then
  // already final and RING_ERROR clear. A trailing 1 is left unjudged, since software may set ENABLE
  // again without waiting and those records are never published.
  function void settle(int unsigned ring, string when);
    longint last_idle = -1;
    foreach (waiting[ring][i]) if (!waiting[ring][i].busy) last_idle = waiting[ring][i].cycle;
    foreach (waiting[ring][i])
      if (waiting[ring][i].busy && waiting[ring][i].cycle < last_idle)
        problem($sformatf("%s: BUSY of ring %0d was 1, but RING_HEAD was final from cycle %0d and RING_ERROR clear (%s)",
                          waiting[ring][i].what, ring, head_cycle[ring], when));
      else if (waiting[ring][i].busy) unpredicted++;
    waiting[ring].delete();
  endfunction

  function void finish(longint cycle);
    foreach (waiting[r]) settle(r, $sformatf("end of test in cycle %0d", cycle));
  endfunction

  function void report();
    $display("access model: BUSY read or written 1/0 on rings 0 to 2: %0d/%0d, %0d/%0d, %0d/%0d", busy_reads[0],
             idle_reads[0], busy_reads[1], idle_reads[1], busy_reads[2], idle_reads[2]);
    $display("access model: ring base and size writes refused %0d/%0d/%0d, accepted %0d/%0d/%0d", moves_refused[0],
             moves_refused[1], moves_refused[2], moves_accepted[0], moves_accepted[1], moves_accepted[2]);
    $display("access model: published slots checked on rings 0 to 2: %0d, %0d, %0d, ring enables %0d, %0d, %0d",
             slots_checked[0], slots_checked[1], slots_checked[2], enables[0], enables[1], enables[2]);
    $display("access model: MODEL_LOAD writes of 1 refused in a soft reset %0d, refused in a load %0d, accepted %0d, %0d load pulses, %0d accesses not predicted",
             loads_refused_in_soft_reset, loads_refused_in_load, loads_accepted, load_pulses, unpredicted);
  endfunction

endclass
