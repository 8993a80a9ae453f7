// Behavioural LeGall 5/3 reference

`timescale 1ns / 1ps

package lifting_model_pkg;

  localparam int Levels = 5;
  localparam int DetailDelay[1:5] = '{1, 4, 10, 22, 46};
  localparam int ApproxDelay = 62;

  // Trailing zeros of a position, limited to six
  function automatic int trailing_zeros(longint position);
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if (position[bit_index]) return bit_index;
    end
    return 6;
  endfunction

  // Finality delay of whatever coefficient lives at a position
  function automatic int final_delay(longint position);
    int zeros = trailing_zeros(position);
    return (zeros >= Levels) ? ApproxDelay : DetailDelay[zeros+1];
  endfunction

  // Floor division by a power of two
  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  // Whole-array transform of one segment of samples that starts at tick first
  class lifting_model;
    longint first;
    int count;
    longint sample[][];
    longint coef[][];
    int leads;

    function new(int leads, longint first, int count);
      this.leads = leads;
      this.first = first;
      this.count = count;
      sample = new[leads];
      coef = new[leads];
      foreach (sample[lead]) begin
        sample[lead] = new[count];
        coef[lead]   = new[count];
      end
    endfunction

    // Value at an absolute position, zero outside the segment
    function automatic longint value_at(ref longint values[], input longint position);
      longint index = position - first;
      if (index < 0 || index >= values.size()) return 0;
      return values[index];
    endfunction

    // Run the five levels level by level over the whole segment
    function void transform();
      for (int lead = 0; lead < leads; lead++) begin
        coef[lead] = new[count] (sample[lead]);
        for (int level = 1; level <= Levels; level++) begin
          longint half = longint'(1) << (level - 1);
          longint span = longint'(1) << level;

          // Predict every detail of the level
          for (int index = 0; index < count; index++) begin
            longint position = first + index;
            if ((position & (span - 1)) == half) begin
              coef[lead][index] = coef[lead][index] - floor_shift(
                  value_at(coef[lead], position - half) + value_at(coef[lead], position + half), 1);
            end
          end

          // Update every approximation of the level
          for (int index = 0; index < count; index++) begin
            longint position = first + index;
            if ((position & (span - 1)) == 0) begin
              coef[lead][index] = coef[lead][index] + floor_shift(
                  value_at(
                      coef[lead], position - half
                  ) + value_at(
                      coef[lead], position + half
                  ) + 2,
                  2
              );
            end
          end
        end
      end
    endfunction

    function longint coefficient(int lead, longint position);
      return value_at(coef[lead], position);
    endfunction

    function longint sample_at(int lead, longint position);
      return value_at(sample[lead], position);
    endfunction

    // Invert a coefficient array of the segment, level 5 down to 1
    function automatic void inverse(ref longint values[]);
      for (int level = Levels; level >= 1; level--) begin
        longint half = longint'(1) << (level - 1);
        longint span = longint'(1) << level;

        // Undo the updates first
        for (int index = 0; index < values.size(); index++) begin
          longint position = first + index;
          if ((position & (span - 1)) == 0) begin
            values[index] = values[index] - floor_shift(
                value_at(values, position - half) + value_at(values, position + half) + 2, 2);
          end
        end

        // Then undo the predicts
        for (int index = 0; index < values.size(); index++) begin
          longint position = first + index;
          if ((position & (span - 1)) == half) begin
            values[index] = values[index] + floor_shift(
                value_at(values, position - half) + value_at(values, position + half), 1);
          end
        end
      end
    endfunction
  endclass

endpackage
