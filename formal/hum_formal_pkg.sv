// Small configurations at which the proofs run.
package hum_formal_pkg;

  import hum_pkg::*;

  // Two hosts of one function each, two classes and two ports, so every index of
  // the counters and queues has a neighbour to collide with.
  localparam hum_cfg_t FORMAL_CFG = '{
      hosts: 2,
      ports: 2,
      funcs_per_host: 1,
      functions: 2,
      classes: 2,
      queues: 4,
      rx_cells: 16,
      rx_banks: 2,
      tx_cells: 16,
      tx_banks: 2,
      tag_w: 6,
      tag_frac: 2,
      skid_beats: 2,
      egress_frames: 2,
      default_headroom: 4,
      rep_entries: 2
  };

  // Queue manager of two functions with two classes and one output. The PD store
  // is banked eight ways, so it needs 16 PDs at least.
  localparam qm_cfg_t FORMAL_QM = '{
      queues: 4,
      classes: 2,
      pds: 16,
      outputs: 1,
      egress_frames: 2
  };

  // Two functions of two classes per host, for the equivalence proofs of planted faults
  // whose effect does not depend on the size.
  localparam hum_cfg_t MUTANT_CFG = '{
      hosts: 2,
      ports: 1,
      funcs_per_host: 2,
      functions: 4,
      classes: 2,
      queues: 8,
      rx_cells: 512,
      rx_banks: 8,
      tx_cells: 512,
      tx_banks: 8,
      tag_w: 20,
      tag_frac: 4,
      skid_beats: 16,
      egress_frames: 16,
      default_headroom: 416,
      rep_entries: 512
  };

endpackage
