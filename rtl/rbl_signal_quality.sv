// Per-lead signal quality flags and tick bus

module rbl_signal_quality
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic         [NumLeads-1:0]      lead_off_i,
    input  logic                             mod_bit_valid_i,
    input  logic         [NumLeads-1:0]      mod_bit_i,
    input  logic         [         7:0]      debounce_i,
    input  logic         [        15:0]      run_limit_i,
    input  logic         [        23:0]      flat_threshold_i,
    input  logic         [        31:0]      noise_threshold_i,
    input  logic                             in_valid_i,
    input  cond_sample_t                     in_i,
    output logic                             tick_valid_o,
    output tick_bus_t                        tick_o,
    output logic         [NumLeads-1:0]      usable_o,
    output logic         [NumLeads-1:0]      restore_o,
    output logic         [NumLeads-1:0][7:0] restore_count_o
);

  localparam int unsigned DebounceWidth = 8;
  localparam int unsigned RunWidth = 16;
  localparam int unsigned FlatBlockWidth = 11;
  localparam int unsigned NoiseBlockWidth = 8;
  localparam int unsigned RangeWidth = SampleWidth + 1;
  localparam int unsigned DiffWidth = SampleWidth + 2;
  localparam int unsigned NoiseSumWidth = 34;
  localparam int unsigned ReturnCountWidth = 5;
  localparam int unsigned RestoreCountWidth = 8;

  typedef logic [DebounceWidth-1:0] debounce_t;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [RangeWidth-1:0] range_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [NoiseSumWidth-1:0] noise_sum_t;
  typedef logic [ReturnCountWidth-1:0] return_count_t;
  typedef logic [RestoreCountWidth-1:0] restore_count_t;

  localparam return_count_t LastReturnCount = return_count_t'(RestoreDelay - 1);

  if (Cfg.Leads != NumLeads) begin : g_lead_count
    $error("rbl_signal_quality is built for exactly %0d leads", NumLeads);
  end

  if (RestoreDelay < 1 || RestoreDelay > 2 ** ReturnCountWidth) begin : g_restore_delay
    $error("RestoreDelay of %0d does not fit the return count", RestoreDelay);
  end

  logic accept;
  logic [NumLeads-1:0] lead_off_sync;
  logic [FlatBlockWidth-1:0] tick_count_q;
  logic flat_block_start;
  logic flat_block_end;
  logic noise_block_start;
  logic noise_block_end;
  logic [DebounceWidth:0] debounce_ticks;

  // Lead state
  typedef struct packed {
    logic [1:0] history_count;
    logic [NumLeads-1:0] lead_off;
    debounce_t [NumLeads-1:0] debounce_count;
    sample_t [NumLeads-1:0] maximum;
    sample_t [NumLeads-1:0] minimum;
    logic [NumLeads-1:0] flat;
    sample_t [NumLeads-1:0] previous_sample;
    sample_t [NumLeads-1:0] older_sample;
    noise_sum_t [NumLeads-1:0] noise_sum;
    logic [NumLeads-1:0] noise;
  } lead_state_t;

  // Modulator runs
  typedef struct packed {
    run_t [NumLeads-1:0] run_length;
    logic [NumLeads-1:0] previous_bit;
    logic [NumLeads-1:0] long_run;
  } run_state_t;

  // Lead return
  typedef struct packed {
    logic [NumLeads-1:0] returning;
    return_count_t [NumLeads-1:0] return_count;
    logic [NumLeads-1:0] mark;
    restore_count_t [NumLeads-1:0] restore_count;
  } return_state_t;

  // Tick bus
  typedef struct packed {
    logic valid;
    tick_bus_t tick;
    logic [NumLeads-1:0] usable;
    logic [NumLeads-1:0] restore;
  } bus_state_t;

  lead_state_t lead_q;
  run_state_t runs_q;
  return_state_t return_q;
  bus_state_t bus_q;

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
  logic [NumLeads-1:0] usable_next;
  logic [NumLeads-1:0] request;
  logic [NumLeads-1:0] marked;
  return_state_t return_next;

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
      lead_off_next[lead] = lead_q.lead_off[lead];
      debounce_count_next[lead] = '0;
      if (lead_off_sync[lead] != lead_q.lead_off[lead]) begin
        if ({1'b0, lead_q.debounce_count[lead]} + 1'b1 >= debounce_ticks) begin
          lead_off_next[lead] = lead_off_sync[lead];
        end else begin
          debounce_count_next[lead] = lead_q.debounce_count[lead] + 1'b1;
        end
      end

      // Extend or restart the modulator run
      if (runs_q.run_length[lead] != '0 && mod_bit_i[lead] == runs_q.previous_bit[lead]) begin
        run_length_next[lead] = (runs_q.run_length[lead] == '1) ? runs_q.run_length[lead]
                                                            : runs_q.run_length[lead] + 1'b1;
      end else begin
        run_length_next[lead] = run_t'(1);
      end
      run_hit[lead] = mod_bit_valid_i && (run_length_next[lead] > run_limit_i);
      saturation_next[lead] = in_i.saturated[lead] | runs_q.long_run[lead] | run_hit[lead];

      // Track the block range
      if (flat_block_start) begin
        maximum_next[lead] = in_i.sample[lead];
        minimum_next[lead] = in_i.sample[lead];
      end else begin
        maximum_next[lead] = ($signed(in_i.sample[lead]) > $signed(lead_q.maximum[lead])) ?
            in_i.sample[lead] : lead_q.maximum[lead];
        minimum_next[lead] = ($signed(in_i.sample[lead]) < $signed(lead_q.minimum[lead])) ?
            in_i.sample[lead] : lead_q.minimum[lead];
      end
      flat_range[lead] = range_t'($signed(maximum_next[lead])) -
          range_t'($signed(minimum_next[lead]));
      flat_next[lead] = flat_block_end ? (flat_range[lead] < range_t'(flat_threshold_i))
                                       : lead_q.flat[lead];

      // Sum the absolute second differences
      if (lead_q.history_count == 2'd2) begin
        second_difference[lead] = diff_t'($signed(in_i.sample[lead])) -
            (diff_t'($signed(lead_q.previous_sample[lead])) <<< 1) +
            diff_t'($signed(lead_q.older_sample[lead]));
      end else begin
        second_difference[lead] = '0;
      end
      absolute_difference[lead] = second_difference[lead][DiffWidth-1]
                                ? (DiffWidth - 1)'(-second_difference[lead])
                                : (DiffWidth - 1)'(second_difference[lead]);
      noise_sum_next[lead] = (noise_block_start ? '0 : lead_q.noise_sum[lead])
                           + noise_sum_t'(absolute_difference[lead]);
      noise_next[lead] = noise_block_end ? (noise_sum_next[lead] > noise_sum_t'(noise_threshold_i))
                                         : lead_q.noise[lead];
    end
  end

  // Modulator runs, counted across ticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runs_q <= '0;
    end else if (clear_i) begin
      runs_q <= '0;
    end else begin
      if (mod_bit_valid_i) begin
        runs_q.run_length   <= run_length_next;
        runs_q.previous_bit <= mod_bit_i;
      end
      runs_q.long_run <= accept ? '0 : (runs_q.long_run | run_hit);
    end
  end

  // Count each return up to the restore request
  always_comb begin
    usable_next = ~lead_off_next & ~saturation_next;
    return_next = return_q;
    for (int lead = 0; lead < NumLeads; lead++) begin
      request[lead] = 1'b0;
      marked[lead]  = usable_next[lead] && return_q.mark[lead];
      if (!usable_next[lead]) begin
        return_next.returning[lead] = 1'b1;
        return_next.return_count[lead] = '0;
        return_next.mark[lead] = 1'b1;
      end else begin
        if (return_q.returning[lead]) begin
          if (return_q.return_count[lead] == LastReturnCount) begin
            request[lead] = 1'b1;
            return_next.returning[lead] = 1'b0;
            return_next.return_count[lead] = '0;
            return_next.restore_count[lead] = return_q.restore_count[lead] + 1'b1;
          end else begin
            return_next.return_count[lead] = return_q.return_count[lead] + 1'b1;
          end
        end

        // Keep the mark through the tick that carries the restore
        if (bus_q.restore[lead]) return_next.mark[lead] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q <= '0;
    end else if (clear_i) begin
      return_q <= '0;
    end else if (in_valid_i) begin
      return_q <= return_next;
    end
  end

  // Per-tick state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      lead_q <= '0;
    end else if (clear_i) begin
      tick_count_q <= '0;
      lead_q <= '0;
    end else if (in_valid_i) begin
      tick_count_q <= tick_count_q + 1'b1;
      if (lead_q.history_count != 2'd2) begin
        lead_q.history_count <= lead_q.history_count + 1'b1;
      end
      lead_q.lead_off <= lead_off_next;
      lead_q.debounce_count <= debounce_count_next;
      lead_q.maximum <= maximum_next;
      lead_q.minimum <= minimum_next;
      lead_q.flat <= flat_next;
      lead_q.previous_sample <= in_i.sample;
      lead_q.older_sample <= lead_q.previous_sample;
      lead_q.noise_sum <= noise_sum_next;
      lead_q.noise <= noise_next;
    end
  end

  // Tick bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q <= '0;
    end else if (clear_i) begin
      bus_q <= '0;
    end else begin
      bus_q.valid <= in_valid_i;
      if (in_valid_i) begin
        bus_q.tick.index <= in_i.index;
        bus_q.tick.sample <= in_i.sample;
        bus_q.tick.beat_sample <= in_i.beat_sample;
        for (int lead = 0; lead < NumLeads; lead++) begin
          bus_q.tick.quality[lead].lead_off <= lead_off_next[lead];
          bus_q.tick.quality[lead].saturation <= saturation_next[lead] | marked[lead];
          bus_q.tick.quality[lead].flat <= flat_next[lead];
          bus_q.tick.quality[lead].noise <= noise_next[lead];
        end
        bus_q.usable  <= usable_next;
        bus_q.restore <= request;
      end
    end
  end

  assign tick_valid_o = bus_q.valid;
  assign tick_o = bus_q.tick;
  assign usable_o = bus_q.usable;
  assign restore_o = bus_q.restore;
  assign restore_count_o = return_q.restore_count;

  // Assertions
`ifndef SYNTHESIS
  a_tick_follows_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_q.valid |-> $past(
      in_valid_i
  ) && !$past(
      clear_i
  ));

  a_input_gives_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> bus_q.valid);

  a_tick_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bus_q.valid && !$past(
      clear_i
  ) |-> bus_q.tick == $past(
      bus_q.tick
  ) && bus_q.usable == $past(
      bus_q.usable
  ) && bus_q.restore == $past(
      bus_q.restore
  ));

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_check
    a_usable_clears_lead_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_q.usable[lead] |-> !bus_q.tick.quality[lead].lead_off);

    a_unusable_flagged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_q.valid && !bus_q.usable[lead] |-> bus_q.tick.quality[lead].lead_off
                                             || bus_q.tick.quality[lead].saturation);

    a_restore_usable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) restore_o[lead] |-> usable_o[lead]);

    a_restore_with_tick :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        restore_o[lead]
    ) |-> tick_valid_o);

    a_restore_marked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_o[lead] |-> tick_o.quality[lead].saturation);

    a_return_count_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_q.returning[lead] ? return_q.return_count[lead] <= LastReturnCount
                               : return_q.return_count[lead] == '0);

    a_returning_marked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_q.returning[lead] |-> return_q.mark[lead]);

    a_mark_until_restore :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_q.mark[lead] && !return_q.returning[lead] |-> restore_o[lead]);

    a_restore_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
        restore_count_o[lead]
    ) |-> $past(
        clear_i
    ) || (tick_valid_o && restore_o[lead]));

    a_range_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tick_count_q != '0 |-> $signed(
        lead_q.maximum[lead]
    ) >= $signed(
        lead_q.minimum[lead]
    ));

    a_run_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      mod_bit_valid_i |=> runs_q.run_length[lead] != '0);
  end
`endif

endmodule
