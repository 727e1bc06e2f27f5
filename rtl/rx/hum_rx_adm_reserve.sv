// Running sums for admission: MIN use above a lowered MIN, and the cells kept free.
module hum_rx_adm_reserve
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    localparam int unsigned UNUSED_W = CNT_W + 5
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,  // MIN, SHARED_SIZE and headroom fields only
    /* verilator lint_on UNUSEDSIGNAL */

    // ACCOUNTS
    input logic [CFG.functions-1:0][CNT_W-1:0] func_min_used,
    input logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,

    // HEADROOM RETURNS
    input logic               hr_rel_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input hr_t                hr_rel,         // size and replicated mark only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               drop_hr_valid,  // a frame dropped at its end returns its charge
    input logic [NCELL_W-1:0] drop_hr_cells,

    // SUMS
    output logic signed [CNT_W+2:0]    shared_room,  // SHARED_SIZE less the MIN excess
    output logic        [UNUSED_W-1:0] keep_cells    // unused headroom and stall reserve
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned PAIRS = CFG.ports * CFG.classes;
  localparam int unsigned GROUP = 8;
  localparam int unsigned SUM_W = CNT_W + 4;
  localparam int unsigned HALVES = (F + 1) / 2;
  localparam int unsigned GROUPS = (HALVES + GROUP - 1) / GROUP;
  localparam int unsigned TOPS = (GROUPS + GROUP - 1) / GROUP;
  localparam int unsigned QUADS = (PAIRS + 3) / 4;
  localparam int unsigned STALL_CELLS = CFG.hosts * MAX_FRAME_CELLS;
  localparam int unsigned RECENT = 6;

  typedef logic [SUM_W-1:0] sum_t;

  function automatic sum_t excess_of(input logic [CNT_W-1:0] used, input logic [CNT_W-1:0] min);
    return (used > min) ? (sum_t'(used) - sum_t'(min)) : '0;
  endfunction

  // MIN EXCESS
  // Four stages: pairs of functions, groups of eight twice, and the sum taken off
  // SHARED_SIZE. The sum lags the accounts by four cycles. Between commits it only
  // falls, because a MIN charge never passes MIN, so the lag errs towards refusing.
  sum_t [HALVES-1:0] half_q;
  sum_t [GROUPS-1:0] group_q;
  sum_t [  TOPS-1:0] top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q      <= '0;
      group_q     <= '0;
      top_q       <= '0;
      shared_room <= '0;
    end else begin
      for (int unsigned k = 0; k < HALVES; k++) begin
        sum_t sum;
        sum = excess_of(func_min_used[2*k], cfg.func_min[2*k]);
        if (2 * k + 1 < F) sum = sum + excess_of(func_min_used[2*k+1], cfg.func_min[2*k+1]);
        half_q[k] <= sum;
      end
      for (int unsigned g = 0; g < GROUPS; g++) begin
        sum_t sum;
        sum = '0;
        for (int unsigned k = 0; k < GROUP; k++) begin
          if (g * GROUP + k < HALVES) sum = sum + half_q[g*GROUP+k];
        end
        group_q[g] <= sum;
      end
      for (int unsigned t = 0; t < TOPS; t++) begin
        sum_t sum;
        sum = '0;
        for (int unsigned k = 0; k < GROUP; k++) begin
          if (t * GROUP + k < GROUPS) sum = sum + group_q[t*GROUP+k];
        end
        top_q[t] <= sum;
      end
      begin
        sum_t sum;
        sum = '0;
        for (int unsigned t = 0; t < TOPS; t++) sum = sum + top_q[t];
        shared_room <= $signed((CNT_W + 3)'(cfg.shared_size)) - $signed((CNT_W + 3)'(sum));
      end
    end
  end

  // UNUSED HEADROOM
  // Three stages: each pair, groups of four, and the total. A charge in the lag
  // only lowers the true sum, so the lag errs towards refusing.
  logic [PAIRS-1:0][CNT_W-1:0] pair_q;
  logic [QUADS-1:0][UNUSED_W-1:0] quad_q;
  logic [UNUSED_W-1:0] hr_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q    <= '0;
      quad_q    <= '0;
      hr_unused <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          logic [CNT_W-1:0] room;
          room = (cfg.headroom[p][c] > port_hr_used[p][c]) ?
              (cfg.headroom[p][c] - port_hr_used[p][c]) : '0;
          pair_q[p*CFG.classes+c] <= cfg.lossless[p][c] ? room : '0;
        end
      end
      for (int unsigned k = 0; k < QUADS; k++) begin
        logic [UNUSED_W-1:0] sum;
        sum = '0;
        for (int unsigned j = 0; j < 4; j++) begin
          if (4 * k + j < PAIRS) sum = sum + UNUSED_W'(pair_q[4*k+j]);
        end
        quad_q[k] <= sum;
      end
      begin
        logic [UNUSED_W-1:0] sum;
        sum = '0;
        for (int unsigned k = 0; k < QUADS; k++) sum = sum + quad_q[k];
        hr_unused <= sum;
      end
    end
  end

  // RECENT RETURNS
  // A headroom return frees cells before the unused sum above has seen it, so the
  // returns of the last few cycles are added until it has. A return may then count
  // twice for a cycle, which errs towards refusing.
  logic [RECENT-1:0][NCELL_W:0] recent_q;
  logic [NCELL_W:0] returned;
  logic [UNUSED_W-1:0] recent_sum;

  assign returned = ((hr_rel_valid && !hr_rel.rep) ? (NCELL_W + 1)'(hr_rel.ncells) : '0) +
      (drop_hr_valid ? (NCELL_W + 1)'(drop_hr_cells) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) recent_q <= '0;
    else recent_q <= {recent_q[RECENT-2:0], returned};
  end

  always_comb begin
    recent_sum = UNUSED_W'(returned);
    for (int unsigned k = 0; k < RECENT; k++) recent_sum = recent_sum + UNUSED_W'(recent_q[k]);
  end

  // The stall reserve is the most that the stopped links can hold, one maximum frame
  // each. Admission adds the cells they hold to the free count.
  assign keep_cells = hr_unused + recent_sum + UNUSED_W'(STALL_CELLS);

endmodule
