// Signal quality unit testbench

`timescale 1ns / 1ps

module tb_signal_quality;
  import rbl_pkg::*;

  localparam int FlatBlock = 2048;
  localparam int NoiseBlock = 256;
  localparam int RestoreTicks = 22;

  logic clk;
  logic rst_n;
  logic clear;
  logic [NumLeads-1:0] lead_off;
  logic mod_bit_valid;
  logic [NumLeads-1:0] mod_bit;
  logic [7:0] debounce;
  logic [15:0] run_limit;
  logic [23:0] flat_threshold;
  logic [31:0] noise_threshold;
  logic in_valid;
  cond_sample_t in_sample;
  logic tick_valid;
  tick_bus_t tick;
  logic [NumLeads-1:0] usable;
  logic [NumLeads-1:0] restore;
  logic [NumLeads-1:0][7:0] restore_count;

  rbl_signal_quality #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .lead_off_i       (lead_off),
      .mod_bit_valid_i  (mod_bit_valid),
      .mod_bit_i        (mod_bit),
      .debounce_i       (debounce),
      .run_limit_i      (run_limit),
      .flat_threshold_i (flat_threshold),
      .noise_threshold_i(noise_threshold),
      .in_valid_i       (in_valid),
      .in_i             (in_sample),
      .tick_valid_o     (tick_valid),
      .tick_o           (tick),
      .usable_o         (usable),
      .restore_o        (restore),
      .restore_count_o  (restore_count)
  );

  initial clk = 1'b0;
  always #61 clk = ~clk;

  // Reference model of the documented flags, one lead at a time
  class quality_model;
    bit verbose;
    int tick_count;
    int history;
    bit lead_off_flag[NumLeads];
    int debounce_count[NumLeads];
    int run_length[NumLeads];
    bit previous_bit[NumLeads];
    bit long_run[NumLeads];
    longint maximum[NumLeads];
    longint minimum[NumLeads];
    bit flat[NumLeads];
    longint previous[NumLeads];
    longint older[NumLeads];
    longint noise_sum[NumLeads];
    bit noise[NumLeads];
    bit returning[NumLeads];
    int return_count[NumLeads];
    bit mark[NumLeads];
    logic [NumLeads-1:0] restore;
    logic [NumLeads-1:0][7:0] restore_count;

    function new();
      reset();
    endfunction

    function void reset();
      tick_count = 0;
      history = 0;
      for (int lead = 0; lead < NumLeads; lead++) begin
        lead_off_flag[lead] = 0;
        debounce_count[lead] = 0;
        run_length[lead] = 0;
        previous_bit[lead] = 0;
        long_run[lead] = 0;
        maximum[lead] = 0;
        minimum[lead] = 0;
        flat[lead] = 0;
        previous[lead] = 0;
        older[lead] = 0;
        noise_sum[lead] = 0;
        noise[lead] = 0;
        returning[lead] = 0;
        return_count[lead] = 0;
        mark[lead] = 0;
      end
      restore = '0;
      restore_count = '0;
    endfunction

    // One modulator bit of every lead
    function void modulator_bit(logic [NumLeads-1:0] bits, int limit);
      for (int lead = 0; lead < NumLeads; lead++) begin
        if (run_length[lead] != 0 && bits[lead] == previous_bit[lead]) begin
          if (run_length[lead] < 65535) run_length[lead]++;
        end else begin
          run_length[lead] = 1;
        end
        previous_bit[lead] = bits[lead];
        if (run_length[lead] > limit) long_run[lead] = 1;
      end
    endfunction

    // One tick; returns the flags and the usable mask
    function void tick(logic [NumLeads-1:0] lead_off_sampled, cond_sample_t value,
                       int debounce_ticks, longint flat_limit, longint noise_limit,
                       output quality_t [NumLeads-1:0] flags, output logic [NumLeads-1:0] use_mask);
      int needed;
      needed = (debounce_ticks == 0) ? 1 : debounce_ticks;
      for (int lead = 0; lead < NumLeads; lead++) begin
        longint x;
        longint difference;
        bit saturation;
        x = longint'(value.sample[lead]);

        // Lead-off
        if (lead_off_sampled[lead] == lead_off_flag[lead]) begin
          debounce_count[lead] = 0;
        end else if (debounce_count[lead] + 1 >= needed) begin
          lead_off_flag[lead]  = lead_off_sampled[lead];
          debounce_count[lead] = 0;
        end else begin
          debounce_count[lead]++;
        end

        // Saturation
        saturation = value.saturated[lead] || long_run[lead];
        long_run[lead] = 0;

        // Flat line over 2048-tick blocks
        if (tick_count % FlatBlock == 0) begin
          maximum[lead] = x;
          minimum[lead] = x;
        end else begin
          if (x > maximum[lead]) maximum[lead] = x;
          if (x < minimum[lead]) minimum[lead] = x;
        end
        if (tick_count % FlatBlock == FlatBlock - 1) begin
          flat[lead] = (maximum[lead] - minimum[lead]) < flat_limit;
        end

        // Muscle noise over 256-tick blocks
        difference = (history >= 2) ? x - 2 * previous[lead] + older[lead] : 0;
        if (difference < 0) difference = -difference;
        if (tick_count % NoiseBlock == 0) noise_sum[lead] = 0;
        noise_sum[lead] += difference;
        if (tick_count % NoiseBlock == NoiseBlock - 1) begin
          if (verbose)
            $display(
                "model: lead %0d noise sum %0d at tick %0d", lead, noise_sum[lead], tick_count
            );
          noise[lead] = noise_sum[lead] > noise_limit;
        end
        older[lead] = previous[lead];
        previous[lead] = x;

        flags[lead].lead_off = lead_off_flag[lead];
        flags[lead].saturation = saturation;
        flags[lead].flat = flat[lead];
        flags[lead].noise = noise[lead];
        use_mask[lead] = !lead_off_flag[lead] && !saturation;

        // Restore mark from the return through the restore tick
        if (use_mask[lead] && mark[lead]) flags[lead].saturation = 1;
        if (!use_mask[lead]) mark[lead] = 1;
        else if (restore[lead]) mark[lead] = 0;

        // Return count and restore request
        restore[lead] = 0;
        if (!use_mask[lead]) begin
          returning[lead] = 1;
          return_count[lead] = 0;
        end else if (returning[lead] && return_count[lead] + 1 == RestoreTicks) begin
          restore[lead] = 1;
          restore_count[lead] = restore_count[lead] + 8'd1;
          returning[lead] = 0;
          return_count[lead] = 0;
        end else if (returning[lead]) begin
          return_count[lead]++;
        end
      end
      if (history < 2) history++;
      tick_count++;
    endfunction
  endclass

  quality_model model;
  string test_name;
  int errors;
  longint cycle;
  int ticks_sent;
  int ticks_checked;
  logic [NumLeads-1:0] sync_first;
  logic [NumLeads-1:0] sync_second;
  logic expect_valid;
  tick_bus_t expect_tick;
  logic [NumLeads-1:0] expect_usable;
  logic [NumLeads-1:0] expect_restore;
  logic [NumLeads-1:0][7:0] expect_restore_count;
  int restore_rises[NumLeads];
  int flag_rises[NumLeads][4];
  int flag_falls[NumLeads][4];
  quality_t [NumLeads-1:0] last_flags;

  // Step the model on the same clock edges as the unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.reset();
      sync_first   <= '0;
      sync_second  <= '0;
      expect_valid <= 1'b0;
      expect_restore <= '0;
      expect_restore_count <= '0;
    end else begin
      sync_first <= lead_off;
      sync_second <= sync_first;
      cycle <= cycle + 1;

      // Restore requests and counts hold from one tick_valid_o to the next
      if (restore !== expect_restore || restore_count !== expect_restore_count) begin
        errors++;
        if (errors < 20) begin
          $display("%0d: restore %b counts %h, expected %b counts %h", cycle, restore, restore_count,
                   expect_restore, expect_restore_count);
        end
      end

      // Compare the tick bus one cycle after each input
      if (tick_valid !== expect_valid) begin
        $display("%0d: tick_valid %b, expected %b", cycle, tick_valid, expect_valid);
        errors++;
      end else if (tick_valid) begin
        compare_tick();
      end

      expect_valid <= 1'b0;
      if (clear) begin
        model.reset();
        expect_restore <= '0;
        expect_restore_count <= '0;
      end else begin
        if (mod_bit_valid) begin
          model.modulator_bit(mod_bit, int'(run_limit));
        end
        if (in_valid) begin
          quality_t [NumLeads-1:0] flags;
          logic [NumLeads-1:0] use_mask;
          model.tick(sync_second, in_sample, int'(debounce), longint'(flat_threshold),
                     longint'(noise_threshold), flags, use_mask);
          expect_valid <= 1'b1;
          expect_tick.index <= in_sample.index;
          expect_tick.sample <= in_sample.sample;
          expect_tick.beat_sample <= in_sample.beat_sample;
          expect_tick.quality <= flags;
          expect_usable <= use_mask;
          expect_restore <= model.restore;
          expect_restore_count <= model.restore_count;
          for (int lead = 0; lead < NumLeads; lead++) restore_rises[lead] += int'(model.restore[lead]);
        end
      end
    end
  end

  task automatic compare_tick();
    ticks_checked++;
    if (tick !== expect_tick || usable !== expect_usable) begin
      errors++;
      if (errors < 20) begin
        $display("%0d: tick %0d got quality %h usable %b, expected %h usable %b", cycle,
                 tick.index, tick.quality, usable, expect_tick.quality, expect_usable);
        if (tick.sample !== expect_tick.sample || tick.beat_sample !== expect_tick.beat_sample
            || tick.index !== expect_tick.index) begin
          $display("%0d: sample fields differ", cycle);
        end
      end
    end

    // Count flag edges so each test can prove it crossed its threshold
    for (int lead = 0; lead < NumLeads; lead++) begin
      logic [3:0] current;
      logic [3:0] earlier;
      current = tick.quality[lead];
      earlier = last_flags[lead];
      for (int flag = 0; flag < 4; flag++) begin
        if (current[flag] && !earlier[flag]) flag_rises[lead][flag]++;
        if (!current[flag] && earlier[flag]) flag_falls[lead][flag]++;
      end
    end
    last_flags = tick.quality;
  endtask

  // Stimulus changes on the falling edge, so the unit and the model sample it cleanly

  // Send one tick and wait out the spacing
  task automatic send_tick(longint value[NumLeads], logic [NumLeads-1:0] saturated = '0,
                           int spacing = 4);
    in_valid = 1'b1;
    in_sample.index = in_sample.index + 1;
    for (int lead = 0; lead < NumLeads; lead++) begin
      in_sample.sample[lead] = sample_t'(value[lead]);
      in_sample.beat_sample[lead] = beat_sample_t'(value[lead] >>> 8);
    end
    in_sample.saturated = saturated;
    @(negedge clk);
    in_valid = 1'b0;
    ticks_sent++;
    repeat (spacing - 1) @(negedge clk);
  endtask

  task automatic send_constant(int count, longint level, int spacing = 4);
    longint value[NumLeads];
    for (int lead = 0; lead < NumLeads; lead++) value[lead] = level;
    repeat (count) send_tick(value, '0, spacing);
  endtask

  // Drive one modulator bit per lead
  task automatic send_bits(logic [NumLeads-1:0] bits);
    mod_bit_valid = 1'b1;
    mod_bit = bits;
    @(negedge clk);
    mod_bit_valid = 1'b0;
  endtask

  // Index of the flag bits in quality_t
  localparam int FlagLeadOff = 0;
  localparam int FlagSaturation = 1;
  localparam int FlagFlat = 2;
  localparam int FlagNoise = 3;

  function automatic logic flag_now(int lead, int flag);
    logic [3:0] bits;
    bits = tick.quality[lead];
    return bits[flag];
  endfunction

  task automatic expect_flag(string what, int lead, int flag, logic value);
    if (flag_now(lead, flag) !== value) begin
      $display("%0d: %s: lead %0d flag %0d is %b, expected %b", cycle, what, lead, flag, flag_now(
               lead, flag), value);
      errors++;
    end else begin
      $display("%0d: %s: lead %0d flag %0d is %b as expected", cycle, what, lead, flag, value);
    end
  endtask

  task automatic check_usable(string what, int lead, logic value);
    if (usable[lead] !== value) begin
      $display("%0d: %s: lead %0d usable %b, expected %b", cycle, what, lead, usable[lead], value);
      errors++;
    end
  endtask

  // Wait one cycle so the last tick has reached the edge counters
  task automatic expect_edges(int lead, int flag, int rises, int falls);
    @(negedge clk);
    if (flag_rises[lead][flag] != rises || flag_falls[lead][flag] != falls) begin
      $display("lead %0d flag %0d: %0d rises and %0d falls, expected %0d and %0d", lead, flag,
               flag_rises[lead][flag], flag_falls[lead][flag], rises, falls);
      errors++;
    end
  endtask

  // Lead-off debounce edges and a change in the middle of a window
  task automatic test_lead_off();
    debounce = 8'd5;
    send_constant(10, 1000);

    // Four ticks of lead-off do not set the flag, the fifth does
    lead_off[0] = 1'b1;
    repeat (3) @(negedge clk);
    send_constant(4, 1000);
    expect_flag("4 of 5 ticks off", 0, FlagLeadOff, 1'b0);
    lead_off[0] = 1'b0;
    repeat (3) @(negedge clk);
    send_constant(3, 1000);
    lead_off[0] = 1'b1;
    repeat (3) @(negedge clk);
    send_constant(5, 1000);
    expect_flag("5 of 5 ticks off", 0, FlagLeadOff, 1'b1);
    if (usable[0] !== 1'b0) begin
      $display("lead 0 is usable while off");
      errors++;
    end

    // A one-tick glitch back on restarts the count
    lead_off[0] = 1'b0;
    repeat (3) @(negedge clk);
    send_constant(4, 1000);
    lead_off[0] = 1'b1;
    repeat (3) @(negedge clk);
    send_constant(1, 1000);
    lead_off[0] = 1'b0;
    repeat (3) @(negedge clk);
    send_constant(4, 1000);
    expect_flag("glitch restarted the count", 0, FlagLeadOff, 1'b1);
    send_constant(1, 1000);
    expect_flag("5 ticks back on", 0, FlagLeadOff, 1'b0);

    // Debounce of 0 and 1 both act on the first tick
    for (int setting = 0; setting < 2; setting++) begin
      debounce = 8'(setting);
      lead_off[1] = 1'b1;
      repeat (3) @(negedge clk);
      send_constant(1, 1000);
      expect_flag("debounce 0 or 1, off", 1, FlagLeadOff, 1'b1);
      lead_off[1] = 1'b0;
      repeat (3) @(negedge clk);
      send_constant(1, 1000);
      expect_flag("debounce 0 or 1, on", 1, FlagLeadOff, 1'b0);
    end

    // Lead-off in the middle of a noise and flat window leaves both alone
    debounce = 8'd16;
    send_constant(100, 2000);
    lead_off[2] = 1'b1;
    repeat (3) @(negedge clk);
    send_constant(40, 2000);
    lead_off[2] = 1'b0;
    repeat (3) @(negedge clk);
    send_constant(FlatBlock, 2000);
    expect_edges(2, FlagLeadOff, 1, 1);
    expect_edges(0, FlagLeadOff, 1, 1);
    expect_edges(1, FlagLeadOff, 2, 2);
  endtask

  // Saturation from the decimator flag and from modulator runs
  task automatic test_saturation();
    longint value[NumLeads];
    for (int lead = 0; lead < NumLeads; lead++) value[lead] = 500;
    run_limit = 16'd8;

    // Alternate bits between ticks so no run builds up
    for (int step = 0; step < 4; step++) begin
      send_bits(3'b101);
      send_bits(3'b010);
      send_tick(value);
    end

    // Decimator flag on lead 1 for one tick
    send_tick(value, 3'b010);
    expect_flag("decimator flag", 1, FlagSaturation, 1'b1);
    send_tick(value);
    check_usable("decimator flag gone", 1, 1'b1);
    expect_flag("restore mark after the decimator flag", 1, FlagSaturation, 1'b1);

    // A run of exactly the limit is fine, one more bit sets the flag
    send_bits(3'b000);
    repeat (8) send_bits(3'b111);
    send_tick(value);
    expect_flag("run of 8", 0, FlagSaturation, 1'b0);
    send_bits(3'b000);
    repeat (9) send_bits(3'b111);
    send_tick(value);
    expect_flag("run of 9", 0, FlagSaturation, 1'b1);

    // A run split across a tick, 5 bits before it and 4 after
    send_bits(3'b000);
    send_tick(value);
    repeat (4) send_bits(3'b001);
    send_tick(value);
    check_usable("5 bits of a split run", 2, 1'b1);
    repeat (4) send_bits(3'b001);
    send_tick(value);
    expect_flag("split run of 9 counted across the tick", 2, FlagSaturation, 1'b1);
    check_usable("split run of 9 counted across the tick", 2, 1'b0);
    send_bits(3'b110);
    send_tick(value);
    check_usable("run ended", 2, 1'b1);
    expect_flag("restore mark after the run", 2, FlagSaturation, 1'b1);

    // A hit in the same cycle as the tick counts for that tick
    send_bits(3'b000);
    repeat (8) send_bits(3'b010);
    mod_bit_valid = 1'b1;
    mod_bit = 3'b010;
    send_tick(value, '0, 1);
    mod_bit_valid = 1'b0;
    expect_flag("hit with the tick", 1, FlagSaturation, 1'b1);
    check_usable("hit with the tick", 1, 1'b0);
    send_bits(3'b101);
    send_tick(value);
    check_usable("after the hit", 1, 1'b1);

    // A limit of 65535 never fires
    run_limit = 16'hFFFF;
    send_bits(3'b000);
    repeat (300) send_bits(3'b111);
    send_tick(value);
    check_usable("limit 65535", 0, 1'b1);
  endtask

  task automatic expect_count(string what, int lead, int value);
    @(negedge clk);
    if (restore_count[lead] !== 8'(value) || restore_rises[lead] != value) begin
      $display("%0d: %s: lead %0d restore count %0d with %0d requests, expected %0d", cycle, what,
               lead, restore_count[lead], restore_rises[lead], value);
      errors++;
    end else begin
      $display("%0d: %s: lead %0d restore count %0d as expected", cycle, what, lead, value);
    end
  endtask

  // Ticks with modulator bits that change every bit, so no run builds up
  task automatic send_clean(int count, logic [NumLeads-1:0] saturated = '0);
    longint value[NumLeads];
    for (int lead = 0; lead < NumLeads; lead++) value[lead] = 3000;
    repeat (count) begin
      send_bits(3'b101);
      send_bits(3'b010);
      send_tick(value, saturated);
    end
  endtask

  // Return from each cause, flagged ticks late in the wait, two leads at once and a clear
  task automatic test_restore();
    debounce  = 8'd2;
    run_limit = 16'd8;
    send_clean(30);
    for (int lead = 0; lead < NumLeads; lead++) expect_count("clean start", lead, 0);

    $display("lead 0 back from lead-off alone");
    lead_off[0] = 1'b1;
    repeat (3) @(negedge clk);
    send_clean(5);
    lead_off[0] = 1'b0;
    repeat (3) @(negedge clk);
    send_clean(2);
    check_usable("lead-off debounced away", 0, 1'b1);
    send_clean(RestoreTicks - 2);
    expect_count($sformatf("%0d usable ticks", RestoreTicks - 1), 0, 0);
    expect_flag("mark before the request", 0, FlagSaturation, 1'b1);
    send_clean(1);
    expect_count($sformatf("usable tick %0d", RestoreTicks), 0, 1);
    if (restore[0] !== 1'b1) begin
      $display("%0d: restore_o[0] low after the request tick", cycle);
      errors++;
    end
    send_clean(1);
    expect_flag("restore tick keeps the mark", 0, FlagSaturation, 1'b1);
    send_clean(1);
    expect_flag("mark gone after the restore tick", 0, FlagSaturation, 1'b0);

    $display("lead 1 back from the decimator flag alone");
    send_clean(3, 3'b010);
    send_clean(RestoreTicks + 2);
    expect_count("decimator flag", 1, 1);

    $display("lead 2 back from a modulator run alone");
    for (int count = 0; count < 10; count++) send_bits({1'b1, 2'(count % 2 * 3)});
    send_bits(3'b010);
    send_clean(RestoreTicks + 2);
    expect_count("modulator run", 2, 1);

    $display("lead 0 back from overlapping causes");
    lead_off[0] = 1'b1;
    repeat (3) @(negedge clk);
    send_clean(2, 3'b001);
    send_clean(2);
    lead_off[0] = 1'b0;
    repeat (3) @(negedge clk);
    for (int count = 0; count < 10; count++) send_bits({2'(count % 2 * 3), 1'b1});
    send_clean(RestoreTicks + 4);
    expect_count("overlapping causes", 0, 2);

    // A flagged tick when N is 20 and when it is 21 starts the wait again
    for (int count = RestoreTicks - 2; count < RestoreTicks; count++) begin
      $display("lead 1 flagged again with N at %0d", count);
      send_clean(1, 3'b010);
      send_clean(count);
      send_clean(1, 3'b010);
      send_clean(RestoreTicks - 1);
      expect_count("wait started again", 1, count - RestoreTicks + 3);
      send_clean(3);
    end
    expect_count("two restarted waits", 1, 3);

    $display("lead 2 flagged in its restore tick");
    send_clean(1, 3'b100);
    send_clean(RestoreTicks);
    expect_count("request before the restore tick", 2, 2);
    send_clean(1, 3'b100);
    expect_flag("restore tick flagged", 2, FlagSaturation, 1'b1);
    send_clean(RestoreTicks + 2);
    expect_count("second return", 2, 3);
    expect_flag("mark gone", 2, FlagSaturation, 1'b0);

    $display("leads 0 and 1 requested in the same tick");
    send_clean(1, 3'b011);
    send_clean(RestoreTicks);
    if (restore !== 3'b011) begin
      $display("%0d: restore_o %b, expected 011", cycle, restore);
      errors++;
    end
    expect_count("same tick", 0, 3);
    expect_count("same tick", 1, 4);

    $display("count wraps after 256 requests");
    for (int round = 0; round < 253; round++) begin
      send_clean(1, 3'b001);
      send_clean(RestoreTicks, '0);
    end
    expect_count("wrap", 0, 256);

    $display("clear while a request is high");
    send_clean(1, 3'b100);
    send_clean(RestoreTicks);
    @(negedge clk);
    if (restore[2] !== 1'b1) begin
      $display("%0d: no request high before the clear", cycle);
      errors++;
    end
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    for (int lead = 0; lead < NumLeads; lead++) restore_rises[lead] = 0;
    if (restore !== '0 || restore_count !== '0) begin
      $display("%0d: restore %b counts %h after the clear", cycle, restore, restore_count);
      errors++;
    end
    send_clean(RestoreTicks + 2);
    for (int lead = 0; lead < NumLeads; lead++) expect_count("after the clear", lead, 0);
  endtask

  // Flat line at its threshold
  task automatic test_flat();
    longint value[NumLeads];
    flat_threshold = 24'd1000;

    // Block 0: ranges of 999, 1000 and 1001 on the three leads
    for (int index = 0; index < FlatBlock; index++) begin
      value[0] = (index == 700) ? -500 + 999 : -500;
      value[1] = (index == 900) ? 3000 : 2000;
      value[2] = (index == 100) ? -1001 : 0;
      send_tick(value, '0, 2);
    end
    expect_flag("range 999 is flat", 0, FlagFlat, 1'b1);
    if (flag_now(1, FlagFlat) !== 1'b0 || flag_now(2, FlagFlat) !== 1'b0) begin
      $display("ranges of 1000 and 1001 flagged flat");
      errors++;
    end

    // Block 1: a range of exactly 1000 clears lead 0, full-scale swing on lead 2
    for (int index = 0; index < FlatBlock; index++) begin
      value[0] = (index == 2047) ? 500 : -500;
      value[1] = 7;
      value[2] = (index % 2 == 0) ? -8388608 : 8388607;
      send_tick(value, '0, 2);
    end
    expect_flag("range 1000 is not flat", 0, FlagFlat, 1'b0);
    if (flag_now(1, FlagFlat) !== 1'b1 || flag_now(2, FlagFlat) !== 1'b0) begin
      $display("block 1 flags wrong on leads 1 and 2");
      errors++;
    end
    expect_edges(0, FlagFlat, 1, 1);
  endtask

  // Muscle noise at its threshold
  task automatic test_noise();
    longint value[NumLeads];
    noise_threshold = 32'd4000;

    // One spike of height k adds 4k to the block sum
    for (int block = 0; block < 3; block++) begin
      for (int index = 0; index < NoiseBlock; index++) begin
        for (int lead = 0; lead < NumLeads; lead++) value[lead] = 100;
        if (index == 100) begin
          value[0] = 100 + ((block == 1) ? 1001 : 1000);
          value[1] = 100 - 999;
          value[2] = 100 + ((block == 2) ? 1001 : 0);
        end
        send_tick(value, '0, 1);
      end
    end
    expect_edges(0, FlagNoise, 1, 1);
    expect_edges(1, FlagNoise, 0, 0);
    expect_edges(2, FlagNoise, 1, 0);

    // Full-scale alternation gives the largest sums without wrapping
    noise_threshold = 32'hFFFF_FFFF;
    for (int index = 0; index < 2 * NoiseBlock; index++) begin
      for (int lead = 0; lead < NumLeads; lead++) begin
        value[lead] = (index % 2 == 0) ? -8388608 : 8388607;
      end
      send_tick(value, '0, 1);
    end
    expect_edges(0, FlagNoise, 2, 1);
  endtask

  // Synthetic ECG in LSB, at 65,536 LSB per mV
  function automatic longint ecg_sample(int index, int rr);
    real millivolt;
    real offset;
    real phase;
    offset = real'((index % rr) - rr / 2);
    phase = real'(index) / 1000.0;
    millivolt = 1.0 * $exp(-0.5 * (offset / 8.0) ** 2) - 0.25 * $exp(
        -0.5 * ((offset + 20.0) / 5.0) ** 2) - 0.3 * $exp(-0.5 * ((offset - 20.0) / 5.0) ** 2) +
        0.3 * $exp(-0.5 * ((offset - 0.3 * real'(rr)) / 40.0) ** 2) +
        0.15 * $exp(-0.5 * ((offset + 150.0) / 20.0) ** 2) +
        0.5 * $sin(2.0 * 3.14159265 * 0.3 * phase) + 0.05 * $sin(2.0 * 3.14159265 * 60.0 * phase);
    return longint'(millivolt * 65536.0);
  endfunction

  // Reset defaults against a clean ECG, a flat lead and a noisy lead
  task automatic test_clean_ecg();
    longint value[NumLeads];
    int rate[NumLeads] = '{2000, 500, 250};
    for (int index = 0; index < 4 * FlatBlock; index++) begin
      for (int lead = 0; lead < NumLeads; lead++) begin
        value[lead] = ecg_sample(index, rate[lead]);
      end
      send_tick(value, '0, 2);
      if (index % 2048 == 2047) $display("%0d: %0d clean ticks", cycle, index + 1);
    end
    @(negedge clk);
    for (int lead = 0; lead < NumLeads; lead++) begin
      expect_edges(lead, FlagFlat, 0, 0);
      expect_edges(lead, FlagNoise, 0, 0);
    end

    // Lead 0 goes flat, lead 1 picks up 0.05 mV RMS of white noise
    for (int index = 0; index < 2 * FlatBlock; index++) begin
      value[0] = 1200 + longint'($urandom_range(6)) - 3;
      value[1] = ecg_sample(index, 800) + longint'($urandom_range(11350)) - 5675;
      value[2] = ecg_sample(index, 800);
      send_tick(value, '0, 2);
    end
    @(negedge clk);
    expect_flag("flat lead at the default threshold", 0, FlagFlat, 1'b1);
    expect_flag("noisy lead at the default threshold", 1, FlagNoise, 1'b1);
    expect_flag("clean lead, flat", 2, FlagFlat, 1'b0);
    expect_flag("clean lead, noise", 2, FlagNoise, 1'b0);
  endtask

  // Random traffic with clears and resets in the middle
  task automatic test_random();
    longint value[NumLeads];
    longint level[NumLeads];
    int ticks;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 20000;
    debounce = 8'($urandom_range(6));
    run_limit = 16'($urandom_range(4, 20));
    flat_threshold = 24'($urandom_range(200, 3000));
    noise_threshold = 32'($urandom_range(20000, 200000));
    for (int lead = 0; lead < NumLeads; lead++) level[lead] = 0;

    fork
      // Modulator bits with runs of random length
      begin
        logic [NumLeads-1:0] bits;
        bits = '0;
        forever begin
          if ($urandom_range(3) == 0) bits = bits ^ 3'($urandom_range(7));
          mod_bit_valid = 1'b1;
          mod_bit = bits;
          @(negedge clk);
          mod_bit_valid = 1'b0;
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
      end
      // Lead-off comparators that bounce
      begin
        forever begin
          repeat ($urandom_range(1, 60)) @(negedge clk);
          lead_off = lead_off ^ 3'(1 << $urandom_range(2));
        end
      end
      // Ticks at random spacing, with quiet, noisy and railed stretches
      begin
        for (int index = 0; index < ticks; index++) begin
          for (int lead = 0; lead < NumLeads; lead++) begin
            case ((index / 2600 + lead) % 4)
              0: level[lead] = level[lead] + longint'($urandom_range(40)) - 20;
              1: level[lead] = longint'($urandom_range(400000)) - 200000;
              2: level[lead] = 5;
              default: level[lead] = ($urandom_range(1)) ? 8388607 : -8388608;
            endcase
            if (level[lead] > 8388607) level[lead] = 8388607;
            if (level[lead] < -8388608) level[lead] = -8388608;
            value[lead] = level[lead];
          end
          send_tick(value, 3'($urandom_range(7)) & {3{($urandom_range(9) == 0)}}, $urandom_range(
                    1, 5));
          if (index == ticks / 3) begin
            clear = 1'b1;
            in_valid = 1'b1;
            @(negedge clk);
            clear = 1'b0;
            in_valid = 1'b0;
            $display("%0d: clear with a tick in the same cycle", cycle);
          end
          if (index == 2 * ticks / 3) begin
            rst_n = 1'b0;
            repeat (2) @(negedge clk);
            rst_n = 1'b1;
            $display("%0d: reset, tick in the first cycle after it", cycle);
          end
          if (index % 5000 == 0) $display("%0d: %0d ticks sent", cycle, index);
        end
      end
    join_any
    disable fork;
    mod_bit_valid = 1'b0;

    // Every flag must have been set and cleared at least once
    @(negedge clk);
    for (int flag = 0; flag < 4; flag++) begin
      int rises;
      int falls;
      rises = 0;
      falls = 0;
      for (int lead = 0; lead < NumLeads; lead++) begin
        rises += flag_rises[lead][flag];
        falls += flag_falls[lead][flag];
      end
      $display("flag %0d: %0d rises, %0d falls", flag, rises, falls);
      if (rises == 0 || falls == 0) begin
        $display("flag %0d was not exercised", flag);
        errors++;
      end
    end
  endtask

  initial begin
    model = new();
    model.verbose = $test$plusargs("verbose");
    errors = 0;
    cycle = 0;
    ticks_sent = 0;
    ticks_checked = 0;
    last_flags = '0;
    foreach (restore_rises[lead]) restore_rises[lead] = 0;
    for (int lead = 0; lead < NumLeads; lead++) begin
      for (int flag = 0; flag < 4; flag++) begin
        flag_rises[lead][flag] = 0;
        flag_falls[lead][flag] = 0;
      end
    end
    rst_n = 1'b0;
    clear = 1'b0;
    lead_off = '0;
    mod_bit_valid = 1'b0;
    mod_bit = '0;
    debounce = 8'd16;
    run_limit = 16'd64;
    flat_threshold = 24'h002000;
    noise_threshold = 32'h0006_0000;
    in_valid = 1'b0;
    in_sample = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("test %s", test_name);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "lead_off": test_lead_off();
      "saturation": test_saturation();
      "flat": test_flat();
      "noise": test_noise();
      "random": test_random();
      "clean_ecg": test_clean_ecg();
      "restore": test_restore();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase

    repeat (4) @(negedge clk);
    $display("%0d ticks sent, %0d compared with the model", ticks_sent, ticks_checked);
    if (ticks_checked == 0) begin
      $display("no ticks were compared");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
