// Signal quality reference model

class rbl_quality_model;

  localparam int unsigned FlatBlock = 2048;
  localparam int unsigned NoiseBlock = 256;
  localparam int unsigned RestoreDelay = 22;

  // Registers
  logic [7:0] debounce = 8'd16;
  logic [15:0] run_limit = 16'd64;
  logic [23:0] flat_threshold = 24'h002000;
  logic [31:0] noise_threshold = 32'h0006_0000;

  // Lead-off debounce
  bit lead_off_flag[NumLeads];
  int unsigned lead_off_count[NumLeads];

  // Modulator runs
  int unsigned run_length[NumLeads];
  bit previous_bit[NumLeads];
  bit run_hit[NumLeads];

  // Flat line and muscle noise
  longint unsigned tick_count;
  longint block_max[NumLeads];
  longint block_min[NumLeads];
  bit flat_flag[NumLeads];
  longint history[NumLeads][2];
  longint noise_sum[NumLeads];
  bit noise_flag[NumLeads];

  // Lead return and restore requests
  bit returning[NumLeads];
  int unsigned return_count[NumLeads];
  bit restore_mark[NumLeads];
  logic [NumLeads-1:0] restore;
  logic [7:0] restore_count[NumLeads];

  function new();
    reset();
  endfunction

  // Return to the state after rst_ni or clear_i
  function void reset();
    foreach (lead_off_flag[lead]) begin
      lead_off_flag[lead] = 1'b0;
      lead_off_count[lead] = 0;
      run_length[lead] = 0;
      previous_bit[lead] = 1'b0;
      run_hit[lead] = 1'b0;
      flat_flag[lead] = 1'b0;
      noise_flag[lead] = 1'b0;
      noise_sum[lead] = 0;
      history[lead][0] = 0;
      history[lead][1] = 0;
      returning[lead] = 1'b0;
      return_count[lead] = 0;
      restore_mark[lead] = 1'b0;
      restore_count[lead] = '0;
    end
    restore = '0;
    tick_count = 0;
    start_flat_block();
  endfunction

  function void start_flat_block();
    foreach (block_max[lead]) begin
      block_max[lead] = -(longint'(1) << 40);
      block_min[lead] = longint'(1) << 40;
    end
  endfunction

  // Count one captured modulator bit
  function void push_bit(logic [NumLeads-1:0] bits);
    foreach (run_length[lead]) begin
      if (run_length[lead] != 0 && bits[lead] == previous_bit[lead])
        run_length[lead] = (run_length[lead] < 65535) ? run_length[lead] + 1 : 65535;
      else
        run_length[lead] = 1;
      previous_bit[lead] = bits[lead];
      if (run_length[lead] > run_limit) run_hit[lead] = 1'b1;
    end
  endfunction

  // Add the flags of one tick
  function tick_bus_t process(cond_sample_t in, logic [NumLeads-1:0] lead_off,
                              output logic [NumLeads-1:0] usable);
    tick_bus_t out;
    int unsigned limit = (debounce == 0) ? 1 : debounce;
    longint value;
    longint difference;

    out.index = in.index;
    out.sample = in.sample;
    out.beat_sample = in.beat_sample;

    foreach (lead_off_flag[lead]) begin
      // Debounce the comparator
      if (lead_off[lead] == lead_off_flag[lead]) begin
        lead_off_count[lead] = 0;
      end else if (lead_off_count[lead] + 1 >= limit) begin
        lead_off_flag[lead] = lead_off[lead];
        lead_off_count[lead] = 0;
      end else begin
        lead_off_count[lead]++;
      end

      // Track the block range
      value = longint'(in.sample[lead]);
      if (value > block_max[lead]) block_max[lead] = value;
      if (value < block_min[lead]) block_min[lead] = value;
      if (tick_count % FlatBlock == FlatBlock - 1)
        flat_flag[lead] = (block_max[lead] - block_min[lead]) < longint'(flat_threshold);

      // Sum second differences over the block
      difference = (tick_count >= 2) ? value - 2 * history[lead][0] + history[lead][1] : 0;
      noise_sum[lead] += (difference < 0) ? -difference : difference;
      if (tick_count % NoiseBlock == NoiseBlock - 1) begin
        noise_flag[lead] = noise_sum[lead] > longint'(noise_threshold);
        noise_sum[lead] = 0;
      end
      history[lead][1] = history[lead][0];
      history[lead][0] = value;

      out.quality[lead].lead_off = lead_off_flag[lead];
      out.quality[lead].saturation = in.saturated[lead] | run_hit[lead];
      out.quality[lead].flat = flat_flag[lead];
      out.quality[lead].noise = noise_flag[lead];
      usable[lead] = !out.quality[lead].lead_off && !out.quality[lead].saturation;
      run_hit[lead] = 1'b0;

      // Mark the ticks from the return through the restore tick as saturated
      if (usable[lead] && restore_mark[lead]) out.quality[lead].saturation = 1'b1;
      if (!usable[lead]) restore_mark[lead] = 1'b1;
      else if (restore[lead]) restore_mark[lead] = 1'b0;

      // Ask for a restore once the decimator output holds no flagged input
      restore[lead] = 1'b0;
      if (!usable[lead]) begin
        returning[lead] = 1'b1;
        return_count[lead] = 0;
      end else if (returning[lead] && return_count[lead] + 1 == RestoreDelay) begin
        restore[lead] = 1'b1;
        restore_count[lead]++;
        returning[lead] = 1'b0;
        return_count[lead] = 0;
      end else if (returning[lead]) begin
        return_count[lead]++;
      end
    end

    if (tick_count % FlatBlock == FlatBlock - 1) start_flat_block();
    tick_count++;
    return out;
  endfunction

endclass
