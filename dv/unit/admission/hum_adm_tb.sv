// Admission and receive accounts of the small build, with the configuration in plain ports.
module hum_adm_tb
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned F = CFG.functions,
    localparam int unsigned H = CFG.hosts,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned C = CFG.classes,
    localparam int unsigned Q = CFG.queues
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // CONFIGURATION
    input  logic [          F-1:0]                         func_enable,
    input  logic [          F-1:0][  CNT_W-1:0]            func_min,
    input  logic [          F-1:0][ALPHA_W-1:0]            func_alpha,
    input  logic [      CNT_W-1:0]                         shared_size,
    input  logic [          H-1:0][  CNT_W-1:0]            host_quota,
    input  logic [          P-1:0][      C-1:0]            lossless,
    input  logic [          P-1:0][      C-1:0][CNT_W-1:0] headroom,
    input  logic [          C-1:0]                         ecn_enable,
    input  logic [          C-1:0][  CNT_W-1:0]            ecn_thr,
    input  logic [          F-1:0]                         flr,
    input  logic [          Q-1:0]                         wd_drop,
    input  logic [          H-1:0]                         link_drop,
    input  logic [      CNT_W-1:0]                         rep_lossy,
    input  logic [      CNT_W-1:0]                         rep_xoff_level,
    input  logic [      CNT_W-1:0]                         rep_cells,
    input  logic [WDOG_TICK_W-1:0]                         wdog_tick,
    input  logic                                           flr_sweep_valid,
    input  logic [     FUNC_W-1:0]                         flr_sweep_func,
    output logic                                           flr_sweep_done,
    output logic [          P-1:0][      C-1:0]            rep_xoff,
    output logic [          P-1:0][      C-1:0]            rep_hr_charged,
    input  logic                                           commit_req,
    output logic                                           commit_ack,

    // INGRESS SIDE
    input  logic               frm_valid,
    output logic               frm_ready,
    input  logic [      F-1:0] frm_bitmap,
    input  logic [ PORT_W-1:0] frm_port,
    input  logic [CLASS_W-1:0] frm_class,
    input  logic [  LEN_W-1:0] frm_len,
    input  logic               frm_bad,
    output logic               dec_valid,
    output logic               dec_keep,
    input  logic               eop_valid,
    input  logic [ CELL_W-1:0] eop_head,
    input  logic               eop_drop,

    // CELL BUFFER AND QUEUE MANAGER STAND-INS
    input  logic [  CNT_W-1:0] cb_avail,
    input  logic [  CNT_W-1:0] reclaim_cells,
    input  logic [  CNT_W-1:0] hr_early_cells,
    output logic               rsv_valid,
    output logic [NCELL_W-1:0] rsv_cells,
    input  logic [  CNT_W-1:0] pd_avail,
    output logic               enq_valid,
    input  logic               enq_ready,
    output logic [QUEUE_W-1:0] enq_qid,
    output logic [ CELL_W-1:0] enq_head,
    output logic [  LEN_W-1:0] enq_len,
    output logic [ PORT_W-1:0] enq_port,
    output logic [        1:0] enq_pool,
    output logic               enq_hr_frame,
    output logic               enq_lossless,
    output logic               enq_ecn,
    output logic [ COPY_W-1:0] enq_copies,

    // REFUSED COPIES OF REPLICATED FRAMES
    output logic               end_valid,
    input  logic               end_ready,
    output logic [ CELL_W-1:0] end_head,
    output logic [NCELL_W-1:0] end_ncells,
    output logic [ COPY_W-1:0] end_copies,
    output logic [ COPY_W-1:0] end_count,
    output logic               end_hr,
    output logic [ PORT_W-1:0] end_port,
    output logic [CLASS_W-1:0] end_class,

    // READ SIDE STAND-IN
    input logic               rel_valid,
    input logic [ FUNC_W-1:0] rel_func,
    input logic [CLASS_W-1:0] rel_class,
    input logic [ PORT_W-1:0] rel_port,
    input logic [        1:0] rel_pool,
    input logic [NCELL_W-1:0] rel_ncells,
    input logic               rel_rep,        // copy of a replicated frame
    input logic               hr_rel_valid,
    input logic [ PORT_W-1:0] hr_rel_port,
    input logic [CLASS_W-1:0] hr_rel_class,
    input logic [NCELL_W-1:0] hr_rel_ncells,
    input logic               hr_rel_rep,     // frame with a replicated headroom charge

    // EVENTS
    output logic              ev_valid,
    output logic [       2:0] ev_kind,
    output logic [FUNC_W-1:0] ev_func,
    output logic [COPY_W-1:0] ev_count
);

  rx_cfg_t                                      cfg;
  rx_frame_t                                    frm;
  rx_eop_t                                      eop;
  qm_enq_t                                      enq;
  acct_copy_t                                   acct;
  acct_copy_t                                   rel;
  acct_hr_t                                     hr_rel;
  rx_event_t                                    rx_ev;
  qm_deq_t                                      pd_deq;
  logic                                         rx_ev_valid;
  logic                                         acct_valid;
  logic                                         acct_release;
  logic                                         acct_hr;
  logic                                         acct_depth_valid;
  logic       [CNT_W-1:0]                       acct_depth;
  cb_copy_t                                     end_copy;
  acct_hr_t                                     end_rec;

  logic       [    F-1:0][CNT_W-1:0]            func_min_used;
  logic       [    F-1:0][CNT_W-1:0]            func_shared_used;
  logic       [    F-1:0][CNT_W-1:0]            func_headroom_used;
  logic       [    H-1:0][CNT_W-1:0]            host_used;
  logic       [CNT_W-1:0]                       shared_total;
  logic       [    P-1:0][    C-1:0][CNT_W-1:0] port_hr_used;
  logic       [    P-1:0][    C-1:0][CNT_W-1:0] lossless_used;
  logic       [    C-1:0][CNT_W-1:0]            class_used;
  logic       [    P-1:0][CNT_W-1:0]            port_used;

  // CONFIGURATION
  always_comb begin
    cfg = '0;
    for (int unsigned f = 0; f < F; f++) begin
      cfg.func_enable[f] = func_enable[f];
      cfg.func_min[f]    = func_min[f];
      cfg.func_alpha[f]  = func_alpha[f];
    end
    cfg.shared_size = shared_size;
    for (int unsigned h = 0; h < H; h++) cfg.host_quota[h] = host_quota[h];
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned c = 0; c < C; c++) begin
        cfg.lossless[p][c] = lossless[p][c];
        cfg.headroom[p][c] = headroom[p][c];
      end
    end
    for (int unsigned c = 0; c < C; c++) begin
      cfg.ecn_enable[c] = ecn_enable[c];
      cfg.ecn_thr[c]    = ecn_thr[c];
    end
    cfg.rep_lossy = rep_lossy;
    cfg.rep_xoff  = rep_xoff_level;
    cfg.rep_cells = rep_cells;
    cfg.wdog_tick = wdog_tick;
  end

  // RECORDS
  always_comb begin
    frm = '0;
    frm.bitmap[F-1:0] = frm_bitmap;
    frm.port = frm_port;
    frm.tclass = frm_class;
    frm.len = frm_len;
    frm.ncells = cells_of_len(frm_len);
    frm.bad = frm_bad;
    eop = '0;
    eop.head = eop_head;
    eop.drop = eop_drop;
    rel = '{
        func: rel_func,
        tclass: rel_class,
        port: rel_port,
        pool: pool_e'(rel_pool),
        ncells: rel_ncells
    };
    hr_rel = '{port: hr_rel_port, tclass: hr_rel_class, ncells: hr_rel_ncells, rep: hr_rel_rep};
    // The read side stand-in dequeues each copy's PD as it releases the copy
    pd_deq = '0;
    pd_deq.qid = queue_of(CFG, rel_func, rel_class);
    pd_deq.pd.port = rel_port;
    pd_deq.pd.pool = pool_e'(rel_pool);
    pd_deq.pd.copies = rel_rep ? COPY_W'(2) : COPY_W'(1);
  end

  assign enq_qid      = enq.qid;
  assign enq_head     = enq.pd.head;
  assign enq_len      = enq.pd.len;
  assign enq_port     = enq.pd.port;
  assign enq_pool     = enq.pd.pool;
  assign enq_hr_frame = enq.pd.hr_frame;
  assign enq_lossless = enq.pd.lossless;
  assign enq_ecn      = enq.pd.ecn;
  assign enq_copies   = enq.pd.copies;
  assign ev_valid     = rx_ev_valid;
  assign ev_kind      = rx_ev.kind;
  assign ev_func      = rx_ev.func;
  assign ev_count     = rx_ev.count;
  assign end_head     = end_copy.head;
  assign end_ncells   = end_copy.ncells;
  assign end_copies   = end_copy.copies;
  assign end_count    = end_copy.count;
  assign end_hr       = end_copy.hr;
  assign end_port     = end_rec.port;
  assign end_class    = end_rec.tclass;


  hum_rx_admission #(
      .CFG(CFG)
  ) u_adm (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .commit_req      (commit_req),
      .commit_ack      (commit_ack),
      .flr             (flr),
      .wd_drop         (wd_drop),
      .link_drop       (link_drop),
      .flr_sweep_valid (flr_sweep_valid),
      .flr_sweep_func  (flr_sweep_func),
      .flr_sweep_done  (flr_sweep_done),
      .stat_hold       (1'b0),
      .frm_valid       (frm_valid),
      .frm_ready       (frm_ready),
      .frm             (frm),
      .dec_valid       (dec_valid),
      .dec_keep        (dec_keep),
      .eop_valid       (eop_valid),
      .eop             (eop),
      .cb_avail        (cb_avail),
      .rsv_valid       (rsv_valid),
      .rsv_cells       (rsv_cells),
      .end_valid       (end_valid),
      .end_ready       (end_ready),
      .end_copy        (end_copy),
      .end_hr          (end_rec),
      .pd_avail        (pd_avail),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .pd_deq_valid    (rel_valid),
      .pd_deq          (pd_deq),
      .acct_valid      (acct_valid),
      .acct_release    (acct_release),
      .acct_hr         (acct_hr),
      .acct            (acct),
      .acct_depth_valid(acct_depth_valid),
      .acct_depth      (acct_depth),
      .func_min_used   (func_min_used),
      .func_shared_used(func_shared_used),
      .host_used       (host_used),
      .shared_total    (shared_total),
      .reclaim_cells   (reclaim_cells),
      .hr_early_cells  (hr_early_cells),
      .port_hr_used    (port_hr_used),
      .hr_rel_valid    (hr_rel_valid),
      .hr_rel          (hr_rel),
      .rep_xoff        (rep_xoff),
      .rep_hr_charged  (rep_hr_charged),
      .rx_ev_valid     (rx_ev_valid),
      .rx_ev           (rx_ev)
  );

  hum_acct #(
      .CFG(CFG)
  ) u_acct (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .adm_valid         (acct_valid),
      .adm_release       (acct_release),
      .adm_hr            (acct_hr),
      .adm               (acct),
      .adm_depth_valid   (acct_depth_valid),
      .adm_depth         (acct_depth),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .rel_stall_out     (1'b0),
      .hr_rel_valid      (hr_rel_valid && !hr_rel_rep),
      .hr_rel            (hr_rel),
      .stall_valid       (1'b0),
      .stall             ('0),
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

  // ACCOUNT CHECK
  // The compared counters move on every cycle, so a run visits each of them.
  localparam int unsigned FUNC_IDX_W = $clog2(F);
  localparam int unsigned HOST_IDX_W = (H > 1) ? $clog2(H) : 1;
  localparam int unsigned PORT_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned CLASS_IDX_W = $clog2(C);

  logic [ FUNC_IDX_W-1:0] watch_func;
  logic [ HOST_IDX_W-1:0] watch_host;
  logic [ PORT_IDX_W-1:0] watch_port;
  logic [CLASS_IDX_W-1:0] watch_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_func  <= '0;
      watch_host  <= '0;
      watch_port  <= '0;
      watch_class <= '0;
    end else begin
      watch_func  <= (32'(watch_func) == F - 1) ? '0 : watch_func + 1'b1;
      watch_host  <= (32'(watch_host) == H - 1) ? '0 : watch_host + 1'b1;
      watch_port  <= (32'(watch_port) == P - 1) ? '0 : watch_port + 1'b1;
      watch_class <= (32'(watch_class) == C - 1) ? '0 : watch_class + 1'b1;
    end
  end

  hum_acct_check #(
      .CFG(CFG)
  ) u_acct_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .watch_func        (watch_func),
      .watch_host        (watch_host),
      .watch_port        (watch_port),
      .watch_class       (watch_class),
      .adm_valid         (acct_valid),
      .adm_release       (acct_release),
      .adm_hr            (acct_hr),
      .adm               (acct),
      .adm_depth_valid   (acct_depth_valid),
      .adm_depth         (acct_depth),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .hr_rel_valid      (hr_rel_valid && !hr_rel_rep),
      .hr_rel            (hr_rel),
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

endmodule
