// Receive admission: unicast copies first, replicated frames through the replication queue.
module hum_rx_admission
  import hum_pkg::*;
  import hum_rx_adm_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type frm_t = hum_pkg::rx_frame_t,
    parameter type eop_t = hum_pkg::rx_eop_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type deq_t = hum_pkg::qm_deq_t,
    parameter type copy_t = hum_pkg::acct_copy_t,
    parameter type end_t = hum_pkg::cb_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    parameter type rep_rec_t = hum_pkg::rx_rep_rec_t,
    parameter type ev_t = hum_pkg::rx_event_t,
    parameter type cfg_t = hum_pkg::rx_cfg_t
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Admission reads the buffer fields of the configuration only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     commit_req,
    output logic                     commit_ack,
    input  logic [CFG.functions-1:0] flr,
    input  logic [   CFG.queues-1:0] wd_drop,
    input  logic [    CFG.hosts-1:0] link_drop,        // host links in drop mode
    input  logic                     flr_sweep_valid,
    input  logic [       FUNC_W-1:0] flr_sweep_func,
    output logic                     flr_sweep_done,
    input  logic                     stat_hold,        // skip one decision slot

    // INGRESS
    input  logic frm_valid,
    output logic frm_ready,
    input  frm_t frm,
    output logic dec_valid,
    output logic dec_keep,
    input  logic eop_valid,
    input  eop_t eop,

    // CELL BUFFER
    input  logic [  CNT_W-1:0] cb_avail,
    output logic               rsv_valid,
    output logic [NCELL_W-1:0] rsv_cells,

    // REFUSED COPIES OF REPLICATED FRAMES, TO THE READ ENGINE
    output logic end_valid,
    input  logic end_ready,
    output end_t end_copy,
    output hr_t  end_hr,

    // QUEUE MANAGER
    input  logic [CNT_W-1:0] pd_avail,
    output logic             enq_valid,
    input  logic             enq_ready,
    output enq_t             enq,
    // Dequeues and flushes, for the PDs held by headroom copies
    input  logic             pd_deq_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  deq_t             pd_deq,
    /* verilator lint_on UNUSEDSIGNAL */

    // ACCOUNTS
    output logic                                                  acct_valid,
    output logic                                                  acct_release,
    output logic                                                  acct_hr,
    output copy_t                                                 acct,
    input  logic                                                  acct_depth_valid,
    input  logic  [        CNT_W-1:0]                             acct_depth,
    input  logic  [CFG.functions-1:0][      CNT_W-1:0]            func_min_used,
    input  logic  [CFG.functions-1:0][      CNT_W-1:0]            func_shared_used,
    input  logic  [    CFG.hosts-1:0][      CNT_W-1:0]            host_used,
    input  logic  [        CNT_W-1:0]                             shared_total,
    input  logic  [        CNT_W-1:0]                             reclaim_cells,
    input  logic  [        CNT_W-1:0]                             hr_early_cells,
    input  logic  [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,
    input  logic                                                  hr_rel_valid,
    input  hr_t                                                   hr_rel,

    // LOSSLESS REPLICATED FRAMES WAITING OR HELD
    output logic [CFG.ports-1:0][CFG.classes-1:0] rep_xoff,
    output logic [CFG.ports-1:0][CFG.classes-1:0] rep_hr_charged,

    // EVENTS
    output logic rx_ev_valid,
    output ev_t  rx_ev
);

  // SIZES
  localparam int unsigned F = CFG.functions;
  localparam int unsigned FRAMES = 2 * CFG.skid_beats;  // frames between frm and their end
  localparam int unsigned FRAMES_W = $clog2(FRAMES + 1);
  localparam int unsigned PEND_DEPTH = 2 ** $clog2(CFG.functions + 8);
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH + 4);
  localparam int unsigned REP_ENQ_DEPTH = 8;  // decided copies waiting for the enqueue port
  localparam int unsigned REP_ENQ_W = $clog2(REP_ENQ_DEPTH + 1);
  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned END_W = $clog2(END_DEPTH + 1);
  localparam int unsigned REP_W = $clog2(CFG.rep_entries + 1);
  localparam int unsigned PD_SUM_W = ADM_PD_SUM_W;

  typedef logic [PD_SUM_W-1:0] pd_sum_t;
  typedef logic [F-1:0] bitmap_t;


  typedef hum_rx_adm_pkg::adm_slot_t slot_t;
  typedef hum_rx_adm_pkg::adm_dcsn_t dcsn_t;
  typedef hum_rx_adm_pkg::adm_pend_t pend_t;
  typedef hum_rx_adm_pkg::adm_frame_t frame_rec_t;
  bitmap_t bitmap_4;

  // The last stages carry whole slots, of which only some fields are still read.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t s1, s2, s3, s4, s5;
  dcsn_t d4, d5;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // END OF FRAME
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  eop_t                       eop_head;  // written count is for ingress
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       rec_push;
  frame_rec_t                 rec_in;
  logic                       pend_push;
  pend_t                      pend_in;
  logic                       rep_enq_push;
  enq_t                       rep_enq_in;
  logic                       rep_end;
  logic                       release_req;
  slot_t                      release_slot;
  logic                       pend_pop;
  logic                       frame_finish;
  logic                       enq_take;
  logic                       enq_take_rep;
  logic       [   PEND_W-1:0] pend_count;
  logic       [ FRAMES_W-1:0] eop_count;
  logic       [ FRAMES_W-1:0] rec_count;
  logic       [REP_ENQ_W-1:0] rep_enq_count;

  hum_rx_adm_eop #(
      .CFG          (CFG),
      .eop_t        (eop_t),
      .enq_t        (enq_t),
      .slot_t       (slot_t),
      .pend_t       (pend_t),
      .frame_t      (frame_rec_t),
      .FRAMES       (FRAMES),
      .PEND_DEPTH   (PEND_DEPTH),
      .REP_ENQ_DEPTH(REP_ENQ_DEPTH)
  ) u_eop (
      .clk          (clk),
      .rst_n        (rst_n),
      .eop_valid    (eop_valid),
      .eop          (eop),
      .rec_push     (rec_push),
      .rec_in       (rec_in),
      .pend_push    (pend_push),
      .pend_in      (pend_in),
      .rep_enq_push (rep_enq_push),
      .rep_enq_in   (rep_enq_in),
      .eop_head     (eop_head),
      .rep_end      (rep_end),
      .release_req  (release_req),
      .release_slot (release_slot),
      .pend_pop     (pend_pop),
      .frame_finish (frame_finish),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq          (enq),
      .enq_take     (enq_take),
      .enq_take_rep (enq_take_rep),
      .eop_count    (eop_count),
      .rec_count    (rec_count),
      .pend_count   (pend_count),
      .rep_enq_count(rep_enq_count)
  );

  // ===========================================================================
  // ===========================================================================
  // REPLICATION QUEUE
  // ===========================================================================
  logic                                      rep_alloc;
  bitmap_t                                   rep_alloc_bitmap;
  rep_rec_t                                  rep_alloc_rec;
  logic                                      rep_head_valid;
  rep_rec_t                                  rep_head_rec;
  logic     [   CELL_W-1:0]                  rep_head_cell;
  logic                                      rep_head_dead;
  logic                                      rep_head_any;
  logic                                      rep_head_single;
  logic     [   FUNC_W-1:0]                  rep_head_func;
  logic                                      rep_take;
  logic                                      rep_pop;
  logic                                      sweep_active;
  logic                                      rep_closing;  // an entry completes at stage 4
  rep_rec_t                                  rep_close_rec;
  logic     [    CNT_W-1:0]                  rep_cells_used;  // cells of entries not yet complete
  logic     [    REP_W-1:0]                  rep_count;

  logic     [CFG.ports-1:0][CFG.classes-1:0] lossless_pairs;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < CFG.classes; c++) lossless_pairs[p][c] = cfg.lossless[p][c];
    end
  end

  hum_rx_rep_queue #(
      .CFG  (CFG),
      .rec_t(rep_rec_t)
  ) u_rep_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (rep_alloc),
      .alloc_bitmap(rep_alloc_bitmap),
      .alloc_rec   (rep_alloc_rec),
      .end_valid   (rep_end),
      .end_head    (eop_head.head),
      .end_drop    (eop_head.drop),
      .head_valid  (rep_head_valid),
      .head_rec    (rep_head_rec),
      .head_cell   (rep_head_cell),
      .head_dead   (rep_head_dead),
      .head_any    (rep_head_any),
      .head_single (rep_head_single),
      .head_func   (rep_head_func),
      .head_take   (rep_take),
      .head_pop    (rep_pop),
      .sweep_valid (flr_sweep_valid),
      .sweep_func  (flr_sweep_func),
      .sweep_done  (flr_sweep_done),
      .sweep_active(sweep_active),
      .close_valid (rep_closing),
      .close_rec   (rep_close_rec),
      .xoff_level  (cfg.rep_xoff),
      .cells_limit (cfg.rep_cells),
      .lossless    (lossless_pairs),
      .xoff        (rep_xoff),
      .cells_used  (rep_cells_used),
      .count       (rep_count)
  );

  // Replicated headroom charges, each pair within its share
  logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] rep_hr_cells;

  hum_rx_rep_hold #(
      .CFG (CFG),
      .hr_t(hr_t)
  ) u_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .charge_valid(s4.valid && d4.rep_hr_charge),
      .charge_port (s4.port),
      .charge_class(s4.tclass),
      .charge_cells(s4.ncells),
      .hr_rel_valid(hr_rel_valid),
      .hr_rel      (hr_rel),
      .held        (rep_hr_charged),
      .held_cells  (rep_hr_cells)
  );

  // Function of the running sweep, for copies already past the queue
  logic [FUNC_W-1:0] sweep_func_q;

  always_ff @(posedge clk) begin
    if (flr_sweep_valid && !sweep_active) sweep_func_q <= flr_sweep_func;
  end

  // ===========================================================================
  // ===========================================================================
  // HEADROOM RESERVE OF PDS
  // ===========================================================================
  pd_sum_t                                             hr_reserve;
  logic    [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] rep_hr_held;

  hum_rx_rep_reserve #(
      .CFG  (CFG),
      .cfg_t(cfg_t)
  ) u_reserve (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .take_valid(s4.valid && (s4.op == OP_COPY) && d4.admit && (d4.pool == POOL_HEADROOM)),
      .take_rep  (s4.rep),
      .take_port (s4.port),
      .take_class(s4.tclass),
      .give_valid(s3.valid && (s3.op == OP_RELEASE) && (s3.pool == POOL_HEADROOM)),
      .give_port (s3.port),
      .give_class(s3.tclass),
      .deq_valid (pd_deq_valid && (pd_deq.pd.pool == POOL_HEADROOM)),
      .deq_rep   (pd_deq.pd.copies > COPY_W'(1)),
      .deq_port  (pd_deq.pd.port),
      .deq_class (queue_class(CFG, pd_deq.qid)),
      .reserve   (hr_reserve),
      .rep_held  (rep_hr_held)
  );

  // ===========================================================================
  // READ ALLOWANCE OF REPLICATED COPIES
  // ===========================================================================
  logic read_room;

  hum_rx_adm_credit u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .unicast_valid(s4.valid && (s4.op == OP_COPY) && !s4.rep && d4.admit),
      .unicast_cells(s4.ncells),
      .flush_valid  (pd_deq_valid && pd_deq.discard),
      .copy_valid   (rep_take),
      .copy_cells   (rep_head_rec.ncells),
      .copy_ok      (read_room)
  );

  // ===========================================================================
  // STAGE 0: SLOT SELECTION
  // ===========================================================================
  logic                    load;
  logic                    issue_frame;
  logic                    issue_copy;  // unicast copy
  bitmap_t                 remaining;
  logic    [   PEND_W-1:0] credits_used;  // copies issued and not yet dropped or popped
  logic    [ FRAMES_W-1:0] frames_open;
  logic    [REP_ENQ_W-1:0] rep_credits;  // replicated copies issued and not yet enqueued
  logic    [    END_W-1:0] end_credits;  // entry ends issued and not yet sent
  logic    [    CNT_W-1:0] pd_pending;  // admitted copies not yet enqueued or released
  logic                    rewind;
  slot_t                   s0;

  logic issue_hold;  // a commit is asked for or settling

  hum_rx_adm_issue #(
      .CFG   (CFG),
      .frm_t (frm_t),
      .slot_t(slot_t),
      .rec_t (rep_rec_t)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_req (release_req),
      .release_slot(release_slot),
      .commit_req  (issue_hold),
      .stat_hold   (stat_hold),
      .credit_ok   (32'(credits_used) < PEND_DEPTH),
      .frame_room  (32'(frames_open) < FRAMES),
      .enq_room    (32'(rep_credits) < REP_ENQ_DEPTH),
      .end_room    (32'(end_credits) < END_DEPTH),
      .read_room   (read_room),
      .frm_valid   (frm_valid),
      .frm_ready   (frm_ready),
      .frm         (frm),
      .load        (load),
      .issue_frame (issue_frame),
      .issue_copy  (issue_copy),
      .remaining   (remaining),
      .head_valid  (rep_head_valid),
      .head_rec    (rep_head_rec),
      .head_cell   (rep_head_cell),
      .head_dead   (rep_head_dead),
      .head_any    (rep_head_any),
      .head_single (rep_head_single),
      .head_func   (rep_head_func),
      .sweep_valid (flr_sweep_valid),
      .sweep_func  (flr_sweep_func),
      .sweep_active(sweep_active),
      .head_take   (rep_take),
      .head_pop    (rep_pop),
      .pd_avail    (pd_avail),
      .pd_pending  (pd_pending),
      .hr_reserve  (hr_reserve),
      .s1          (s1),
      .s2          (s2),
      .s3          (s3),
      .s4          (s4),
      .rewind      (rewind),
      .s0          (s0)
  );

  // Copy credits and open frames
  logic uni_dropped;
  logic rep_dropped;
  logic frame_closed;
  logic end_push;
  logic [END_W-1:0] end_count;

  assign uni_dropped  = s4.valid && (s4.op == OP_COPY) && !s4.rep && !d4.admit;
  assign rep_dropped  = s4.valid && (s4.op == OP_COPY) && s4.rep && !d4.admit;
  assign frame_closed = s4.valid && d4.frame_end_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
      frames_open  <= '0;
      rep_credits  <= '0;
      end_credits  <= '0;
    end else begin
      credits_used <= credits_used + PEND_W'(issue_copy) - PEND_W'(uni_dropped) - PEND_W'(pend_pop);
      frames_open <= frames_open + FRAMES_W'(load) - FRAMES_W'(frame_closed) -
          FRAMES_W'(frame_finish);
      rep_credits <= rep_credits + REP_ENQ_W'(rep_take) - REP_ENQ_W'(rep_dropped) -
          REP_ENQ_W'(enq_take_rep);
      end_credits <= end_credits + END_W'(rep_pop) - END_W'(rep_closing && !end_push) -
          END_W'(end_valid && end_ready);
    end
  end

  // ===========================================================================
  // POOL SUMS
  // ===========================================================================
  logic signed [CNT_W+2:0] shared_room;
  logic        [CNT_W+4:0] keep_cells;

  hum_rx_adm_reserve #(
      .CFG  (CFG),
      .cfg_t(cfg_t),
      .hr_t (hr_t)
  ) u_sums (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .func_min_used(func_min_used),
      .port_hr_used (port_hr_used),
      .hr_rel_valid (hr_rel_valid),
      .hr_rel       (hr_rel),
      .drop_hr_valid(acct_valid && acct_release && acct_hr),
      .drop_hr_cells(acct.ncells),
      .shared_room  (shared_room),
      .keep_cells   (keep_cells)
  );

  // ===========================================================================
  // STAGES 1 TO 3: READS, LIMIT CHECKS AND DECISION
  // ===========================================================================
  hum_rx_adm_decide #(
      .CFG   (CFG),
      .slot_t(slot_t),
      .dcsn_t(dcsn_t),
      .cfg_t (cfg_t)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .flr             (flr),
      .wd_drop         (wd_drop),
      .link_drop       (link_drop),
      .func_min_used   (func_min_used),
      .func_shared_used(func_shared_used),
      .host_used       (host_used),
      .shared_total    (shared_total),
      .reclaim_cells   (reclaim_cells),
      .hr_early_cells  (hr_early_cells),
      .port_hr_used    (port_hr_used),
      .shared_room     (shared_room),
      .keep_cells      (keep_cells),
      .cb_avail        (cb_avail),
      .pd_avail        (pd_avail),
      .pd_pending      (pd_pending),
      .hr_reserve      (hr_reserve),
      .rep_count       (rep_count),
      .rep_cells_used  (rep_cells_used),
      .sweep_active    (sweep_active),
      .sweep_func_q    (sweep_func_q),
      .s0              (s0),
      .bitmap_load     (issue_frame),
      .bitmap_0        (remaining),
      .s1              (s1),
      .s2              (s2),
      .s3              (s3),
      .s4              (s4),
      .s5              (s5),
      .d4              (d4),
      .d5              (d5),
      .bitmap_4        (bitmap_4),
      .rep_hr_held     (rep_hr_held),
      .rep_hr_cells    (rep_hr_cells),
      .rewind          (rewind)
  );

  // ===========================================================================
  // STAGE 4: ACCOUNT OPERATION, RESERVATION AND DECISION TO INGRESS
  // ===========================================================================
  assign acct_valid = s4.valid && (d4.admit || (s4.op == OP_RELEASE));
  assign acct_release = (s4.op == OP_RELEASE);
  assign acct_hr = (s4.op == OP_RELEASE) ? s4.hr : d4.hr_charge;

  always_comb begin
    acct        = '0;
    acct.func   = s4.func;
    acct.tclass = s4.tclass;
    acct.port   = s4.port;
    acct.pool   = d4.pool;
    acct.ncells = s4.ncells;
  end

  assign rsv_valid = s4.valid && d4.rsv;
  assign rsv_cells = s4.ncells;
  assign dec_valid = s4.valid && d4.dec;
  assign dec_keep  = d4.keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_pending <= '0;
    end else begin
      pd_pending <= pd_pending + CNT_W'(s4.valid && d4.admit) - CNT_W'(enq_take) -
          CNT_W'(release_req);
    end
  end

  // Replication entries and the report of their refused copies
  hum_rx_rep_close #(
      .CFG   (CFG),
      .slot_t(slot_t),
      .dcsn_t(dcsn_t),
      .rec_t (rep_rec_t),
      .end_t (end_t),
      .hr_t  (hr_t),
      .DEPTH (END_DEPTH)
  ) u_close (
      .clk         (clk),
      .rst_n       (rst_n),
      .s4          (s4),
      .d4          (d4),
      .bitmap_4    (bitmap_4),
      .flr         (flr),
      .alloc_valid (rep_alloc),
      .alloc_bitmap(rep_alloc_bitmap),
      .alloc_rec   (rep_alloc_rec),
      .close_valid (rep_closing),
      .close_rec   (rep_close_rec),
      .end_push    (end_push),
      .end_valid   (end_valid),
      .end_ready   (end_ready),
      .end_copy    (end_copy),
      .end_hr      (end_hr),
      .end_count   (end_count)
  );

  // ===========================================================================
  // STAGE 6: MARKING, PENDING COPIES AND EVENTS
  // ===========================================================================
  hum_rx_adm_mark #(
      .slot_t (slot_t),
      .dcsn_t (dcsn_t),
      .pend_t (pend_t),
      .frame_t(frame_rec_t),
      .enq_t  (enq_t),
      .ev_t   (ev_t),
      .cfg_t  (cfg_t)
  ) u_mark (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .s5              (s5),
      .d5              (d5),
      .acct_depth_valid(acct_depth_valid),
      .acct_depth      (acct_depth),
      .pend_push       (pend_push),
      .pend_in         (pend_in),
      .rep_enq_push    (rep_enq_push),
      .rep_enq_in      (rep_enq_in),
      .rec_push        (rec_push),
      .rec_in          (rec_in),
      .rx_ev_valid     (rx_ev_valid),
      .rx_ev           (rx_ev)
  );

  // ===========================================================================
  // ===========================================================================
  // CONFIGURATION COMMIT
  // ===========================================================================
  // Slots stop at stage 0 while a commit is requested, and the acknowledge
  // waits until no slot is between its reads and its decision. They stay stopped
  // for a few cycles after it, until the MIN excess has been summed with the new
  // MIN values.
  localparam int unsigned SETTLE = 6;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  logic [SETTLE_W-1:0] settle_q;

  assign commit_ack = commit_req && (settle_q == '0) &&
      !(s1.valid && (s1.op != OP_RELEASE)) &&
      !(s2.valid && (s2.op != OP_RELEASE)) &&
      !(s3.valid && (s3.op != OP_RELEASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= '0;
    else if (commit_ack) settle_q <= SETTLE_W'(SETTLE);
    else if (settle_q != '0) settle_q <= settle_q - 1'b1;
  end

  assign issue_hold = commit_req || (settle_q != '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  a_frm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frm_valid && !frm_ready) |=> (frm_valid && $stable(
      frm
  )));

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(credits_used) <= PEND_DEPTH) && (32'(rep_credits) <= REP_ENQ_DEPTH) &&
      (32'(end_credits) <= END_DEPTH) && (32'(end_count) <= 32'(end_credits)) &&
      (32'(rep_enq_count) <= 32'(rep_credits)) && (32'(pend_count) <= 32'(credits_used)));

  a_frames_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(frames_open) <= FRAMES);

  a_frame_queues_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(rec_count) <= 32'(frames_open)) && (32'(eop_count) <= 32'(frames_open)));

  a_pd_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pend_pop || enq_take) |-> ((pd_pending != '0) || (s4.valid && d4.admit)));

  a_release_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s0.valid && (s0.op == OP_RELEASE)) |-> (release_req && eop_head.drop));

  a_charge_is_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acct_valid && !acct_release) |-> (s4.op == OP_COPY));

  // Per-entry checks at stage 4: copies in strictly rising function order, so no
  // copy is decided twice, and every entry opens and closes once.
  logic              chk_started;
  logic [FUNC_W-1:0] chk_last_func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_started   <= 1'b0;
      chk_last_func <= '0;
    end else if (s4.valid && s4.rep) begin
      chk_started   <= !s4.last;
      chk_last_func <= s4.func;
    end
  end

  a_copy_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && s4.rep && (s4.op == OP_COPY) && !s4.first) |->
      (chk_started && (s4.func > chk_last_func)));

  a_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && s4.rep && s4.first) |-> !chk_started);

  a_unicast_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && !s4.rep && (s4.op == OP_COPY)) |-> (s4.first && s4.last));
`endif

endmodule
