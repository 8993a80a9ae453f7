// Formal configuration

package rbl_formal_pkg;
  import rbl_pkg::*;

  // Small sizes for the proofs
  localparam rbl_cfg_t FormalCfg = '{
      Leads: 3,
      WindowTicks: 256,
      HistoryDepth: 4096,
      Slots: 3,
      MaxTrees: 2,
      LaneNodes: 2112,
      MaxFeatures: 2,
      BeatFifoDepth: 2,
      EventFifoDepth: 2,
      WriteBursts: 2,
      ReadBursts: 2
  };

  // Same sizes with another slot count
  function automatic rbl_cfg_t with_slots(int unsigned slots);
    rbl_cfg_t cfg;
    cfg = FormalCfg;
    cfg.Slots = slots;
    return cfg;
  endfunction

endpackage
