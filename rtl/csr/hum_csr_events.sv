// Interrupt status and global event counters of the register block.
module hum_csr_events
  import hum_pkg::*;
  import hum_csr_pkg::*;
#(
    parameter type event_t = hum_pkg::rx_event_t,
    localparam int unsigned OVF_W = MAX_HOSTS + 1  // descriptors, then PCIe per host
) (
    input logic clk,
    input logic rst_n,

    // Decoded access
    input reg_e        sel,
    input logic        write_ok,
    input logic        read,
    input logic [15:0] pwdata,      // the registers here are 16 bits wide
    input logic [ 1:0] pstrb,
    input logic [ 2:0] count_index,

    // Events
    input logic               rx_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input event_t             rx_ev,           // kind and copy count only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               err_valid,
    input logic   [      1:0] tx_err_valid,    // doorbell errors, fetched-frame errors
    input logic               db_ovf,
    input logic               wdog_enter,
    input logic               wdog_end,
    input logic               commit_fire,
    input logic               flr_done_valid,
    input logic   [OVF_W-1:0] credit_ovf,

    // Registers
    output logic [   INT_W-1:0]             int_status,
    output logic [   INT_W-1:0]             int_enable,
    output logic                            irq,
    output logic [COUNTERS-1:0][WORD_W-1:0] count_low,
    output logic [COUNTERS-1:0][WORD_W-1:0] count_high
);

  localparam int unsigned ADD_W = COPY_W + 1;  // widest amount added in one cycle

  typedef enum logic [2:0] {
    COUNT_ADMIT         = 3'd0,
    COUNT_DROP_LOSSY    = 3'd1,
    COUNT_DROP_LOSSLESS = 3'd2,
    COUNT_MARK          = 3'd3,
    COUNT_ERROR         = 3'd4,
    COUNT_WDOG_DROP     = 3'd5,
    COUNT_TX_ERROR      = 3'd6
  } count_e;

  // STATE
  logic [  INT_W-1:0] int_status_q;
  logic [  INT_W-1:0] int_enable_q;
  logic               irq_q;
  logic [COUNT_W-1:0] count_q      [COUNTERS];
  logic [ WORD_W-1:0] count_high_q [COUNTERS];

  // INTERRUPTS
  // A new event wins over a write-1-to-clear of the same bit.
  logic [  INT_W-1:0] int_set;
  logic [  INT_W-1:0] int_clear;

  always_comb begin
    int_set                          = '0;
    int_set[INT_COMMIT]              = commit_fire;
    int_set[INT_DB_OVF]              = db_ovf;
    int_set[INT_WDOG]                = wdog_enter;
    int_set[INT_WDOG_END]            = wdog_end;
    int_set[INT_FLR]                 = flr_done_valid;
    int_set[INT_DESC_OVF]            = credit_ovf[0];
    int_set[INT_PCIE_OVF+:MAX_HOSTS] = credit_ovf[OVF_W-1:1];
    int_clear                        = '0;
    if (write_ok && sel == REG_INT_STATUS) begin
      int_clear[7:0]  = pstrb[0] ? pwdata[7:0] : 8'd0;
      int_clear[15:8] = pstrb[1] ? pwdata[15:8] : 8'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= ((int_status_q & ~int_clear) | int_set) & INT_MASK;
      if (write_ok && sel == REG_INT_ENABLE) begin
        int_enable_q <= merge16(int_enable_q, pwdata, pstrb) & INT_MASK;
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign int_status = int_status_q;
  assign int_enable = int_enable_q;
  assign irq        = irq_q;

  // EVENT COUNTERS
  logic [COUNTERS-1:0][ADD_W-1:0] count_add;
  logic [   ADD_W-1:0]            copies;

  assign copies = rx_ev_valid ? ADD_W'(rx_ev.count) : '0;

  always_comb begin
    count_add = '0;
    if (rx_ev.kind == EV_ADMIT || rx_ev.kind == EV_MARK) count_add[COUNT_ADMIT] = copies;
    if (rx_ev.kind == EV_DROP_LOSSY || rx_ev.kind == EV_DROP_WDOG) begin
      count_add[COUNT_DROP_LOSSY] = copies;
    end
    if (rx_ev.kind == EV_DROP_LOSSLESS) count_add[COUNT_DROP_LOSSLESS] = copies;
    if (rx_ev.kind == EV_MARK) count_add[COUNT_MARK] = copies;
    if (rx_ev.kind == EV_DROP_WDOG) count_add[COUNT_WDOG_DROP] = copies;
    count_add[COUNT_ERROR]    = ADD_W'(err_valid);
    count_add[COUNT_TX_ERROR] = ADD_W'(tx_err_valid[0]) + ADD_W'(tx_err_valid[1]);
  end

  // The high word is latched with the value the low word read returns.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        count_q[k]      <= '0;
        count_high_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        count_q[k] <= count_q[k] + COUNT_W'(count_add[k]);
        if (read && sel == REG_COUNT_LOW && 32'(count_index) == k) begin
          count_high_q[k] <= count_q[k][COUNT_W-1:WORD_W];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      count_low[k]  = count_q[k][WORD_W-1:0];
      count_high[k] = count_high_q[k];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_int_defined :
  assert property (@(posedge clk) disable iff (!rst_n) ((int_status_q | int_enable_q) & ~INT_MASK) == '0);
`endif

endmodule
