// Statistics unit in the small build.
module hum_stats_small
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = HUM_CFG_SMALL
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input  logic      stat_req_valid,
    input  stat_req_t stat_req,
    output logic      stat_rsp_valid,
    output stat_rsp_t stat_rsp,

    input logic                                             rx_ev_valid,
    input rx_event_t                                        rx_ev,
    input logic        [    CFG.hosts-1:0]                  host_frame_valid,
    input stat_frame_t [    CFG.hosts-1:0]                  host_frame,
    input logic        [    CFG.ports-1:0]                  port_frame_valid,
    input stat_frame_t [    CFG.ports-1:0]                  port_frame,
    input logic                                             tx_drop_valid,
    input stat_frame_t                                      tx_drop,
    input logic        [    CFG.ports-1:0][CFG.classes-1:0] xoff_req,
    input logic        [    CFG.ports-1:0][CFG.classes-1:0] pause_rx,
    input logic        [    CFG.hosts-1:0]                  link_discard_valid,
    input logic        [    CFG.hosts-1:0][    QUEUE_W-1:0] link_discard_qid,
    input logic        [    CFG.hosts-1:0][      LEN_W-1:0] link_discard_len,
    input logic        [   CFG.queues-1:0]                  rx_nonempty,
    input logic        [   CFG.queues-1:0]                  tx_nonempty,
    input logic        [CFG.functions-1:0][     PORT_W-1:0] tx_func_port,

    output logic                 adm_hold,
    output logic [CFG.hosts-1:0] host_hold_next,
    output logic [CFG.ports-1:0] port_hold_next,
    output logic                 drop_hold
);

  hum_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .stat_req_valid    (stat_req_valid),
      .stat_req          (stat_req),
      .stat_rsp_valid    (stat_rsp_valid),
      .stat_rsp          (stat_rsp),
      .rx_ev_valid       (rx_ev_valid),
      .rx_ev             (rx_ev),
      .host_frame_valid  (host_frame_valid),
      .host_frame        (host_frame),
      .port_frame_valid  (port_frame_valid),
      .port_frame        (port_frame),
      .tx_drop_valid     (tx_drop_valid),
      .tx_drop           (tx_drop),
      .xoff_req          (xoff_req),
      .pause_rx          (pause_rx),
      .link_discard_valid(link_discard_valid),
      .link_discard_qid  (link_discard_qid),
      .link_discard_len  (link_discard_len),
      .rx_nonempty       (rx_nonempty),
      .tx_nonempty       (tx_nonempty),
      .tx_func_port      (tx_func_port),
      .adm_hold          (adm_hold),
      .host_hold_next    (host_hold_next),
      .port_hold_next    (port_hold_next),
      .drop_hold         (drop_hold)
  );

endmodule
