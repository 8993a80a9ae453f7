// Decimator unit testbench

`timescale 1ns / 1ps

module tb_decimator;
  import rbl_pkg::*;

  localparam real ModRate = 512_000.0;
  localparam real Pi = 3.14159265358979323846;
  localparam int signed SampleMax = (1 << (SampleWidth - 1)) - 1;
  localparam int signed SampleMin = -(1 << (SampleWidth - 1));
  localparam int TimingOffset = 68;

  typedef enum int {
    KindSine,
    KindOnes,
    KindZeros,
    KindRandom,
    KindCoin,
    KindPulse,
    KindPaced
  } kind_e;

  typedef struct {
    int onset;
    int width;
    real size[NumLeads];
    real overshoot[NumLeads];
    real tau;
    int decision;
  } pulse_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic run;
  logic run_prev;
  logic mod_clk;
  logic [NumLeads-1:0] mod_data;
  logic mod_bit_valid;
  logic [NumLeads-1:0] mod_bit;
  logic cic_valid;
  cic_sample_t cic;
  logic sample_valid;
  dec_sample_t sample;
  logic mains_60;
  logic mains_logged;
  logic timing_valid;
  sample_t [NumLeads-1:0] timing;
  logic timing_mains_60;
  logic [NumLeads-1:0] usable;
  logic [NumLeads-1:0] usable_logged;
  pacer_span_t span;

  rbl_decimator #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .run_i            (run),
      .mod_clk_o        (mod_clk),
      .mod_data_i       (mod_data),
      .mod_bit_valid_o  (mod_bit_valid),
      .mod_bit_o        (mod_bit),
      .cic_valid_o      (cic_valid),
      .cic_o            (cic),
      .sample_valid_o   (sample_valid),
      .sample_o         (sample),
      .mains_60_i       (mains_60),
      .usable_i         (usable),
      .span_i           (span),
      .timing_valid_o   (timing_valid),
      .timing_o         (timing),
      .timing_mains_60_o(timing_mains_60)
  );

  initial clk = 1'b0;
  always #61 clk = ~clk;

  // Test state
  string test_name;
  string outdir;
  int log_file;
  int errors;
  longint cycle;
  int run_id;
  int ticks_in_run;
  longint last_tick_cycle;
  kind_e kind[NumLeads];
  real amplitude[NumLeads];
  real frequency[NumLeads];
  real tone_amplitude[NumLeads][3];
  real tone_frequency[NumLeads][3];

  // Second-order modulator state per lead
  real integrator1[NumLeads];
  real integrator2[NumLeads];
  real feedback[NumLeads];
  int coin_mode[NumLeads];
  int coin_left[NumLeads];
  longint mod_bit_count;
  logic mod_clk_prev;
  logic [NumLeads-1:0] driven_bits;
  logic driven_valid;
  int saturated_ticks[NumLeads];
  int settled_from;
  bit first_saturated[NumLeads];

  // Read one lead of the output as an integer
  function automatic int signed sample_value(int lead);
    sample_t value;
    value = sample.sample[lead];
    return int'(value);
  endfunction

  function automatic int signed cic_value(int lead);
    logic signed [CicWidth-1:0] value;
    value = cic.value[lead];
    return int'(value);
  endfunction

  // Paced pulses of the excision test, in CIC samples of the run, and the span messages they get
  pulse_t pulses[$];
  longint run_first_bit = -1;
  int run_samples;

  // Level of the paced stimulus at a CIC sample position of the run: mains, then every pulse with its overshoot
  function automatic real paced_level(int lead, real position);
    real value = 0.002 * $sin(2.0 * Pi * 50.0 * position / 16_000.0) + 0.01 * real'(lead);
    foreach (pulses[p]) begin
      real start = real'(pulses[p].onset);
      real stop = start + real'(pulses[p].width);
      if (position >= start && position < stop) value += pulses[p].size[lead];
      else if (position >= stop && position < stop + 16.0 * pulses[p].tau)
        value += pulses[p].overshoot[lead] * $exp(-(position - stop) / pulses[p].tau);
    end
    return value;
  endfunction

  // Drive the span message in the cycle after each accepted CIC strobe, as the pacer detector does: the
  // open strobe two samples after the onset, the close at the pulse's decision with the last edge. A close
  // sets the onset field after any open of the same sample.
  always @(posedge clk) begin
    span <= '0;
    if (!rst_n || clear || !run) begin
      run_samples <= 0;
    end else if (cic_valid) begin
      foreach (pulses[p])
        if (run_samples == pulses[p].onset + 2) begin
          span.open <= 1'b1;
          span.onset <= span_index_t'(pulses[p].onset);
          $fdisplay(log_file, "O %0d %0d", cycle, run_samples);
        end
      foreach (pulses[p])
        if (run_samples == pulses[p].onset + pulses[p].decision) begin
          span.close <= 1'b1;
          span.onset <= span_index_t'(pulses[p].onset);
          span.last_edge <= span_index_t'(pulses[p].onset + pulses[p].width + 1);
          $fdisplay(log_file, "X %0d %0d %0d %0d", cycle, run_samples, pulses[p].onset, pulses[p].onset + pulses[p].width + 1);
        end
      run_samples <= run_samples + 1;
    end
  end

  // Cycles of each excision job, measured from the sequencer's state and job flags: the cycles
  // spent in the job's own states, and the cycles from the CIC strobe that started it to its last
  // cycle. A correction runs from the end of its measurement to the tail's hand-over, and its strobe
  // is the measurement's.
  string job_names[5] = '{"measurement", "mains sums", "correction", "word sums", "fill"};
  int job_count[5];
  int job_cycles[5];
  int job_worst[5];
  int job_span_worst[5];
  longint job_strobe[5];
  longint job_last[5];
  logic [4:0] job_busy;
  longint strobe_cycle;
  int excision_state = -1;
  int excision_job = -1;

  // Name the job of a sequencer state
  function automatic int job_of_state(string state);
    case (state)
      "Measure": return 0;
      "Mains": return 1;
      "LoopRead", "LoopWrite": return 2;
      "Sums": return 3;
      "Fill": return 4;
      default: return -1;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_busy <= '0;
      excision_state = -1;
    end else begin
      logic [4:0] busy;
      busy = {u_dut.u_excision.fill_job, u_dut.u_excision.sums_job,
              u_dut.u_excision.handover_armed, u_dut.u_excision.mains_job,
              u_dut.u_excision.measure_job};

      // Follow the sequencer's state and the latest CIC strobe
      if (int'(u_dut.u_excision.state_q) != excision_state) begin
        excision_state = int'(u_dut.u_excision.state_q);
        excision_job = job_of_state(u_dut.u_excision.state_q.name());
      end
      if (u_dut.u_excision.accept) strobe_cycle = cycle;

      // Count each job's cycles from its flag's rise, and keep the worst at its fall
      for (int job = 0; job < 5; job++) begin
        if (busy[job] && !job_busy[job]) begin
          job_cycles[job] = 0;
          job_strobe[job] = (job == 2) ? job_strobe[0] : strobe_cycle;
        end
        if (excision_job == job) begin
          job_cycles[job]++;
          job_last[job] = cycle;
        end
        if (!busy[job] && job_busy[job]) begin
          job_count[job]++;
          if (job_cycles[job] > job_worst[job]) job_worst[job] = job_cycles[job];
          if (job_cycles[job] > 0 && int'(job_last[job] - job_strobe[job]) > job_span_worst[job])
            job_span_worst[job] = int'(job_last[job] - job_strobe[job]);
        end
      end
      job_busy <= busy;
    end
  end

  // Print the worst case of each job
  task automatic report_jobs();
    for (int job = 0; job < 5; job++) begin
      if (job_count[job] == 0) continue;
      $display("excision %s: %0d jobs, at most %0d cycles in its states, %0d from its strobe",
               job_names[job], job_count[job], job_worst[job], job_span_worst[job]);
    end
  endtask

  // Log the usable flags as the design samples them
  always @(posedge clk) begin
    if (usable !== usable_logged) begin
      $fdisplay(log_file, "V %0d %0d", cycle, usable);
      usable_logged <= usable;
    end
  end

  // Produce the next modulator input of a lead
  function automatic real stimulus(int lead, longint bit_index);
    real time_s;
    real value;
    time_s = real'(bit_index) / ModRate;
    case (kind[lead])
      KindPaced: value = (run_first_bit < 0) ? 0.0 : paced_level(lead, real'(bit_index - run_first_bit) / 32.0);
      KindSine:  value = amplitude[lead] * $sin(2.0 * Pi * frequency[lead] * time_s);
      KindOnes:  value = 1.0;
      KindZeros: value = -1.0;
      KindPulse: begin
        // One millisecond at the given amplitude, repeating at the given rate
        value = (time_s * frequency[lead] - $floor(time_s * frequency[lead]) <
                 0.001 * frequency[lead]) ? amplitude[lead] : 0.0;
      end
      KindRandom: begin
        value = 0.0;
        for (int tone = 0; tone < 3; tone++) begin
          value += tone_amplitude[lead][tone] *
              $sin(2.0 * Pi * tone_frequency[lead][tone] * time_s);
        end
        value += 0.05 * (real'($urandom_range(2000)) / 1000.0 - 1.0);
      end
      default:   value = 0.0;
    endcase
    return value;
  endfunction

  // Random bits with railed stretches of 10 to 40 ticks in between
  function automatic logic coin_bit(int lead);
    if (coin_left[lead] == 0) begin
      coin_mode[lead] = (coin_mode[lead] == 0) ? int'($urandom_range(1, 2)) : 0;
      coin_left[lead] = $urandom_range(5_000, 20_000);
    end
    coin_left[lead]--;
    case (coin_mode[lead])
      1: return 1'b1;
      2: return 1'b0;
      default: return 1'($urandom_range(1));
    endcase
  endfunction

  // Step one lead's modulator and return its bit
  function automatic logic modulate(int lead, real input_value);
    integrator1[lead] += 0.5 * (input_value - feedback[lead]);
    integrator2[lead] += 0.5 * (integrator1[lead] - feedback[lead]);
    feedback[lead] = (integrator2[lead] >= 0.0) ? 1.0 : -1.0;
    return integrator2[lead] >= 0.0;
  endfunction

  // Drive the modulators one cycle after each modulator clock rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    mod_clk_prev <= mod_clk;
    if (!rst_n) begin
      driven_valid <= 1'b0;
    end else if (mod_clk && !mod_clk_prev) begin
      logic [NumLeads-1:0] bits;
      for (int lead = 0; lead < NumLeads; lead++) begin
        if (kind[lead] == KindCoin) begin
          bits[lead] = coin_bit(lead);
        end else if (kind[lead] == KindOnes) begin
          bits[lead] = 1'b1;
        end else if (kind[lead] == KindZeros) begin
          bits[lead] = 1'b0;
        end else begin
          bits[lead] = modulate(lead, stimulus(lead, mod_bit_count));
        end
      end
      mod_bit_count <= mod_bit_count + 1;
      mod_data <= bits;
      driven_bits <= bits;
      driven_valid <= 1'b1;
    end
  end

  // Check the capture and log every accepted bit
  always @(posedge clk) begin
    if (rst_n && mod_bit_valid) begin
      if (driven_valid && mod_bit !== driven_bits) begin
        $display("%0d: captured %b, modulator drove %b", cycle, mod_bit, driven_bits);
        errors++;
      end
      if (run && !clear) begin
        $fdisplay(log_file, "B %0d %0d", cycle, mod_bit);
        if (run_first_bit < 0) run_first_bit = mod_bit_count;
      end
    end
  end

  // Log the mains setting as the design samples it
  always @(posedge clk) begin
    if (mains_60 !== mains_logged) begin
      $fdisplay(log_file, "M %0d %0d", cycle, mains_60);
      mains_logged <= mains_60;
    end
  end

  // Log and check the timing branch
  always @(posedge clk) begin
    if (rst_n && timing_valid) begin
      $fdisplay(log_file, "U %0d %0d %0d %0d %0d", cycle, int'(timing[0]), int'(timing[1]),
                int'(timing[2]), timing_mains_60);
      if ($isunknown({timing, timing_mains_60})) begin
        $display("%0d: unknown bits in the timing sample", cycle);
        errors++;
      end
      if (cycle - last_tick_cycle != TimingOffset) begin
        $display("%0d: timing sample %0d cycles after the tick", cycle, cycle - last_tick_cycle);
        errors++;
      end
    end
  end

  // Log and check outputs. A strobe may still appear in the first cycle of a stop, never later.
  always @(posedge clk) begin
    run_prev <= run;
    if (rst_n && cic_valid) begin
      $fdisplay(log_file, "C %0d %0d %0d %0d", cycle, cic_value(0), cic_value(1), cic_value(2));
      if (!run && !run_prev) begin
        $display("%0d: CIC sample while stopped", cycle);
        errors++;
      end
    end
    if (rst_n && sample_valid) begin
      $fdisplay(log_file, "S %0d %0d %0d %0d %0d %0d %0d", cycle, sample_value(0), sample_value(1),
                sample_value(2), sample.saturated[0], sample.saturated[1], sample.saturated[2]);
      if (!run && !run_prev) begin
        $display("%0d: tick while stopped", cycle);
        errors++;
      end
      if (ticks_in_run > 0 && cycle - last_tick_cycle != CyclesPerTick) begin
        $display("%0d: tick spacing %0d", cycle, cycle - last_tick_cycle);
        errors++;
      end
      if ($isunknown(sample)) begin
        $display("%0d: unknown bits in the sample", cycle);
        errors++;
      end
      for (int lead = 0; lead < NumLeads; lead++) begin
        check_rails(lead);
      end
      ticks_in_run <= ticks_in_run + 1;
      last_tick_cycle <= cycle;
      if (((ticks_in_run + 1) % 100) == 0) begin
        $display("%0d: run %0d tick %0d, samples %0d %0d %0d", cycle, run_id, ticks_in_run + 1,
                 sample_value(0), sample_value(1), sample_value(2));
      end
    end
  end

  // Constant streams must clip with the flag and stay on their rail
  task automatic check_rails(int lead);
    int signed value;
    value = sample_value(lead);
    if (sample.saturated[lead]) begin
      saturated_ticks[lead]++;
    end
    if (sample.saturated[lead] && value != SampleMax && value != SampleMin) begin
      $display("%0d: lead %0d flagged but not at a rail (%0d)", cycle, lead, value);
      errors++;
    end
    if (kind[lead] == KindOnes || kind[lead] == KindZeros) begin
      if (sample.saturated[lead]) begin
        first_saturated[lead] = 1'b1;
      end
      if (first_saturated[lead] || ticks_in_run >= settled_from) begin
        if (kind[lead] == KindOnes && !(value == SampleMax && sample.saturated[lead])) begin
          $display("%0d: lead %0d left the top rail (%0d, flag %0d)", cycle, lead, value,
                   sample.saturated[lead]);
          errors++;
        end
        if (kind[lead] == KindZeros && !(value == SampleMin && sample.saturated[lead])) begin
          $display("%0d: lead %0d left the bottom rail (%0d, flag %0d)", cycle, lead, value,
                   sample.saturated[lead]);
          errors++;
        end
      end
    end
  endtask

  // Wait for a number of ticks of the current run
  task automatic wait_ticks(int count);
    int target;
    target = ticks_in_run + count;
    while (ticks_in_run < target) begin
      @(posedge clk);
    end
  endtask

  // Close the current run and open the next one in the log, with the cycle and the cause of its end
  task automatic end_run(string reason, longint last = cycle);
    $fdisplay(log_file, "E %0d %s", last, reason);
    run_id++;
    ticks_in_run = 0;
    for (int lead = 0; lead < NumLeads; lead++) begin
      first_saturated[lead] = 1'b0;
    end
  endtask

  // Stop the run for a while and check that nothing comes out
  task automatic stop_run(int cycles);
    longint stopped_at;
    run <= 1'b0;
    @(posedge clk);
    end_run("stop");
    stopped_at = cycle;
    repeat (cycles) begin
      @(posedge clk);
      if (cic_valid || sample_valid) begin
        $display("%0d: output while stopped", cycle);
        errors++;
      end
    end
    run <= 1'b1;
    $display("%0d: run stopped for %0d cycles from %0d", cycle, cycles, stopped_at);
  endtask

  task automatic pulse_clear();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    end_run("clear");
    $display("%0d: clear pulsed", cycle);
  endtask

  task automatic pulse_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    end_run("reset");
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    $display("%0d: reset pulsed", cycle);
  endtask

  // Wait until the middle of the stage 2 passes of the next tick
  task automatic wait_mid_pass();
    @(posedge clk iff sample_valid);
    repeat (CyclesPerTick - 100) @(posedge clk);
  endtask

  // Change the mains setting at a cycle offset from the next tick strobe
  task automatic switch_mains(logic value, int offset);
    @(posedge clk iff sample_valid);
    repeat (offset) @(posedge clk);
    mains_60 <= value;
    $display("%0d: mains setting %0d Hz, %0d cycles after a tick", cycle, value ? 60 : 50, offset);
  endtask

  // Stop the run from the cycle offset after a tick strobe for a number of cycles, and pulse a clear
  // in cycle clear_at of the stop unless it is negative. The task works 1 ns after each edge, so that
  // the loggers of that edge have written their lines before it logs the end of a run, and each
  // change it makes applies to the next cycle.
  task automatic stop_after_tick(int offset, int cycles, int clear_at = -1);
    longint ended;
    int span;
    span = (clear_at >= cycles) ? clear_at + 1 : cycles;
    @(posedge clk iff sample_valid);
    repeat (CyclesPerTick - 1 + offset) @(posedge clk);
    #1;
    for (int step = 0; step < span; step++) begin
      run   <= (step >= cycles);
      clear <= (step == clear_at);
      @(posedge clk);
      ended = cycle;
      #1;
      if (step == 0 && clear_at != 0) end_run("stop", ended);
      if (step == clear_at) end_run("clear", ended);
    end
    run   <= 1'b1;
    clear <= 1'b0;
    $display("%0d: stopped %0d cycles after a tick for %0d cycles, clear in stop cycle %0d", cycle,
             offset, cycles, clear_at);
  endtask

  // Clear in the middle of the timing passes
  task automatic clear_in_timing_pass();
    @(posedge clk iff sample_valid);
    repeat (30) @(posedge clk);
    pulse_clear();
  endtask

  task automatic set_lead(int lead, kind_e lead_kind, real lead_amplitude, real lead_frequency);
    kind[lead] = lead_kind;
    amplitude[lead] = lead_amplitude;
    frequency[lead] = lead_frequency;
    if (lead_kind == KindRandom) begin
      real total;
      total = 0.0;
      for (int tone = 0; tone < 3; tone++) begin
        tone_amplitude[lead][tone] = 0.05 + real'($urandom_range(1000)) / 1000.0;
        tone_frequency[lead][tone] = 0.5 + real'($urandom_range(400000)) / 1000.0;
        total += tone_amplitude[lead][tone];
      end
      // Keep the sum within the modulator's stable range
      for (int tone = 0; tone < 3; tone++) begin
        tone_amplitude[lead][tone] = tone_amplitude[lead][tone] * 0.75 / total;
        $fdisplay(log_file, "T %0d %0d %f %f", lead, tone, tone_amplitude[lead][tone],
                  tone_frequency[lead][tone]);
      end
    end
    $fdisplay(log_file, "P %0d %s %f %f", lead, lead_kind.name(), lead_amplitude, lead_frequency);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    run_id = 0;
    ticks_in_run = 0;
    last_tick_cycle = 0;
    mod_bit_count = 0;
    settled_from = 20;
    for (int lead = 0; lead < NumLeads; lead++) begin
      integrator1[lead] = 0.0;
      integrator2[lead] = 0.0;
      feedback[lead] = 1.0;
      coin_mode[lead] = 0;
      coin_left[lead] = 0;
      saturated_ticks[lead] = 0;
      first_saturated[lead] = 1'b0;
      kind[lead] = KindSine;
    end
    rst_n = 1'b0;
    clear = 1'b0;
    run = 1'b0;
    mod_data = '0;
    mod_clk_prev = 1'b0;
    driven_bits = '0;
    driven_valid = 1'b0;
    mains_60 = 1'b0;
    mains_logged = 1'bx;
    usable = '1;
    usable_logged = 'x;

    if (!$value$plusargs("test=%s", test_name)) test_name = "sine";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    log_file = $fopen({outdir, "/decimator.log"}, "w");
    if (log_file == 0) begin
      $display("TEST FAILED: cannot open %s/decimator.log", outdir);
      $finish;
    end
    $fdisplay(log_file, "N %s", test_name);
    $display("test %s, log in %s/decimator.log", test_name, outdir);

    // The random test runs from the first cycle after reset
    if (test_name == "random") begin
      set_lead(0, KindRandom, 0.0, 0.0);
      set_lead(1, KindRandom, 0.0, 0.0);
      set_lead(2, KindCoin, 0.0, 0.0);
      run = 1'b1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (37) @(posedge clk);

    case (test_name)
      "saturation": begin
        set_lead(0, KindOnes, 1.0, 0.0);
        set_lead(1, KindZeros, -1.0, 0.0);
        set_lead(2, KindSine, 0.85, 5.0);
        run <= 1'b1;
        wait_ticks(250);
        for (int lead = 0; lead < 2; lead++) begin
          if (saturated_ticks[lead] < 250 - settled_from) begin
            $display("lead %0d saturated in only %0d ticks", lead, saturated_ticks[lead]);
            errors++;
          end
        end
        if (saturated_ticks[2] != 0) begin
          $display("a 0.85 full-scale sine clipped in %0d ticks", saturated_ticks[2]);
          errors++;
        end
      end
      "sine": begin
        set_lead(0, KindSine, 0.5, 40.0);
        set_lead(1, KindSine, 0.3, 120.0);
        set_lead(2, KindSine, 0.8, 7.0);
        run <= 1'b1;
        wait_ticks(1100);
      end
      "random": begin
        wait_ticks(300);
        if (saturated_ticks[2] == 0) begin
          $display("the railed stretches never clipped");
          errors++;
        end
      end
      "stopband": begin
        set_lead(0, KindSine, 0.5, 700.0);
        set_lead(1, KindSine, 0.5, 1030.0);
        set_lead(2, KindSine, 0.5, 4010.0);
        run <= 1'b1;
        wait_ticks(1100);
      end
      "run_clear": begin
        set_lead(0, KindSine, 0.5, 40.0);
        set_lead(1, KindRandom, 0.0, 0.0);
        set_lead(2, KindCoin, 0.0, 0.0);
        run <= 1'b1;
        wait_ticks(30);
        wait_mid_pass();
        stop_run(5003);
        wait_ticks(30);
        wait_mid_pass();
        pulse_clear();
        wait_ticks(30);
        wait_mid_pass();
        pulse_reset();
        wait_ticks(30);
        stop_run(700);
        wait_ticks(30);
        pulse_clear();
        wait_ticks(30);
      end
      "timing_impulse": begin
        // Pulses of 1 ms every 100 ticks on lead 0, at 50 Hz and then at 60 Hz
        set_lead(0, KindPulse, 0.5, 10.0);
        set_lead(1, KindSine, 0.4, 5.0);
        set_lead(2, KindRandom, 0.0, 0.0);
        run <= 1'b1;
        wait_ticks(650);
        switch_mains(1'b1, 2000);
        wait_ticks(650);
      end
      "timing_mains50", "timing_mains60": begin
        // Mains and two harmonics on the leads, then a tone in the passband
        int mains_hz;
        mains_hz = (test_name == "timing_mains60") ? 60 : 50;
        mains_60 = (mains_hz == 60);
        set_lead(0, KindSine, 0.3, real'(mains_hz));
        set_lead(1, KindSine, 0.3, real'(3 * mains_hz));
        set_lead(2, KindSine, 0.3, real'(5 * mains_hz));
        run <= 1'b1;
        wait_ticks(1100);
        pulse_clear();
        set_lead(0, KindSine, 0.3, 5.0);
        set_lead(1, KindSine, 0.3, real'(2 * mains_hz));
        set_lead(2, KindSine, 0.3, real'(4 * mains_hz));
        wait_ticks(1100);
      end
      "timing_switch": begin
        // Switch the setting at the boundary cycles and elsewhere, clear inside a timing pass
        set_lead(0, KindSine, 0.3, 50.0);
        set_lead(1, KindSine, 0.3, 60.0);
        set_lead(2, KindRandom, 0.0, 0.0);
        run <= 1'b1;
        wait_ticks(40);
        switch_mains(1'b1, 0);
        wait_ticks(30);
        switch_mains(1'b0, 1);
        wait_ticks(30);
        switch_mains(1'b1, 2);
        wait_ticks(30);
        switch_mains(1'b0, 40);
        wait_ticks(30);
        switch_mains(1'b1, 5000);
        wait_ticks(30);
        clear_in_timing_pass();
        wait_ticks(40);
        switch_mains(1'b0, 67);
        wait_ticks(40);
      end
      "stop_sweep": begin
        // Stop in every cycle from the tick strobe to the timing strobe, for one cycle, until the
        // timing strobe, or past it
        set_lead(0, KindRandom, 0.0, 0.0);
        set_lead(1, KindSine, 0.4, 17.0);
        set_lead(2, KindCoin, 0.0, 0.0);
        run <= 1'b1;
        for (int offset = 0; offset < TimingOffset; offset++) begin
          wait_ticks(1);
          case (offset % 3)
            0: stop_after_tick(offset, 1);
            1: stop_after_tick(offset, TimingOffset - offset);
            default: stop_after_tick(offset, 100);
          endcase
        end
        wait_ticks(2);
      end
      "stop_restart": begin
        // Restart within the timing passes and fill the timing ring of the new run, stop a cycle
        // before the strobe, and clear during or just after the timing passes of a stopped tick
        set_lead(0, KindRandom, 0.0, 0.0);
        set_lead(1, KindRandom, 0.0, 0.0);
        set_lead(2, KindCoin, 0.0, 0.0);
        run <= 1'b1;
        wait_ticks(25);
        stop_after_tick(0, 1);
        wait_ticks(25);
        stop_after_tick(67, 1);
        wait_ticks(25);
        stop_after_tick(-1, 1);
        wait_ticks(3);
        stop_after_tick(5, 40, 0);
        wait_ticks(3);
        stop_after_tick(10, 50, 1);
        wait_ticks(3);
        stop_after_tick(20, 60, 47);
        wait_ticks(3);
        stop_after_tick(20, 60, 48);
        wait_ticks(3);
        stop_after_tick(3, 1, 10);
        wait_ticks(25);
      end
      "excision": begin
        // Paced pulses with overshoots, pairs close enough for a measurement at the next close, a
        // railed lead, an unusable lead and a mains change, with span messages as the pacer gives them
        for (int onset = 900; onset < 15000; onset += $urandom_range(1200, 2000)) begin
          pulse_t pulse;
          pulse.onset = onset;
          pulse.width = $urandom_range(2, 30);
          pulse.tau = real'($urandom_range(8, 320));
          pulse.decision = 40;
          foreach (pulse.size[lead]) begin
            pulse.size[lead] = real'($urandom_range(20, 300)) / 1000.0 * (($urandom_range(1) == 0) ? 1.0 : -1.0);
            pulse.overshoot[lead] = -pulse.size[lead] * real'($urandom_range(0, 25)) / 100.0;
          end
          if ($urandom_range(3) == 0) pulse.size[2] = 0.9;
          pulses.push_back(pulse);

          // Follow some pulses by a short one decided early, as at a small longest width, so that its close
          // comes while the first pulse's decay is still pending
          if ($urandom_range(2) == 0) begin
            pulse.onset = onset + pulse.width + $urandom_range(12, 30);
            pulse.width = $urandom_range(2, 4);
            pulse.decision = 10;
            pulses.push_back(pulse);
          end
        end
        foreach (pulses[p]) $fdisplay(log_file, "Q %0d %0d", pulses[p].onset, pulses[p].width);
        for (int lead = 0; lead < NumLeads; lead++) set_lead(lead, KindPaced, 0.0, 0.0);
        run <= 1'b1;
        wait_ticks(500);
        usable <= 3'b101;
        wait_ticks(60);
        usable <= 3'b111;
        switch_mains(1'b1, 700);
        wait_ticks(420);
        report_jobs();
        foreach (job_count[job]) begin
          if (job_count[job] == 0) begin
            $display("no excision %s job was measured", job_names[job]);
            errors++;
          end
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase

    @(posedge clk);
    $fdisplay(log_file, "E %0d end", cycle);
    $fclose(log_file);
    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd122 * 64'd30_000_000);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
