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
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // HEADROOM COPY ADMITTED AT STAGE 4
    input logic               take_valid,
    input logic               take_rep,    // copy of a replicated frame
    input logic [ PORT_W-1:0] take_port,
    input logic [CLASS_W-1:0] take_class,

    // HEADROOM COPY RELEASED AT END OF FRAME, FROM STAGE 3
    input logic               give_valid,
    input logic [ PORT_W-1:0] give_port,
    input logic [CLASS_W-1:0] give_class,

    // HEADROOM PD DEQUEUED OR FLUSHED BY THE QUEUE MANAGER
    input logic               deq_valid,
    input logic               deq_rep,
    input logic [ PORT_W-1:0] deq_port,
    input logic [CLASS_W-1:0] deq_class,

    output logic [SUM_W-1:0] reserve,

    // PDS HELD BY REPLICATED COPIES IN THE HEADROOM POOL
    output logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] rep_held
);

  localparam int unsigned LAG = 3;  // registered steps of the sum

  typedef logic [SUM_W-1:0] sum_t;

  // PDS HELD BY HEADROOM COPIES
  // Only unicast copies count against the reserve. Replicated copies take PDs outside
  // it and are held to their own limit, so riders can never use up the reserve.
  logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] held;
  logic uni_take;
  logic uni_deq;
  logic rep_take;
  logic rep_deq;
  logic take_counts;  // the take lowers the reserve
  logic give_counts;
  logic deq_counts;

  assign uni_take = take_valid && !take_rep;
  assign uni_deq = deq_valid && !deq_rep;
  assign rep_take = take_valid && take_rep;
  assign rep_deq = deq_valid && deq_rep;

  assign take_counts = uni_take && cfg.lossless[take_port][take_class] &&
      (held[take_port][take_class] < cfg.headroom[take_port][take_class]);
  assign give_counts = give_valid && cfg.lossless[give_port][give_class] &&
      (held[give_port][give_class] <= cfg.headroom[give_port][give_class]);
  assign deq_counts = uni_deq && cfg.lossless[deq_port][deq_class] &&
      (held[deq_port][deq_class] <= cfg.headroom[deq_port][deq_class]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held     <= '0;
      rep_held <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          logic take_hit;
          logic give_hit;
          logic deq_hit;
          take_hit = (32'(take_port) == p) && (32'(take_class) == c);
          give_hit = give_valid && (32'(give_port) == p) && (32'(give_class) == c);
          deq_hit  = (32'(deq_port) == p) && (32'(deq_class) == c);
          held[p][c] <= held[p][c] + CNT_W'(uni_take && take_hit) - CNT_W'(give_hit) -
              CNT_W'(uni_deq && deq_hit);
          rep_held[p][c] <= rep_held[p][c] + CNT_W'(rep_take && take_hit) -
              CNT_W'(rep_deq && deq_hit);
        end
      end
    end
  end

  // SUM OF THE UNUSED HEADROOM
  // The sum takes three registered steps, so the takes of the last three cycles
  // and of this one, and the returns of the last three cycles, are applied to it
  // here. A release is taken from stage 3, so that the slot behind it sees its
  // return through a register.
  logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] unused;
  sum_t [CFG.ports-1:0] port_sum;
  sum_t base;
  logic [LAG-1:0] take_flight;
  logic [LAG-1:0][1:0] return_flight;
  sum_t takes;
  sum_t returns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused        <= '0;
      port_sum      <= '0;
      base          <= '0;
      take_flight   <= '0;
      return_flight <= '0;
    end else begin
      take_flight   <= {take_flight[LAG-2:0], take_counts};
      return_flight <= {return_flight[LAG-2:0], {give_counts, deq_counts}};
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          unused[p][c] <= (cfg.lossless[p][c] && (cfg.headroom[p][c] > held[p][c])) ?
              cfg.headroom[p][c] - held[p][c] : '0;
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
        sum = '0;
        for (int unsigned p = 0; p < CFG.ports; p++) sum = sum + port_sum[p];
        base <= sum;
      end
    end
  end

  always_comb begin
    takes   = sum_t'(take_counts);
    returns = '0;
    for (int unsigned k = 0; k < LAG; k++) begin
      takes   = takes + sum_t'(take_flight[k]);
      returns = returns + sum_t'(return_flight[k][0]) + sum_t'(return_flight[k][1]);
    end
  end

  assign reserve = ((base + returns) > takes) ? base + returns - takes : '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_reserve_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(reserve));

  a_held_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      give_valid |-> (held[give_port][give_class] != '0));

  a_deq_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      uni_deq |-> (held[deq_port][deq_class] != '0));

  a_rep_held_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_deq |-> (rep_held[deq_port][deq_class] != '0));
`endif

endmodule
