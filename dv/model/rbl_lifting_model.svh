// Sample history and in-place lifting model

class rbl_lifting_model;

  // History by absolute tick, pruned past the RAM depth
  int signed sample[NumLeads][longint];
  int signed coef[NumLeads][longint];
  quality_t quality[NumLeads][longint];
  longint first;
  longint last;
  int unsigned depth;
  int unsigned range_errors;

  function new(int unsigned depth = 4096);
    this.depth = depth;
    reset();
  endfunction

  // Restart the boundary rule at the next tick
  function void reset();
    foreach (sample[lead]) begin
      sample[lead].delete();
      coef[lead].delete();
      quality[lead].delete();
    end
    first = -1;
    last = -1;
  endfunction

  static function int unsigned trailing_zeros(longint value);
    int unsigned count = 0;
    if (value == 0) return 63;
    while (value[count] == 1'b0) count++;
    return count;
  endfunction

  // Tick after whose lifting a position is final
  static function longint final_tick(longint position);
    int unsigned zeros = trailing_zeros(position);
    if (zeros >= 5) return position + ApproxDelay5;
    return position + DetailDelay[zeros + 1];
  endfunction

  function int signed read_coef(int lead, longint position);
    if (position < first || !coef[lead].exists(position)) return 0;
    return coef[lead][position];
  endfunction

  function void write_coef(int lead, longint position, int signed value);
    if (position < first) return;
    if (value > 262143 || value < -262144) begin
      range_errors++;
      $display("LIFTING MODEL: coefficient %0d at lead %0d position %0d leaves 19 bits", value, lead, position);
    end
    coef[lead][position] = value;
  endfunction

  // Store tick n and run the steps that it completes
  function void push(longint n, beat_sample_t samples[NumLeads], quality_t flags[NumLeads]);
    int unsigned levels;
    longint h, pa, pd;
    int signed d;
    if (first < 0) first = n;
    else if (n != last + 1) $display("LIFTING MODEL: tick %0d after %0d", n, last);
    last = n;
    foreach (samples[lead]) begin
      sample[lead][n] = samples[lead];
      coef[lead][n] = samples[lead];
      quality[lead][n] = flags[lead];
    end

    // Lift level by level
    levels = trailing_zeros(n + 2);
    if (levels > 5) levels = 5;
    for (int unsigned j = 1; j <= levels; j++) begin
      h = longint'(1) << (j - 1);
      pa = n - (longint'(1) << (j + 1)) + 2;
      pd = pa + h;
      for (int lead = 0; lead < NumLeads; lead++) begin
        d = read_coef(lead, pd) - ((read_coef(lead, pa) + read_coef(lead, pd + h)) >>> 1);
        write_coef(lead, pd, d);
        write_coef(lead, pa, read_coef(lead, pa) + ((read_coef(lead, pa - h) + d + 2) >>> 2));
      end
    end

    // Forget what the RAM has overwritten
    foreach (sample[lead]) begin
      longint old = n - depth - 64;
      if (sample[lead].exists(old)) begin
        sample[lead].delete(old);
        coef[lead].delete(old);
        quality[lead].delete(old);
      end
    end
  endfunction

  // True when a position still holds its own word in the RAM
  function bit held(longint position);
    return position >= first && position <= last && position > last - depth;
  endfunction

  // History word as the read port returns it
  function logic [HistoryWordWidth-1:0] word(int lead, longint position);
    logic [HistoryWordWidth-1:0] value;
    int signed c;
    if (position < first || position > last) return '0;
    c = coef[lead][position];
    value[15:0] = sample[lead][position][15:0];
    value[34:16] = c[18:0];
    value[38:35] = quality[lead][position];
    return value;
  endfunction

  function int signed read_sample(int lead, longint position);
    if (position < first || position > last) return 0;
    return sample[lead][position];
  endfunction

  function quality_t read_quality(int lead, longint position);
    if (position < first || position > last) return '0;
    return quality[lead][position];
  endfunction

  // Whole-array forward transform of a block that starts at position base
  static function void forward(int signed block[$], longint base, output int signed result[$]);
    int signed a[$];
    longint h;
    int unsigned n;
    a = block;
    n = block.size();
    for (int unsigned j = 1; j <= 5; j++) begin
      h = longint'(1) << (j - 1);

      // Predict, then update
      for (int unsigned i = 0; i < n; i++)
        if ((base + i) % (2 * h) == h)
          a[i] = a[i] - ((at(a, int'(i) - int'(h)) + at(a, int'(i) + int'(h))) >>> 1);
      for (int unsigned i = 0; i < n; i++)
        if ((base + i) % (2 * h) == 0)
          a[i] = a[i] + ((at(a, int'(i) - int'(h)) + at(a, int'(i) + int'(h)) + 2) >>> 2);
    end
    result = a;
  endfunction

  // Whole-array inverse transform
  static function void inverse(int signed block[$], longint base, output int signed result[$]);
    int signed a[$];
    longint h;
    int unsigned n;
    a = block;
    n = block.size();
    for (int j = 5; j >= 1; j--) begin
      h = longint'(1) << (j - 1);

      // Undo updates, then predicts
      for (int unsigned i = 0; i < n; i++)
        if ((base + i) % (2 * h) == 0)
          a[i] = a[i] - ((at(a, int'(i) - int'(h)) + at(a, int'(i) + int'(h)) + 2) >>> 2);
      for (int unsigned i = 0; i < n; i++)
        if ((base + i) % (2 * h) == h)
          a[i] = a[i] + ((at(a, int'(i) - int'(h)) + at(a, int'(i) + int'(h))) >>> 1);
    end
    result = a;
  endfunction

  // Block element with zero outside
  static function int signed at(const ref int signed block[$], input int index);
    if (index < 0 || index >= block.size()) return 0;
    return block[index];
  endfunction

endclass
