// One port scheduler and the token buckets with flat ports for the testbench.
module hum_txp_tb #(
    parameter bit LARGE = 1'b0,
    localparam hum_pkg::hum_cfg_t CFG = LARGE ? hum_pkg::HUM_CFG_LARGE : hum_pkg::HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NQ = CFG.queues,
    localparam int unsigned MF = hum_pkg::MAX_FUNCS,
    localparam int unsigned MC = hum_pkg::MAX_CLASSES
) (
    input logic clk,
    input logic rst_n,

    input logic [hum_pkg::PORT_W-1:0] port_id,

    // Active and shadow configuration
    input  logic [   MF-1:0] func_port,
    input  logic [ MF*8-1:0] func_weight,
    input  logic [ MF*8-1:0] shadow_func_weight,
    input  logic [MF*16-1:0] func_rate,
    input  logic [MF*16-1:0] func_burst,
    input  logic [ MC*8-1:0] class_weight,
    input  logic [ MC*8-1:0] shadow_class_weight,
    input  logic [   MC-1:0] class_strict,
    input  logic [     15:0] token_period,
    input  logic             cfg_commit,
    input  logic             commit_req,
    output logic             commit_ack,
    output logic             init_done,

    input logic [NQ-1:0] q_nonempty,
    input logic [NF-1:0] func_on,
    input logic [NF-1:0] flr,
    input logic [NC-1:0] pause_rx,

    output logic                         grant_valid,
    input  logic                         grant_ready,
    output logic [ hum_pkg::QUEUE_W-1:0] grant_qid,
    output logic [hum_pkg::CREDIT_W-1:0] grant_credit,
    output logic [  hum_pkg::DESC_W-1:0] grant_desc,
    output logic                         grant_cont,

    input  logic                         done_valid,
    input  logic [ hum_pkg::QUEUE_W-1:0] done_qid,
    input  logic [hum_pkg::CREDIT_W-1:0] done_bytes,
    input  logic [  hum_pkg::DESC_W-1:0] done_frames,
    input  logic [                  2:0] done_reason,
    output logic [               NF-1:0] unsent,

    input logic                        deq_valid,
    input logic [hum_pkg::QUEUE_W-1:0] deq_qid,
    input logic [  hum_pkg::LEN_W-1:0] deq_len,
    input logic                        deq_discard,

    input logic                       fetch_valid,
    input logic [hum_pkg::FUNC_W-1:0] fetch_func,
    input logic [ hum_pkg::LEN_W-1:0] fetch_len,
    input logic                       drop_valid,
    input logic [hum_pkg::FUNC_W-1:0] drop_func,
    input logic [ hum_pkg::LEN_W-1:0] drop_len,

    output logic [NF-1:0] send_ok,
    output logic [NF-1:0] send_full,
    output logic [NF-1:0] fetch_ok
);

  hum_pkg::tx_cfg_t        cfg;
  hum_pkg::tx_cfg_t        shadow;
  hum_pkg::qm_grant_t      grant;
  hum_pkg::qm_grant_done_t done;
  hum_pkg::qm_deq_t        deq;
  hum_pkg::tx_fetch_t      fetch;
  hum_pkg::tx_fetch_t      drop;

  always_comb begin
    cfg = '0;
    for (int unsigned f = 0; f < MF; f++) begin
      cfg.func_port[f]   = func_port[f];
      cfg.func_weight[f] = func_weight[8*f+:8];
      cfg.func_rate[f]   = func_rate[16*f+:16];
      cfg.func_burst[f]  = func_burst[16*f+:16];
    end
    for (int unsigned c = 0; c < MC; c++) cfg.class_weight[c] = class_weight[8*c+:8];
    cfg.class_strict = class_strict;
    cfg.token_period = token_period;
    shadow = cfg;
    for (int unsigned f = 0; f < MF; f++) shadow.func_weight[f] = shadow_func_weight[8*f+:8];
    for (int unsigned c = 0; c < MC; c++) shadow.class_weight[c] = shadow_class_weight[8*c+:8];
  end

  assign grant_qid    = grant.qid;
  assign grant_credit = grant.credit;
  assign grant_desc   = grant.desc;
  assign grant_cont   = grant.cont;

  assign done.qid    = done_qid;
  assign done.bytes  = done_bytes;
  assign done.frames = done_frames;
  assign done.reason = hum_pkg::grant_end_e'(done_reason);

  always_comb begin
    deq         = '0;
    deq.qid     = deq_qid;
    deq.pd.len  = deq_len;
    deq.discard = deq_discard;
    fetch       = '0;
    fetch.func  = fetch_func;
    fetch.len   = fetch_len;
    drop        = '0;
    drop.func   = drop_func;
    drop.len    = drop_len;
  end

  hum_tx_port_sched #(
      .CFG    (CFG),
      .grant_t(hum_pkg::qm_grant_t),
      .done_t (hum_pkg::qm_grant_done_t)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_id    (port_id),
      .cfg        (cfg),
      .cfg_shadow (shadow),
      .cfg_commit (cfg_commit),
      .commit_req (commit_req),
      .commit_ack (commit_ack),
      .init_done  (init_done),
      .q_nonempty (q_nonempty),
      .func_on    (func_on),
      .send_ok    (send_ok),
      .send_full  (send_full),
      .flr        (flr),
      .pause_rx   (pause_rx),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant      (grant),
      .done_valid (done_valid),
      .done       (done),
      .unsent     (unsent)
  );

  hum_tx_tokens #(
      .CFG    (CFG),
      .deq_t  (hum_pkg::qm_deq_t),
      .fetch_t(hum_pkg::tx_fetch_t)
  ) u_tokens (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .flr        (flr),
      .deq_valid  (deq_valid),
      .deq        (deq),
      .fetch_valid(fetch_valid),
      .fetch      (fetch),
      .drop_valid (drop_valid),
      .drop       (drop),
      .send_ok    (send_ok),
      .send_full  (send_full),
      .fetch_ok   (fetch_ok)
  );

endmodule
