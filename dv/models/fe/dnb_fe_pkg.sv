// Front-end and channel device models: configuration classes. The models themselves are the
// modules dnb_fe_lane_channel (mainband, one direction), dnb_fe_pll (one die's PLL),
// dnb_fe_sb_link (sideband, one direction) and dnb_fe_pair (two dies back to back); each model
// module holds a handle `cfg` of its class, set by the test through the module's set_cfg().
package dnb_fe_pkg;

  `include "dnb_fe_lane_cfg.svh"
  `include "dnb_fe_pll_cfg.svh"
  `include "dnb_fe_sb_cfg.svh"

endpackage
