// Function-level reset control and status registers of the register block.
module hum_csr_flr
  import hum_pkg::*;
  import hum_csr_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Decoded write
    input  reg_e        sel,
    input  logic        write_ok,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] pwdata,    // FLR_CTRL fields only
    input  logic [ 3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        ctrl_bad,  // FLR_CTRL write refused

    // Registers
    output logic [FUNC_W-1:0] flr_func,  // FLR_CTRL.FUNC
    output logic              flr_done,  // that function done since its last start
    output logic [FUNC_W-1:0] flr_last,

    // FLR unit
    output logic                     flr_start_valid,
    output logic [       FUNC_W-1:0] flr_start_func,
    input  logic [CFG.functions-1:0] flr_active,
    input  logic                     flr_done_valid,
    input  logic [       FUNC_W-1:0] flr_done_func
);

  localparam int unsigned FLR_IDX_W = $clog2(CFG.functions);

  logic [       FUNC_W-1:0] flr_func_q;
  logic [CFG.functions-1:0] flr_done_q;  // completed since the last start
  logic [       FUNC_W-1:0] flr_last_q;

  // CONTROL WRITE
  logic [       FUNC_W-1:0] flr_func_next;  // FLR_CTRL.FUNC after the byte strobes
  logic                     flr_start_bit;
  logic                     flr_func_bad;

  always_comb begin
    flr_func_next = flr_func_q;
    if (pstrb[0]) flr_func_next[7:0] = pwdata[7:0];
    if (pstrb[1]) flr_func_next[8] = pwdata[8];
    flr_start_bit = pstrb[3] && pwdata[31];
    flr_func_bad  = 32'(flr_func_next) >= CFG.functions;
  end

  assign ctrl_bad = flr_func_bad || (flr_start_bit && flr_active[FLR_IDX_W'(flr_func_next)]);

  // START AND DONE
  // A start in the cycle of the same function's done clears DONE, because the
  // done belongs to the FLR before.
  assign flr_start_valid = write_ok && (sel == REG_FLR_CTRL) && flr_start_bit;
  assign flr_start_func = flr_func_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_func_q <= '0;
      flr_done_q <= '0;
      flr_last_q <= '0;
    end else begin
      if (write_ok && sel == REG_FLR_CTRL) flr_func_q <= flr_func_next;
      if (flr_done_valid) begin
        flr_done_q[FLR_IDX_W'(flr_done_func)] <= 1'b1;
        flr_last_q                            <= flr_done_func;
      end
      if (flr_start_valid) flr_done_q[FLR_IDX_W'(flr_start_func)] <= 1'b0;
    end
  end

  assign flr_func = flr_func_q;
  assign flr_done = flr_done_q[FLR_IDX_W'(flr_func_q)];
  assign flr_last = flr_last_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_flr_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flr_start_valid |-> (32'(flr_start_func) < CFG.functions && !flr_active[FLR_IDX_W'(flr_start_func)]));

  a_flr_done_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      flr_done_valid |-> 32'(flr_done_func) < CFG.functions);
`endif

endmodule
