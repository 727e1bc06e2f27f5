// Records passed between the parts of the receive host scheduler.
package hum_rx_sched_pkg;

  import hum_pkg::*;

  localparam int unsigned SCHED_TAG_W = 20;  // finish tag width of both builds

  // A decided turn, with what its decision changed so that it can be refunded
  typedef struct packed {
    logic [LOCAL_W-1:0]     func;
    logic [SCHED_TAG_W-1:0] start;    // tag before the charge
    logic [SCHED_TAG_W-1:0] finish;   // tag after the charge
    logic [WEIGHT_W-1:0]    residue;  // residue before the charge
    logic [WEIGHT_W-1:0]    divisor;  // weight the residue counts in
    logic                   flr;      // its function entered FLR, so a refund gives nothing back
  } sched_turn_t;

endpackage
