// Floating-point conditioning reference

class rbl_cond_reference;
  real x1[3][3];
  real x2[3][3];

  // Zero every state
  function void clear();
    foreach (x1[lead, section]) begin
      x1[lead][section] = 0.0;
      x2[lead][section] = 0.0;
    end
  endfunction

  // Run the chain of one lead for one tick on the active bank
  function real run(rbl_cond_model model, int lead, real value);
    real sigma;
    real output_value;
    real a1;
    real a2;
    real d;
    real c1;
    real c2;
    for (int section = 0; section < 3; section++) begin
      if (model.active.bypass[section]) continue;
      a1 = rbl_cond_model::value_of(model.active.coefficient[section][0]);
      a2 = rbl_cond_model::value_of(model.active.coefficient[section][1]);
      d = rbl_cond_model::value_of(model.active.coefficient[section][2]);
      c1 = rbl_cond_model::value_of(model.active.coefficient[section][3]);
      c2 = rbl_cond_model::value_of(model.active.coefficient[section][4]);
      sigma = value - x1[lead][section] - x2[lead][section];
      output_value = d * sigma + c1 * x1[lead][section] + c2 * x2[lead][section];
      x1[lead][section] += a1 * x2[lead][section];
      x2[lead][section] += a2 * sigma;
      value = output_value;
    end
    return value;
  endfunction
endclass
