// Reduced configurations for layout

package alf_layout_pkg;

  import alf_pkg::*;

  localparam alf_cfg_t CFG_LANES8 = '{num_engines: 4, num_lanes: 8, k_max: 8192, radix: 4};
  localparam alf_cfg_t CFG_LANES16 = '{num_engines: 4, num_lanes: 16, k_max: 8192, radix: 4};
  localparam alf_cfg_t CFG_K2048 = '{num_engines: 4, num_lanes: 32, k_max: 2048, radix: 4};
  localparam alf_cfg_t CFG_LANES8_K2048 = '{num_engines: 4, num_lanes: 8, k_max: 2048, radix: 4};

endpackage
