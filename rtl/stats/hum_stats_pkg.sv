// Operations and configuration of the statistics read-modify-write pipelines.
package hum_stats_pkg;
  import hum_pkg::*;

  localparam int unsigned STAT_COUNT_W = 64;
  localparam int unsigned STAT_WORD_W = 32;
  localparam int unsigned STAT_BYTES = STAT_COUNT_W / 8;
  localparam int unsigned STAT_LANES_MAX = 4;  // counters in one RAM entry
  localparam int unsigned STAT_LANE_W = 2;
  localparam int unsigned STAT_ADD_W = LEN_W;  // widest amount one event adds
  localparam int unsigned STAT_ADDR_MAX_W = QUEUE_W;

  typedef enum logic [1:0] {
    STAT_OP_ADD   = 2'd0,  // event
    STAT_OP_READ  = 2'd1,  // access that returns one counter
    STAT_OP_WRITE = 2'd2   // access that replaces bytes of one counter
  } stat_op_e;

  // One operation on one RAM entry. Every operation adds its amounts to the
  // lanes, and a write then replaces the selected bytes of its lane.
  typedef struct packed {
    stat_op_e                                  kind;
    logic [STAT_ADDR_MAX_W-1:0]                addr;
    logic [STAT_LANES_MAX-1:0][STAT_ADD_W-1:0] add;
    logic [STAT_LANE_W-1:0]                    lane;
    logic [STAT_BYTES-1:0]                     bytes;
    logic [STAT_COUNT_W-1:0]                   wdata;
  } stat_op_t;

  typedef struct packed {
    int unsigned depth;  // RAM entries
    int unsigned lanes;  // 64-bit counters per entry
  } stat_rmw_cfg_t;

  // Pause time of one direction's queues
  typedef struct packed {
    int unsigned queues;
    int unsigned classes;  // queue = function * classes + class
    int unsigned pairs;    // pause levels per class, one for each port a queue can follow
  } stat_pause_cfg_t;

  // A counter with the written bytes of DATA put in place of its own
  function automatic logic [STAT_COUNT_W-1:0] merge_bytes(input logic [STAT_COUNT_W-1:0] old,
                                                          input logic [STAT_COUNT_W-1:0] data,
                                                          input logic [STAT_BYTES-1:0] bytes);
    logic [STAT_COUNT_W-1:0] merged;
    merged = old;
    for (int unsigned b = 0; b < STAT_BYTES; b++) begin
      if (bytes[b]) merged[b*8+:8] = data[b*8+:8];
    end
    return merged;
  endfunction

endpackage
