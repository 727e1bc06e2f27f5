// Decision pipeline slot types of receive admission.
package hum_rx_adm_pkg;
  import hum_pkg::*;

  typedef enum logic [2:0] {
    OP_COPY    = 3'd0,  // decide one copy
    OP_RELEASE = 3'd1,  // return the charges of a copy dropped at end of frame
    OP_NONE    = 3'd2,  // frame without copies, decided as dropped
    OP_ACCEPT  = 3'd3,  // replicated frame into the replication queue
    OP_FINISH  = 3'd4   // replication entry with no copy left to decide
  } adm_op_e;

  // One slot of the decision pipeline
  typedef struct packed {
    logic               valid;
    adm_op_e            op;
    logic               rep;     // copy of a replicated frame
    logic               first;   // first slot of its replication entry
    logic               last;    // last slot of its replication entry
    logic [FUNC_W-1:0]  func;
    logic [HOST_W-1:0]  host;
    logic [QUEUE_W-1:0] qid;
    logic [CLASS_W-1:0] tclass;
    logic [PORT_W-1:0]  port;
    logic [NCELL_W-1:0] ncells;
    logic [LEN_W-1:0]   len;
    pool_e              pool;    // pool of a released copy
    logic               hr;      // a released copy returns the frame's headroom
    logic [CELL_W-1:0]  chain;   // head cell of a replicated frame
    logic [COPY_W-1:0]  copies;  // copies of a replicated frame
    logic               dead;    // replicated frame dropped at its end
    logic               swept;   // copy of a function whose FLR sweep has started
  } adm_slot_t;

  // Outcome of one slot
  typedef struct packed {
    logic              admit;
    pool_e             pool;
    logic              hr_charge;       // unicast copy charging port headroom
    logic              rep_hr_charge;   // first headroom copy of a replicated frame
    logic              rsv;             // cells reserved for the frame
    logic              lossless;
    logic              refused;         // disabled, in FLR or in watchdog drop mode
    logic              wdog;            // refused in watchdog drop mode
    logic              dec;
    logic              keep;
    logic              frame_end_drop;  // frame ends here with nothing kept
    logic              frame_kept;      // frame goes on to its end
    logic              frame_hr;
    logic [COPY_W-1:0] frame_copies;    // admitted copies so far
  } adm_dcsn_t;

  // Unicast copy waiting for the end of its frame
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    pool_e              pool;
    logic               lossless;
    logic               ecn;
  } adm_pend_t;

  // Kept frame waiting for its end
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tclass;
    logic [LEN_W-1:0]   len;
    logic [NCELL_W-1:0] ncells;
    logic               hr;
    logic               rep;
  } adm_frame_t;

  localparam int unsigned ADM_PD_SUM_W = CNT_W + 5;  // PDs with the headroom reserve

endpackage
