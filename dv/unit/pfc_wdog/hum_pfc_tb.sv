// PFC and watchdog behind the receive accounts, in the small build with both ports.
module hum_pfc_tb
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = '{
        hosts: HUM_CFG_SMALL.hosts,
        ports: 2,
        funcs_per_host: HUM_CFG_SMALL.funcs_per_host,
        functions: HUM_CFG_SMALL.functions,
        classes: HUM_CFG_SMALL.classes,
        queues: HUM_CFG_SMALL.queues,
        rx_cells: HUM_CFG_SMALL.rx_cells,
        rx_banks: HUM_CFG_SMALL.rx_banks,
        tx_cells: HUM_CFG_SMALL.tx_cells,
        tx_banks: HUM_CFG_SMALL.tx_banks,
        tag_w: HUM_CFG_SMALL.tag_w,
        tag_frac: HUM_CFG_SMALL.tag_frac,
        skid_beats: HUM_CFG_SMALL.skid_beats,
        egress_frames: HUM_CFG_SMALL.egress_frames,
        default_headroom: HUM_CFG_SMALL.default_headroom,
        rep_entries: HUM_CFG_SMALL.rep_entries
    },
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned Q = CFG.queues,
    localparam int unsigned H = CFG.hosts,
    localparam int unsigned E = CFG.egress_frames
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // SETTINGS
    input  logic [          P-1:0][C-1:0]            lossless,
    input  logic [          P-1:0][C-1:0][CNT_W-1:0] xoff_thr,
    input  logic [          P-1:0][C-1:0][CNT_W-1:0] xon_thr,
    input  logic [WDOG_TICK_W-1:0]                   wdog_tick,
    input  logic [ WDOG_CNT_W-1:0]                   wdog_limit,
    input  logic [ WDOG_CNT_W-1:0]                   wdog_recovery,
    input  logic                                     commit_req,
    output logic                                     commit_ack,

    // ACCOUNT OPERATIONS
    input logic               adm_valid,
    input logic               adm_release,
    input logic               adm_hr,
    input logic [ PORT_W-1:0] adm_port,
    input logic [CLASS_W-1:0] adm_class,
    input logic [        1:0] adm_pool,
    input logic [NCELL_W-1:0] adm_cells,
    input logic               rel_valid,
    input logic [ PORT_W-1:0] rel_port,
    input logic [CLASS_W-1:0] rel_class,
    input logic [        1:0] rel_pool,
    input logic [NCELL_W-1:0] rel_cells,
    input logic               rel_stall_out,
    input logic               stall_valid,
    input logic [ PORT_W-1:0] stall_port,
    input logic [CLASS_W-1:0] stall_class,
    input logic [NCELL_W-1:0] stall_cells,
    input logic               hr_valid,
    input logic [ PORT_W-1:0] hr_port,
    input logic [CLASS_W-1:0] hr_class,
    input logic [NCELL_W-1:0] hr_cells,
    input logic               hr_rep,

    // PFC
    input  logic [P-1:0][C-1:0] rep_xoff,
    output logic [P-1:0][C-1:0] xoff_req,

    // QUEUES
    input logic [            Q-1:0] q_nonempty,
    input logic                     deq_valid,
    input logic                     deq_ready,
    input logic [      QUEUE_W-1:0] deq_qid,
    input logic                     deq_discard,
    input logic                     deq_charged,
    input logic                     enq_valid,
    input logic [      QUEUE_W-1:0] enq_qid,
    input logic                     enq_charged,
    input logic [CFG.functions-1:0] flr,

    // FLUSH
    output logic               flush_valid,
    input  logic               flush_ready,
    output logic [QUEUE_W-1:0] flush_qid,
    input  logic               flush_done_valid,
    input  logic [QUEUE_W-1:0] flush_done_qid,

    // DROP MODE
    output logic [      Q-1:0] wd_drop,
    output logic               wd_enter,
    output logic               wd_end,
    output logic [QUEUE_W-1:0] wd_last_qid,
    output logic [QUEUE_W-1:0] wd_drop_count,

    // HOST OUTPUTS
    input  logic [      H-1:0]              out_stall,
    input  logic [      H-1:0]              held_valid,
    input  logic [      H-1:0][ PORT_W-1:0] held_port,
    input  logic [      H-1:0][CLASS_W-1:0] held_class,
    input  logic [      H-1:0][NCELL_W-1:0] held_cells,
    input  logic [      H-1:0]              held_rep,
    input  logic [      H-1:0][NCELL_W-1:0] held_left,
    input  logic [      H-1:0][ CELL_W-1:0] held_head,
    input  logic [      H-1:0][      E-1:0] hr_entries,
    output logic [      H-1:0]              out_drop,
    output logic [      H-1:0]              link_drop,
    output logic [   CELL_W:0]              hr_early_cells,
    input  logic [      H-1:0]              slot_free_in,
    output logic [      H-1:0]              slot_free_out,
    output logic                            hr_out_valid,
    output logic [ PORT_W-1:0]              hr_out_port,
    output logic [CLASS_W-1:0]              hr_out_class,
    output logic [NCELL_W-1:0]              hr_out_cells,
    output logic                            hr_out_rep,

    // REPLICATED HEADROOM CHARGES, AS ADMISSION HOLDS THEM
    input  logic                                 rep_charge_valid,
    input  logic [ PORT_W-1:0]                   rep_charge_port,
    input  logic [CLASS_W-1:0]                   rep_charge_class,
    input  logic [NCELL_W-1:0]                   rep_charge_cells,
    output logic [      P-1:0][C-1:0][CNT_W-1:0] rep_cells,
    output logic                                 rep_wrap
);

  rx_cfg_t cfg;
  acct_copy_t adm;
  acct_copy_t rel;
  acct_hr_t stall;
  acct_hr_t hr_rel;
  acct_hr_t hr_out;
  acct_hr_t [H-1:0] held_hr;
  qm_deq_t deq;
  qm_enq_t enq;
  logic [P-1:0][C-1:0][CNT_W-1:0] lossless_used;
  logic [P-1:0][C-1:0][CNT_W-1:0] port_hr_used;
  logic adm_depth_valid;
  logic [CNT_W-1:0] adm_depth;
  logic [CFG.functions-1:0][CNT_W-1:0] func_min_used;
  logic [CFG.functions-1:0][CNT_W-1:0] func_shared_used;
  logic [CFG.functions-1:0][CNT_W-1:0] func_headroom_used;
  logic [CFG.hosts-1:0][CNT_W-1:0] host_used;
  logic [CNT_W-1:0] shared_total;
  logic [C-1:0][CNT_W-1:0] class_used;
  logic [P-1:0][CNT_W-1:0] port_used;

  always_comb begin
    cfg = rx_cfg_t'(0);
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned c = 0; c < C; c++) begin
        cfg.lossless[p][c] = lossless[p][c];
        cfg.xoff_thr[p][c] = xoff_thr[p][c];
        cfg.xon_thr[p][c]  = xon_thr[p][c];
      end
    end
    cfg.wdog_tick     = wdog_tick;
    cfg.wdog_limit    = wdog_limit;
    cfg.wdog_recovery = wdog_recovery;
  end

  // Accounts of function 0, so only the port and class fields matter here.
  always_comb begin
    adm             = '0;
    adm.port        = adm_port;
    adm.tclass      = adm_class;
    adm.pool        = pool_e'(adm_pool);
    adm.ncells      = adm_cells;
    rel             = '0;
    rel.port        = rel_port;
    rel.tclass      = rel_class;
    rel.pool        = pool_e'(rel_pool);
    rel.ncells      = rel_cells;
    stall           = '{port: stall_port, tclass: stall_class, ncells: stall_cells, rep: 1'b0};
    hr_rel          = '{port: hr_port, tclass: hr_class, ncells: hr_cells, rep: hr_rep};
    deq             = '0;
    deq.qid         = deq_qid;
    deq.discard     = deq_discard;
    deq.pd.hr_frame = deq_charged;
    enq             = '0;
    enq.qid         = enq_qid;
    enq.pd.hr_frame = enq_charged;
    for (int unsigned h = 0; h < H; h++) begin
      held_hr[h] = '{
          port: held_port[h],
          tclass: held_class[h],
          ncells: held_cells[h],
          rep: held_rep[h]
      };
    end
  end

  // Replicated headroom charges per pair, charged by the testbench and returned by
  // the watchdog's replicated returns, which are registered once as admission does.
  // A return beyond the charges is flagged.
  logic     [P-1:0][C-1:0] rep_hr_charged;
  logic                    rep_ret_valid;
  acct_hr_t                rep_ret;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_ret_valid <= 1'b0;
      rep_ret       <= '0;
    end else begin
      rep_ret_valid <= hr_out_valid && hr_out.rep;
      rep_ret       <= hr_out;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_cells <= '0;
      rep_wrap  <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned c = 0; c < C; c++) begin
          logic [CNT_W:0] next;
          next = {1'b0, rep_cells[p][c]};
          if (rep_charge_valid && rep_charge_port == PORT_W'(p) &&
              rep_charge_class == CLASS_W'(c)) begin
            next = next + (CNT_W + 1)'(rep_charge_cells);
          end
          if (rep_ret_valid && rep_ret.port == PORT_W'(p) && rep_ret.tclass == CLASS_W'(c)) begin
            if (next < (CNT_W + 1)'(rep_ret.ncells)) begin
              rep_wrap <= 1'b1;
              next = '0;
            end else begin
              next = next - (CNT_W + 1)'(rep_ret.ncells);
            end
          end
          rep_cells[p][c] <= CNT_W'(next);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned c = 0; c < C; c++) begin
        rep_hr_charged[p][c] = (rep_cells[p][c] != '0);
      end
    end
  end

  assign hr_out_port  = hr_out.port;
  assign hr_out_class = hr_out.tclass;
  assign hr_out_cells = hr_out.ncells;
  assign hr_out_rep   = hr_out.rep;

  hum_acct #(
      .CFG(CFG)
  ) u_acct (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .adm_valid         (adm_valid),
      .adm_release       (adm_release),
      .adm_hr            (adm_hr),
      .adm               (adm),
      .adm_depth_valid   (adm_depth_valid),
      .adm_depth         (adm_depth),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .rel_stall_out     (rel_stall_out),
      .hr_rel_valid      (hr_out_valid && !hr_out.rep),
      .hr_rel            (hr_out),
      .stall_valid       (stall_valid),
      .stall             (stall),
      .func_min_used     (func_min_used),
      .func_shared_used  (func_shared_used),
      .func_headroom_used(func_headroom_used),
      .host_used         (host_used),
      .shared_total      (shared_total),
      .port_hr_used      (port_hr_used),
      .lossless_used     (lossless_used),
      .class_used        (class_used),
      .port_used         (port_used)
  );

  hum_pfc_wdog #(
      .CFG(CFG)
  ) u_pfc_wdog (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .commit_req      (commit_req),
      .commit_ack      (commit_ack),
      .lossless_used   (lossless_used),
      .headroom_used   (port_hr_used),
      .rep_xoff        (rep_xoff),
      .rep_hr_charged  (rep_hr_charged),
      .xoff_req        (xoff_req),
      .q_nonempty      (q_nonempty),
      .enq_valid       (enq_valid),
      .enq_ready       (1'b1),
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
      .hr_in_valid     (hr_valid),
      .hr_in           (hr_rel),
      .hr_out_valid    (hr_out_valid),
      .hr_out          (hr_out),
      .hr_early_cells  (hr_early_cells)
  );

endmodule
