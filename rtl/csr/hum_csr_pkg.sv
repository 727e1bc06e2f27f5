// Register selects, bit positions and helpers shared by the parts of the register block.
package hum_csr_pkg;

  import hum_pkg::*;

  localparam int unsigned COUNTERS = 7;
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_W = 10;  // widest table index in an address
  localparam logic [ALPHA_W-1:0] ALPHA_MAX = ALPHA_W'(9);

  // INT_STATUS and STATUS bit positions
  localparam int unsigned INT_COMMIT = 0;
  localparam int unsigned INT_DB_OVF = 2;
  localparam int unsigned INT_WDOG = 3;
  localparam int unsigned INT_FLR = 4;
  localparam int unsigned INT_WDOG_END = 5;
  localparam int unsigned INT_DESC_OVF = 8;
  localparam int unsigned INT_PCIE_OVF = 12;
  localparam int unsigned INT_W = 16;
  localparam logic [INT_W-1:0] INT_MASK = INT_W'(
      (1 << INT_COMMIT) | (1 << INT_DB_OVF) | (1 << INT_WDOG) | (1 << INT_FLR)
      | (1 << INT_WDOG_END) | (1 << INT_DESC_OVF) | (((1 << MAX_HOSTS) - 1) << INT_PCIE_OVF));

  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_COMMIT_DONE = 2;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_STATUS,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_COMMIT,
    REG_SHARED_SIZE,
    REG_HOST_QUOTA,
    REG_COUNT_LOW,
    REG_COUNT_HIGH,
    REG_CLASS,
    REG_PC_HEADROOM,
    REG_PC_THRESH,
    REG_FUNC,
    REG_WDOG_TICK,
    REG_WDOG_LIMIT,
    REG_WDOG_RECOVERY,
    REG_WDOG_STATUS,
    REG_FLR_CTRL,
    REG_FLR_STATUS,
    REG_REP_LIMIT,
    REG_REP_CELLS,
    REG_TOKEN_PERIOD,
    REG_TX_CLASS,
    REG_TX_PC_CAP,
    REG_TX_FUNC,
    REG_TX_RATE,
    REG_STAT
  } reg_e;

  // Merge one byte lane pair of a 16-bit field.
  function automatic logic [CNT_W-1:0] merge16(
      input logic [CNT_W-1:0] old, input logic [CNT_W-1:0] data, input logic [1:0] strobe);
    logic [CNT_W-1:0] merged;
    merged[7:0]  = strobe[0] ? data[7:0] : old[7:0];
    merged[15:8] = strobe[1] ? data[15:8] : old[15:8];
    return merged;
  endfunction

endpackage
