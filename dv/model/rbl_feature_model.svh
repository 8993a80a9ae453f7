// Beat feature model

class rbl_feature_model;

  rbl_lifting_model lifting;

  function new(rbl_lifting_model lifting);
    this.lifting = lifting;
  endfunction

  static function feature_t saturate(longint value);
    if (value > 32767) return 16'sh7FFF;
    if (value < -32768) return 16'sh8000;
    return value[15:0];
  endfunction

  // Largest position at or below limit on the grid of a level
  static function longint snap(longint limit, int unsigned level, bit approx);
    longint period;
    longint offset;
    longint p;
    period = approx ? 32 : longint'(1) << level;
    offset = approx ? 0 : longint'(1) << (level - 1);
    p = limit - offset;
    p = p - (((p % period) + period) % period);
    return p + offset;
  endfunction

  // Position of a coefficient feature
  static function longint coefficient_position(descriptor_t d, longint start);
    if (d.kind == FeatureApprox) return snap(start + d.position, 5, 1);
    return snap(start + d.position, d.level, 0);
  endfunction

  // Last level-j detail position of the window
  static function longint energy_last(descriptor_t d, longint start);
    return snap(start + 255, d.level, 0);
  endfunction

  // Tick at which a static feature is final, or -1 for one final at allocation
  static function longint final_tick(descriptor_t d, longint fiducial, longint start);
    case (d.kind)
      FeatureDetail: return coefficient_position(d, start) + DetailDelay[d.level];
      FeatureApprox: return coefficient_position(d, start) + ApproxDelay5;
      FeatureEnergy: return energy_last(d, start) + DetailDelay[d.level];
      FeatureQrsWidth, FeatureQrsAmplitude: return fiducial + 31;
      default: return -1;
    endcase
  endfunction

  // Value of a history feature, read from the model history
  function feature_t history_value(descriptor_t d, longint fiducial, longint start);
    longint sum;
    longint q;
    int signed value;
    int signed low, high;
    longint low_at, high_at;
    int unsigned width;
    case (d.kind)
      FeatureDetail, FeatureApprox:
        return saturate(lifting.read_coef(d.lead, coefficient_position(d, start)));
      FeatureEnergy: begin
        sum = 0;
        q = snap(start + 255, d.level, 0);
        while (q >= start) begin
          value = lifting.read_coef(d.lead, q);
          sum += longint'(value) * longint'(value);
          q -= longint'(1) << d.level;
        end
        sum = sum >>> d.shift;
        return sum > 32767 ? 16'sh7FFF : sum[15:0];
      end
      FeatureQrsWidth: begin
        width = 0;
        for (int lead = 0; lead < NumLeads; lead++) begin
          qrs_extremes(lead, fiducial, low, high, low_at, high_at);
          if (high_at > low_at && high_at - low_at > width) width = high_at - low_at;
          if (low_at > high_at && low_at - high_at > width) width = low_at - high_at;
        end
        return width;
      end
      FeatureQrsAmplitude: begin
        qrs_extremes(d.lead, fiducial, low, high, low_at, high_at);
        return saturate(high - low);
      end
      default: return 0;
    endcase
  endfunction

  // Extremes of a lead's samples in the QRS span and their first positions
  function void qrs_extremes(int lead, longint fiducial, output int signed low, output int signed high,
                             output longint low_at, output longint high_at);
    int signed value;
    low = 32767;
    high = -32768;
    low_at = 0;
    high_at = 0;
    for (longint p = fiducial - 32; p <= fiducial + 31; p++) begin
      value = lifting.read_sample(lead, p);
      if (value > high) begin
        high = value;
        high_at = p;
      end
      if (value < low) begin
        low = value;
        low_at = p;
      end
    end
  endfunction

  // Quality mask of the window
  function quality_t [NumLeads-1:0] quality_mask(longint start);
    quality_t [NumLeads-1:0] mask;
    mask = '0;
    for (int lead = 0; lead < NumLeads; lead++)
      for (longint p = start; p <= start + 255; p++) mask[lead] |= lifting.read_quality(lead, p);
    return mask;
  endfunction

endclass
