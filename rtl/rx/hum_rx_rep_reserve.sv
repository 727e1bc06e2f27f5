// PD reserve for the unused headroom of every lossless port and priority.
module hum_rx_rep_reserve
  import hum_pkg::*;
#(
    parameter  hum_cfg_t    CFG   = HUM_CFG_LARGE,
    parameter  type         cfg_t = hum_pkg::rx_cfg_t,
    localparam int unsigned SUM_W = CNT_W + 5
) (
    input logic clk,
    input logic rst_n,

    // Only the lossless flags and the headroom sizes are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,

    // headroom charge at stage 4 of admission
    input logic               charge_valid,
    input logic [NCELL_W-1:0] charge_cells,

    output logic [SUM_W-1:0] reserve
);

  typedef logic [SUM_W-1:0] sum_t;

  // The unused headroom is summed over three registered steps, so the charges of
  // the last four cycles are not in the sum yet and are taken off here. Releases
  // reach the sum four cycles late, so the reserve can be a few cycles large.
  logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] unused;
  sum_t [CFG.ports-1:0] port_sum;
  sum_t base;  // sum less the charges of the last three cycles
  logic [1:0][NCELL_W-1:0] flight;  // charges one and two cycles ago
  logic [NCELL_W-1:0] charge_now;

  assign charge_now = charge_valid ? charge_cells : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused   <= '0;
      port_sum <= '0;
      base     <= '0;
      flight   <= '0;
    end else begin
      flight <= {flight[0], charge_now};
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          unused[p][c] <= (cfg.lossless[p][c] && (cfg.headroom[p][c] > port_hr_used[p][c])) ?
              cfg.headroom[p][c] - port_hr_used[p][c] : '0;
        end
      end
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        sum_t sum;
        sum = '0;
        for (int unsigned c = 0; c < CFG.classes; c++) sum = sum + sum_t'(unused[p][c]);
        port_sum[p] <= sum;
      end
      begin
        sum_t sum;
        sum_t charges;
        sum = '0;
        for (int unsigned p = 0; p < CFG.ports; p++) sum = sum + port_sum[p];
        charges = sum_t'(charge_now) + sum_t'(flight[0]) + sum_t'(flight[1]);
        base <= (sum > charges) ? sum - charges : '0;
      end
    end
  end

  assign reserve = (base > sum_t'(charge_now)) ? base - sum_t'(charge_now) : '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_reserve_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(reserve));
`endif

endmodule
