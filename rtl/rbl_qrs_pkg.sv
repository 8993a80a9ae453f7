// QRS detector definitions

package rbl_qrs_pkg;

  import rbl_pkg::NumLeads;

  // Register settings in ticks
  typedef logic [5:0] rsync_delay_t;
  typedef logic [7:0] rsync_width_t;
  typedef logic [11:0] period_t;
  typedef logic [7:0] quiet_span_t;

  // Lead index and the two polarity mode bits of every lead
  typedef logic [$clog2(NumLeads)-1:0] lead_index_t;
  typedef logic [2*NumLeads-1:0] polarity_mode_t;

  // Saturating event counters and the ticks since a mains change
  typedef logic [15:0] event_count_t;
  typedef logic [7:0] change_count_t;

endpackage
