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


  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    pool_e              pool;
    logic               ecn;
  } pend_t;

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tclass;
    logic [LEN_W-1:0]   len;
    logic [NCELL_W-1:0] ncells;
    logic               hr;
    logic               rep;
  } frame_rec_t;


  typedef hum_rx_adm_pkg::adm_slot_t slot_t;
  typedef hum_rx_adm_pkg::adm_dcsn_t dcsn_t;
  bitmap_t bitmap_4;

  // The last stages carry whole slots, of which only some fields are still read.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t s1, s2, s3, s4, s5, s6;
  dcsn_t d4, d5, d6;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // END OF FRAME QUEUES
  // ===========================================================================
  logic                      eop_out_valid;
  logic                      eop_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  eop_t                      eop_head;  // written count is for ingress
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      rec_push;
  logic                      rec_in_ready;
  frame_rec_t                rec_in;
  logic                      rec_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  frame_rec_t                rec_head;  // class is implied by the queue
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      frame_finish;
  logic                      pend_push;
  pend_t                     pend_in;
  logic                      pend_out_valid;
  logic                      pend_pop;
  pend_t                     pend_head;
  logic       [  PEND_W-1:0] pend_count;
  logic       [FRAMES_W-1:0] eop_count;
  logic       [FRAMES_W-1:0] rec_count;

  hum_fifo #(
      .DEPTH (FRAMES),
      .data_t(eop_t)
  ) u_eop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eop_valid),
      .in_ready (eop_in_ready),
      .in_data  (eop),
      .out_valid(eop_out_valid),
      .out_ready(frame_finish),
      .out_data (eop_head),
      .count    (eop_count)
  );

  hum_fifo #(
      .DEPTH (FRAMES),
      .data_t(frame_rec_t)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_push),
      .in_ready (rec_in_ready),
      .in_data  (rec_in),
      .out_valid(rec_out_valid),
      .out_ready(frame_finish),
      .out_data (rec_head),
      .count    (rec_count)
  );

  hum_rx_adm_copyq #(
      .DEPTH(PEND_DEPTH),
      .WIDTH($bits(pend_t))
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_push),
      .in_data  (pend_in),
      .out_valid(pend_out_valid),
      .out_ready(pend_pop),
      .out_data (pend_head),
      .count    (pend_count)
  );

  // ===========================================================================
  // REPLICATION QUEUE
  // ===========================================================================
  logic                                      rep_alloc;
  bitmap_t                                   rep_alloc_bitmap;
  rep_rec_t                                  rep_alloc_rec;
  logic                                      rep_end;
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
  // ENQUEUE AND RELEASE AT END OF FRAME
  // ===========================================================================
  logic                 frame_ready;
  logic                 uni_ready;
  logic                 uni_enq_valid;
  logic                 release_req;
  logic                 enq_take;
  logic                 uni_enq_take;
  logic                 enq_take_rep;
  logic                 rep_enq_push;
  enq_t                 rep_enq_in;
  logic [REP_ENQ_W-1:0] rep_enq_count;
  enq_t                 uni_enq;

  assign frame_ready   = eop_out_valid && rec_out_valid;
  assign uni_ready     = frame_ready && !rec_head.rep;
  assign uni_enq_valid = uni_ready && !eop_head.drop && pend_out_valid;
  assign release_req   = uni_ready && eop_head.drop && pend_out_valid;
  assign enq_take      = uni_enq_take || enq_take_rep;
  assign rep_end       = frame_ready && rec_head.rep;

  // Releases always win the issue slot, so a request is taken at once
  assign pend_pop      = uni_enq_take || release_req;
  assign frame_finish  = pend_pop || rep_end;

  always_comb begin
    uni_enq             = '0;
    uni_enq.qid         = pend_head.qid;
    uni_enq.pd.head     = eop_head.head;
    uni_enq.pd.len      = rec_head.len;
    uni_enq.pd.port     = rec_head.port;
    uni_enq.pd.pool     = pend_head.pool;
    uni_enq.pd.hr_frame = rec_head.hr;
    uni_enq.pd.ecn      = pend_head.ecn;
    uni_enq.pd.copies   = COPY_W'(1);
  end

  hum_rx_rep_enq #(
      .DEPTH(REP_ENQ_DEPTH),
      .enq_t(enq_t)
  ) u_enq (
      .clk      (clk),
      .rst_n    (rst_n),
      .uni_valid(uni_enq_valid),
      .uni      (uni_enq),
      .uni_take (uni_enq_take),
      .rep_push (rep_enq_push),
      .rep_in   (rep_enq_in),
      .rep_take (enq_take_rep),
      .rep_count(rep_enq_count),
      .enq_valid(enq_valid),
      .enq_ready(enq_ready),
      .enq      (enq)
  );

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
  // STAGE 0: SLOT SELECTION
  // ===========================================================================
  logic                    busy;
  logic                    frame_bad;
  bitmap_t                 remaining;
  logic    [   PORT_W-1:0] frame_port;
  logic    [  CLASS_W-1:0] frame_class;
  logic    [    LEN_W-1:0] frame_len;
  logic    [  NCELL_W-1:0] frame_ncells;
  bitmap_t                 prefix;
  bitmap_t                 first_bit;
  bitmap_t                 remaining_next;
  logic    [   FUNC_W-1:0] next_func;
  bitmap_t                 load_bitmap;
  logic                    frame_multi;
  logic                    frame_can;
  logic                    accept_held;
  logic                    issue_frame;
  logic                    issue_copy;  // unicast copy
  logic                    load;
  logic    [   PEND_W-1:0] credits_used;  // copies issued and not yet dropped or popped
  logic                    credit_ok;
  logic    [ FRAMES_W-1:0] frames_open;
  logic    [REP_ENQ_W-1:0] rep_credits;  // replicated copies issued and not yet enqueued
  logic    [    END_W-1:0] end_credits;  // entry ends issued and not yet sent
  logic    [    CNT_W-1:0] pd_pending;  // admitted copies not yet enqueued or released
  logic                    rep_started;  // the head entry has issued a copy
  logic                    rep_slot;
  logic                    rep_finish;
  logic                    rep_copy;
  logic                    rep_last;
  logic                    rep_pd_ok;
  logic    [          2:0] copies_ahead;
  logic                    rep_free;  // stage 0 left to the replication head
  logic                    replay_valid;
  slot_t                   replay_slot;
  logic                    replay_room;
  logic                    replay_take;
  logic                    rewind;
  slot_t                   head_slot;
  slot_t                   s0;

  // Lowest function of the loaded frame, by prefix OR
  always_comb begin
    prefix = remaining;
    for (int unsigned span = 1; span < CFG.functions; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    first_bit = remaining & ~(prefix << 1);
    remaining_next = remaining & ~first_bit;
    next_func = '0;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      if (first_bit[f]) next_func = next_func | FUNC_W'(f);
    end
  end

  // Loaded frames take the slot in one cycle each, after the releases. While an
  // FLR sweep runs, replicated frames are accepted at most every other cycle, so
  // that the sweep gets the bitmap RAM's write port at least half the time.
  assign accept_held = sweep_active && s1.valid && (s1.op == OP_ACCEPT);
  assign frame_multi = (remaining_next != '0);
  assign credit_ok   = (32'(credits_used) < PEND_DEPTH);
  assign frame_can   = frame_bad || (frame_multi ? !accept_held : credit_ok);
  assign issue_frame = busy && frame_can && !release_req && !commit_req && !stat_hold;
  assign issue_copy  = issue_frame && !frame_bad && !frame_multi;
  assign frm_ready   = (!busy || issue_frame) && (32'(frames_open) < FRAMES);
  assign load        = frm_valid && frm_ready;
  assign load_bitmap = frm.bitmap[CFG.functions-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      frame_bad <= 1'b0;
      remaining <= '0;
    end else if (load) begin
      busy      <= 1'b1;
      frame_bad <= frm.bad || (load_bitmap == '0);
      remaining <= load_bitmap;
    end else if (issue_frame) begin
      busy      <= 1'b0;
      remaining <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      frame_port   <= frm.port;
      frame_class  <= frm.tclass;
      frame_len    <= frm.len;
      frame_ncells <= frm.ncells;
    end
  end

  // Replication head. A copy goes out only while the free PDs outside the
  // headroom reserve cover it and every copy ahead of it, so the head waits
  // instead of being refused. The test is registered for timing, so it counts the
  // copies in stages 1 to 4 and one more for the slot now at stage 0.
  always_comb begin
    copies_ahead = 3'(s1.valid && (s1.op == OP_COPY)) + 3'(s2.valid && (s2.op == OP_COPY)) +
        3'(s3.valid && (s3.op == OP_COPY)) + 3'(s4.valid && (s4.op == OP_COPY));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pd_ok <= 1'b0;
    end else begin
      rep_pd_ok <= pd_sum_t'(pd_avail) >
          (pd_sum_t'(pd_pending) + hr_reserve + pd_sum_t'(copies_ahead) + pd_sum_t'(1));
    end
  end

  // Copies sent back by a wait at stage 3 are issued again before the queue head
  // moves on. They keep the credits they took at their first issue.
  assign rep_free = !issue_frame && !release_req && !commit_req && !stat_hold;
  assign replay_take = rep_free && replay_valid &&
      ((replay_slot.op == OP_FINISH) || replay_slot.swept || rep_pd_ok);

  assign rep_last = rep_head_dead || rep_head_single || !rep_head_any;
  assign rep_slot = rep_head_valid && rep_free && !replay_valid && replay_room &&
      (!rep_last || (32'(end_credits) < END_DEPTH));
  assign rep_finish = rep_slot && (rep_head_dead || !rep_head_any);
  assign rep_copy = rep_slot && !rep_head_dead && rep_head_any && rep_pd_ok &&
      (32'(rep_credits) < REP_ENQ_DEPTH);
  assign rep_take = rep_copy;
  assign rep_pop = rep_finish || (rep_copy && rep_head_single);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_started <= 1'b0;
    end else if (rep_pop) begin
      rep_started <= 1'b0;
    end else if (rep_copy) begin
      rep_started <= 1'b1;
    end
  end

  always_comb begin
    s0 = '0;
    if (release_req) begin
      s0.valid  = 1'b1;
      s0.op     = OP_RELEASE;
      s0.func   = queue_func(CFG, pend_head.qid);
      s0.tclass = queue_class(CFG, pend_head.qid);
      s0.qid    = pend_head.qid;
      s0.port   = rec_head.port;
      s0.ncells = rec_head.ncells;
      s0.len    = rec_head.len;
      s0.pool   = pend_head.pool;
      s0.hr     = rec_head.hr;
      s0.host   = func_host(CFG, s0.func);
    end else if (issue_frame) begin
      s0.valid  = 1'b1;
      s0.op     = frame_bad ? OP_NONE : (frame_multi ? OP_ACCEPT : OP_COPY);
      s0.first  = 1'b1;
      s0.last   = 1'b1;
      s0.func   = next_func;
      s0.tclass = frame_class;
      s0.qid    = queue_of(CFG, next_func, frame_class);
      s0.port   = frame_port;
      s0.ncells = frame_ncells;
      s0.len    = frame_len;
      s0.host   = func_host(CFG, next_func);
    end else if (replay_take) begin
      s0 = replay_slot;
    end else begin
      s0 = head_slot;
    end
  end

  always_comb begin
    head_slot          = '0;
    head_slot.valid    = rep_finish || rep_copy;
    head_slot.op       = rep_finish ? OP_FINISH : OP_COPY;
    head_slot.rep      = 1'b1;
    head_slot.first    = !rep_started;
    head_slot.last     = rep_pop;
    head_slot.func     = rep_head_func;
    head_slot.host     = func_host(CFG, rep_head_func);
    head_slot.tclass   = rep_head_rec.tclass;
    head_slot.qid      = queue_of(CFG, rep_head_func, rep_head_rec.tclass);
    head_slot.port     = rep_head_rec.port;
    head_slot.ncells   = rep_head_rec.ncells;
    head_slot.len      = rep_head_rec.len;
    head_slot.chain    = rep_head_cell;
    head_slot.copies   = rep_head_rec.copies;
    head_slot.dead     = rep_head_dead;
    head_slot.lossless = rep_head_rec.lossless;
  end

  hum_rx_rep_replay #(
      .slot_t(slot_t),
      .DEPTH (4)
  ) u_replay (
      .clk         (clk),
      .rst_n       (rst_n),
      .new_valid   (head_slot.valid),
      .new_slot    (head_slot),
      .room        (replay_room),
      .replay_take (replay_take),
      .replay_valid(replay_valid),
      .replay_slot (replay_slot),
      .retire      (s3.valid && s3.rep && !rewind),
      .rewind      (rewind),
      .sweep_start (flr_sweep_valid && !sweep_active),
      .sweep_func  (flr_sweep_func)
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
      rep_credits <= rep_credits + REP_ENQ_W'(rep_copy) - REP_ENQ_W'(rep_dropped) -
          REP_ENQ_W'(enq_take_rep);
      end_credits <= end_credits + END_W'(rep_pop) - END_W'(rep_closing && !end_push) -
          END_W'(end_valid && end_ready);
    end
  end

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
      .func_min_used   (func_min_used),
      .func_shared_used(func_shared_used),
      .host_used       (host_used),
      .shared_total    (shared_total),
      .reclaim_cells   (reclaim_cells),
      .port_hr_used    (port_hr_used),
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
  logic ecn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6 <= '0;
      d6 <= '0;
    end else begin
      s6 <= s5;
      d6 <= d5;
    end
  end

  assign ecn = d6.admit && !d6.lossless && cfg.ecn_enable[s6.tclass] &&
      (acct_depth > cfg.ecn_thr[s6.tclass]);

  assign pend_push = s6.valid && d6.admit && !s6.rep;
  assign pend_in = '{qid: s6.qid, pool: d6.pool, ecn: ecn};

  assign rep_enq_push = s6.valid && d6.admit && s6.rep;

  always_comb begin
    rep_enq_in             = '0;
    rep_enq_in.qid         = s6.qid;
    rep_enq_in.pd.head     = s6.chain;
    rep_enq_in.pd.len      = s6.len;
    rep_enq_in.pd.port     = s6.port;
    rep_enq_in.pd.pool     = d6.pool;
    rep_enq_in.pd.hr_frame = d6.frame_hr;
    rep_enq_in.pd.ecn      = ecn;
    rep_enq_in.pd.copies   = s6.copies;
  end

  assign rec_push = s6.valid && d6.frame_kept;
  assign rec_in = '{
          port: s6.port,
          tclass: s6.tclass,
          len: s6.len,
          ncells: s6.ncells,
          hr: d6.frame_hr,
          rep: (s6.op == OP_ACCEPT)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ev_valid <= 1'b0;
    end else begin
      rx_ev_valid <= s6.valid && ((s6.op == OP_COPY) || ((s6.op == OP_ACCEPT) && !d6.keep));
    end
  end

  always_ff @(posedge clk) begin
    rx_ev.whole  <= (s6.op == OP_ACCEPT);
    rx_ev.count  <= (s6.op == OP_ACCEPT) ? s6.copies : COPY_W'(1);
    rx_ev.func   <= s6.func;
    rx_ev.tclass <= s6.tclass;
    rx_ev.port   <= s6.port;
    rx_ev.len    <= s6.len;
    if (d6.admit) rx_ev.kind <= ecn ? EV_MARK : EV_ADMIT;
    else if (d6.wdog) rx_ev.kind <= EV_DROP_WDOG;
    else if (d6.lossless && !d6.refused) rx_ev.kind <= EV_DROP_LOSSLESS;
    else rx_ev.kind <= EV_DROP_LOSSY;
  end

  // ===========================================================================
  // CONFIGURATION COMMIT
  // ===========================================================================
  // Slots stop at stage 0 while a commit is requested, and the acknowledge
  // waits until no slot is between its reads and its decision.
  assign commit_ack = commit_req &&
      !(s1.valid && (s1.op != OP_RELEASE)) &&
      !(s2.valid && (s2.op != OP_RELEASE)) &&
      !(s3.valid && (s3.op != OP_RELEASE));

`ifndef SYNTHESIS
  // ASSERTIONS
  a_frm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frm_valid && !frm_ready) |=> (frm_valid && $stable(
      frm
  )));

  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> (enq_valid && $stable(
      enq
  )));

  a_eop_room :
  assert property (@(posedge clk) disable iff (!rst_n) eop_valid |-> eop_in_ready);

  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_in_ready);

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> (32'(pend_count) < PEND_DEPTH));

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(credits_used) <= PEND_DEPTH) && (32'(rep_credits) <= REP_ENQ_DEPTH) &&
      (32'(end_credits) <= END_DEPTH) && (32'(end_count) <= 32'(end_credits)) &&
      (32'(rep_enq_count) <= 32'(rep_credits)));

  a_frames_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(frames_open) <= FRAMES);

  a_frame_queues_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(rec_count) <= 32'(frames_open)) && (32'(eop_count) <= 32'(frames_open)));

  a_pd_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pend_pop || enq_take) |-> ((pd_pending != '0) || (s4.valid && d4.admit)));

  a_depth_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      acct_depth_valid == (s6.valid && (d6.admit || (s6.op == OP_RELEASE))));

  a_release_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s0.valid && (s0.op == OP_RELEASE)) |-> (frame_ready && eop_head.drop));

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
