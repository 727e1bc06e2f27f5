// Receive admission: one copy decision per cycle and the enqueue of copies at end of frame.
module hum_rx_admission
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type frm_t = hum_pkg::rx_frame_t,
    parameter type eop_t = hum_pkg::rx_eop_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type copy_t = hum_pkg::acct_copy_t,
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

    // EVENTS
    output logic rx_ev_valid,
    output ev_t  rx_ev
);

  // SIZES
  localparam int unsigned FRAMES = 2 * CFG.skid_beats;  // frames between frm and their end
  localparam int unsigned FRAMES_W = $clog2(FRAMES + 1);
  localparam int unsigned PEND_DEPTH = 2 ** $clog2(CFG.functions + 8);
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH + 4);
  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);
  localparam int unsigned QUEUE_IDX_W = $clog2(CFG.queues);
  localparam int unsigned SLACK_W = CNT_W + 3;  // signed room left in a limit
  localparam int unsigned SCALE_W = CNT_W + 4;  // alpha_scale result

  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [SCALE_W-1:0] scale_t;

  typedef enum logic [1:0] {
    OP_COPY    = 2'd0,  // decide one copy
    OP_RELEASE = 2'd1,  // return the charges of a copy dropped at end of frame
    OP_NONE    = 2'd2   // frame without copies, decided as dropped
  } op_e;

  // One slot of the decision pipeline
  typedef struct packed {
    logic               valid;
    op_e                op;
    logic               first;   // first copy of its frame
    logic               last;    // last copy of its frame
    logic [FUNC_W-1:0]  func;
    logic [HOST_W-1:0]  host;
    logic [QUEUE_W-1:0] qid;
    logic [CLASS_W-1:0] tclass;
    logic [PORT_W-1:0]  port;
    logic [NCELL_W-1:0] ncells;
    logic [LEN_W-1:0]   len;
    pool_e              pool;    // pool of a released copy
    logic               hr;      // a released copy returns the frame's headroom
  } slot_t;

  // Outcome of one slot
  typedef struct packed {
    logic              admit;
    pool_e             pool;
    logic              hr_charge;       // first headroom copy of the frame
    logic              rsv;             // first admitted copy of the frame
    logic              lossless;
    logic              refused;         // disabled, in FLR or in watchdog drop mode
    logic              dec;
    logic              keep;
    logic              frame_end_drop;  // frame ends here with no copy admitted
    logic              frame_kept;      // last copy of a frame with admitted copies
    logic              frame_hr;
    logic [COPY_W-1:0] frame_copies;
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
    logic [COPY_W-1:0]  copies;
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
  // ENQUEUE AND RELEASE AT END OF FRAME
  // ===========================================================================
  logic              frame_ready;
  logic              release_req;
  logic              enq_take;
  logic [COPY_W-1:0] copy_index;
  logic              last_pend;

  assign frame_ready  = eop_out_valid && rec_out_valid;
  assign last_pend    = (copy_index == rec_head.copies - 1'b1);
  assign enq_valid    = frame_ready && !eop_head.drop && pend_out_valid;
  assign release_req  = frame_ready && eop_head.drop && pend_out_valid;
  assign enq_take     = enq_valid && enq_ready;

  // Releases always win the issue slot, so a request is taken at once
  assign pend_pop     = enq_take || release_req;
  assign frame_finish = pend_pop && last_pend;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_index <= '0;
    end else if (pend_pop) begin
      copy_index <= last_pend ? '0 : copy_index + 1'b1;
    end
  end

  always_comb begin
    enq             = '0;
    enq.qid         = pend_head.qid;
    enq.pd.head     = eop_head.head;
    enq.pd.len      = rec_head.len;
    enq.pd.port     = rec_head.port;
    enq.pd.pool     = pend_head.pool;
    enq.pd.hr_frame = rec_head.hr;
    enq.pd.ecn      = pend_head.ecn;
    enq.pd.copies   = rec_head.copies;
  end

  // ===========================================================================
  // STAGE 0: COPY SELECTION
  // ===========================================================================
  logic                      busy;
  logic                      frame_bad;
  logic                      frame_first;
  logic  [CFG.functions-1:0] remaining;
  logic  [       PORT_W-1:0] frame_port;
  logic  [      CLASS_W-1:0] frame_class;
  logic  [        LEN_W-1:0] frame_len;
  logic  [      NCELL_W-1:0] frame_ncells;
  logic  [CFG.functions-1:0] prefix;
  logic  [CFG.functions-1:0] first_bit;
  logic  [CFG.functions-1:0] remaining_next;
  logic  [       FUNC_W-1:0] next_func;
  logic  [CFG.functions-1:0] load_bitmap;
  logic                      issue_copy;
  logic                      issue_none;
  logic                      frame_done;
  logic                      load;
  logic  [       PEND_W-1:0] credits_used;  // copies issued and not yet dropped or popped
  logic                      credit_ok;
  logic  [     FRAMES_W-1:0] frames_open;
  slot_t                     s0;

  // Lowest remaining function, by prefix OR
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

  assign credit_ok   = (32'(credits_used) < PEND_DEPTH);
  assign issue_copy  = busy && !frame_bad && !release_req && !commit_req && credit_ok;
  assign issue_none  = busy && frame_bad && !release_req && !commit_req;
  assign frame_done  = issue_none || (issue_copy && (remaining_next == '0));
  assign frm_ready   = (!busy || frame_done) && (32'(frames_open) < FRAMES);
  assign load        = frm_valid && frm_ready;
  assign load_bitmap = frm.bitmap[CFG.functions-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      frame_bad   <= 1'b0;
      frame_first <= 1'b0;
      remaining   <= '0;
    end else if (load) begin
      busy        <= 1'b1;
      frame_bad   <= frm.bad || (load_bitmap == '0);
      frame_first <= 1'b1;
      remaining   <= load_bitmap;
    end else if (frame_done) begin
      busy      <= 1'b0;
      remaining <= '0;
    end else if (issue_copy) begin
      frame_first <= 1'b0;
      remaining   <= remaining_next;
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
      s0.hr     = rec_head.hr && last_pend;
    end else begin
      s0.valid  = issue_copy || issue_none;
      s0.op     = issue_none ? OP_NONE : OP_COPY;
      s0.first  = frame_first;
      s0.last   = frame_done;
      s0.func   = next_func;
      s0.tclass = frame_class;
      s0.qid    = queue_of(CFG, next_func, frame_class);
      s0.port   = frame_port;
      s0.ncells = frame_ncells;
      s0.len    = frame_len;
      s0.pool   = POOL_MIN;
    end
    s0.host = func_host(CFG, s0.func);
  end

  // Copy credits and open frames
  logic copy_dropped;
  logic frame_closed;

  assign copy_dropped = s4.valid && (s4.op == OP_COPY) && !d4.admit;
  assign frame_closed = s4.valid && d4.frame_end_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
      frames_open  <= '0;
    end else begin
      credits_used <= credits_used + PEND_W'(issue_copy) - PEND_W'(copy_dropped) -
          PEND_W'(pend_pop);
      frames_open <= frames_open + FRAMES_W'(load) - FRAMES_W'(frame_closed) -
          FRAMES_W'(frame_finish);
    end
  end

  // ===========================================================================
  // STAGE 1: ACCOUNT AND CONFIGURATION READS
  // ===========================================================================
  slack_t               r_min_slack;
  logic   [  CNT_W-1:0] r_shared_used;
  slack_t               r_free;
  slack_t               r_host_slack;
  slack_t               r_hr_slack;
  logic   [ALPHA_W-1:0] r_alpha;
  logic                 r_lossless;
  logic                 r_refuse;
  match_t               r_match_a;  // against the slot one ahead
  match_t               r_match_b;  // two ahead
  match_t               r_match_c;  // three ahead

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
    r_min_slack <= slack_t'(cfg.func_min[s1.func]) - slack_t'(func_min_used[s1.func]);
    r_shared_used <= func_shared_used[s1.func];
    r_free <= slack_t'(cfg.shared_size) - slack_t'(shared_total);
    r_host_slack <= slack_t'(cfg.host_quota[s1.host]) - slack_t'(host_used[s1.host]);
    r_hr_slack    <= slack_t'(cfg.headroom[s1.port][s1.tclass]) -
        slack_t'(port_hr_used[s1.port][s1.tclass]);
    r_alpha <= cfg.func_alpha[s1.func];
    r_lossless <= cfg.lossless[s1.port][s1.tclass];
    r_refuse      <= !cfg.func_enable[s1.func] || flr[FUNC_IDX_W'(s1.func)] ||
        wd_drop[QUEUE_IDX_W'(s1.qid)];
    r_match_a <= match_of(s1, s2);
    r_match_b <= match_of(s1, s3);
    r_match_c <= match_of(s1, s4);
  end

  // ===========================================================================
  // STAGE 2: LIMIT CHECKS
  // ===========================================================================
  // Slots two and three ahead are decided, so their charges are added here. The
  // slot one ahead is deciding now, so each check is made both without and with
  // its charge, and stage 3 picks one.
  slack_t             fwd_min;
  slack_t             fwd_shared_func;
  slack_t             fwd_shared_total;
  slack_t             fwd_host;
  slack_t             fwd_hr;
  slack_t             own_cells;
  slack_t             ahead_cells;
  slack_t             free_now;
  slack_t             free_after;
  scale_t             used_now;
  scale_t             used_after;
  scale_t             limit_now;
  scale_t             limit_after;
  logic               c_min_ok;
  logic               c_min_ok_after;
  logic               c_shared_ok;  // one ahead not in SHARED
  logic               c_shared_ok_other;  // one ahead in SHARED for another function
  logic               c_shared_ok_same;  // one ahead in SHARED for this function
  logic               c_host_ok;
  logic               c_host_ok_after;
  logic               c_hr_ok;
  logic               c_hr_ok_after;
  logic   [CNT_W-1:0] c_need;  // cells to reserve
  logic   [CNT_W-1:0] c_need_after;  // plus the reservation one ahead
  logic               c_lossless;
  logic               c_refuse;
  match_t             c_match_a;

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
    c_match_a <= r_match_a;
  end

  // ===========================================================================
  // STAGE 3: DECISION
  // ===========================================================================
  logic              frame_any;  // a copy of the frame in decision was admitted
  logic              frame_hr;  // the frame holds a headroom charge
  logic [COPY_W-1:0] frame_copies;
  logic [ CNT_W-1:0] pd_pending;  // admitted copies not yet enqueued or released
  logic              any_now;
  logic              hr_now;
  logic [COPY_W-1:0] copies_now;
  logic              ahead_min;
  logic              ahead_shared;
  logic              pd_ok;
  logic              cb_ok;
  logic              resource_ok;
  logic              min_ok;
  logic              shared_ok;
  logic              host_ok;
  logic              hr_ok;
  logic              admit;

  assign any_now = !s3.first && frame_any;
  assign hr_now = !s3.first && frame_hr;
  assign copies_now = s3.first ? '0 : frame_copies;
  assign ahead_min = d4.admit && (d4.pool == POOL_MIN);
  assign ahead_shared = d4.admit && (d4.pool == POOL_SHARED);

  assign pd_ok = d4.admit ? (pd_avail > (pd_pending + 1'b1)) : (pd_avail > pd_pending);
  assign cb_ok = d4.rsv ? (cb_avail >= c_need_after) : (cb_avail >= c_need);
  assign resource_ok = pd_ok && (any_now || cb_ok);

  assign min_ok = (ahead_min && c_match_a.func) ? c_min_ok_after : c_min_ok;
  assign host_ok = (d4.admit && c_match_a.host) ? c_host_ok_after : c_host_ok;
  assign shared_ok = host_ok &&
      (ahead_shared ? (c_match_a.func ? c_shared_ok_same : c_shared_ok_other) : c_shared_ok);
  assign hr_ok = c_lossless &&
      (hr_now || ((d4.hr_charge && c_match_a.port_class) ? c_hr_ok_after : c_hr_ok));

  assign admit = s3.valid && (s3.op == OP_COPY) && !c_refuse && resource_ok &&
      (min_ok || shared_ok || hr_ok);

  always_comb begin
    d3 = '0;
    d3.admit = admit;
    d3.pool = min_ok ? POOL_MIN : (shared_ok ? POOL_SHARED : POOL_HEADROOM);
    if (s3.op == OP_RELEASE) d3.pool = s3.pool;
    d3.hr_charge = admit && !min_ok && !shared_ok && !hr_now;
    d3.rsv = admit && !any_now;
    d3.lossless = c_lossless;
    d3.refused = c_refuse;
    d3.frame_hr = hr_now || d3.hr_charge;
    d3.frame_copies = copies_now + COPY_W'(admit);
    if (s3.valid && (s3.op == OP_NONE)) begin
      d3.dec = 1'b1;
      d3.keep = 1'b0;
      d3.frame_end_drop = 1'b1;
    end else if (s3.valid && (s3.op == OP_COPY)) begin
      d3.dec = d3.rsv || (s3.last && !any_now && !admit);
      d3.keep = d3.rsv;
      d3.frame_end_drop = s3.last && !any_now && !admit;
      d3.frame_kept = s3.last && (any_now || admit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3           <= '0;
      frame_any    <= 1'b0;
      frame_hr     <= 1'b0;
      frame_copies <= '0;
    end else begin
      s3 <= s2;
      if (s3.valid && (s3.op == OP_COPY)) begin
        frame_any    <= any_now || admit;
        frame_hr     <= d3.frame_hr;
        frame_copies <= d3.frame_copies;
      end
    end
  end

  // ===========================================================================
  // STAGE 4: ACCOUNT OPERATION, RESERVATION AND DECISION TO INGRESS
  // ===========================================================================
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
      pd_pending <= pd_pending + CNT_W'(s4.valid && d4.admit) - CNT_W'(pend_pop);
    end
  end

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

  assign pend_push = s6.valid && d6.admit;
  assign pend_in = '{qid: s6.qid, pool: d6.pool, ecn: ecn};

  assign rec_push = s6.valid && d6.frame_kept;
  assign rec_in = '{
          port: s6.port,
          tclass: s6.tclass,
          len: s6.len,
          ncells: s6.ncells,
          hr: d6.frame_hr,
          copies: d6.frame_copies
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ev_valid <= 1'b0;
    end else begin
      rx_ev_valid <= s6.valid && (s6.op == OP_COPY);
    end
  end

  always_ff @(posedge clk) begin
    rx_ev.count  <= COPY_W'(1);
    rx_ev.func   <= s6.func;
    rx_ev.tclass <= s6.tclass;
    rx_ev.port   <= s6.port;
    rx_ev.len    <= s6.len;
    if (d6.admit) rx_ev.kind <= ecn ? EV_MARK : EV_ADMIT;
    else if (d6.lossless && !d6.refused) rx_ev.kind <= EV_DROP_LOSSLESS;
    else rx_ev.kind <= EV_DROP_LOSSY;
  end

  // ===========================================================================
  // CONFIGURATION COMMIT
  // ===========================================================================
  // Copies stop at stage 0 while a commit is requested, and the acknowledge
  // waits until no copy is between its reads and its decision.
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
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_used) <= PEND_DEPTH);

  a_frames_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(frames_open) <= FRAMES);

  a_frame_queues_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(rec_count) <= 32'(frames_open)) && (32'(eop_count) <= 32'(frames_open)));

  a_pd_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_pop |-> ((pd_pending != '0) || (s4.valid && d4.admit)));

  a_depth_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      acct_depth_valid == (s6.valid && (d6.admit || (s6.op == OP_RELEASE))));

  a_release_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s0.valid && (s0.op == OP_RELEASE)) |-> (frame_ready && eop_head.drop));

  a_record_copies :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> (rec_in.copies != '0));

  a_enq_copies :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> (copy_index < rec_head.copies));

  // Per-frame checks at stage 4: copies in strictly rising function order, so no
  // copy is charged twice, one reservation and exactly one decision per frame.
  logic              chk_started;
  logic [FUNC_W-1:0] chk_last_func;
  logic              chk_rsv_seen;
  logic              chk_dec_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_started   <= 1'b0;
      chk_last_func <= '0;
      chk_rsv_seen  <= 1'b0;
      chk_dec_seen  <= 1'b0;
    end else if (s4.valid && (s4.op == OP_COPY)) begin
      chk_started   <= !s4.last;
      chk_last_func <= s4.func;
      chk_rsv_seen  <= (!s4.first && chk_rsv_seen) || d4.rsv;
      chk_dec_seen  <= (!s4.first && chk_dec_seen) || d4.dec;
    end
  end

  a_copy_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && (s4.op == OP_COPY) && !s4.first) |-> (chk_started && (s4.func > chk_last_func)));

  a_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && (s4.op == OP_COPY) && s4.first) |-> !chk_started);

  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && d4.rsv && !s4.first) |-> !chk_rsv_seen);

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && (s4.op == OP_COPY) && !s4.first) |-> !(chk_dec_seen && d4.dec));

  a_decision_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4.valid && (s4.op == OP_COPY) && s4.last) |-> ((!s4.first && chk_dec_seen) || d4.dec));

  a_charge_is_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acct_valid && !acct_release) |-> (s4.op == OP_COPY));
`endif

endmodule
