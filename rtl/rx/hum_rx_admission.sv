// Receive admission: unicast copies first, replicated frames through the replication queue.
module hum_rx_admission
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type frm_t = hum_pkg::rx_frame_t,
    parameter type eop_t = hum_pkg::rx_eop_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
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
    input  logic  [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,

    // LOSSLESS REPLICATED FRAMES WAITING
    output logic [CFG.ports-1:0][CFG.classes-1:0] rep_xoff,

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
  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);
  localparam int unsigned QUEUE_IDX_W = $clog2(CFG.queues);
  localparam int unsigned SLACK_W = CNT_W + 3;  // signed room left in a limit
  localparam int unsigned SCALE_W = CNT_W + 4;  // alpha_scale result
  localparam int unsigned PD_SUM_W = CNT_W + 5;  // PDs with the headroom reserve
  localparam int unsigned CHUNK = 32;  // popcount chunk
  localparam int unsigned CHUNKS = (F + CHUNK - 1) / CHUNK;
  localparam int unsigned CHUNK_W = $clog2(CHUNK + 1);

  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [PD_SUM_W-1:0] pd_sum_t;
  typedef logic [F-1:0] bitmap_t;

  typedef enum logic [2:0] {
    OP_COPY    = 3'd0,  // decide one copy
    OP_RELEASE = 3'd1,  // return the charges of a copy dropped at end of frame
    OP_NONE    = 3'd2,  // frame without copies, decided as dropped
    OP_ACCEPT  = 3'd3,  // replicated frame into the replication queue
    OP_FINISH  = 3'd4   // replication entry with no copy left to decide
  } op_e;

  // One slot of the decision pipeline
  typedef struct packed {
    logic               valid;
    op_e                op;
    logic               rep;       // copy of a replicated frame
    logic               first;     // first slot of its replication entry
    logic               last;      // last slot of its replication entry
    logic [FUNC_W-1:0]  func;
    logic [HOST_W-1:0]  host;
    logic [QUEUE_W-1:0] qid;
    logic [CLASS_W-1:0] tclass;
    logic [PORT_W-1:0]  port;
    logic [NCELL_W-1:0] ncells;
    logic [LEN_W-1:0]   len;
    pool_e              pool;      // pool of a released copy
    logic               hr;        // a released copy returns the frame's headroom
    logic [CELL_W-1:0]  chain;     // head cell of a replicated frame
    logic [COPY_W-1:0]  copies;    // copies of a replicated frame
    logic               dead;      // replicated frame dropped at its end
    logic               lossless;  // replicated frame counted as lossless
  } slot_t;

  // Outcome of one slot
  typedef struct packed {
    logic              admit;
    pool_e             pool;
    logic              hr_charge;       // first headroom copy of the frame
    logic              rsv;             // cells reserved for the frame
    logic              lossless;
    logic              refused;         // disabled, in FLR or in watchdog drop mode
    logic              wdog;            // refused in watchdog drop mode
    logic              dec;
    logic              keep;
    logic              frame_end_drop;  // frame ends here with nothing kept
    logic              frame_kept;      // frame goes on to its end
    logic              frame_hr;
    logic [COPY_W-1:0] frame_copies;    // admitted copies so far
  } dcsn_t;

  // Same-counter flags against an older slot
  typedef struct packed {
    logic func;
    logic host;
    logic port_class;
  } match_t;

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


  // The last stages carry whole slots, of which only some fields are still read.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t s1, s2, s3, s4, s5, s6;
  dcsn_t d3, d4, d5, d6;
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
  logic                  rep_alloc;
  bitmap_t               rep_alloc_bitmap;
  rep_rec_t              rep_alloc_rec;
  logic                  rep_end;
  logic                  rep_head_valid;
  rep_rec_t              rep_head_rec;
  logic     [CELL_W-1:0] rep_head_cell;
  logic                  rep_head_dead;
  logic                  rep_head_any;
  logic                  rep_head_single;
  logic     [FUNC_W-1:0] rep_head_func;
  logic                  rep_take;
  logic                  rep_pop;
  logic                  sweep_active;
  logic                  rep_closing;  // an entry completes at stage 4
  rep_rec_t              rep_close_rec;
  logic     [ CNT_W-1:0] rep_cells_used;  // cells of entries not yet complete
  logic     [ REP_W-1:0] rep_count;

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
      .xoff_cells  (cfg.rep_cells >> 1),
      .xoff        (rep_xoff),
      .cells_used  (rep_cells_used),
      .count       (rep_count)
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
  pd_sum_t hr_reserve;

  hum_rx_rep_reserve #(
      .CFG  (CFG),
      .cfg_t(cfg_t)
  ) u_reserve (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .port_hr_used(port_hr_used),
      .charge_valid(s4.valid && d4.hr_charge),
      .charge_cells(s4.ncells),
      .reserve     (hr_reserve)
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
  assign issue_frame = busy && frame_can && !release_req && !commit_req;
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

  assign rep_last = rep_head_dead || rep_head_single || !rep_head_any;
  assign rep_slot = rep_head_valid && !issue_frame && !release_req && !commit_req &&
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
    end else begin
      s0.valid    = rep_finish || rep_copy;
      s0.op       = rep_finish ? OP_FINISH : OP_COPY;
      s0.rep      = 1'b1;
      s0.first    = !rep_started;
      s0.last     = rep_pop;
      s0.func     = rep_head_func;
      s0.tclass   = rep_head_rec.tclass;
      s0.qid      = queue_of(CFG, rep_head_func, rep_head_rec.tclass);
      s0.port     = rep_head_rec.port;
      s0.ncells   = rep_head_rec.ncells;
      s0.len      = rep_head_rec.len;
      s0.chain    = rep_head_cell;
      s0.copies   = rep_head_rec.copies;
      s0.dead     = rep_head_dead;
      s0.lossless = rep_head_rec.lossless;
    end
    s0.host = func_host(CFG, s0.func);
  end

  // Copy credits and open frames
  logic uni_dropped;
  logic rep_dropped;
  logic frame_closed;
  logic end_push;

  assign uni_dropped  = s4.valid && (s4.op == OP_COPY) && !s4.rep && !d4.admit;
  assign rep_dropped  = s4.valid && (s4.op == OP_COPY) && s4.rep && !d4.admit;
  assign frame_closed = s4.valid && d4.frame_end_drop;
  assign rep_closing  = s4.valid && s4.rep && s4.last;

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
  // STAGE 1: ACCOUNT AND CONFIGURATION READS
  // ===========================================================================
  slack_t                             r_min_slack;
  logic    [  CNT_W-1:0]              r_shared_used;
  slack_t                             r_free;
  slack_t                             r_host_slack;
  slack_t                             r_hr_slack;
  logic    [ALPHA_W-1:0]              r_alpha;
  logic                               r_lossless;
  logic                               r_refuse;
  logic                               r_wdog;
  match_t                             r_match_a;  // against the slot one ahead
  match_t                             r_match_b;  // two ahead
  match_t                             r_match_c;  // three ahead
  bitmap_t                            bitmap_1;  // bitmap of a replicated frame by stage
  bitmap_t                            bitmap_2;
  bitmap_t                            bitmap_3;
  bitmap_t                            bitmap_4;
  logic    [ CHUNKS-1:0][CHUNK_W-1:0] r_chunks;  // popcount by chunk

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic match_t match_of(input slot_t young, input slot_t old);
    match_t m;
    m.func = old.valid && (old.op == OP_COPY) && (old.func == young.func);
    m.host = old.valid && (old.op == OP_COPY) && (old.host == young.host);
    m.port_class = old.valid && (old.op == OP_COPY) && (old.port == young.port) &&
        (old.tclass == young.tclass);
    return m;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1 <= s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_frame) bitmap_1 <= remaining;
    bitmap_2 <= bitmap_1;
    bitmap_3 <= bitmap_2;
    bitmap_4 <= bitmap_3;
  end

  always_ff @(posedge clk) begin
    r_min_slack <= slack_t'(cfg.func_min[s1.func]) - slack_t'(func_min_used[s1.func]);
    r_shared_used <= func_shared_used[s1.func];
    r_free <= slack_t'(cfg.shared_size) - slack_t'(shared_total);
    r_host_slack <= slack_t'(cfg.host_quota[s1.host]) - slack_t'(host_used[s1.host]);
    r_hr_slack    <= slack_t'(cfg.headroom[s1.port][s1.tclass]) -
        slack_t'(port_hr_used[s1.port][s1.tclass]);
    r_alpha <= cfg.func_alpha[s1.func];
    r_lossless <= s1.rep ? s1.lossless : cfg.lossless[s1.port][s1.tclass];
    r_refuse <= !cfg.func_enable[s1.func] || flr[FUNC_IDX_W'(s1.func)];
    r_wdog <= wd_drop[QUEUE_IDX_W'(s1.qid)];
    r_match_a <= match_of(s1, s2);
    r_match_b <= match_of(s1, s3);
    r_match_c <= match_of(s1, s4);
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      logic [CHUNK_W-1:0] ones;
      ones = '0;
      for (int unsigned b = 0; b < CHUNK; b++) begin
        if (k * CHUNK + b < F) ones = ones + CHUNK_W'(bitmap_1[k*CHUNK+b]);
      end
      r_chunks[k] <= ones;
    end
  end

  // ===========================================================================
  // STAGE 2: LIMIT CHECKS
  // ===========================================================================
  // Slots two and three ahead are decided, so their charges are added here. The
  // slot one ahead is deciding now, so each check is made both without and with
  // its charge, and stage 3 picks one.
  slack_t              fwd_min;
  slack_t              fwd_shared_func;
  slack_t              fwd_shared_total;
  slack_t              fwd_host;
  slack_t              fwd_hr;
  slack_t              own_cells;
  slack_t              ahead_cells;
  slack_t              free_now;
  slack_t              free_after;
  scale_t              used_now;
  scale_t              used_after;
  scale_t              limit_now;
  scale_t              limit_after;
  logic   [COPY_W-1:0] frame_copies_total;
  logic                c_min_ok;
  logic                c_min_ok_after;
  logic                c_shared_ok;  // one ahead not in SHARED
  logic                c_shared_ok_other;  // one ahead in SHARED for another function
  logic                c_shared_ok_same;  // one ahead in SHARED for this function
  logic                c_host_ok;
  logic                c_host_ok_after;
  logic                c_hr_ok;
  logic                c_hr_ok_after;
  logic   [ CNT_W-1:0] c_need;  // cells to reserve
  logic   [ CNT_W-1:0] c_need_after;  // plus the reservation one ahead
  logic                c_lossless;
  logic                c_refuse;
  logic                c_wdog;
  match_t              c_match_a;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slack_t charge_of(input logic hit, input slot_t slot);
    return hit ? slack_t'(slot.ncells) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CNT_W-1:0] clamp_free(input slack_t free);
    return (free < 0) ? '0 : CNT_W'(free);
  endfunction

  always_comb begin
    fwd_min = charge_of(d4.admit && (d4.pool == POOL_MIN) && r_match_b.func, s4) +
        charge_of(d5.admit && (d5.pool == POOL_MIN) && r_match_c.func, s5);
    fwd_shared_func = charge_of(d4.admit && (d4.pool == POOL_SHARED) && r_match_b.func, s4) +
        charge_of(d5.admit && (d5.pool == POOL_SHARED) && r_match_c.func, s5);
    fwd_shared_total = charge_of(d4.admit && (d4.pool == POOL_SHARED), s4) +
        charge_of(d5.admit && (d5.pool == POOL_SHARED), s5);
    fwd_host = charge_of(d4.admit && r_match_b.host, s4) +
        charge_of(d5.admit && r_match_c.host, s5);
    fwd_hr = charge_of(d4.hr_charge && r_match_b.port_class, s4) +
        charge_of(d5.hr_charge && r_match_c.port_class, s5);
    own_cells = slack_t'(s2.ncells);
    ahead_cells = slack_t'(s3.ncells);

    free_now = r_free - fwd_shared_total;
    free_after = free_now - ahead_cells;
    used_now = scale_t'(r_shared_used) + scale_t'(fwd_shared_func) + scale_t'(s2.ncells);
    used_after = used_now + scale_t'(s3.ncells);
    limit_now = alpha_scale(r_alpha, clamp_free(free_now));
    limit_after = alpha_scale(r_alpha, clamp_free(free_after));

    frame_copies_total = '0;
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      frame_copies_total = frame_copies_total + COPY_W'(r_chunks[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2 <= s1;
    end
  end

  always_ff @(posedge clk) begin
    c_min_ok <= (r_min_slack - fwd_min - own_cells) >= 0;
    c_min_ok_after <= (r_min_slack - fwd_min - own_cells - ahead_cells) >= 0;
    c_shared_ok <= (used_now <= limit_now) && ((free_now - own_cells) >= 0);
    c_shared_ok_other <= (used_now <= limit_after) && ((free_after - own_cells) >= 0);
    c_shared_ok_same <= (used_after <= limit_after) && ((free_after - own_cells) >= 0);
    c_host_ok <= (r_host_slack - fwd_host - own_cells) >= 0;
    c_host_ok_after <= (r_host_slack - fwd_host - own_cells - ahead_cells) >= 0;
    c_hr_ok <= (r_hr_slack - fwd_hr - own_cells) >= 0;
    c_hr_ok_after <= (r_hr_slack - fwd_hr - own_cells - ahead_cells) >= 0;
    c_need <= CNT_W'(s2.ncells);
    c_need_after <= CNT_W'(s2.ncells) + CNT_W'(s3.ncells);
    c_lossless <= r_lossless;
    c_refuse <= r_refuse;
    c_wdog <= r_wdog;
    c_match_a <= r_match_a;
  end

  // ===========================================================================
  // STAGE 3: DECISION
  // ===========================================================================
  logic              rep_any;  // the entry in decision has an admitted copy
  logic              rep_hr;  // the entry holds a headroom charge
  logic [COPY_W-1:0] rep_admitted;
  logic [ REP_W-1:0] rep_entries_now;
  logic [   CNT_W:0] rep_cells_now;
  logic              any_now;
  logic              hr_now;
  logic [COPY_W-1:0] copies_now;
  logic              ahead_min;
  logic              ahead_shared;
  logic              pd_ok;
  logic              pd_free_ok;  // outside the headroom reserve
  logic              cb_ok;
  logic              min_ok;
  logic              shared_ok;
  logic              host_ok;
  logic              hr_ok;
  logic              min_take;
  logic              shared_take;
  logic              hr_take;
  logic              refused;
  logic              swept;
  logic              admit;
  logic              accept;
  logic              entry_room;

  assign any_now = s3.rep && !s3.first && rep_any;
  assign hr_now = s3.rep && !s3.first && rep_hr;
  assign copies_now = (s3.rep && !s3.first) ? rep_admitted : '0;
  assign ahead_min = d4.admit && (d4.pool == POOL_MIN);
  assign ahead_shared = d4.admit && (d4.pool == POOL_SHARED);

  assign pd_ok = d4.admit ? (pd_avail > (pd_pending + 1'b1)) : (pd_avail > pd_pending);
  assign pd_free_ok = pd_sum_t'(pd_avail) >
      (pd_sum_t'(pd_pending) + hr_reserve + pd_sum_t'(d4.admit));
  assign cb_ok = d4.rsv ? (cb_avail >= c_need_after) : (cb_avail >= c_need);

  assign min_ok = (ahead_min && c_match_a.func) ? c_min_ok_after : c_min_ok;
  assign host_ok = (d4.admit && c_match_a.host) ? c_host_ok_after : c_host_ok;
  assign shared_ok = host_ok &&
      (ahead_shared ? (c_match_a.func ? c_shared_ok_same : c_shared_ok_other) : c_shared_ok);
  assign hr_ok = c_lossless &&
      (hr_now || ((d4.hr_charge && c_match_a.port_class) ? c_hr_ok_after : c_hr_ok));

  // Replicated copies passed the reserve when they left the queue, so they need
  // only a free PD here.
  assign min_take = min_ok && (s3.rep ? pd_ok : pd_free_ok);
  assign shared_take = shared_ok && (s3.rep ? pd_ok : pd_free_ok);
  assign hr_take = hr_ok && pd_ok;

  assign swept = sweep_active && s3.rep && (s3.func == sweep_func_q);
  assign refused = c_refuse || c_wdog || swept;
  assign admit = s3.valid && (s3.op == OP_COPY) && !refused && (s3.rep || cb_ok) &&
      (min_take || shared_take || hr_take);

  // Acceptance sees the entries and cells of the acceptance one ahead.
  assign rep_entries_now = rep_count + REP_W'(s4.valid && (s4.op == OP_ACCEPT) && d4.rsv);
  assign rep_cells_now = (CNT_W + 1)'(rep_cells_used) + (CNT_W + 1)'(s3.ncells) +
      ((s4.valid && (s4.op == OP_ACCEPT) && d4.rsv) ? (CNT_W + 1)'(s4.ncells) : '0);
  assign entry_room = (32'(rep_entries_now) < CFG.rep_entries) &&
      (rep_cells_now <= (CNT_W + 1)'(cfg.rep_cells)) &&
      (c_lossless || ((CNT_W + 1)'(rep_entries_now) < (CNT_W + 1)'(cfg.rep_lossy)));
  assign accept = s3.valid && (s3.op == OP_ACCEPT) && entry_room && cb_ok;

  always_comb begin
    d3 = '0;
    d3.admit = admit;
    d3.pool = min_take ? POOL_MIN : (shared_take ? POOL_SHARED : POOL_HEADROOM);
    if (s3.op == OP_RELEASE) d3.pool = s3.pool;
    d3.hr_charge = admit && !min_take && !shared_take && !hr_now;
    d3.lossless = c_lossless;
    d3.refused = (s3.op == OP_COPY) && refused;
    d3.wdog = (s3.op == OP_COPY) && c_wdog && !c_refuse && !swept;
    d3.frame_hr = hr_now || d3.hr_charge;
    d3.frame_copies = copies_now + COPY_W'(admit);
    if (s3.valid) begin
      case (s3.op)
        OP_NONE: begin
          d3.dec = 1'b1;
          d3.frame_end_drop = 1'b1;
        end
        OP_ACCEPT: begin
          d3.rsv = accept;
          d3.dec = 1'b1;
          d3.keep = accept;
          d3.frame_end_drop = !accept;
          d3.frame_kept = accept;
        end
        OP_COPY: begin
          if (!s3.rep) begin
            d3.rsv = admit;
            d3.dec = 1'b1;
            d3.keep = admit;
            d3.frame_end_drop = !admit;
            d3.frame_kept = admit;
          end
        end
        default: begin
          d3.frame_hr = hr_now;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3           <= '0;
      rep_any      <= 1'b0;
      rep_hr       <= 1'b0;
      rep_admitted <= '0;
    end else begin
      s3 <= s2;
      if (s2.op == OP_ACCEPT) s3.copies <= frame_copies_total;
      if (s3.valid && s3.rep) begin
        rep_any      <= any_now || admit;
        rep_hr       <= d3.frame_hr;
        rep_admitted <= d3.frame_copies;
      end
    end
  end

  // ===========================================================================
  // STAGE 4: ACCOUNT OPERATION, RESERVATION AND DECISION TO INGRESS
  // ===========================================================================
  logic [COPY_W-1:0] refused_copies;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4 <= '0;
      d4 <= '0;
      s5 <= '0;
      d5 <= '0;
    end else begin
      s4 <= s3;
      d4 <= s3.valid ? d3 : '0;
      s5 <= s4;
      d5 <= d4;
    end
  end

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

  // Replication entries
  assign rep_alloc = s4.valid && (s4.op == OP_ACCEPT) && d4.rsv;
  assign rep_alloc_bitmap = bitmap_4;
  assign rep_close_rec = '{
          port: s4.port,
          tclass: s4.tclass,
          len: s4.len,
          ncells: s4.ncells,
          copies: s4.copies,
          lossless: s4.lossless
      };

  assign rep_alloc_rec = '{
          port: s4.port,
          tclass: s4.tclass,
          len: s4.len,
          ncells: s4.ncells,
          copies: s4.copies,
          lossless: d4.lossless
      };

  // Copies that were refused or swept end in one report when the entry completes.
  logic end_in_ready;
  logic [END_W-1:0] end_count;

  typedef struct packed {
    end_t copy;
    hr_t  hr;
  } end_rec_t;

  end_rec_t end_in;
  end_rec_t end_out;

  assign refused_copies = s4.copies - d4.frame_copies;
  assign end_push = rep_closing && !s4.dead && (refused_copies != '0);

  always_comb begin
    end_in             = '0;
    end_in.copy.head   = s4.chain;
    end_in.copy.ncells = s4.ncells;
    end_in.copy.copies = s4.copies;
    end_in.copy.count  = refused_copies;
    end_in.copy.hr     = d4.frame_hr;
    end_in.hr.port     = s4.port;
    end_in.hr.tclass   = s4.tclass;
    end_in.hr.ncells   = s4.ncells;
  end

  hum_fifo #(
      .DEPTH (END_DEPTH),
      .data_t(end_rec_t)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_in_ready),
      .in_data  (end_in),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (end_out),
      .count    (end_count)
  );

  assign end_copy = end_out.copy;
  assign end_hr   = end_out.hr;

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

  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (end_valid && !end_ready) |=> (end_valid && $stable(
      end_copy
  )));

  a_eop_room :
  assert property (@(posedge clk) disable iff (!rst_n) eop_valid |-> eop_in_ready);

  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_in_ready);

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> (32'(pend_count) < PEND_DEPTH));

  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready);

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

  // A replicated copy left the queue against free PDs outside the reserve, so it
  // never finds the PDs gone.
  a_rep_copy_has_pd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3.valid && s3.rep && (s3.op == OP_COPY)) |-> pd_ok);

  a_refused_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_closing |-> (d4.frame_copies <= s4.copies));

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
