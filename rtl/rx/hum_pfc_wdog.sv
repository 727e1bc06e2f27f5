// PFC requests with XOFF/XON hysteresis, and the stall watchdog of lossless queues.
module hum_pfc_wdog
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type deq_t = hum_pkg::qm_deq_t,
    parameter type hr_t = hum_pkg::acct_hr_t
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t cfg,         // PFC and watchdog fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic commit_req,
    output logic commit_ack,

    // OCCUPANCY
    input logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] lossless_used,
    input logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] headroom_used,
    input logic [CFG.ports-1:0][CFG.classes-1:0] rep_xoff,  // replication queue level
    input logic [CFG.ports-1:0][CFG.classes-1:0] rep_hr_charged,  // replicated headroom charge

    // PFC REQUESTS
    output logic [CFG.ports-1:0][CFG.classes-1:0] xoff_req,

    // QUEUE STATE, ENQUEUES AND DEQUEUES
    input logic [CFG.queues-1:0] q_nonempty,
    input logic                  enq_valid,
    input logic                  enq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input enq_t                  enq,         // queue, pool and headroom mark only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  deq_valid,
    input logic                  deq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input deq_t                  deq,         // queue, pool, headroom mark and discard only
    /* verilator lint_on UNUSEDSIGNAL */

    // FUNCTIONS IN FLR
    input logic [CFG.functions-1:0] flr,

    // FLUSH
    output logic               flush_valid,
    input  logic               flush_ready,
    output logic [QUEUE_W-1:0] flush_qid,
    input  logic               flush_done_valid,
    input  logic [QUEUE_W-1:0] flush_done_qid,

    // DROP MODE
    output logic [CFG.queues-1:0] wd_drop,
    output logic                  wd_enter,      // pulse, a queue entered drop mode
    output logic                  wd_end,        // pulse, a queue left drop mode
    output logic [   QUEUE_W-1:0] wd_last_qid,   // last queue that entered
    output logic [   QUEUE_W-1:0] wd_drop_count, // queues in drop mode

    // HOST OUTPUTS
    input logic [CFG.hosts-1:0] out_stall,  // a beat offered and not taken
    input logic [CFG.hosts-1:0] held_valid,  // frame being read holds a headroom charge
    input hr_t [CFG.hosts-1:0] held_hr,
    input logic [CFG.hosts-1:0][NCELL_W-1:0] held_left,  // its cells not yet read
    input logic [CFG.hosts-1:0][CELL_W-1:0] held_head,
    input logic [CFG.hosts-1:0][CFG.egress_frames-1:0] hr_entries,  // output frames with a charge
    output logic [CFG.hosts-1:0] out_drop,
    output logic [CFG.hosts-1:0] link_drop,  // the host link is in drop mode
    input logic [CFG.hosts-1:0] slot_free_in,  // from the read engine
    output logic [CFG.hosts-1:0] slot_free_out,  // to the queue manager

    // HEADROOM RETURNS
    input  logic hr_in_valid,
    input  hr_t  hr_in,
    output logic hr_out_valid,
    output hr_t  hr_out,

    // CELLS OF FRAMES WHOSE HEADROOM A STOPPED LINK RETURNED EARLY
    output logic [CELL_W:0] hr_early_cells
);

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned QUEUES = CFG.queues;
  localparam int unsigned QID_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int unsigned CLASS_IDX_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam int unsigned HOST_IDX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1;
  localparam logic [QID_W-1:0] LAST_QID = QID_W'(QUEUES - 1);
  localparam logic [WDOG_TICK_W-1:0] MIN_TICK = WDOG_TICK_W'(QUEUES);
  localparam logic [WDOG_TICK_W-1:0] RUN_MAX = '1;
  localparam logic [WDOG_CNT_W-1:0] TICKS_MAX = '1;
  localparam logic [WDOG_CNT_W-1:0] ONE_TICK = WDOG_CNT_W'(1);
  localparam int unsigned CHARGED_W = 2;
  localparam logic [CHARGED_W-1:0] CHARGED_MANY = '1;

  // XOFF HYSTERESIS
  // Rise has priority, so a pair whose set and clear conditions both hold keeps
  // XOFF asserted.
  logic [PORTS-1:0][CLASSES-1:0] hyst_q;
  logic [PORTS-1:0][CLASSES-1:0] hyst_d;
  logic [PORTS-1:0][CLASSES-1:0] xoff_q;
  logic [PORTS-1:0][CLASSES-1:0] xoff_d;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        logic rise;
        logic fall;
        rise = (lossless_used[p][c] >= cfg.xoff_thr[p][c]) || (headroom_used[p][c] != '0) ||
            rep_hr_charged[p][c];
        fall = (lossless_used[p][c] <= cfg.xon_thr[p][c]) && (headroom_used[p][c] == '0) &&
            !rep_hr_charged[p][c];
        hyst_d[p][c] = cfg.lossless[p][c] && (rise || (hyst_q[p][c] && !fall));
        xoff_d[p][c] = cfg.lossless[p][c] && (hyst_d[p][c] || rep_xoff[p][c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hyst_q <= '0;
      xoff_q <= '0;
    end else begin
      hyst_q <= hyst_d;
      xoff_q <= xoff_d;
    end
  end

  assign xoff_req = xoff_q;

  // COMMIT
  // Every setting may change between any two cycles, so a request is taken at once.
  logic commit_ack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_ack_q <= 1'b0;
    else commit_ack_q <= commit_req;
  end

  assign commit_ack = commit_ack_q;

  // XOFF RUN LENGTHS
  // Cycles in a row that each pair has held XOFF, up to the last cycle. A tick
  // was covered by XOFF when the run reaches the tick length. Only occupancy and
  // headroom count here. The replication queue's XOFF says nothing about this
  // queue's progress and can last several ticks while every queue drains.
  logic [PORTS-1:0][CLASSES-1:0][WDOG_TICK_W-1:0] run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          if (!hyst_q[p][c]) run_q[p][c] <= '0;
          else if (run_q[p][c] != RUN_MAX) run_q[p][c] <= run_q[p][c] + 1'b1;
        end
      end
    end
  end

  // TICK AND SWEEP
  // Queue q is visited when the tick count equals q, so each queue is judged on
  // exactly one tick of cycles ending at its visit.
  logic [WDOG_TICK_W-1:0] tick_len;
  logic [WDOG_TICK_W-1:0] tick_count;
  logic                   tick_last;
  logic                   visit;
  logic [      QID_W-1:0] visit_qid;
  logic                   swept;  // every queue visited once since reset

  assign tick_len  = (cfg.wdog_tick < MIN_TICK) ? MIN_TICK : cfg.wdog_tick;
  assign tick_last = (tick_count >= tick_len - 1'b1);
  assign visit     = (tick_count < MIN_TICK);
  assign visit_qid = QID_W'(tick_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
      swept      <= 1'b0;
    end else begin
      tick_count <= tick_last ? '0 : tick_count + 1'b1;
      if (visit && visit_qid == LAST_QID) swept <= 1'b1;
    end
  end

  // HOST LINKS
  logic [CFG.hosts-1:0] link_hold;

  hum_pfc_link #(
      .CFG  (CFG),
      .cfg_t(cfg_t),
      .hr_t (hr_t)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tick_last     (tick_last),
      .link_hold     (link_hold),
      .out_stall     (out_stall),
      .held_valid    (held_valid),
      .held_hr       (held_hr),
      .held_left     (held_left),
      .held_head     (held_head),
      .hr_entries    (hr_entries),
      .out_drop      (out_drop),
      .slot_free_in  (slot_free_in),
      .slot_free_out (slot_free_out),
      .hr_in_valid   (hr_in_valid),
      .hr_in         (hr_in),
      .hr_out_valid  (hr_out_valid),
      .hr_out        (hr_out),
      .hr_early_cells(hr_early_cells)
  );

  assign link_drop = out_drop;

  // DEQUEUE EVENTS
  logic             deq_event;
  logic [QID_W-1:0] deq_qid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) deq_event <= 1'b0;
    else deq_event <= deq_valid && deq_ready && !deq.discard;
  end

  always_ff @(posedge clk) begin
    deq_qid <= QID_W'(deq.qid);
  end

  // CHARGED FRAMES
  // Frames in each queue that hold SHARED or headroom cells of their own, or
  // carry the headroom mark of a replicated charge. Flushed frames leave with
  // the dequeues. The count sticks at CHARGED_MANY until the queue is empty,
  // so that a queue needs two bits only. An enqueue wins over the empty flag,
  // which rises two cycles after it.
  logic                             charged_in;
  logic [ QID_W-1:0]                charged_in_qid;
  logic                             charged_out;
  logic [ QID_W-1:0]                charged_out_qid;
  logic [QUEUES-1:0][CHARGED_W-1:0] charged_q;
  logic [QUEUES-1:0][CHARGED_W-1:0] charged_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_in  <= 1'b0;
      charged_out <= 1'b0;
    end else begin
      charged_in  <= enq_valid && enq_ready && (enq.pd.hr_frame || enq.pd.pool != POOL_MIN);
      charged_out <= deq_valid && deq_ready && (deq.pd.hr_frame || deq.pd.pool != POOL_MIN);
    end
  end

  always_ff @(posedge clk) begin
    charged_in_qid  <= QID_W'(enq.qid);
    charged_out_qid <= QID_W'(deq.qid);
  end

  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      logic up;
      logic down;
      up = charged_in && (charged_in_qid == QID_W'(q));
      down = charged_out && (charged_out_qid == QID_W'(q));
      charged_d[q] = charged_q[q];
      if (up && !down && charged_q[q] != CHARGED_MANY) charged_d[q] = charged_q[q] + 1'b1;
      if (down && !up && charged_q[q] != CHARGED_MANY && charged_q[q] != '0) begin
        charged_d[q] = charged_q[q] - 1'b1;
      end
      if (!q_nonempty[q] && !up) charged_d[q] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) charged_q <= '0;
    else charged_q <= charged_d;
  end

  // PER-QUEUE FLAGS
  // Set by events in any cycle, so they are flops. A visit samples a flag with
  // the event of its own cycle and clears it.
  logic [QUEUES-1:0] deq_seen;
  logic [QUEUES-1:0] empty_seen;
  logic [QUEUES-1:0] drop_q;
  logic [QUEUES-1:0] flr_seen;  // the function was in FLR since the last visit
  logic [QUEUES-1:0] queue_flr;
  logic [QUEUES-1:0] queue_link;  // the host link of the queue is in drop mode
  logic [CFG.functions-1:0] func_link;

  // Host of each function once, so that the queue loop stays within elaboration's
  // unroll limit on the large build.
  always_comb begin
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      func_link[f] = out_drop[HOST_IDX_W'(func_host(CFG, FUNC_W'(f)))];
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      queue_flr[q]  = flr[q/CLASSES];
      queue_link[q] = func_link[q/CLASSES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_seen <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        if (queue_flr[q]) flr_seen[q] <= 1'b1;
        else if (visit && visit_qid == QID_W'(q)) flr_seen[q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_seen   <= '0;
      empty_seen <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        if (visit && visit_qid == QID_W'(q)) begin
          deq_seen[q]   <= 1'b0;
          empty_seen[q] <= 1'b0;
        end else begin
          if (deq_event && deq_qid == QID_W'(q)) deq_seen[q] <= 1'b1;
          if (!q_nonempty[q]) empty_seen[q] <= 1'b1;
        end
      end
    end
  end

  // FLUSH STATE
  logic [      QID_W-1:0] scan_qid;
  logic                   scan_hit;
  logic [      QID_W-1:0] scan_hit_qid;
  logic                   flush_busy;  // handed over, done not yet seen
  logic [      QID_W-1:0] flush_qid_q;

  // VISIT STAGE 0: SAMPLE
  logic [CLASS_IDX_W-1:0] visit_class;
  logic                   class_lossless;

  assign visit_class = CLASS_IDX_W'(visit_qid);

  always_comb begin
    class_lossless = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (cfg.lossless[p][CLASS_W'(visit_class)]) class_lossless = 1'b1;
    end
  end

  logic                              s1_valid;
  logic                              s1_swept;
  logic [QID_W-1:0]                  s1_qid;
  logic                              s1_lossless;
  logic                              s1_nonempty;
  logic                              s1_deq;
  logic                              s1_empty;
  logic                              s1_charged;
  logic                              s1_drop;
  logic                              s1_flr;
  logic                              s1_link;
  logic [PORTS-1:0]                  s1_xoff;
  logic [PORTS-1:0][WDOG_TICK_W-1:0] s1_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= visit;
  end

  always_ff @(posedge clk) begin
    s1_qid      <= visit_qid;
    s1_swept    <= swept;
    s1_lossless <= class_lossless;
    s1_nonempty <= q_nonempty[visit_qid];
    s1_deq      <= deq_seen[visit_qid] || (deq_event && (deq_qid == visit_qid));
    s1_empty    <= empty_seen[visit_qid] || !q_nonempty[visit_qid];
    s1_charged  <= (charged_d[visit_qid] != '0);
    s1_drop     <= drop_q[visit_qid];
    s1_flr      <= flr_seen[visit_qid] || queue_flr[visit_qid];
    s1_link     <= queue_link[visit_qid];
    for (int unsigned p = 0; p < PORTS; p++) begin
      s1_xoff[p] <= hyst_q[p][visit_class];
      s1_run[p]  <= run_q[p][visit_class];
    end
  end

  // STALL COUNTS
  // Stalled ticks in a row, or ticks spent in drop mode. The sweep reads a queue
  // in stage 0 and writes it in stage 1, and it reaches the same queue again
  // only a full tick later, so a read never meets a write of its own address.
  logic                  count_we;
  logic [WDOG_CNT_W-1:0] count_wdata;
  logic [WDOG_CNT_W-1:0] count_rdata;

  hum_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(WDOG_CNT_W)
  ) u_counts (
      .clk  (clk),
      .we   (count_we),
      .waddr(s1_qid),
      .wdata(count_wdata),
      .re   (visit),
      .raddr(visit_qid),
      .rdata(count_rdata)
  );

  // VISIT STAGE 1: DECIDE
  // A limit or recovery lowered by a commit below a count already reached
  // takes effect at the next visit.
  logic                  held;
  logic                  stalled;
  logic [WDOG_CNT_W-1:0] ticks;
  logic [WDOG_CNT_W-1:0] recovery;
  logic                  flush_owned;
  logic                  enter;
  logic                  leave;

  always_comb begin
    held = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (s1_xoff[p] && (s1_run[p] >= tick_len - 1'b1)) held = 1'b1;
    end
  end

  // A queue that was served is judged by held XOFF only while it holds a charged
  // frame. A co-tenant backlogged within its MIN pool holds none, and it must
  // keep its share while another tenant's stall holds XOFF.
  assign stalled = s1_nonempty && (!s1_deq || (held && !s1_empty && s1_charged));
  assign ticks = (count_rdata == TICKS_MAX) ? TICKS_MAX : count_rdata + 1'b1;
  assign recovery = (cfg.wdog_recovery == '0) ? ONE_TICK : cfg.wdog_recovery;

  // A queue leaves drop mode only once it is empty and its flush has finished,
  // so that a flush never discards a frame admitted after the queue left.
  assign flush_owned = (flush_valid || flush_busy) && (QID_W'(flush_qid) == s1_qid);

  // A queue whose function was in FLR at any time since its last visit is not
  // judged, and its count starts again from zero. Its drop mode is ended by the
  // scan below instead, so the FLR need not wait for a visit. A queue whose host
  // link is in drop mode is judged with its host, and its count also restarts.
  always_comb begin
    enter       = 1'b0;
    leave       = 1'b0;
    count_wdata = '0;
    if (s1_swept && !s1_flr) begin
      if (s1_drop) begin
        if (ticks >= recovery && !s1_nonempty && !flush_owned) leave = 1'b1;
        else count_wdata = ticks;
      end else if (cfg.wdog_limit != '0 && s1_lossless && stalled && !s1_link) begin
        if (ticks >= cfg.wdog_limit) enter = 1'b1;
        else count_wdata = ticks;
      end
    end
  end

  assign count_we = s1_valid;

  // DROP MODE
  logic               enter_q;
  logic               end_q;
  logic               scan_leave;
  logic [QUEUE_W-1:0] last_qid_q;
  logic [QUEUE_W-1:0] drop_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q       <= '0;
      enter_q      <= 1'b0;
      end_q        <= 1'b0;
      last_qid_q   <= '0;
      drop_count_q <= '0;
    end else begin
      enter_q <= s1_valid && enter;
      end_q   <= (s1_valid && leave) || scan_leave;
      if (s1_valid && enter) begin
        drop_q[s1_qid] <= 1'b1;
        last_qid_q     <= QUEUE_W'(s1_qid);
      end else if (s1_valid && leave) begin
        drop_q[s1_qid] <= 1'b0;
      end
      if (scan_leave) drop_q[scan_hit_qid] <= 1'b0;
      drop_count_q <= drop_count_q + QUEUE_W'(s1_valid && enter)
          - QUEUE_W'(s1_valid && leave) - QUEUE_W'(scan_leave);
    end
  end

  assign wd_drop       = drop_q;
  assign wd_enter      = enter_q;
  assign wd_end        = end_q;
  assign wd_last_qid   = last_qid_q;
  assign wd_drop_count = drop_count_q;

  // FLUSH SCAN
  // A second pointer walks the queues one per cycle and flushes each queue that
  // holds frames and is in drop mode or belongs to a host whose link is. This
  // also catches copies decided before the queue entered drop mode and enqueued
  // after its first flush. A queue in drop mode whose function is in FLR returns
  // to lossless operation here once it is empty and its flush has ended. A hit is
  // offered only if its queue or link is still in drop mode.
  logic scan_flr;
  logic scan_owned;
  logic scan_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_qid <= '0;
      scan_hit <= 1'b0;
      scan_flr <= 1'b0;
    end else begin
      scan_qid <= (scan_qid == LAST_QID) ? '0 : scan_qid + 1'b1;
      scan_hit <= (drop_q[scan_qid] || queue_link[scan_qid]) && q_nonempty[scan_qid];
      scan_flr <= drop_q[scan_qid] && queue_flr[scan_qid];
    end
  end

  assign scan_owned = (flush_valid || flush_busy) && (flush_qid_q == scan_hit_qid);
  assign scan_start = scan_hit && (drop_q[scan_hit_qid] || queue_link[scan_hit_qid]);
  assign scan_leave = scan_flr && drop_q[scan_hit_qid] && queue_flr[scan_hit_qid]
      && !q_nonempty[scan_hit_qid] && !scan_owned && !(s1_valid && (s1_qid == scan_hit_qid));

  always_ff @(posedge clk) begin
    scan_hit_qid <= scan_qid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid <= 1'b0;
      flush_busy  <= 1'b0;
      flush_qid_q <= '0;
    end else begin
      if (flush_valid) begin
        if (flush_ready) begin
          flush_valid <= 1'b0;
          flush_busy  <= 1'b1;
        end
      end else if (!flush_busy && scan_start) begin
        flush_valid <= 1'b1;
        flush_qid_q <= scan_hit_qid;
      end
      if (flush_busy && flush_done_valid) flush_busy <= 1'b0;
    end
  end

  assign flush_qid = QUEUE_W'(flush_qid_q);

  // LINK HOLD
  // A host link stays in drop mode while a flush that only its drop mode allows
  // is offered or running, and until the scan has made one whole pass with no
  // such hit. Leaving earlier would let the flush reach frames admitted after.
  logic [CFG.hosts-1:0] link_busy;
  logic [CFG.hosts-1:0] pass_dirty_q;  // this pass so far
  logic [CFG.hosts-1:0] last_dirty_q;  // the last whole pass

  always_comb begin
    link_busy = '0;
    if ((flush_valid || flush_busy) && !drop_q[flush_qid_q]) begin
      link_busy[HOST_IDX_W'(func_host(CFG, queue_func(CFG, QUEUE_W'(flush_qid_q))))] = 1'b1;
    end
    if (scan_hit && !drop_q[scan_hit_qid]) begin
      link_busy[HOST_IDX_W'(func_host(CFG, queue_func(CFG, QUEUE_W'(scan_hit_qid))))] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_dirty_q <= '0;
      last_dirty_q <= '0;
    end else if (scan_qid == LAST_QID) begin
      pass_dirty_q <= '0;
      last_dirty_q <= pass_dirty_q | link_busy;
    end else begin
      pass_dirty_q <= pass_dirty_q | link_busy;
    end
  end

  assign link_hold = link_busy | pass_dirty_q | last_dirty_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid && !flush_ready) |=> (flush_valid && $stable(
      flush_qid
  )));

  a_flush_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_done_valid |-> (flush_busy && (flush_done_qid == flush_qid)));

  a_flush_range :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> (32'(flush_qid) < QUEUES));

  a_count_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (count_we && visit) |-> (s1_qid != visit_qid));

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(drop_count_q) == $countones(drop_q));

  a_enter_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) enter_q |-> $past(cfg.wdog_limit != '0));

  a_not_judged_in_flr :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_valid && s1_flr) |-> !enter && !leave);

  a_scan_leave_drop :
  assert property (@(posedge clk) disable iff (!rst_n) scan_leave |-> drop_q[scan_hit_qid]);

  a_enter_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_valid && enter) |-> (s1_lossless && !s1_drop));

  a_flush_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid || flush_busy) |-> (drop_q[flush_qid_q] || queue_link[flush_qid_q]));

  a_enter_not_link :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_valid && enter) |-> !s1_link);

  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      a_xoff_lossless :
      assert property (@(posedge clk) disable iff (!rst_n) xoff_q[p][c] |-> $past(
          cfg.lossless[p][c]
      ));
    end
  end
`endif

endmodule
