// Conditioning engine unit testbench

`timescale 1ns / 1ps

module tb_cond_engine;
  import rbl_pkg::*;

  localparam int unsigned MinSpacing = 128;
  localparam int unsigned OutLatency = 120;
  localparam int unsigned MapSize = 24;
  localparam real Pi = 3.14159265358979323846;
  localparam int signed SampleMax = (1 << (SampleWidth - 1)) - 1;
  localparam int signed SampleMin = -(1 << (SampleWidth - 1));

  // Standard data words from the conditioning engine page, [section][setting][coefficient]
  localparam logic [31:0] Standard[3][2][5] = '{
      '{
          '{32'h170747, 32'h160747, 32'h0A0400, 32'h000000, 32'h000000},
          '{32'h13048A, 32'h12048D, 32'h0B07FB, 32'h000000, 32'h000000}
      },
      '{
          '{32'h0B060E, 32'h0D0413, 32'h0B07E0, 32'h0A0400, 32'h0B060E},
          '{32'h0B068A, 32'h0D056A, 32'h0B07E0, 32'h0A0400, 32'h0B068A}
      },
      '{
          '{32'h0D04DA, 32'h0C05A4, 32'h1106D7, 32'h0A0400, 32'h0D04DA},
          '{32'h0C06B3, 32'h0A0502, 32'h0D0432, 32'h0A0400, 32'h0C06B3}
      }
  };

  typedef enum int {
    InputRandom,
    InputEcg,
    InputStep,
    InputSquare,
    InputZero
  } input_e;

  typedef struct {
    int epoch;
    tick_t index;
    int signed sample[NumLeads];
    logic [NumLeads-1:0] saturated;
    logic [NumLeads-1:0] restore;
    longint start_cycle;
  } pending_tick_t;

  logic clk;
  logic rst_n;
  logic clear;
  tick_t timebase;
  logic [6:0] select;
  logic select_write;
  logic [7:0] coef_index;
  logic [31:0] coef_data;
  logic coef_write;
  logic commit;
  logic [3:0] beat_shift;
  logic commit_pending;
  logic [31:0] coef_read;
  logic committed;
  logic in_valid;
  dec_sample_t in_sample;
  logic [NumLeads-1:0] restore;
  logic out_valid;
  cond_sample_t out_sample;

  rbl_cond_engine #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .timebase_i      (timebase),
      .select_i        (select),
      .select_write_i  (select_write),
      .coef_index_i    (coef_index),
      .coef_data_i     (coef_data),
      .coef_write_i    (coef_write),
      .commit_i        (commit),
      .beat_shift_i    (beat_shift),
      .commit_pending_o(commit_pending),
      .coef_data_o     (coef_read),
      .committed_o     (committed),
      .in_valid_i      (in_valid),
      .in_i            (in_sample),
      .restore_i       (restore),
      .out_valid_o     (out_valid),
      .out_o           (out_sample)
  );

  // Clock at 8.192 MHz
  initial clk = 1'b0;
  always #61 clk = ~clk;

  string test_name;
  string outdir;
  int ticks_file;
  int epochs_file;
  int errors;
  longint cycle;
  int ticks_started;
  int ticks_checked;
  input_e input_kind;
  int gap_extra;
  int seed;

  // Reference bank model
  logic [31:0] shadow_words[MapSize];
  logic [2:0] shadow_bypass;
  logic [31:0] active_words[MapSize];
  logic [2:0] active_bypass;
  logic model_pending;
  logic expect_committed;
  int epoch;
  logic restart;
  logic new_epoch;
  logic exact_only;
  pending_tick_t queue[$];
  cond_sample_t last_out;
  logic out_may_change;

  // Input generator state
  int signed walk[NumLeads];
  int signed forced[NumLeads];
  bit forcing[NumLeads];
  int step_tick;
  int step_size;
  longint next_tick_cycle;

  function automatic logic [31:0] mask_word(logic [31:0] word);
    return word & 32'h001F_0FFF;
  endfunction

  function automatic bit index_mapped(int index);
    return (index < MapSize) && ((index % 8) < 5);
  endfunction

  // Load the standard words of a select value into a word map
  task automatic standard_map(input logic [6:0] value, output logic [31:0] words[MapSize]);
    for (int index = 0; index < MapSize; index++) words[index] = '0;
    for (int section = 0; section < 3; section++) begin
      for (int k = 0; k < 5; k++) words[8*section+k] = Standard[section][value[section]][k];
    end
  endtask

  task automatic reset_model();
    logic [31:0] words[MapSize];
    standard_map(7'h01, words);
    shadow_words = words;
    active_words = words;
    shadow_bypass = 3'b000;
    active_bypass = 3'b000;
    model_pending = 1'b0;
    expect_committed = 1'b0;
    restart = 1'b1;
    new_epoch = 1'b1;
    queue.delete();
    last_out = '0;
    out_may_change = 1'b1;
  endtask

  task automatic write_epoch();
    epoch++;
    $fwrite(epochs_file, "%0d %0d %0d %0d", epoch, restart, active_bypass, exact_only);
    for (int section = 0; section < 3; section++) begin
      for (int k = 0; k < 5; k++) $fwrite(epochs_file, " %06x", active_words[8*section+k]);
    end
    $fwrite(epochs_file, "\n");
    restart   = 1'b0;
    new_epoch = 1'b0;
  endtask

  // Sign-extend one lead's conditioned sample
  function automatic int signed out_value(cond_sample_t value, int lead);
    logic [SampleWidth-1:0] raw;
    raw = value.sample[lead];
    return {{(32 - SampleWidth) {raw[SampleWidth-1]}}, raw};
  endfunction

  function automatic int signed beat_expected(int signed sample, int shift);
    int signed shifted;
    shifted = sample >>> shift;
    if (shifted > 32767) return 32767;
    if (shifted < -32768) return -32768;
    return shifted;
  endfunction

  // Check the outputs and advance the reference model every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_model();
    end else begin
      if (commit_pending !== model_pending) begin
        $display("%%Error: cycle %0d commit_pending_o %b, expected %b", cycle, commit_pending,
                 model_pending);
        errors++;
      end
      if (committed !== expect_committed) begin
        $display("%%Error: cycle %0d committed_o %b, expected %b", cycle, committed,
                 expect_committed);
        errors++;
      end
      if (mask_word(
              coef_read
          ) !== coef_read || coef_read !== (index_mapped(
              coef_index
          ) ? shadow_words[coef_index] : 32'h0)) begin
        $display("%%Error: cycle %0d coef_data_o[%0d] %h, expected %h", cycle, coef_index,
                 coef_read, index_mapped(coef_index) ? shadow_words[coef_index] : 32'h0);
        errors++;
      end
      if (!out_valid && !out_may_change && out_sample !== last_out) begin
        $display("%%Error: cycle %0d out_o changed without out_valid_o", cycle);
        errors++;
      end
      out_may_change = 1'b0;

      // Strobe for the oldest started tick
      if (out_valid) begin
        if (queue.size() == 0) begin
          $display("%%Error: cycle %0d out_valid_o with no tick in flight", cycle);
          errors++;
        end else begin
          pending_tick_t entry;
          entry = queue.pop_front();
          if (out_sample.index !== entry.index || out_sample.saturated !== entry.saturated) begin
            $display("%%Error: cycle %0d index %0d saturated %b, expected %0d %b", cycle,
                     out_sample.index, out_sample.saturated, entry.index, entry.saturated);
            errors++;
          end
          if (cycle - entry.start_cycle != OutLatency) begin
            $display("%%Error: cycle %0d out_valid_o %0d cycles after tick %0d, expected %0d",
                     cycle, cycle - entry.start_cycle, entry.index, OutLatency);
            errors++;
          end
          for (int lead = 0; lead < NumLeads; lead++) begin
            if (out_sample.beat_sample[lead] !== 16'(beat_expected(
                    out_value(out_sample, lead), beat_shift
                ))) begin
              $display("%%Error: cycle %0d beat sample %0d of %0d, shift %0d", cycle,
                       out_sample.beat_sample[lead], out_value(out_sample, lead), beat_shift);
              errors++;
            end
          end
          $fwrite(ticks_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", entry.epoch,
                  entry.index, entry.sample[0], entry.sample[1], entry.sample[2], out_value(
                  out_sample, 0), out_value(out_sample, 1), out_value(out_sample, 2),
                  cycle - entry.start_cycle, entry.restore);
          ticks_checked++;
        end
        last_out = out_sample;
      end
      if (queue.size() != 0 && cycle - queue[0].start_cycle > OutLatency) begin
        $display("%%Error: cycle %0d no out_valid_o within %0d cycles of tick %0d", cycle,
                 OutLatency, queue[0].index);
        errors++;
        void'(queue.pop_front());
      end

      // Commit copy at the tick start
      expect_committed = 1'b0;
      if (in_valid && !clear) begin
        if (model_pending || commit) begin
          active_words = shadow_words;
          active_bypass = shadow_bypass;
          expect_committed = 1'b1;
          new_epoch = 1'b1;
        end
        if (new_epoch) write_epoch();
        begin
          pending_tick_t entry;
          entry.epoch = epoch;
          entry.index = timebase;
          for (int lead = 0; lead < NumLeads; lead++) begin
            entry.sample[lead] = $signed(in_sample.sample[lead]);
          end
          entry.saturated   = in_sample.saturated;
          entry.restore     = restore;
          entry.start_cycle = cycle;
          queue.push_back(entry);
        end
        ticks_started++;
      end
      if (in_valid && !clear && (model_pending || commit)) model_pending = 1'b0;
      else if (commit) model_pending = 1'b1;

      // Shadow edits
      if (select_write) begin
        logic [31:0] words[MapSize];
        standard_map(select, words);
        shadow_words  = words;
        shadow_bypass = select[6:4];
      end else if (coef_write && index_mapped(coef_index)) begin
        shadow_words[coef_index] = mask_word(coef_data);
      end

      // Clear drops the tick in flight and zeros the states
      if (clear) begin
        queue.delete();
        restart = 1'b1;
        new_epoch = 1'b1;
        last_out = '0;
        out_may_change = 1'b1;
      end
    end
  end

  // Timebase advances after every tick, as in the register block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) timebase <= tick_t'(48'h0000_1234_0000);
    else if (in_valid) timebase <= timebase + 1'b1;
  end

  // Next input sample of one lead
  function automatic int signed next_input(int lead, int n);
    real value;
    real t;
    real phase;
    real scale;
    int signed sample;
    case (input_kind)
      InputRandom: begin
        walk[lead] = walk[lead] + $signed($urandom_range(0, 40000)) - 20000;
        if (walk[lead] > 3_000_000) walk[lead] = 3_000_000;
        if (walk[lead] < -3_000_000) walk[lead] = -3_000_000;
        sample = walk[lead] + $signed($urandom_range(0, 1_000_000)) - 500_000;
      end
      InputEcg: begin
        t = n / 1000.0;
        phase = (n % 820) / 1000.0;
        scale = 1.0 - 0.3 * lead;
        value = 1_500_000.0 * lead - 1_000_000.0;
        value += 800_000.0 * $sin(2.0 * Pi * 0.3 * t + lead);
        value += 150_000.0 * $sin(2.0 * Pi * 50.0 * t);
        value += scale * 200_000.0 * $exp(-((phase - 0.20) / 0.025) ** 2);
        value += scale * 2_000_000.0 * $exp(-((phase - 0.36) / 0.008) ** 2);
        value -= scale * 400_000.0 * $exp(-((phase - 0.38) / 0.010) ** 2);
        value += scale * 500_000.0 * $exp(-((phase - 0.62) / 0.045) ** 2);
        sample = $rtoi(value) + $signed($urandom_range(0, 60_000)) - 30_000;
      end
      InputStep: sample = (n >= step_tick) ? step_size : 0;
      InputSquare: sample = ((n / 400) % 2 == 0) ? SampleMax : SampleMin;
      default: sample = 0;
    endcase
    if (forcing[lead]) sample = forced[lead];
    if (sample > SampleMax) sample = SampleMax;
    if (sample < SampleMin) sample = SampleMin;
    return sample;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Drive ticks with the minimum spacing plus a random extra gap
  task automatic run_ticks(int count);
    if (next_tick_cycle < cycle + 2) next_tick_cycle = cycle + 2;
    for (int n = 0; n < count; n++) begin
      while (cycle < next_tick_cycle) @(negedge clk);
      in_valid = 1'b1;
      for (int lead = 0; lead < NumLeads; lead++) begin
        in_sample.sample[lead] = next_input(lead, ticks_started);
      end
      in_sample.saturated = 3'($urandom_range(0, 7));
      if (ticks_started % 2000 == 1999) begin
        $display("%0d ticks, %0d checked, %0d errors", ticks_started + 1, ticks_checked, errors);
      end
      @(negedge clk);
      in_valid = 1'b0;
      next_tick_cycle += MinSpacing + ((gap_extra > 0) ? $urandom_range(0, gap_extra) : 0);
    end
  endtask

  // Wait for the negedge that drives the posedge of a given cycle
  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // Register-side requests, each for one cycle
  task automatic wait_not_pending();
    while (commit_pending) @(negedge clk);
  endtask

  task automatic write_select(logic [6:0] value);
    wait_not_pending();
    select = value;
    select_write = 1'b1;
    @(negedge clk);
    select_write = 1'b0;
  endtask

  task automatic write_coef(int index, logic [31:0] data);
    wait_not_pending();
    coef_index = 8'(index);
    coef_data  = data;
    coef_write = 1'b1;
    @(negedge clk);
    coef_write = 1'b0;
  endtask

  task automatic request_commit();
    wait_not_pending();
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  // Request a commit at an offset in cycles from the next tick
  task automatic commit_at(int offset);
    longint target;
    wait_not_pending();
    target = next_tick_cycle + offset;
    wait_until(target);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
  endtask

  // Read back the whole shadow map
  task automatic read_map();
    for (int index = 0; index < 32; index++) begin
      coef_index = 8'(index);
      @(negedge clk);
    end
  endtask

  // Tests
  task automatic test_random();
    input_kind = InputRandom;
    gap_extra  = 200;
    run_ticks(6000);
  endtask

  task automatic test_ecg();
    input_kind = InputEcg;
    write_select(7'h00);
    request_commit();
    run_ticks(20000);
  endtask

  task automatic test_step();
    input_kind = InputStep;
    gap_extra  = 0;
    step_tick  = 200;
    step_size  = 1;
    write_select(7'h60);
    request_commit();
    $display("1-LSB step into the 0.05 Hz high-pass alone");
    run_ticks(8000);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    $display("1-LSB step into the 0.05 Hz high-pass in the full chain");
    write_select(7'h00);
    request_commit();
    step_tick = ticks_started + 200;
    step_size = -1;
    run_ticks(8000);
  endtask

  task automatic test_settings();
    input_kind = InputRandom;
    gap_extra  = 40;
    for (int value = 0; value < 128; value++) begin
      if (value[3]) continue;
      fork
        run_ticks(300);
        begin
          write_select(7'(value));
          read_map();
          commit_at($urandom_range(0, 60) - 30);
        end
      join
      if (value % 16 == 0) $display("select 0x%02h done, %0d ticks", value, ticks_started);
    end
  endtask

  task automatic test_commits();
    input_kind = InputRandom;
    gap_extra  = 100;
    fork
      run_ticks(3000);
      begin
        wait_cycles(200 * MinSpacing);
        $display("commit 1: high-pass to 0.05 Hz");
        write_select(7'h00);
        request_commit();
        wait_cycles(400 * MinSpacing);
        $display("commit 2: low-pass coefficient edits only");
        write_coef(16, 32'h000D_0500);
        write_coef(18, 32'h0011_0700);
        read_map();
        request_commit();
        wait_cycles(400 * MinSpacing);
        $display("commit 3: notch edit, then a select that replaces every edit");
        write_coef(9, 32'h000D_0400);
        request_commit();
        wait_cycles(300 * MinSpacing);
        write_select(7'h06);
        request_commit();
        wait_cycles(300 * MinSpacing);
        $display("commit 4: unmapped indices are ignored");
        write_coef(5, 32'hFFFF_FFFF);
        write_coef(30, 32'hFFFF_FFFF);
        write_coef(200, 32'hFFFF_FFFF);
        write_coef(0, 32'hFFE0_F000 | 32'h0017_0700);
        read_map();
        request_commit();
      end
    join
  endtask

  task automatic test_commit_edge();
    input_kind = InputRandom;
    gap_extra  = 20;
    fork
      run_ticks(1500);
      begin
        for (int round = 0; round < 40; round++) begin
          int offset = (round % 8) - 3;
          write_select(7'((round * 37) % 128) & 7'h77);
          if (round % 8 == 7) offset = 60;
          commit_at(offset);
          wait_cycles(3 * MinSpacing);
        end
      end
    join
  endtask

  task automatic test_clear();
    input_kind = InputRandom;
    gap_extra  = 60;
    fork
      run_ticks(4000);
      begin
        for (int round = 0; round < 24; round++) begin
          wait_cycles($urandom_range(20, 120) * MinSpacing);
          wait_until(next_tick_cycle + (round % 6) * 23 - 23);
          if (round % 4 == 1) begin
            write_select(7'((round * 11) % 128) & 7'h77);
            commit = 1'b1;
            @(negedge clk);
            commit = 1'b0;
          end
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
        end
      end
    join
  endtask

  task automatic test_reset();
    input_kind = InputRandom;
    gap_extra  = 30;
    fork
      run_ticks(3000);
      begin
        for (int round = 0; round < 6; round++) begin
          wait_cycles($urandom_range(100, 300) * MinSpacing);
          write_select(7'h54);
          request_commit();
          wait_cycles(50 * MinSpacing);
          write_select(7'h02);
          wait_until(next_tick_cycle - 4);
          rst_n = 1'b0;
          wait_cycles(4);
          rst_n = 1'b1;
        end
      end
    join
  endtask

  task automatic test_spacing();
    input_kind = InputRandom;
    gap_extra  = 0;
    beat_shift = 4'd0;
    fork
      run_ticks(2000);
      begin
        wait_cycles(1000 * MinSpacing);
        beat_shift = 4'd15;
        write_select(7'h07);
        request_commit();
      end
    join
  endtask

  // One tick with a restore mask, and a commit or a clear in its in_valid_i cycle. restore_i
  // toggles at random between ticks, where the engine must ignore it.
  task automatic drive_tick(logic [NumLeads-1:0] mask, bit with_commit = 1'b0,
                            bit with_clear = 1'b0);
    if (next_tick_cycle < cycle + 2) next_tick_cycle = cycle + 2;
    while (cycle < next_tick_cycle) begin
      restore = 3'($urandom_range(0, 7));
      @(negedge clk);
    end
    in_valid = 1'b1;
    restore = mask;
    commit = with_commit;
    clear = with_clear;
    for (int lead = 0; lead < NumLeads; lead++) begin
      in_sample.sample[lead] = next_input(lead, ticks_started);
    end
    in_sample.saturated = 3'($urandom_range(0, 7));
    @(negedge clk);
    in_valid = 1'b0;
    restore = '0;
    commit = 1'b0;
    clear = 1'b0;
    next_tick_cycle += MinSpacing + ((gap_extra > 0) ? $urandom_range(0, gap_extra) : 0);
  endtask

  // Rail one lead at each sign under every setting and bypass combination, then restore it
  task automatic test_restore();
    input_kind = InputRandom;
    gap_extra  = 12;
    for (int round = 0; round < 128; round++) begin
      int lead;
      int signed level;
      logic [6:0] value;
      bit commit_in_restore;
      lead = round % 3;
      value = {3'(round % 8), 1'b0, 3'(round / 8 % 8)};
      commit_in_restore = (round % 2 == 0);
      if (round % 16 == 0) $display("restore round %0d, %0d ticks", round, ticks_started);

      // Ringing from a rail at either sign
      repeat (10) drive_tick('0);
      forcing[lead] = 1'b1;
      forced[lead]  = (round / 64 == 0) ? SampleMax : SampleMin;
      repeat (40) drive_tick('0);
      level = $signed($urandom_range(0, 6_000_000)) - 3_000_000;
      forced[lead] = level;
      write_select(value);
      repeat (17) drive_tick('0);

      // Restore tick, with the commit in it or in the tick after, and a second lead every fifth round
      drive_tick(3'(1 << lead) | ((round % 5 == 0) ? 3'(1 << ((lead + 1) % 3)) : 3'b000),
                 commit_in_restore);
      drive_tick('0, !commit_in_restore);
      repeat (30) drive_tick('0);
      forcing[lead] = 1'b0;
    end

    $display("clear in the in_valid_i cycle of a restore tick");
    forcing[0] = 1'b1;
    forced[0] = SampleMax;
    repeat (20) drive_tick('0);
    forced[0] = 12345;
    repeat (17) drive_tick('0);
    drive_tick(3'b001, 1'b0, 1'b1);
    repeat (30) drive_tick('0);
    forcing[0] = 1'b0;
  endtask

  task automatic test_saturation();
    gap_extra = 20;
    $display("full-scale square wave through the reset settings");
    input_kind = InputSquare;
    fork
      run_ticks(2000);
      begin
        wait_cycles(1000 * MinSpacing);
        beat_shift = 4'd0;
      end
    join
    $display("gains of 2047 in the high-pass and low-pass outputs");
    input_kind = InputRandom;
    exact_only = 1'b1;
    write_coef(2, 32'h0000_07FF);
    write_coef(18, 32'h0000_07FF);
    write_coef(19, 32'h0000_0801);
    request_commit();
    run_ticks(1000);
    $display("back to the reset settings from zero states");
    exact_only = 1'b0;
    write_select(7'h01);
    request_commit();
    wait_cycles(MinSpacing);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    run_ticks(1000);
  endtask

  initial begin
    errors = 0;
    exact_only = 1'b0;
    cycle = 0;
    ticks_started = 0;
    ticks_checked = 0;
    epoch = 0;
    walk = '{0, 0, 0};
    gap_extra = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    select = '0;
    select_write = 1'b0;
    coef_index = '0;
    coef_data = '0;
    coef_write = 1'b0;
    commit = 1'b0;
    beat_shift = 4'd8;
    in_valid = 1'b0;
    in_sample = '0;
    restore = '0;
    forcing = '{0, 0, 0};
    forced = '{0, 0, 0};
    next_tick_cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    ticks_file  = $fopen({outdir, "/ticks.txt"}, "w");
    epochs_file = $fopen({outdir, "/epochs.txt"}, "w");
    if (ticks_file == 0 || epochs_file == 0) $fatal(1, "cannot write to %s", outdir);
    $display("test %s, output in %s", test_name, outdir);

    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(2);
    read_map();

    case (test_name)
      "random": test_random();
      "ecg": test_ecg();
      "step": test_step();
      "settings": test_settings();
      "commits": test_commits();
      "commit_edge": test_commit_edge();
      "clear": test_clear();
      "reset": test_reset();
      "spacing": test_spacing();
      "saturation": test_saturation();
      "restore": test_restore();
      default: begin
        $display("%%Error: unknown test %s", test_name);
        errors++;
      end
    endcase
    wait_cycles(2 * MinSpacing);

    $fclose(ticks_file);
    $fclose(epochs_file);
    $display("%0d ticks started, %0d checked, %0d epochs", ticks_started, ticks_checked, epoch);
    if (ticks_checked == 0) begin
      $display("%%Error: no tick was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
