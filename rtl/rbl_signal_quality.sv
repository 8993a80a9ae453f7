// Per-lead signal quality flags and tick bus

module rbl_signal_quality
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic         [NumLeads-1:0] lead_off_i,
    input  logic                        mod_bit_valid_i,
    input  logic         [NumLeads-1:0] mod_bit_i,
    input  logic         [         7:0] debounce_i,
    input  logic         [        15:0] run_limit_i,
    input  logic         [        23:0] flat_threshold_i,
    input  logic         [        31:0] noise_threshold_i,
    input  logic                        in_valid_i,
    input  cond_sample_t                in_i,
    output logic                        tick_valid_o,
    output tick_bus_t                   tick_o,
    output logic         [NumLeads-1:0] usable_o
);

  localparam int unsigned DebounceWidth = 8;
  localparam int unsigned RunWidth = 16;
  localparam int unsigned FlatBlockWidth = 11;
  localparam int unsigned NoiseBlockWidth = 8;
  localparam int unsigned RangeWidth = SampleWidth + 1;
  localparam int unsigned DiffWidth = SampleWidth + 2;
  localparam int unsigned NoiseSumWidth = 34;

  typedef logic [DebounceWidth-1:0] debounce_t;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [RangeWidth-1:0] range_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [NoiseSumWidth-1:0] noise_sum_t;

  if (Cfg.Leads != NumLeads) begin : g_lead_count
    $error("rbl_signal_quality is built for exactly %0d leads", NumLeads);
  end

  logic accept;
  logic [NumLeads-1:0] lead_off_sync;
  logic [FlatBlockWidth-1:0] tick_count_q;
  logic [1:0] history_count_q;
  logic flat_block_start;
  logic flat_block_end;
  logic noise_block_start;
  logic noise_block_end;
  logic [DebounceWidth:0] debounce_ticks;

  // Lead state
  logic [NumLeads-1:0] lead_off_q;
  debounce_t [NumLeads-1:0] debounce_count_q;
  run_t [NumLeads-1:0] run_length_q;
  logic [NumLeads-1:0] previous_bit_q;
  logic [NumLeads-1:0] long_run_q;
  sample_t [NumLeads-1:0] maximum_q;
  sample_t [NumLeads-1:0] minimum_q;
  logic [NumLeads-1:0] flat_q;
  sample_t [NumLeads-1:0] previous_sample_q;
  sample_t [NumLeads-1:0] older_sample_q;
  noise_sum_t [NumLeads-1:0] noise_sum_q;
  logic [NumLeads-1:0] noise_q;

  // Values of the current tick
  logic [NumLeads-1:0] lead_off_next;
  debounce_t [NumLeads-1:0] debounce_count_next;
  run_t [NumLeads-1:0] run_length_next;
  logic [NumLeads-1:0] run_hit;
  logic [NumLeads-1:0] saturation_next;
  sample_t [NumLeads-1:0] maximum_next;
  sample_t [NumLeads-1:0] minimum_next;
  range_t [NumLeads-1:0] flat_range;
  diff_t [NumLeads-1:0] second_difference;
  logic [NumLeads-1:0][DiffWidth-2:0] absolute_difference;
  noise_sum_t [NumLeads-1:0] noise_sum_next;
  logic [NumLeads-1:0] flat_next;
  logic [NumLeads-1:0] noise_next;

  logic tick_valid_q;
  tick_bus_t tick_q;
  logic [NumLeads-1:0] usable_q;

  assign accept = in_valid_i & ~clear_i;

  // Synchronize the comparators
  rbl_sync #(
      .Width(NumLeads)
  ) u_lead_off_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (lead_off_i),
      .q_o   (lead_off_sync)
  );

  // Block boundaries from the tick count
  assign flat_block_start = (tick_count_q == '0);
  assign flat_block_end = (tick_count_q == '1);
  assign noise_block_start = (tick_count_q[NoiseBlockWidth-1:0] == '0);
  assign noise_block_end = (tick_count_q[NoiseBlockWidth-1:0] == '1);

  // Debounce of zero behaves as one
  assign debounce_ticks = (debounce_i == '0) ? (DebounceWidth + 1)'(1) : {1'b0, debounce_i};

  always_comb begin
    for (int lead = 0; lead < NumLeads; lead++) begin
      // Debounce lead-off
      lead_off_next[lead] = lead_off_q[lead];
      debounce_count_next[lead] = '0;
      if (lead_off_sync[lead] != lead_off_q[lead]) begin
        if ({1'b0, debounce_count_q[lead]} + 1'b1 >= debounce_ticks) begin
          lead_off_next[lead] = lead_off_sync[lead];
        end else begin
          debounce_count_next[lead] = debounce_count_q[lead] + 1'b1;
        end
      end

      // Extend or restart the modulator run
      if (run_length_q[lead] != '0 && mod_bit_i[lead] == previous_bit_q[lead]) begin
        run_length_next[lead] = (run_length_q[lead] == '1) ? run_length_q[lead]
                                                            : run_length_q[lead] + 1'b1;
      end else begin
        run_length_next[lead] = run_t'(1);
      end
      run_hit[lead] = mod_bit_valid_i && (run_length_next[lead] > run_limit_i);
      saturation_next[lead] = in_i.saturated[lead] | long_run_q[lead] | run_hit[lead];

      // Track the block range
      if (flat_block_start) begin
        maximum_next[lead] = in_i.sample[lead];
        minimum_next[lead] = in_i.sample[lead];
      end else begin
        maximum_next[lead] = ($signed(in_i.sample[lead]) > $signed(maximum_q[lead])) ?
            in_i.sample[lead] : maximum_q[lead];
        minimum_next[lead] = ($signed(in_i.sample[lead]) < $signed(minimum_q[lead])) ?
            in_i.sample[lead] : minimum_q[lead];
      end
      flat_range[lead] = range_t'($signed(maximum_next[lead])) -
          range_t'($signed(minimum_next[lead]));
      flat_next[lead] = flat_block_end ? (flat_range[lead] < range_t'(flat_threshold_i))
                                       : flat_q[lead];

      // Sum the absolute second differences
      if (history_count_q == 2'd2) begin
        second_difference[lead] = diff_t'($signed(in_i.sample[lead])) -
            (diff_t'($signed(previous_sample_q[lead])) <<< 1) +
            diff_t'($signed(older_sample_q[lead]));
      end else begin
        second_difference[lead] = '0;
      end
      absolute_difference[lead] = second_difference[lead][DiffWidth-1]
                                ? (DiffWidth - 1)'(-second_difference[lead])
                                : (DiffWidth - 1)'(second_difference[lead]);
      noise_sum_next[lead] = (noise_block_start ? '0 : noise_sum_q[lead])
                           + noise_sum_t'(absolute_difference[lead]);
      noise_next[lead] = noise_block_end ? (noise_sum_next[lead] > noise_sum_t'(noise_threshold_i))
                                         : noise_q[lead];
    end
  end

  // Modulator runs, counted across ticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_length_q <= '0;
      previous_bit_q <= '0;
      long_run_q <= '0;
    end else if (clear_i) begin
      run_length_q <= '0;
      previous_bit_q <= '0;
      long_run_q <= '0;
    end else begin
      if (mod_bit_valid_i) begin
        run_length_q   <= run_length_next;
        previous_bit_q <= mod_bit_i;
      end
      long_run_q <= accept ? '0 : (long_run_q | run_hit);
    end
  end

  // Per-tick state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      history_count_q <= '0;
      lead_off_q <= '0;
      debounce_count_q <= '0;
      maximum_q <= '0;
      minimum_q <= '0;
      flat_q <= '0;
      previous_sample_q <= '0;
      older_sample_q <= '0;
      noise_sum_q <= '0;
      noise_q <= '0;
    end else if (clear_i) begin
      tick_count_q <= '0;
      history_count_q <= '0;
      lead_off_q <= '0;
      debounce_count_q <= '0;
      maximum_q <= '0;
      minimum_q <= '0;
      flat_q <= '0;
      previous_sample_q <= '0;
      older_sample_q <= '0;
      noise_sum_q <= '0;
      noise_q <= '0;
    end else if (in_valid_i) begin
      tick_count_q <= tick_count_q + 1'b1;
      if (history_count_q != 2'd2) begin
        history_count_q <= history_count_q + 1'b1;
      end
      lead_off_q <= lead_off_next;
      debounce_count_q <= debounce_count_next;
      maximum_q <= maximum_next;
      minimum_q <= minimum_next;
      flat_q <= flat_next;
      previous_sample_q <= in_i.sample;
      older_sample_q <= previous_sample_q;
      noise_sum_q <= noise_sum_next;
      noise_q <= noise_next;
    end
  end

  // Tick bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_valid_q <= 1'b0;
      tick_q <= '0;
      usable_q <= '0;
    end else if (clear_i) begin
      tick_valid_q <= 1'b0;
      tick_q <= '0;
      usable_q <= '0;
    end else begin
      tick_valid_q <= in_valid_i;
      if (in_valid_i) begin
        tick_q.index <= in_i.index;
        tick_q.sample <= in_i.sample;
        tick_q.beat_sample <= in_i.beat_sample;
        for (int lead = 0; lead < NumLeads; lead++) begin
          tick_q.quality[lead].lead_off <= lead_off_next[lead];
          tick_q.quality[lead].saturation <= saturation_next[lead];
          tick_q.quality[lead].flat <= flat_next[lead];
          tick_q.quality[lead].noise <= noise_next[lead];
        end
        usable_q <= ~lead_off_next & ~saturation_next;
      end
    end
  end

  assign tick_valid_o = tick_valid_q;
  assign tick_o = tick_q;
  assign usable_o = usable_q;

  // Assertions
`ifndef SYNTHESIS
  a_tick_follows_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_valid_q |-> $past(
      in_valid_i
  ) && !$past(
      clear_i
  ));

  a_input_gives_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> tick_valid_q);

  a_tick_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tick_valid_q && !$past(
      clear_i
  ) |-> tick_q == $past(
      tick_q
  ) && usable_q == $past(
      usable_q
  ));

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_check
    a_usable_matches_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_valid_q |-> usable_q[lead]
                       == !(tick_q.quality[lead].lead_off || tick_q.quality[lead].saturation));

    a_range_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tick_count_q != '0 |-> $signed(
        maximum_q[lead]
    ) >= $signed(
        minimum_q[lead]
    ));

    a_run_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      mod_bit_valid_i |=> run_length_q[lead] != '0);
  end
`endif

endmodule
