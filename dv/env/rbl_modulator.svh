// Behavioural delta-sigma modulator

class rbl_modulator;

  // Integrator clamp models the analog rails, so a railed input saturates
  // the loop and it recovers once the input returns to range.
  real integrator_limit = 4.0;
  real first;
  real second;
  bit last_bit;

  function new();
    reset();
  endfunction

  function void reset();
    first = 0.0;
    second = 0.0;
    last_bit = 1'b0;
  endfunction

  // Start from a random loop state
  function void scramble();
    first = ($urandom_range(2000) - 1000) / 2000.0;
    second = ($urandom_range(2000) - 1000) / 2000.0;
  endfunction

  // Advance one modulator clock
  function bit step(real input_value);
    real feedback;

    last_bit = (second >= 0.0);
    feedback = last_bit ? 1.0 : -1.0;

    // Update in delaying-integrator order
    second = second + 0.5 * (first - feedback);
    first = first + 0.5 * (input_value - feedback);

    // Clamp at the rails
    if (first > integrator_limit) first = integrator_limit;
    if (first < -integrator_limit) first = -integrator_limit;
    if (second > integrator_limit) second = integrator_limit;
    if (second < -integrator_limit) second = -integrator_limit;

    return last_bit;
  endfunction

endclass
