// AXI4 memory model

class rbl_axi_memory;

  typedef struct {
    axi_ax_t ax;
    int unsigned number;
    int unsigned beats;
    bit error;
  } burst_t;

  typedef struct {
    axi_addr_t addr;
    axi_data_t data;
    logic [3:0] strb;
    bit last;
    int unsigned burst;
  } write_beat_t;

  virtual rbl_axi_if vif;
  string name;

  // Memory contents, by word address
  bit [31:0] words[bit [29:0]];

  // Stall knobs in percent per cycle, and response latency bounds
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned b_stall = 0;
  int unsigned ar_stall = 0;
  int unsigned r_stall = 0;
  int unsigned b_latency_max = 0;
  int unsigned b_latency_min = 0;
  int unsigned r_latency_max = 0;

  // Error injection by burst number since the last reset
  bit write_error_burst[int unsigned];
  bit read_error_burst[int unsigned];

  // Limits that the manager must respect
  int unsigned write_outstanding_max = 4;
  int unsigned read_outstanding_max = 2;
  int unsigned write_beats_max = 16;

  // Channel state
  burst_t aw_queue[$];
  write_beat_t w_queue[$];
  burst_t b_queue[$];
  int unsigned b_delay[$];
  burst_t r_queue[$];
  int unsigned r_wait;
  int unsigned r_target;
  int unsigned b_wait;
  int unsigned write_bursts;
  int unsigned read_bursts;
  int unsigned writes_open;
  int unsigned reads_open;

  // Previous cycle, for handshake rules
  axi_req_t req_prev;
  axi_rsp_t rsp_prev;
  bit in_reset;

  // Counters and logs
  int unsigned errors;
  int unsigned write_beats;
  int unsigned read_beats;
  int unsigned write_bursts_total;
  int unsigned read_bursts_total;
  int unsigned error_responses;
  int unsigned zero_strobe_beats;
  int unsigned resets;
  write_beat_t write_log[$];

  function new(string name, virtual rbl_axi_if vif);
    this.name = name;
    this.vif = vif;
    clear_channels();
  endfunction

  // Set every stall knob at once
  function void set_stalls(int unsigned percent, int unsigned latency);
    aw_stall = percent;
    w_stall = percent;
    b_stall = percent;
    ar_stall = percent;
    r_stall = percent;
    b_latency_max = latency;
    r_latency_max = latency;
  endfunction

  function void fail(string message);
    errors++;
    $display("%t %s: AXI ERROR %s", $time, name, message);
  endfunction

  // Backdoor access
  function bit [31:0] read_word(axi_addr_t addr);
    if (words.exists(addr[31:2])) return words[addr[31:2]];
    return {2'b0, addr[31:2]} ^ 32'h5A5A_5A5A;
  endfunction

  function void write_word(axi_addr_t addr, bit [31:0] data);
    words[addr[31:2]] = data;
  endfunction

  function void load(axi_addr_t addr, bit [31:0] image[$]);
    foreach (image[i]) write_word(addr + 4 * i, image[i]);
  endfunction

  function void fill(axi_addr_t addr, int unsigned count, bit [31:0] value);
    for (int unsigned i = 0; i < count; i++) write_word(addr + 4 * i, value);
  endfunction

  function void clear_channels();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    b_delay.delete();
    r_queue.delete();
    r_wait = 0;
    r_target = 0;
    b_wait = 0;
    write_bursts = 0;
    read_bursts = 0;
    writes_open = 0;
    reads_open = 0;
    req_prev = '0;
    rsp_prev = '0;
  endfunction

  function bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Check one address phase against the burst rules
  function void check_address(string channel, axi_ax_t ax, int unsigned beats_max);
    int unsigned first;
    int unsigned bytes;
    first = ax.addr[11:0];
    bytes = (int'(ax.len) + 1) * 4;
    if (ax.burst != AxiBurstIncr) fail($sformatf("%s burst type %0d at 0x%08x", channel, ax.burst, ax.addr));
    if (ax.size != 3'd2) fail($sformatf("%s size %0d at 0x%08x", channel, ax.size, ax.addr));
    if (ax.addr[1:0] != 2'b00) fail($sformatf("%s unaligned address 0x%08x", channel, ax.addr));
    if (int'(ax.len) + 1 > beats_max) fail($sformatf("%s burst of %0d beats at 0x%08x", channel, ax.len + 1, ax.addr));
    if (first + bytes > 4096) fail($sformatf("%s burst of %0d beats at 0x%08x crosses 4 KB", channel, ax.len + 1, ax.addr));
  endfunction

  // Check that a waiting valid holds its payload
  function void check_stable(axi_req_t req);
    if (req_prev.aw_valid && !rsp_prev.aw_ready) begin
      if (!req.aw_valid) fail("AW valid dropped before ready");
      else if (req.aw != req_prev.aw) fail("AW payload changed while waiting");
    end
    if (req_prev.w_valid && !rsp_prev.w_ready) begin
      if (!req.w_valid) fail("W valid dropped before ready");
      else if (req.w != req_prev.w) fail("W payload changed while waiting");
    end
    if (req_prev.ar_valid && !rsp_prev.ar_ready) begin
      if (!req.ar_valid) fail("AR valid dropped before ready");
      else if (req.ar != req_prev.ar) fail("AR payload changed while waiting");
    end
  endfunction

  // Apply the handshakes of the last clock edge
  function void take_handshakes();
    burst_t burst;
    write_beat_t beat;

    // Write address
    if (req_prev.aw_valid && rsp_prev.aw_ready) begin
      check_address("AW", req_prev.aw, write_beats_max);
      burst.ax = req_prev.aw;
      burst.number = write_bursts++;
      burst.beats = 0;
      burst.error = write_error_burst.exists(burst.number);
      aw_queue.push_back(burst);
      writes_open++;
      write_bursts_total++;
      if (writes_open > write_outstanding_max)
        fail($sformatf("%0d write bursts outstanding, limit %0d", writes_open, write_outstanding_max));
    end

    // Write data
    if (req_prev.w_valid && rsp_prev.w_ready) begin
      beat.data = req_prev.w.data;
      beat.strb = req_prev.w.strb;
      beat.last = req_prev.w.last;
      beat.addr = 0;
      beat.burst = 0;
      w_queue.push_back(beat);
      write_beats++;
    end
    match_write_data();

    // Write response
    if (rsp_prev.b_valid && req_prev.b_ready) begin
      void'(b_queue.pop_front());
      writes_open--;
      b_wait = 0;
    end

    // Read address
    if (req_prev.ar_valid && rsp_prev.ar_ready) begin
      check_address("AR", req_prev.ar, 256);
      burst.ax = req_prev.ar;
      burst.number = read_bursts++;
      burst.beats = 0;
      burst.error = read_error_burst.exists(burst.number);
      r_queue.push_back(burst);
      reads_open++;
      read_bursts_total++;
      if (reads_open > read_outstanding_max)
        fail($sformatf("%0d read bursts outstanding, limit %0d", reads_open, read_outstanding_max));
    end

    // Read data
    if (rsp_prev.r_valid && req_prev.r_ready) begin
      read_beats++;
      r_queue[0].beats++;
      if (r_queue[0].beats == int'(r_queue[0].ax.len) + 1) begin
        void'(r_queue.pop_front());
        reads_open--;
      end
      r_wait = 0;
      r_target = $urandom_range(r_latency_max);
    end
  endfunction

  // Pair buffered W beats with their address phases
  function void match_write_data();
    write_beat_t beat;
    axi_addr_t addr;
    while (w_queue.size() > 0 && aw_queue.size() > 0) begin
      beat = w_queue.pop_front();
      addr = aw_queue[0].ax.addr + 4 * aw_queue[0].beats;
      beat.addr = addr;
      beat.burst = aw_queue[0].number;
      aw_queue[0].beats++;

      // Merge by strobe
      if (beat.strb == 4'h0) zero_strobe_beats++;
      if (beat.strb != 4'h0 && !aw_queue[0].error) begin
        bit [31:0] word;
        word = read_word(addr);
        for (int b = 0; b < 4; b++) if (beat.strb[b]) word[8*b+:8] = beat.data[8*b+:8];
        write_word(addr, word);
      end
      write_log.push_back(beat);

      // Close the burst on its last beat
      if (aw_queue[0].beats == int'(aw_queue[0].ax.len) + 1) begin
        if (!beat.last) fail($sformatf("WLAST missing on beat %0d of burst at 0x%08x", aw_queue[0].beats, aw_queue[0].ax.addr));
        b_queue.push_back(aw_queue.pop_front());
        b_delay.push_back(b_latency_min == 0 ? $urandom_range(b_latency_max) :
                                               $urandom_range(b_latency_max, b_latency_min));
      end else if (beat.last) begin
        fail($sformatf("early WLAST on beat %0d of burst at 0x%08x", aw_queue[0].beats, aw_queue[0].ax.addr));
      end
    end
  endfunction

  // Drive the response side for the next clock edge
  function axi_rsp_t next_response(axi_req_t req);
    axi_rsp_t rsp;
    rsp = '0;
    rsp.aw_ready = !chance(aw_stall);
    rsp.w_ready = !chance(w_stall) && w_queue.size() < 64;
    rsp.ar_ready = !chance(ar_stall);

    // Hold a presented response until taken
    if (rsp_prev.b_valid && !req_prev.b_ready) begin
      rsp.b = rsp_prev.b;
      rsp.b_valid = 1'b1;
    end else if (b_queue.size() > 0) begin
      if (b_wait >= b_delay[0] && !chance(b_stall)) begin
        rsp.b_valid = 1'b1;
        rsp.b.id = b_queue[0].ax.id;
        rsp.b.resp = b_queue[0].error ? AxiRespSlvErr : AxiRespOkay;
        if (b_queue[0].error) error_responses++;
        void'(b_delay.pop_front());
      end else begin
        b_wait++;
      end
    end

    if (rsp_prev.r_valid && !req_prev.r_ready) begin
      rsp.r = rsp_prev.r;
      rsp.r_valid = 1'b1;
    end else if (r_queue.size() > 0) begin
      if (r_wait >= r_target && !chance(r_stall)) begin
        rsp.r_valid = 1'b1;
        rsp.r.id = r_queue[0].ax.id;
        rsp.r.data = read_word(r_queue[0].ax.addr + 4 * r_queue[0].beats);
        rsp.r.resp = r_queue[0].error ? AxiRespSlvErr : AxiRespOkay;
        rsp.r.last = r_queue[0].beats == int'(r_queue[0].ax.len);
        if (r_queue[0].error && r_queue[0].beats == 0) error_responses++;
      end else begin
        r_wait++;
      end
    end
    return rsp;
  endfunction

  // Take the request at a falling clock edge and return the response to drive until the next one
  function axi_rsp_t respond(axi_req_t req, logic rst_n);
    axi_rsp_t rsp;
    if (!rst_n) begin
      if (!in_reset) resets++;
      in_reset = 1;
      clear_channels();
      return '0;
    end
    in_reset = 0;
    take_handshakes();
    check_stable(req);
    rsp = next_response(req);
    req_prev = req;
    rsp_prev = rsp;
    return rsp;
  endfunction

  // Serve the port from a process of its own
  task run();
    vif.rsp = '0;
    forever begin
      @(negedge vif.clk_i);
      vif.rsp = respond(vif.req, vif.rst_n);
    end
  endtask

  function bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0 && r_queue.size() == 0;
  endfunction

  function void report();
    $display("%s: %0d write bursts (%0d beats, %0d with zero strobes), %0d read bursts (%0d beats), %0d error responses, %0d resets, %0d protocol errors",
             name, write_bursts_total, write_beats, zero_strobe_beats, read_bursts_total, read_beats, error_responses, resets, errors);
  endfunction

endclass
