// TX port scheduler for layout, with only the configuration fields it reads as ports.
module hum_pnr_port_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NQ = CFG.queues
) (
    input logic clk,
    input logic rst_n,

    input logic [PORT_W-1:0] port_id,

    // CONFIGURATION FIELDS
    input  logic [NF-1:0][  PORT_W-1:0] func_port,
    input  logic [NF-1:0][WEIGHT_W-1:0] func_weight,
    input  logic [NF-1:0][WEIGHT_W-1:0] shadow_func_weight,
    input  logic [NC-1:0]               class_strict,
    input  logic [NC-1:0][WEIGHT_W-1:0] class_weight,
    input  logic [NC-1:0][WEIGHT_W-1:0] shadow_class_weight,
    input  logic                        cfg_commit,
    input  logic                        commit_req,
    output logic                        commit_ack,
    output logic                        init_done,

    // ELIGIBILITY
    input logic [NQ-1:0] q_nonempty,
    input logic [NF-1:0] func_on,
    input logic [NF-1:0] send_ok,
    input logic [NF-1:0] send_full,
    input logic [NF-1:0] flr,
    input logic [NC-1:0] pause_rx,

    // GRANTS
    output logic                    grant_valid,
    input  logic                    grant_ready,
    output qm_grant_t               grant,
    input  logic                    done_valid,
    input  qm_grant_done_t          done,
    output logic           [NF-1:0] unsent
);

  // Fields the scheduler does not read are tied off, so they get no pins.
  tx_cfg_t cfg;
  tx_cfg_t cfg_shadow;

  always_comb begin
    cfg = '0;
    cfg_shadow = '0;
    for (int unsigned f = 0; f < NF; f++) begin
      cfg.func_port[f] = func_port[f];
      cfg.func_weight[f] = func_weight[f];
      cfg_shadow.func_weight[f] = shadow_func_weight[f];
    end
    for (int unsigned c = 0; c < NC; c++) begin
      cfg.class_strict[c] = class_strict[c];
      cfg.class_weight[c] = class_weight[c];
      cfg_shadow.class_weight[c] = shadow_class_weight[c];
    end
  end

  hum_tx_port_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_id    (port_id),
      .cfg        (cfg),
      .cfg_shadow (cfg_shadow),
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

endmodule
