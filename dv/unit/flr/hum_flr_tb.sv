// Function-level reset unit in the small build.
module hum_flr_tb
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned FUNCS = CFG.functions
) (
    input logic clk,
    input logic rst_n,

    input  logic              start_valid,
    input  logic [FUNC_W-1:0] start_func,
    output logic [ FUNCS-1:0] flr_active,
    output logic              done_valid,
    output logic [FUNC_W-1:0] done_func,

    output logic              sweep_valid,
    output logic [FUNC_W-1:0] sweep_func,
    input  logic              sweep_done,

    input  logic               wd_flush_valid,
    output logic               wd_flush_ready,
    input  logic [QUEUE_W-1:0] wd_flush_qid,
    output logic               wd_flush_done_valid,
    output logic [QUEUE_W-1:0] wd_flush_done_qid,

    output logic               rx_flush_valid,
    input  logic               rx_flush_ready,
    output logic [QUEUE_W-1:0] rx_flush_qid,
    output logic               rx_flush_yield,
    input  logic               rx_flush_done_valid,
    input  logic               rx_flush_done_more,
    input  logic [QUEUE_W-1:0] rx_flush_done_qid,

    output logic               tx_flush_valid,
    input  logic               tx_flush_ready,
    output logic [QUEUE_W-1:0] tx_flush_qid,
    input  logic               tx_flush_done_valid,
    input  logic [QUEUE_W-1:0] tx_flush_done_qid,

    input logic [     FUNCS-1:0][CNT_W-1:0] func_min_used,
    input logic [     FUNCS-1:0][CNT_W-1:0] func_shared_used,
    input logic [     FUNCS-1:0][CNT_W-1:0] func_headroom_used,
    input logic [     FUNCS-1:0][CNT_W-1:0] tx_func_used,
    input logic [     FUNCS-1:0]            tx_db_pending,
    input logic [     FUNCS-1:0]            tx_grant_unsent,
    input logic [CFG.queues-1:0]            wd_drop,

    output logic [   FUNC_W-1:0] inflight_func,
    input  logic [CFG.hosts-1:0] inflight_hit
);

  hum_flr #(
      .CFG(CFG)
  ) u_flr (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (start_valid),
      .start_func         (start_func),
      .flr_active         (flr_active),
      .done_valid         (done_valid),
      .done_func          (done_func),
      .sweep_valid        (sweep_valid),
      .sweep_func         (sweep_func),
      .sweep_done         (sweep_done),
      .wd_flush_valid     (wd_flush_valid),
      .wd_flush_ready     (wd_flush_ready),
      .wd_flush_qid       (wd_flush_qid),
      .wd_flush_done_valid(wd_flush_done_valid),
      .wd_flush_done_qid  (wd_flush_done_qid),
      .rx_flush_valid     (rx_flush_valid),
      .rx_flush_ready     (rx_flush_ready),
      .rx_flush_qid       (rx_flush_qid),
      .rx_flush_yield     (rx_flush_yield),
      .rx_flush_done_valid(rx_flush_done_valid),
      .rx_flush_done_more (rx_flush_done_more),
      .rx_flush_done_qid  (rx_flush_done_qid),
      .tx_flush_valid     (tx_flush_valid),
      .tx_flush_ready     (tx_flush_ready),
      .tx_flush_qid       (tx_flush_qid),
      .tx_flush_done_valid(tx_flush_done_valid),
      .tx_flush_done_qid  (tx_flush_done_qid),
      .func_min_used      (func_min_used),
      .func_shared_used   (func_shared_used),
      .func_headroom_used (func_headroom_used),
      .tx_func_used       (tx_func_used),
      .tx_db_pending      (tx_db_pending),
      .tx_grant_unsent    (tx_grant_unsent),
      .wd_drop            (wd_drop),
      .inflight_func      (inflight_func),
      .inflight_hit       (inflight_hit)
  );

endmodule
