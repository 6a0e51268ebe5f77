package ckd_layout_pkg;
  import ckd_pkg::*;

  // reduced size of the unit layouts, one antenna lane and one layer lane
  localparam cfg_t CfgLayout = '{
      NumAntennas: 1,
      NumLayers: 1,
      MaxPrbs: CfgDefault.MaxPrbs,
      AddrWidth: CfgDefault.AddrWidth,
      IdWidth: CfgDefault.IdWidth,
      QueueDepth: CfgDefault.QueueDepth,
      MaxReads: CfgDefault.MaxReads,
      MaxWrites: CfgDefault.MaxWrites
  };

  // reduced size of the ckd_tdec layout, whose one-prb transform keeps only stage slot 0
  localparam cfg_t CfgLayoutTdec = '{
      NumAntennas: 1,
      NumLayers: 1,
      MaxPrbs: 1,
      AddrWidth: CfgDefault.AddrWidth,
      IdWidth: CfgDefault.IdWidth,
      QueueDepth: CfgDefault.QueueDepth,
      MaxReads: CfgDefault.MaxReads,
      MaxWrites: CfgDefault.MaxWrites
  };

endpackage
