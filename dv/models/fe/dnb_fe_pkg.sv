// Front-end and channel device models: configuration classes. The models themselves are the
// modules dnb_fe_lane_channel (mainband, one direction), dnb_fe_pll (one die's PLL),
// dnb_fe_sb_link (sideband, one direction) and dnb_fe_pair (two dies back to back); each model
// module holds a handle `cfg` of its class, set by the test through the module's set_cfg().
package dnb_fe_pkg;

  // One sideband packet as the link model logs or injects it (dnb_fe_sb_cfg): 2 words, or 4
  // with data (formats section, sideband packets); dropped: the link removed it; t: the
  // model's cycle of its first word sent.
  typedef struct {
    logic [31:0]     words[4];
    int unsigned     n_words;
    bit              dropped;
    longint unsigned t;
  } dnb_fe_sb_packet_t;

  `include "dnb_fe_lane_cfg.svh"
  `include "dnb_fe_pll_cfg.svh"
  `include "dnb_fe_sb_cfg.svh"

endpackage
