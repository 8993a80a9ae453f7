// Reduced configuration for unit layout

package rbl_pnr_pkg;

  import rbl_pkg::*;

  // Quarter the model: 16 trees, 16 features and 16 node words past the macro in each lane
  localparam rbl_cfg_t ReducedCfg = '{
      Leads: DefaultCfg.Leads,
      WindowTicks: DefaultCfg.WindowTicks,
      HistoryDepth: DefaultCfg.HistoryDepth,
      Slots: DefaultCfg.Slots,
      MaxTrees: 16,
      LaneNodes: 2064,
      MaxFeatures: 16,
      BeatFifoDepth: DefaultCfg.BeatFifoDepth,
      EventFifoDepth: DefaultCfg.EventFifoDepth,
      WriteBursts: DefaultCfg.WriteBursts,
      ReadBursts: DefaultCfg.ReadBursts
  };

endpackage
