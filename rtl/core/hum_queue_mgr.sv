// Queue manager: per-queue PD lists, one enqueue and one dequeue per cycle, grant engines and flushes.
module hum_queue_mgr
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    // Grants per output taken and not yet reported, a power of two from 8 up. The
    // schedulers keep at most this many outstanding.
    parameter int unsigned GRANTS = 8,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    parameter type deq_t = hum_pkg::qm_deq_t,
    localparam int unsigned FUNCS = QM.queues / QM.classes
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // ENQUEUE
    output logic [PD_W-1:0] pd_avail,
    input  logic            enq_valid,
    output logic            enq_ready,
    input  enq_t            enq,

    // QUEUE STATE
    output logic [QM.queues-1:0] q_nonempty,

    // GRANTS
    input  logic   [QM.outputs-1:0] grant_valid,
    output logic   [QM.outputs-1:0] grant_ready,
    input  grant_t [QM.outputs-1:0] grant,
    output logic   [QM.outputs-1:0] done_valid,
    output done_t  [QM.outputs-1:0] done,

    // GRANT STOPS
    input logic [QM.outputs-1:0][     TURNS-1:0] withdraw_turns,  // turns named by a withdraw
    input logic [QM.outputs-1:0][QM.classes-1:0] pause,
    input logic [     FUNCS-1:0]                 func_stop,

    // HOST PCIE CREDIT
    input  logic [QM.outputs-1:0][ PCIE_W-1:0] pcie_credit,
    output logic [QM.outputs-1:0]              pcie_take_valid,
    output logic [QM.outputs-1:0][NCELL_W-1:0] pcie_take_cells,

    // DEQUEUE
    output logic                  deq_valid,
    input  logic                  deq_ready,
    output deq_t                  deq,
    input  logic [QM.outputs-1:0] slot_free,
    input  logic                  flush_room, // the release path can take a flushed PD

    // FLUSH
    input  logic               flush_valid,
    output logic               flush_ready,
    input  logic [QUEUE_W-1:0] flush_qid,
    input  logic               flush_yield,       // end the flush after its next PD
    output logic               flush_done_valid,
    output logic               flush_done_more,   // the flush yielded with PDs left
    output logic [QUEUE_W-1:0] flush_done_qid
);

  localparam int unsigned OUTPUTS = QM.outputs;
  // Grants held per output. Eight let one output send a frame every cycle across
  // grants that end with no frame, with a scheduler that keeps them filled.
  localparam int unsigned GRANT_SLOTS = 8;
  localparam int unsigned QID_W = $clog2(QM.queues);
  localparam int unsigned PD_AW = $clog2(QM.pds);
  localparam int unsigned OUT_W = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1;
  localparam int unsigned STARTERS = OUTPUTS + 1;  // outputs, then the flush
  localparam int unsigned FLUSH = OUTPUTS;
  localparam int unsigned STARTER_W = $clog2(STARTERS);
  localparam int unsigned DEQ_DEPTH = 3;
  localparam int unsigned DEQ_COUNT_W = $clog2(DEQ_DEPTH + 1);
  localparam int unsigned FLUSH_WAIT_W = 4;  // a flush waits at most 15 cycles for a read
  localparam logic [FLUSH_WAIT_W-1:0] FLUSH_WAIT_MAX = '1;
  // A flush offer is taken within this many cycles while no other flush runs
  localparam int unsigned FLUSH_TAKE_MAX = OUTPUTS + 2;

  typedef struct packed {
    pd_t              pd;
    logic [PD_AW-1:0] next;
  } pd_entry_t;

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_HEAD,  // head and tail return
    FLUSH_READ,  // next PD address known
    FLUSH_INFL   // PD read returns
  } flush_state_e;

  // TABLES
  logic e1_valid;
  logic [QID_W-1:0] e1_qid;
  logic [PD_AW-1:0] e1_dummy;
  logic start_valid;
  logic [QID_W-1:0] start_qid;
  logic [PD_AW-1:0] start_head;
  logic [PD_AW-1:0] start_tail;
  logic pd_rd_valid;
  logic [PD_AW-1:0] pd_rd_addr;
  pd_entry_t pd_rd_data;

  // GRANT ENGINES
  logic [OUTPUTS-1:0][GRANT_SLOTS-1:0] hold_valid;
  logic [OUTPUTS-1:0][GRANT_SLOTS-1:0][QID_W-1:0] hold_qid;
  logic [OUTPUTS-1:0] grant_held;
  logic [OUTPUTS-1:0] out_start_req;
  logic [QID_W-1:0] out_start_qid[OUTPUTS];
  logic [OUTPUTS-1:0] out_rd_req;
  logic [OUTPUTS-1:0] out_rd_gnt_raw;
  logic [OUTPUTS-1:0] out_rd_gnt;
  logic [OUTPUTS-1:0] out_rd_fire;
  logic [PD_AW-1:0] out_rd_addr[OUTPUTS];
  logic [OUTPUTS-1:0] out_commit;
  logic [QID_W-1:0] out_commit_qid[OUTPUTS];
  logic [PD_AW-1:0] out_commit_addr[OUTPUTS];
  logic [OUTPUTS-1:0] out_commit_empties;

  // START ARBITRATION
  logic [STARTERS-1:0] start_req;
  logic [STARTERS-1:0] start_gnt;
  logic [STARTER_W-1:0] start_idx;

  // READ ARBITRATION
  logic deq_room;
  logic out_rd_any;
  logic flush_rd_req;
  logic flush_rd_win;
  logic [FLUSH_WAIT_W-1:0] flush_wait;

  // FLUSH
  flush_state_e flush_state;
  logic [QID_W-1:0] flush_q;
  logic [PD_AW-1:0] flush_ptr;
  logic [PD_AW-1:0] flush_addr;
  logic [PD_AW-1:0] flush_tail;
  logic [PD_AW-1:0] flush_tail_live;
  logic flush_held;
  logic flush_empty_start;
  logic flush_commit;
  logic flush_end;
  logic flush_fire;
  logic flush_progress;  // a PD of this flush has been committed
  logic flush_yielding;
  logic flush_pause;

  // COMMIT
  logic commit_any;
  logic [QID_W-1:0] commit_qid;
  logic [PD_AW-1:0] commit_addr;
  logic commit_empties;
  logic [OUT_W-1:0] commit_out;

  // DEQUEUE FIFO
  deq_t deq_push_data;
  logic deq_in_ready;
  logic [DEQ_COUNT_W-1:0] deq_count;

  // TABLES
  hum_qm_tables #(
      .QM     (QM),
      .enq_t  (enq_t),
      .entry_t(pd_entry_t)
  ) u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .pd_avail     (pd_avail),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq          (enq),
      .e1_valid     (e1_valid),
      .e1_qid       (e1_qid),
      .e1_dummy     (e1_dummy),
      .q_nonempty   (q_nonempty),
      .q_clear_valid(commit_empties),
      .q_clear_qid  (commit_qid),
      .start_valid  (start_valid),
      .start_qid    (start_qid),
      .start_head   (start_head),
      .start_tail   (start_tail),
      .head_we      (commit_any),
      .head_qid     (commit_qid),
      .head_ptr     (pd_rd_data.next),
      .rd_valid     (pd_rd_valid),
      .rd_addr      (pd_rd_addr),
      .rd_data      (pd_rd_data),
      .free_valid   (commit_any),
      .free_idx     (commit_addr)
  );

  // QUEUE EXCLUSION
  // A queue is walked by one holder at a time, so a grant or flush of a queue that is
  // already held elsewhere waits. A grant of a queue that its own output holds is
  // taken and follows the holder in the engine. Grants that meet on one queue in the
  // same cycle go in output order. A requested flush goes first: new grants of its queue wait, and every
  // grant of it gives the queue up in the next cycle, the active one at its frame
  // boundary and held ones with no frame. A stalled output therefore never holds up
  // a flush, even through a grant waiting behind its active one.
  always_comb begin
    flush_held = 1'b0;
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      logic held;
      held = ((flush_state != FLUSH_IDLE) && (flush_q == QID_W'(grant[o].qid)))
          || (flush_valid && (QID_W'(flush_qid) == QID_W'(grant[o].qid)));
      for (int unsigned p = 0; p < OUTPUTS; p++) begin
        for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
          if ((p != o) && hold_valid[p][k] && (hold_qid[p][k] == QID_W'(grant[o].qid))) held = 1'b1;
          if (hold_valid[p][k] && (hold_qid[p][k] == QID_W'(flush_qid))) flush_held = 1'b1;
        end
        if ((p < o) && grant_valid[p] && (grant[p].qid == grant[o].qid)) held = 1'b1;
      end
      grant_held[o] = held;
    end
  end

  // GRANT ENGINES
  for (genvar o = 0; o < OUTPUTS; o++) begin : g_out
    hum_qm_grant_engine #(
        .QM     (QM),
        .SLOTS  (GRANT_SLOTS),
        .GRANTS (GRANTS),
        .grant_t(grant_t),
        .done_t (done_t)
    ) u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_done      (init_done),
        .grant_valid    (grant_valid[o]),
        .grant_ready    (grant_ready[o]),
        .grant          (grant[o]),
        .grant_held     (grant_held[o]),
        .done_valid     (done_valid[o]),
        .done           (done[o]),
        .withdraw_turns (withdraw_turns[o]),
        .pause          (pause[o]),
        .func_stop      (func_stop),
        .yield_valid    (flush_valid && (flush_state == FLUSH_IDLE)),
        .yield_qid      (QID_W'(flush_qid)),
        .hold_valid     (hold_valid[o]),
        .hold_qid       (hold_qid[o]),
        .start_req      (out_start_req[o]),
        .start_qid      (out_start_qid[o]),
        .start_gnt      (start_gnt[o]),
        .start_head     (start_head),
        .start_tail     (start_tail),
        .e1_valid       (e1_valid),
        .e1_qid         (e1_qid),
        .e1_dummy       (e1_dummy),
        .pcie_credit    (pcie_credit[o]),
        .pcie_take_valid(pcie_take_valid[o]),
        .pcie_take_cells(pcie_take_cells[o]),
        .slot_free      (slot_free[o]),
        .rd_req         (out_rd_req[o]),
        .rd_gnt         (out_rd_gnt[o]),
        .rd_fire        (out_rd_fire[o]),
        .rd_addr        (out_rd_addr[o]),
        .rd_len         (pd_rd_data.pd.len),
        .rd_next        (pd_rd_data.next),
        .commit         (out_commit[o]),
        .commit_qid     (out_commit_qid[o]),
        .commit_addr    (out_commit_addr[o]),
        .commit_empties (out_commit_empties[o])
    );
  end

  // START ARBITRATION
  // One head and tail read per cycle, shared by the outputs and the flush.
  always_comb begin
    start_req = '0;
    start_req[OUTPUTS-1:0] = out_start_req;
    start_req[FLUSH] = init_done && flush_valid && (flush_state == FLUSH_IDLE) && !flush_held;
  end

  hum_rr_arb #(
      .N(STARTERS)
  ) u_start_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (start_req),
      .accept     (start_valid),
      .grant      (start_gnt),
      .grant_valid(start_valid),
      .grant_index(start_idx)
  );

  always_comb begin
    start_qid = QID_W'(flush_qid);
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      if (start_idx == STARTER_W'(o)) start_qid = out_start_qid[o];
    end
  end

  assign flush_ready = start_gnt[FLUSH];

  // READ ARBITRATION
  // Outputs share the PD read port round-robin, and the flush takes cycles no output
  // wants, or every 16th. Reads are issued only while the dequeue FIFO holds at most
  // one PD, so a commit always finds room.
  assign deq_room = (deq_count <= DEQ_COUNT_W'(1));
  assign flush_rd_req = deq_room && flush_room && !flush_yielding
      && ((flush_state == FLUSH_READ) || ((flush_state == FLUSH_INFL) && !flush_end));
  assign flush_rd_win = flush_rd_req && (!out_rd_any || (flush_wait == FLUSH_WAIT_MAX));

  hum_rr_arb #(
      .N(OUTPUTS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (out_rd_req & {OUTPUTS{deq_room}}),
      .accept     (out_rd_any && !flush_rd_win),
      .grant      (out_rd_gnt_raw),
      .grant_valid(out_rd_any),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign out_rd_gnt = flush_rd_win ? '0 : out_rd_gnt_raw;
  assign flush_fire = flush_rd_win;

  always_comb begin
    pd_rd_valid = flush_fire;
    pd_rd_addr  = (flush_state == FLUSH_INFL) ? pd_rd_data.next : flush_ptr;
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      if (out_rd_gnt[o]) begin
        pd_rd_valid = out_rd_fire[o];
        pd_rd_addr  = out_rd_addr[o];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_wait <= '0;
    end else begin
      if (!flush_rd_req || flush_rd_win) flush_wait <= '0;
      else if (flush_wait != FLUSH_WAIT_MAX) flush_wait <= flush_wait + 1'b1;
    end
  end

  // FLUSH
  // A flush walks its queue like a grant with no limits, and its PDs go to the
  // release path instead of an output.
  assign flush_empty_start = (flush_state == FLUSH_HEAD) && (start_head == flush_tail_live);
  assign flush_commit = (flush_state == FLUSH_INFL);
  assign flush_end = flush_commit && (pd_rd_data.next == flush_tail_live);

  // Yield
  // A yielding flush reads no further PD once one has been committed, and gives the
  // queue back with its head at the next PD, where a later flush of the queue goes
  // on. The first PD is still read, so that a flush asked to yield in every turn
  // still reaches the tail.
  assign flush_yielding = flush_yield && (flush_commit || flush_progress);
  assign flush_pause = flush_yielding
      && ((flush_state == FLUSH_READ) || ((flush_state == FLUSH_INFL) && !flush_end));

  always_comb begin
    flush_tail_live = flush_tail;
    if (flush_state == FLUSH_HEAD) flush_tail_live = start_tail;
    if (e1_valid && (e1_qid == flush_q)) flush_tail_live = e1_dummy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state      <= FLUSH_IDLE;
      flush_done_valid <= 1'b0;
      flush_done_more  <= 1'b0;
      flush_progress   <= 1'b0;
    end else begin
      flush_done_valid <= flush_empty_start || flush_end || flush_pause;
      flush_done_more  <= flush_pause;
      if (flush_state == FLUSH_HEAD) flush_progress <= 1'b0;
      else if (flush_commit) flush_progress <= 1'b1;
      unique case (flush_state)
        FLUSH_IDLE: if (start_gnt[FLUSH]) flush_state <= FLUSH_HEAD;
        FLUSH_HEAD: flush_state <= flush_empty_start ? FLUSH_IDLE : FLUSH_READ;
        FLUSH_READ: begin
          if (flush_pause) flush_state <= FLUSH_IDLE;
          else if (flush_fire) flush_state <= FLUSH_INFL;
        end
        FLUSH_INFL: begin
          if (flush_end || flush_pause) flush_state <= FLUSH_IDLE;
          else if (!flush_fire) flush_state <= FLUSH_READ;
        end
        default: flush_state <= FLUSH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    flush_tail <= flush_tail_live;
    if (start_gnt[FLUSH]) flush_q <= QID_W'(flush_qid);
    if (flush_state == FLUSH_HEAD) flush_ptr <= start_head;
    if (flush_commit) flush_ptr <= pd_rd_data.next;
    if (flush_fire) flush_addr <= pd_rd_addr;
  end

  assign flush_done_qid = QUEUE_W'(flush_q);

  // COMMIT
  // Reads go out one per cycle, so at most one holder commits.
  always_comb begin
    commit_any     = flush_commit;
    commit_qid     = flush_q;
    commit_addr    = flush_addr;
    commit_empties = flush_end;
    commit_out     = '0;
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      if (out_commit[o]) begin
        commit_any     = 1'b1;
        commit_qid     = out_commit_qid[o];
        commit_addr    = out_commit_addr[o];
        commit_empties = out_commit_empties[o];
        commit_out     = OUT_W'(o);
      end
    end
  end

  // DEQUEUE FIFO
  always_comb begin
    deq_push_data         = '0;
    deq_push_data.out     = HOST_W'(commit_out);
    deq_push_data.qid     = QUEUE_W'(commit_qid);
    deq_push_data.pd      = pd_rd_data.pd;
    deq_push_data.discard = flush_commit;
  end

  hum_fifo #(
      .DEPTH (DEQ_DEPTH),
      .data_t(deq_t)
  ) u_deq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_any),
      .in_ready (deq_in_ready),
      .in_data  (deq_push_data),
      .out_valid(deq_valid),
      .out_ready(deq_ready),
      .out_data (deq),
      .count    (deq_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // An offer can change while it is not taken, but one that stays is taken in time.
  int unsigned               flush_offered;
  logic        [QUEUE_W-1:0] flush_offered_qid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_offered     <= 0;
      flush_offered_qid <= '0;
    end else begin
      flush_offered_qid <= flush_qid;
      if (flush_valid && !flush_ready && (flush_state == FLUSH_IDLE) && init_done) begin
        flush_offered <= (flush_offered != 0 && flush_offered_qid != flush_qid)
            ? 1 : flush_offered + 1;
      end else begin
        flush_offered <= 0;
      end
    end
  end

  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n) flush_offered < FLUSH_TAKE_MAX);

  // A yielded flush committed a PD and leaves the queue not empty
  a_flush_yield_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_pause |-> ((flush_commit || flush_progress) && !flush_end && !flush_fire));

  a_flush_more_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done_more |-> flush_done_valid);

  c_flush_yield :
  cover property (@(posedge clk) disable iff (!rst_n) flush_done_valid && flush_done_more);

  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (deq_valid && !deq_ready) |=> (deq_valid && $stable(
      deq
  )));

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({out_commit, flush_commit}));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({out_rd_fire, flush_fire}));

  a_deq_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_any |-> deq_in_ready);

  // A queue is walked by at most one holder
  logic [OUTPUTS*GRANT_SLOTS:0] holder_valid;
  logic [QID_W-1:0] holder_qid[OUTPUTS*GRANT_SLOTS+1];

  always_comb begin
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
        holder_valid[o*GRANT_SLOTS+k] = hold_valid[o][k];
        holder_qid[o*GRANT_SLOTS+k]   = hold_qid[o][k];
      end
    end
    holder_valid[OUTPUTS*GRANT_SLOTS] = (flush_state != FLUSH_IDLE);
    holder_qid[OUTPUTS*GRANT_SLOTS]   = flush_q;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned i = 0; i <= OUTPUTS * GRANT_SLOTS; i++) begin
        for (int unsigned j = i + 1; j <= OUTPUTS * GRANT_SLOTS; j++) begin
          assert (!(holder_valid[i] && holder_valid[j] && (holder_qid[i] == holder_qid[j])))
          else $error("hum_queue_mgr: queue %0d held twice", holder_qid[i]);
        end
      end
    end
  end

  // PD conservation: free, queued, in the enqueue pipeline and dummies add up.
  int unsigned queued_pds;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queued_pds <= 0;
    else queued_pds <= queued_pds + 32'(e1_valid) - 32'(commit_any);
  end

  a_pd_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pd_avail) + queued_pds + 32'(e1_valid) + QM.queues == QM.pds);

  // FIFO order and contents per queue against a shadow of every enqueue
  pd_t shadow[QM.queues][$];
  pd_t e1_pd_shadow;

  assign e1_pd_shadow = u_tables.e1_pd;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < QM.queues; q++) shadow[q].delete();
    end else begin
      if (commit_any) begin
        a_fifo_order :
        assert ((shadow[commit_qid].size() != 0) && (shadow[commit_qid][0] == pd_rd_data.pd))
        else $error("hum_queue_mgr: queue %0d dequeued a PD out of order", commit_qid);
        if (shadow[commit_qid].size() != 0) void'(shadow[commit_qid].pop_front());
        a_empty_flag :
        assert (commit_empties == (shadow[commit_qid].size() == 0
            && !(e1_valid && (e1_qid == commit_qid))))
        else $error("hum_queue_mgr: queue %0d empty test disagrees with the shadow", commit_qid);
      end
      if (e1_valid) shadow[e1_qid].push_back(e1_pd_shadow);
    end
  end
`endif

endmodule
