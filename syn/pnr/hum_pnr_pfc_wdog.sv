// PFC and watchdog for layout, with only the configuration fields it reads as ports.
module hum_pnr_pfc_wdog
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned NP = CFG.ports,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NH = CFG.hosts
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION FIELDS
    input  logic [         NP-1:0][NC-1:0]            lossless,
    input  logic [         NP-1:0][NC-1:0][CNT_W-1:0] xoff_thr,
    input  logic [         NP-1:0][NC-1:0][CNT_W-1:0] xon_thr,
    input  logic [WDOG_TICK_W-1:0]                    wdog_tick,
    input  logic [ WDOG_CNT_W-1:0]                    wdog_limit,
    input  logic [ WDOG_CNT_W-1:0]                    wdog_recovery,
    input  logic                                      commit_req,
    output logic                                      commit_ack,

    // OCCUPANCY
    input logic [NP-1:0][NC-1:0][CNT_W-1:0] lossless_used,
    input logic [NP-1:0][NC-1:0][CNT_W-1:0] headroom_used,
    input logic [NP-1:0][NC-1:0]            rep_xoff,
    input logic [NP-1:0][NC-1:0]            rep_hr_charged,

    // PFC REQUESTS
    output logic [NP-1:0][NC-1:0] xoff_req,

    // QUEUE STATE, ENQUEUES AND DEQUEUES
    input logic    [CFG.queues-1:0] q_nonempty,
    input logic                     enq_valid,
    input logic                     enq_ready,
    input qm_enq_t                  enq,
    input logic                     deq_valid,
    input logic                     deq_ready,
    input qm_deq_t                  deq,

    input logic [CFG.functions-1:0] flr,

    // FLUSH
    output logic               flush_valid,
    input  logic               flush_ready,
    output logic [QUEUE_W-1:0] flush_qid,
    input  logic               flush_done_valid,
    input  logic [QUEUE_W-1:0] flush_done_qid,

    // DROP MODE
    output logic [CFG.queues-1:0] wd_drop,
    output logic                  wd_enter,
    output logic                  wd_end,
    output logic [   QUEUE_W-1:0] wd_last_qid,
    output logic [   QUEUE_W-1:0] wd_drop_count,

    // HOST OUTPUTS
    input  logic     [NH-1:0]                        out_stall,
    input  logic     [NH-1:0]                        held_valid,
    input  acct_hr_t [NH-1:0]                        held_hr,
    input  logic     [NH-1:0][          NCELL_W-1:0] held_left,
    input  logic     [NH-1:0][           CELL_W-1:0] held_head,
    input  logic     [NH-1:0][CFG.egress_frames-1:0] hr_entries,
    output logic     [NH-1:0]                        out_drop,
    output logic     [NH-1:0]                        link_drop,
    input  logic     [NH-1:0]                        slot_free_in,
    output logic     [NH-1:0]                        slot_free_out,

    // HEADROOM RETURNS
    input  logic     hr_in_valid,
    input  acct_hr_t hr_in,
    output logic     hr_out_valid,
    output acct_hr_t hr_out,

    output logic [CELL_W:0] hr_early_cells
);

  // Fields the unit does not read are tied off, so they get no pins.
  rx_cfg_t cfg;

  always_comb begin
    cfg = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned c = 0; c < NC; c++) begin
        cfg.lossless[p][c] = lossless[p][c];
        cfg.xoff_thr[p][c] = xoff_thr[p][c];
        cfg.xon_thr[p][c]  = xon_thr[p][c];
      end
    end
    cfg.wdog_tick     = wdog_tick;
    cfg.wdog_limit    = wdog_limit;
    cfg.wdog_recovery = wdog_recovery;
  end

  hum_pfc_wdog #(
      .CFG(CFG)
  ) u_pfc_wdog (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .commit_req      (commit_req),
      .commit_ack      (commit_ack),
      .lossless_used   (lossless_used),
      .headroom_used   (headroom_used),
      .rep_xoff        (rep_xoff),
      .rep_hr_charged  (rep_hr_charged),
      .xoff_req        (xoff_req),
      .q_nonempty      (q_nonempty),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq             (deq),
      .flr             (flr),
      .flush_valid     (flush_valid),
      .flush_ready     (flush_ready),
      .flush_qid       (flush_qid),
      .flush_done_valid(flush_done_valid),
      .flush_done_qid  (flush_done_qid),
      .wd_drop         (wd_drop),
      .wd_enter        (wd_enter),
      .wd_end          (wd_end),
      .wd_last_qid     (wd_last_qid),
      .wd_drop_count   (wd_drop_count),
      .out_stall       (out_stall),
      .held_valid      (held_valid),
      .held_hr         (held_hr),
      .held_left       (held_left),
      .held_head       (held_head),
      .hr_entries      (hr_entries),
      .out_drop        (out_drop),
      .link_drop       (link_drop),
      .slot_free_in    (slot_free_in),
      .slot_free_out   (slot_free_out),
      .hr_in_valid     (hr_in_valid),
      .hr_in           (hr_in),
      .hr_out_valid    (hr_out_valid),
      .hr_out          (hr_out),
      .hr_early_cells  (hr_early_cells)
  );

endmodule
