package bxw_formal_pkg;

  import bxw_pkg::*;

  // two sms and the smallest tables that the parameter checks of the units allow
  localparam cfg_t CfgFormal = '{
      NumSm: 2,
      Ways: 2,
      Sets: 4,
      Mshrs: 2,
      Targets: 4,
      WbLines: 2,
      Trackers: 2,
      PoolEntries: 2,
      Jobs: 4,
      EvictJobs: 1,
      IssueCredits: 3,
      ReadHolds: 8,
      HeldResps: 11,
      LinkCredits: 2,
      ReplayDepth: 4,
      SmQueueDepth: 2,
      RspQueueDepth: 2,
      AxiDataWidth: 128,
      EpochCycles: 16,
      MonitorEntries: 4,
      MonitorWays: 2,
      FilterBits: 16
  };

endpackage
