// Queue manager: per-queue PD lists, one enqueue per cycle, grant engine and flushes.
module hum_queue_mgr
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    parameter type deq_t = hum_pkg::qm_deq_t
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

    // GRANTS, ONE ACTIVE PER OUTPUT
    input  logic   [QM.outputs-1:0] grant_valid,
    output logic   [QM.outputs-1:0] grant_ready,
    input  grant_t [QM.outputs-1:0] grant,
    output logic   [QM.outputs-1:0] done_valid,
    output done_t  [QM.outputs-1:0] done,

    // HOST PCIE CREDIT
    input  logic [QM.outputs-1:0][ PCIE_W-1:0] pcie_credit,
    output logic [QM.outputs-1:0]              pcie_take_valid,
    output logic [QM.outputs-1:0][NCELL_W-1:0] pcie_take_cells,

    // DEQUEUE
    output logic                  deq_valid,
    input  logic                  deq_ready,
    output deq_t                  deq,
    input  logic [QM.outputs-1:0] slot_free,

    // FLUSH
    input  logic               flush_valid,
    output logic               flush_ready,
    input  logic [QUEUE_W-1:0] flush_qid,
    output logic               flush_done_valid,
    output logic [QUEUE_W-1:0] flush_done_qid
);

  localparam int unsigned OUTPUTS = QM.outputs;
  localparam int unsigned GRANT_SLOTS = 4;  // grants held per output, the active one first
  localparam int unsigned SLOTI_W = $clog2(GRANT_SLOTS);
  localparam int unsigned GRANT_CTX = GRANT_SLOTS * OUTPUTS;
  localparam int unsigned CONTEXTS = GRANT_CTX + 1;
  localparam int unsigned FLUSH = GRANT_CTX;  // context index of the flush
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned OUT_W = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1;
  localparam int unsigned QID_W = $clog2(QM.queues);
  localparam int unsigned PD_AW = $clog2(QM.pds);
  localparam int unsigned PD_BANKS = 8;
  localparam int unsigned SLOT_W = $clog2(QM.egress_frames + 1);
  localparam int unsigned DEQ_DEPTH = 3;
  localparam int unsigned DEQ_COUNT_W = $clog2(DEQ_DEPTH + 1);
  localparam int unsigned FLUSH_WAIT_W = 4;  // a flush waits at most 15 cycles for a read
  localparam logic [FLUSH_WAIT_W-1:0] FLUSH_WAIT_MAX = '1;
  localparam logic [QID_W-1:0] LAST_QID = QID_W'(QM.queues - 1);

  typedef struct packed {
    pd_t              pd;
    logic [PD_AW-1:0] next;
  } pd_entry_t;

  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_START,  // head and tail reads return
    CTX_READ,   // next PD address known, waiting for the read port or its turn
    CTX_INFL    // PD read returns, commit decided
  } ctx_state_e;

  // INIT SWEEP
  logic [QID_W-1:0] init_qid;

  // POINTER TABLES
  logic head_we;
  logic [QID_W-1:0] head_waddr;
  logic [PD_AW-1:0] head_wdata;
  logic head_re;
  logic [QID_W-1:0] head_raddr;
  logic [PD_AW-1:0] head_rdata;
  logic tail_we;
  logic [QID_W-1:0] tail_waddr;
  logic [PD_AW-1:0] tail_wdata;
  logic [PD_AW-1:0] tail_enq_rdata;
  logic [PD_AW-1:0] tail_deq_rdata;

  // Last writes, for reads issued in the same cycle
  logic last_head_valid;
  logic [QID_W-1:0] last_head_qid;
  logic [PD_AW-1:0] last_head_ptr;
  logic last_tail_valid;
  logic [QID_W-1:0] last_tail_qid;
  logic [PD_AW-1:0] last_tail_ptr;

  // ENQUEUE PIPELINE
  logic enq_fire;
  logic free_avail;
  logic [PD_AW-1:0] free_alloc_idx;
  logic e1_valid;
  logic [QID_W-1:0] e1_qid;
  pd_t e1_pd;
  logic [PD_AW-1:0] e1_dummy;  // new dummy tail
  logic [PD_AW-1:0] e1_tail;  // old dummy, written now

  // PD STORE
  logic pd_wr_valid;
  logic [PD_AW-1:0] pd_wr_addr;
  pd_entry_t pd_wr_data;
  logic pd_rd_valid;
  logic [PD_AW-1:0] pd_rd_addr;
  pd_entry_t pd_rd_data;
  logic pd_buffer_high;

  // CONTEXTS
  ctx_state_e ctx_state[CONTEXTS];
  logic [QID_W-1:0] ctx_qid[CONTEXTS];
  logic [PD_AW-1:0] ctx_ptr[CONTEXTS];  // next PD to read
  logic [PD_AW-1:0] ctx_addr[CONTEXTS];  // PD being read
  logic [PD_AW-1:0] ctx_tail[CONTEXTS];
  logic signed [CREDIT_W-1:0] ctx_credit[CONTEXTS];
  logic [DESC_W-1:0] ctx_desc[CONTEXTS];
  logic [CREDIT_W-1:0] ctx_bytes[CONTEXTS];
  logic [DESC_W-1:0] ctx_frames[CONTEXTS];
  logic ctx_len_known[CONTEXTS];  // PD at ptr was read and waits for credit
  logic [LEN_W-1:0] ctx_len[CONTEXTS];
  logic ctx_inherit[CONTEXTS];  // credit and desc still to come from the previous grant
  logic ctx_first[CONTEXTS];  // nothing committed yet

  ctx_state_e ctx_state_d[CONTEXTS];
  logic [QID_W-1:0] ctx_qid_d[CONTEXTS];
  logic [PD_AW-1:0] ctx_ptr_d[CONTEXTS];
  logic [PD_AW-1:0] ctx_addr_d[CONTEXTS];
  logic [PD_AW-1:0] ctx_tail_d[CONTEXTS];
  logic signed [CREDIT_W-1:0] ctx_credit_d[CONTEXTS];
  logic [DESC_W-1:0] ctx_desc_d[CONTEXTS];
  logic [CREDIT_W-1:0] ctx_bytes_d[CONTEXTS];
  logic [DESC_W-1:0] ctx_frames_d[CONTEXTS];
  logic ctx_len_known_d[CONTEXTS];
  logic [LEN_W-1:0] ctx_len_d[CONTEXTS];
  logic ctx_inherit_d[CONTEXTS];
  logic ctx_first_d[CONTEXTS];

  logic [CONTEXTS-1:0] ctx_valid;  // request at the context's input
  logic [QID_W-1:0] ctx_in_qid[CONTEXTS];
  logic [CONTEXTS-1:0] ctx_e1_hit;
  logic [PD_AW-1:0] ctx_tail_live[CONTEXTS];

  // Grant order per output
  logic [SLOTI_W-1:0] act_sel[OUTPUTS];  // slot of the active grant
  logic [SLOTI_W-1:0] wr_sel[OUTPUTS];  // slot that takes the next grant
  logic [CONTEXTS-1:0] ctx_active;
  logic [CONTEXTS-1:0] other_ready;  // the grant after this one has its head
  logic signed [CREDIT_W-1:0] out_credit[OUTPUTS];  // left by the last grant to end
  logic [DESC_W-1:0] out_desc[OUTPUTS];
  logic signed [CREDIT_W-1:0] eff_credit[CONTEXTS];
  logic [DESC_W-1:0] eff_desc[CONTEXTS];
  logic [CONTEXTS-1:0] hold_read;
  logic [CONTEXTS-1:0] bad_read;
  logic [CONTEXTS-1:0] bad_infl;
  logic [CONTEXTS-1:0] retry_infl;
  logic [CONTEXTS-1:0] zend;  // grant ends with no frame
  grant_end_e zend_reason[CONTEXTS];
  logic [CONTEXTS-1:0] end_now;
  logic [CONTEXTS-1:0] switch_rd;  // successor read slot goes to the next grant

  // Per-output credit state
  logic [SLOT_W-1:0] slot_count[OUTPUTS];
  logic [NCELL_W-1:0] take_prev[OUTPUTS];  // cells taken in the previous cycle
  logic [CONTEXTS-1:0] fits_held;

  // START ARBITRATION
  logic [CONTEXTS-1:0] start_req;
  logic [CONTEXTS-1:0] start_gnt;
  logic start_any;
  logic [CTX_W-1:0] start_idx;
  logic [CTX_W-1:0] start_ctx_q;
  logic [PD_AW-1:0] start_head;
  logic [PD_AW-1:0] start_tail;

  // READ ARBITRATION
  logic deq_room;
  logic [OUTPUTS-1:0] out_rd_known;  // next address in a register
  logic [OUTPUTS-1:0] out_rd_next;  // successor of the PD read now
  logic [OUTPUTS-1:0] out_rd_req;
  logic [OUTPUTS-1:0] out_rd_gnt;
  logic out_rd_any;
  logic flush_rd_req;
  logic flush_rd_win;
  logic [FLUSH_WAIT_W-1:0] flush_wait;
  logic [CONTEXTS-1:0] rd_win;  // read won by the context's output
  logic [CONTEXTS-1:0] rd_win_ctx;  // context the read is for
  logic [CTX_W-1:0] rd_ctx;
  logic rd_q;
  logic [CTX_W-1:0] rd_ctx_q;

  // COMMIT
  logic [CONTEXTS-1:0] infl;
  logic [CONTEXTS-1:0] commit;
  logic [CONTEXTS-1:0] finish;
  logic [NCELL_W-1:0] rd_cells;
  logic signed [CREDIT_W-1:0] credit_left[CONTEXTS];
  logic [DESC_W-1:0] desc_left[CONTEXTS];
  logic [CONTEXTS-1:0] empty_after;
  grant_end_e finish_reason[CONTEXTS];
  logic [CONTEXTS-1:0] start_end;
  logic commit_any;
  logic finish_any;
  logic [QID_W-1:0] commit_qid;
  logic [PD_AW-1:0] commit_addr;
  logic commit_discard;
  logic [OUT_W-1:0] commit_out;
  logic commit_empties;

  // DEQUEUE FIFO
  deq_t deq_push_data;
  logic deq_in_ready;
  logic [DEQ_COUNT_W-1:0] deq_count;

  // QUEUE STATE
  logic [QM.queues-1:0] q_set;
  logic [QM.queues-1:0] q_clear;

  // INIT SWEEP
  // Every queue starts empty with PD q as its dummy tail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_qid  <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_qid <= init_qid + 1'b1;
      if (init_qid == LAST_QID) init_done <= 1'b1;
    end
  end

  // POINTER TABLES
  assign head_we    = !init_done || finish_any;
  assign head_waddr = init_done ? commit_qid : init_qid;
  assign head_wdata = init_done ? pd_rd_data.next : PD_AW'(init_qid);
  assign head_re    = start_any;
  assign head_raddr = ctx_in_qid[start_idx];

  assign tail_we    = !init_done || e1_valid;
  assign tail_waddr = init_done ? e1_qid : init_qid;
  assign tail_wdata = init_done ? e1_dummy : PD_AW'(init_qid);

  hum_ram_1r1w #(
      .DEPTH(QM.queues),
      .WIDTH(PD_AW)
  ) u_head (
      .clk  (clk),
      .we   (head_we),
      .waddr(head_waddr),
      .wdata(head_wdata),
      .re   (head_re),
      .raddr(head_raddr),
      .rdata(head_rdata)
  );

  // Enqueue's own copy of the tail table
  hum_ram_1r1w #(
      .DEPTH(QM.queues),
      .WIDTH(PD_AW)
  ) u_tail_enq (
      .clk  (clk),
      .we   (tail_we),
      .waddr(tail_waddr),
      .wdata(tail_wdata),
      .re   (enq_fire),
      .raddr(QID_W'(enq.qid)),
      .rdata(tail_enq_rdata)
  );

  // Copy for the empty test at grant start
  hum_ram_1r1w #(
      .DEPTH(QM.queues),
      .WIDTH(PD_AW)
  ) u_tail_deq (
      .clk  (clk),
      .we   (tail_we),
      .waddr(tail_waddr),
      .wdata(tail_wdata),
      .re   (head_re),
      .raddr(head_raddr),
      .rdata(tail_deq_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_head_valid <= 1'b0;
      last_tail_valid <= 1'b0;
    end else begin
      last_head_valid <= head_we;
      last_tail_valid <= tail_we;
    end
  end

  always_ff @(posedge clk) begin
    last_head_qid <= head_waddr;
    last_head_ptr <= head_wdata;
    last_tail_qid <= tail_waddr;
    last_tail_ptr <= tail_wdata;
  end

  // ENQUEUE
  // E0 reads the tail and takes a new dummy. E1 writes the PD into the old dummy and
  // moves the tail to the new one.
  assign enq_ready = init_done && free_avail && !pd_buffer_high;
  assign enq_fire  = enq_valid && enq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= enq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_fire) begin
      e1_qid   <= QID_W'(enq.qid);
      e1_pd    <= enq.pd;
      e1_dummy <= free_alloc_idx;
    end
  end

  assign e1_tail = (last_tail_valid && (last_tail_qid == e1_qid)) ? last_tail_ptr : tail_enq_rdata;

  assign pd_wr_valid = e1_valid;
  assign pd_wr_addr = e1_tail;
  assign pd_wr_data = '{pd: e1_pd, next: e1_dummy};

  hum_qm_free_list #(
      .QM(QM)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .avail     (free_avail),
      .alloc_idx (free_alloc_idx),
      .alloc     (enq_fire),
      .free_valid(commit_any),
      .free_idx  (commit_addr),
      .free_count(pd_avail)
  );

  hum_qm_pd_store #(
      .QM(QM),
      .WIDTH($bits(pd_entry_t)),
      .BANKS(PD_BANKS),
      .BUFFER_DEPTH(4)
  ) u_pd_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (pd_wr_valid),
      .wr_addr    (pd_wr_addr),
      .wr_data    (pd_wr_data),
      .rd_valid   (pd_rd_valid),
      .rd_addr    (pd_rd_addr),
      .rd_data    (pd_rd_data),
      .buffer_high(pd_buffer_high)
  );

  // CONTEXT INPUTS
  // Contexts o + k * OUTPUTS serve output o and take its grants in turn, so the
  // following grants read their heads while the active one streams. The last
  // context serves flushes.
  always_comb begin
    for (int unsigned c = 0; c < GRANT_CTX; c++) begin
      ctx_valid[c]  = grant_valid[c%OUTPUTS] && (wr_sel[c%OUTPUTS] == SLOTI_W'(c / OUTPUTS));
      ctx_in_qid[c] = QID_W'(grant[c%OUTPUTS].qid);
    end
    ctx_valid[FLUSH]  = flush_valid;
    ctx_in_qid[FLUSH] = QID_W'(flush_qid);
  end

  // A queue is walked by one context at a time, so a request for a queue that is
  // already active waits.
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      logic busy;
      busy = 1'b0;
      for (int unsigned k = 0; k < CONTEXTS; k++) begin
        if ((ctx_state[k] != CTX_IDLE) && (ctx_qid[k] == ctx_in_qid[c])) busy = 1'b1;
      end
      start_req[c] = init_done && (ctx_state[c] == CTX_IDLE) && ctx_valid[c] && !busy;
    end
  end

  hum_rr_arb #(
      .N(CONTEXTS)
  ) u_start_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (start_req),
      .accept     (start_any),
      .grant      (start_gnt),
      .grant_valid(start_any),
      .grant_index(start_idx)
  );

  always_comb begin
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      grant_ready[o] = 1'b0;
      for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
        if (start_gnt[o+k*OUTPUTS]) grant_ready[o] = 1'b1;
      end
    end
  end

  assign flush_ready = start_gnt[FLUSH];

  always_ff @(posedge clk) begin
    if (start_any) start_ctx_q <= start_idx;
  end

  assign start_head = (last_head_valid && (last_head_qid == ctx_qid[start_ctx_q])) ?
      last_head_ptr : head_rdata;
  assign start_tail = (last_tail_valid && (last_tail_qid == ctx_qid[start_ctx_q])) ?
      last_tail_ptr : tail_deq_rdata;

  // Tail as seen this cycle, including the enqueue writing now
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      ctx_e1_hit[c] = e1_valid && (e1_qid == ctx_qid[c]);
      if (ctx_e1_hit[c]) ctx_tail_live[c] = e1_dummy;
      else if (ctx_state[c] == CTX_START) ctx_tail_live[c] = start_tail;
      else ctx_tail_live[c] = ctx_tail[c];
    end
  end

  // GRANT ORDER
  // A continuing grant takes the credit and descriptors its predecessor left, read
  // once it is active. The predecessor ended at least one cycle before.
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      ctx_active[c] = 1'b0;
      eff_credit[c] = ctx_credit[c];
      eff_desc[c]   = ctx_desc[c];
      if (c < GRANT_CTX) begin
        ctx_active[c] = (act_sel[c%OUTPUTS] == SLOTI_W'(c / OUTPUTS));
        if (ctx_inherit[c]) begin
          eff_credit[c] = out_credit[c%OUTPUTS];
          eff_desc[c]   = out_desc[c%OUTPUTS];
        end
      end
    end
  end

  // End checks of a grant before its first frame. A read of an address that the
  // enqueue writes in the same cycle is forwarded by the PD store, so it waits only
  // when the queue looked empty at the read.
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      logic empty_read;
      logic empty_infl;
      logic spent;
      empty_read = (ctx_ptr[c] == ctx_tail_live[c]);
      empty_infl = (ctx_addr[c] == ctx_tail[c]);
      spent = (eff_desc[c] == '0) || (eff_credit[c] <= 0);
      hold_read[c] = ctx_e1_hit[c] && (ctx_ptr[c] == ctx_tail[c]);
      bad_read[c] = (c < GRANT_CTX) && (empty_read || spent);
      retry_infl[c] = (c < GRANT_CTX) && ctx_first[c] && empty_infl && ctx_e1_hit[c];
      bad_infl[c] = (c < GRANT_CTX) && ctx_first[c] && ((empty_infl && !ctx_e1_hit[c]) || spent);
      if ((ctx_state[c] == CTX_INFL) ? empty_infl : empty_read) zend_reason[c] = GRANT_EMPTY;
      else if (eff_desc[c] == '0) zend_reason[c] = GRANT_DESC;
      else zend_reason[c] = GRANT_CREDIT;
    end
  end

  // The grant after each one, ready to take the read slot
  always_comb begin
    other_ready = '0;
    for (int unsigned c = 0; c < GRANT_CTX; c++) begin
      other_ready[c] = (ctx_state[(c+OUTPUTS)%GRANT_CTX] == CTX_READ)
          && !hold_read[(c+OUTPUTS)%GRANT_CTX];
    end
  end

  // READ ARBITRATION
  // A context whose PD read returns this cycle asks again at once for the PD's
  // successor, so one queue can stream at one frame per cycle. When that PD turns
  // out to be the grant's last, the read goes to the head of the output's next
  // grant instead, so queues change without a gap. Outputs share the port
  // round-robin, and the flush takes cycles no output wants, or every 16th. A
  // successor read is wasted when the grant ends with no next grant ready, so a
  // context with its next address already known goes first.
  assign deq_room = (deq_count <= DEQ_COUNT_W'(1));

  always_comb begin
    out_rd_known = '0;
    out_rd_next  = '0;
    for (int unsigned c = 0; c < GRANT_CTX; c++) begin
      logic [PCIE_W:0] need;
      need = (PCIE_W + 1)'(cells_of_len(ctx_len[c])) + (PCIE_W + 1)'(take_prev[c%OUTPUTS]);
      fits_held[c] = (need <= (PCIE_W + 1)'(pcie_credit[c%OUTPUTS]));
      if (deq_room && ctx_active[c] && (ctx_state[c] == CTX_READ)
          && (slot_count[c%OUTPUTS] != '0) && (!ctx_len_known[c] || fits_held[c])
          && !bad_read[c] && !hold_read[c]) begin
        out_rd_known[c%OUTPUTS] = 1'b1;
      end
      if (deq_room && ctx_active[c] && (ctx_state[c] == CTX_INFL)
          && (slot_count[c%OUTPUTS] >= SLOT_W'(2))
          && ((eff_desc[c] > DESC_W'(1)) || other_ready[c])) begin
        out_rd_next[c%OUTPUTS] = 1'b1;
      end
    end
    fits_held[FLUSH] = 1'b1;
    out_rd_req = (|out_rd_known) ? out_rd_known : out_rd_next;
    flush_rd_req = deq_room && ((ctx_state[FLUSH] == CTX_READ) || (ctx_state[FLUSH] == CTX_INFL));
    flush_rd_win = flush_rd_req && (!out_rd_any || (flush_wait == FLUSH_WAIT_MAX));
  end

  hum_rr_arb #(
      .N(OUTPUTS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (out_rd_req),
      .accept     (out_rd_any && !flush_rd_win),
      .grant      (out_rd_gnt),
      .grant_valid(out_rd_any),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    rd_win = '0;
    if (flush_rd_win) begin
      rd_win[FLUSH] = 1'b1;
    end else begin
      for (int unsigned c = 0; c < GRANT_CTX; c++) begin
        rd_win[c] = out_rd_gnt[c%OUTPUTS] && ctx_active[c];
      end
    end
  end

  assign pd_rd_valid = |rd_win;

  always_comb begin
    pd_rd_addr = '0;
    rd_win_ctx = '0;
    rd_ctx     = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      switch_rd[c] = (c < GRANT_CTX) && (ctx_state[c] == CTX_INFL) && end_now[c] && other_ready[c];
      if (rd_win[c]) begin
        if (switch_rd[c]) begin
          pd_rd_addr = ctx_ptr[(c+OUTPUTS)%GRANT_CTX];
          rd_win_ctx[(c+OUTPUTS)%GRANT_CTX] = 1'b1;
          rd_ctx = CTX_W'((c + OUTPUTS) % GRANT_CTX);
        end else begin
          pd_rd_addr = (ctx_state[c] == CTX_INFL) ? pd_rd_data.next : ctx_ptr[c];
          rd_win_ctx[c] = 1'b1;
          rd_ctx = CTX_W'(c);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q       <= 1'b0;
      flush_wait <= '0;
    end else begin
      rd_q <= pd_rd_valid;
      if (!flush_rd_req || flush_rd_win) flush_wait <= '0;
      else if (flush_wait != FLUSH_WAIT_MAX) flush_wait <= flush_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pd_rd_valid) rd_ctx_q <= rd_ctx;
  end

  // COMMIT
  // The PD read in the previous cycle is committed when its output has a slot and
  // enough PCIe credit. The take of the previous cycle is not in pcie_credit yet, so
  // it is subtracted here.
  assign rd_cells = cells_of_len(pd_rd_data.pd.len);

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      logic fits;
      logic end_desc;
      logic end_credit;
      // A read won by a context that has since finished or gone back to waiting is dropped.
      infl[c] = rd_q && (rd_ctx_q == CTX_W'(c)) && (ctx_state[c] == CTX_INFL);
      fits = 1'b1;
      if (c < GRANT_CTX) begin
        fits = ((PCIE_W + 1)'(rd_cells) + (PCIE_W + 1)'(take_prev[c%OUTPUTS]))
            <= (PCIE_W + 1)'(pcie_credit[c%OUTPUTS]);
        commit[c] = infl[c] && !bad_infl[c] && !retry_infl[c] && (slot_count[c%OUTPUTS] != '0)
            && fits;
      end else begin
        commit[c] = infl[c];
      end
      credit_left[c] = eff_credit[c] - $signed({1'b0, pd_rd_data.pd.len});
      desc_left[c] = eff_desc[c] - 1'b1;
      empty_after[c] = (pd_rd_data.next == ctx_tail_live[c]);
      end_desc = (c < GRANT_CTX) && (desc_left[c] == '0);
      end_credit = (c < GRANT_CTX) && (credit_left[c] <= 0);
      finish[c] = commit[c] && (empty_after[c] || end_desc || end_credit);
      if (empty_after[c]) finish_reason[c] = GRANT_EMPTY;
      else if (end_desc) finish_reason[c] = GRANT_DESC;
      else finish_reason[c] = GRANT_CREDIT;
      zend[c] = ctx_active[c] && (((ctx_state[c] == CTX_READ) && bad_read[c])
          || (infl[c] && bad_infl[c]));
      end_now[c] = finish[c] || zend[c];
    end
  end

  always_comb begin
    commit_any     = |commit;
    finish_any     = |finish;
    commit_qid     = '0;
    commit_addr    = '0;
    commit_discard = 1'b0;
    commit_out     = '0;
    commit_empties = 1'b0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (infl[c]) begin
        commit_qid     = ctx_qid[c];
        commit_addr    = ctx_addr[c];
        commit_discard = (c == FLUSH);
        commit_out     = (c < GRANT_CTX) ? OUT_W'(c % OUTPUTS) : '0;
        commit_empties = commit[c] && empty_after[c];
      end
    end
  end

  // Empty test at flush start
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      start_end[c] = (c == FLUSH) && (ctx_state[c] == CTX_START) && (start_head == ctx_tail_live[c]);
    end
  end

  // CONTEXT STATE
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      ctx_state_d[c]     = ctx_state[c];
      ctx_qid_d[c]       = ctx_qid[c];
      ctx_ptr_d[c]       = ctx_ptr[c];
      ctx_addr_d[c]      = ctx_addr[c];
      ctx_tail_d[c]      = ctx_tail_live[c];
      ctx_credit_d[c]    = ctx_credit[c];
      ctx_desc_d[c]      = ctx_desc[c];
      ctx_bytes_d[c]     = ctx_bytes[c];
      ctx_frames_d[c]    = ctx_frames[c];
      ctx_len_known_d[c] = ctx_len_known[c];
      ctx_len_d[c]       = ctx_len[c];
      ctx_inherit_d[c]   = ctx_inherit[c];
      ctx_first_d[c]     = ctx_first[c];

      // Inherited values are taken over once the grant is active.
      if (ctx_active[c] && ctx_inherit[c] && (ctx_state[c] != CTX_IDLE)) begin
        ctx_credit_d[c]  = eff_credit[c];
        ctx_desc_d[c]    = eff_desc[c];
        ctx_inherit_d[c] = 1'b0;
      end

      unique case (ctx_state[c])
        CTX_IDLE: begin
          if (start_gnt[c]) begin
            ctx_state_d[c]     = CTX_START;
            ctx_qid_d[c]       = ctx_in_qid[c];
            ctx_bytes_d[c]     = '0;
            ctx_frames_d[c]    = '0;
            ctx_len_known_d[c] = 1'b0;
            ctx_first_d[c]     = 1'b1;
            ctx_inherit_d[c]   = 1'b0;
            ctx_credit_d[c]    = '0;
            ctx_desc_d[c]      = '0;
            if (c < GRANT_CTX) begin
              ctx_inherit_d[c] = grant[c%OUTPUTS].cont;
              ctx_credit_d[c]  = grant[c%OUTPUTS].credit;
              ctx_desc_d[c]    = grant[c%OUTPUTS].desc;
            end
          end
        end

        CTX_START: begin
          ctx_ptr_d[c]   = start_head;
          ctx_state_d[c] = start_end[c] ? CTX_IDLE : CTX_READ;
        end

        CTX_READ: begin
          if (zend[c]) begin
            ctx_state_d[c] = CTX_IDLE;
          end else if (rd_win_ctx[c]) begin
            ctx_state_d[c] = CTX_INFL;
            ctx_addr_d[c]  = ctx_ptr[c];
          end
        end

        CTX_INFL: begin
          if (zend[c]) begin
            ctx_state_d[c] = CTX_IDLE;
          end else if (commit[c]) begin
            ctx_credit_d[c]    = credit_left[c];
            ctx_desc_d[c]      = desc_left[c];
            ctx_bytes_d[c]     = ctx_bytes[c] + CREDIT_W'(pd_rd_data.pd.len);
            ctx_frames_d[c]    = ctx_frames[c] + 1'b1;
            ctx_len_known_d[c] = 1'b0;
            ctx_first_d[c]     = 1'b0;
            if (finish[c]) begin
              ctx_state_d[c] = CTX_IDLE;
            end else if (rd_win_ctx[c]) begin
              ctx_state_d[c] = CTX_INFL;
              ctx_addr_d[c]  = pd_rd_data.next;
            end else begin
              ctx_state_d[c] = CTX_READ;
              ctx_ptr_d[c]   = pd_rd_data.next;
            end
          end else if (retry_infl[c]) begin
            ctx_state_d[c] = CTX_READ;
            ctx_ptr_d[c]   = ctx_addr[c];
          end else begin
            // Wait for credit with the length known, and read the PD again then.
            ctx_state_d[c]     = CTX_READ;
            ctx_ptr_d[c]       = ctx_addr[c];
            ctx_len_known_d[c] = 1'b1;
            ctx_len_d[c]       = pd_rd_data.pd.len;
          end
        end

        default: ctx_state_d[c] = CTX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) ctx_state[c] <= CTX_IDLE;
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) ctx_state[c] <= ctx_state_d[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      ctx_qid[c]       <= ctx_qid_d[c];
      ctx_ptr[c]       <= ctx_ptr_d[c];
      ctx_addr[c]      <= ctx_addr_d[c];
      ctx_tail[c]      <= ctx_tail_d[c];
      ctx_credit[c]    <= ctx_credit_d[c];
      ctx_desc[c]      <= ctx_desc_d[c];
      ctx_bytes[c]     <= ctx_bytes_d[c];
      ctx_frames[c]    <= ctx_frames_d[c];
      ctx_len_known[c] <= ctx_len_known_d[c];
      ctx_len[c]       <= ctx_len_d[c];
      ctx_inherit[c]   <= ctx_inherit_d[c];
      ctx_first[c]     <= ctx_first_d[c];
    end
  end

  // OUTPUT CREDITS AND GRANT RESULTS
  always_comb begin
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      pcie_take_valid[o] = 1'b0;
      for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
        if (commit[o+k*OUTPUTS]) pcie_take_valid[o] = 1'b1;
      end
      pcie_take_cells[o] = rd_cells;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        slot_count[o] <= SLOT_W'(QM.egress_frames);
        take_prev[o]  <= '0;
        out_credit[o] <= '0;
        out_desc[o]   <= '0;
      end
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        act_sel[o] <= '0;
        wr_sel[o]  <= '0;
      end
      done_valid       <= '0;
      flush_done_valid <= 1'b0;
    end else begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        logic ended;
        ended = 1'b0;
        for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
          if (end_now[o+k*OUTPUTS]) ended = 1'b1;
        end
        slot_count[o] <= slot_count[o] - SLOT_W'(pcie_take_valid[o]) + SLOT_W'(slot_free[o]);
        take_prev[o]  <= pcie_take_valid[o] ? rd_cells : '0;
        done_valid[o] <= ended;
        if (grant_ready[o]) wr_sel[o] <= wr_sel[o] + 1'b1;
        if (ended) act_sel[o] <= act_sel[o] + 1'b1;
        for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
          if (finish[o+k*OUTPUTS]) begin
            out_credit[o] <= credit_left[o+k*OUTPUTS];
            out_desc[o]   <= desc_left[o+k*OUTPUTS];
          end else if (zend[o+k*OUTPUTS]) begin
            out_credit[o] <= eff_credit[o+k*OUTPUTS];
            out_desc[o]   <= eff_desc[o+k*OUTPUTS];
          end
        end
      end
      flush_done_valid <= finish[FLUSH] || start_end[FLUSH];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      for (int unsigned k = 0; k < GRANT_SLOTS; k++) begin
        if (zend[o+k*OUTPUTS]) begin
          done[o].qid    <= QUEUE_W'(ctx_qid[o+k*OUTPUTS]);
          done[o].bytes  <= ctx_bytes[o+k*OUTPUTS];
          done[o].frames <= ctx_frames[o+k*OUTPUTS];
          done[o].reason <= zend_reason[o+k*OUTPUTS];
        end else if (finish[o+k*OUTPUTS]) begin
          done[o].qid    <= QUEUE_W'(ctx_qid[o+k*OUTPUTS]);
          done[o].bytes  <= ctx_bytes_d[o+k*OUTPUTS];
          done[o].frames <= ctx_frames_d[o+k*OUTPUTS];
          done[o].reason <= finish_reason[o+k*OUTPUTS];
        end
      end
    end
    flush_done_qid <= QUEUE_W'(ctx_qid[FLUSH]);
  end

  // DEQUEUE FIFO
  // Reads are issued only while the FIFO holds at most one PD, so a commit always
  // finds room.
  always_comb begin
    deq_push_data         = '0;
    deq_push_data.out     = HOST_W'(commit_out);
    deq_push_data.qid     = QUEUE_W'(commit_qid);
    deq_push_data.pd      = pd_rd_data.pd;
    deq_push_data.discard = commit_discard;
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

  // QUEUE STATE
  // An enqueue in the cycle of the emptying dequeue moves the tail first, so the
  // dequeue does not see the queue empty and set and clear never meet.
  always_comb begin
    q_set   = '0;
    q_clear = '0;
    if (e1_valid) q_set[e1_qid] = 1'b1;
    if (commit_empties) q_clear[commit_qid] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_nonempty <= '0;
    end else begin
      q_nonempty <= (q_nonempty & ~q_clear) | q_set;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS

  // Handshakes
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> (enq_valid && $stable(
      enq
  )));

  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid && !flush_ready) |=> (flush_valid && $stable(
      flush_qid
  )));

  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (deq_valid && !deq_ready) |=> (deq_valid && $stable(
      deq
  )));

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_out_assert
    a_grant_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (grant_valid[o] && !grant_ready[o]) |=> (grant_valid[o] && $stable(
        grant[o]
    )));

    // Grants go to the two contexts of the output in turn
    a_grant_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_ready[o] |-> (ctx_state[o+32'(wr_sel[o])*OUTPUTS] == CTX_IDLE));

    // Only the active grant commits or ends
    for (genvar k = 0; k < GRANT_SLOTS; k++) begin : g_slot
      a_done_active :
      assert property (@(posedge clk) disable iff (!rst_n)
          end_now[o+k*OUTPUTS] |-> (ctx_active[o+k*OUTPUTS]
          && (ctx_state[o+k*OUTPUTS] != CTX_IDLE)));

      a_commit_active :
      assert property (@(posedge clk) disable iff (!rst_n)
          commit[o+k*OUTPUTS] |-> ctx_active[o+k*OUTPUTS]);
    end

    // With the active slot idle, no grant is held.
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_state[o+32'(act_sel[o])*OUTPUTS] == CTX_IDLE) |-> (act_sel[o] == wr_sel[o]));

    // No commit beyond the PCIe credit
    a_pcie_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        pcie_take_valid[o] |->
        (32'(pcie_take_cells[o]) + 32'(take_prev[o]) <= 32'(pcie_credit[o])));

    a_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_count[o]) <= QM.egress_frames);

    a_slot_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        pcie_take_valid[o] |-> (slot_count[o] != '0));
  end

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commit));

  a_deq_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_any |-> deq_in_ready);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_end));

  a_enq_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) enq_fire |-> init_done);

  // A queue is walked by at most one context
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx_assert
    for (genvar k = c + 1; k < CONTEXTS; k++) begin : g_pair
      a_queue_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
          ((ctx_state[c] != CTX_IDLE) && (ctx_state[k] != CTX_IDLE)) |->
          (ctx_qid[c] != ctx_qid[k]));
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
        assert (commit_empties == (shadow[commit_qid].size() == 0 && !ctx_e1_hit[rd_ctx_q]))
        else $error("hum_queue_mgr: queue %0d empty test disagrees with the shadow", commit_qid);
      end
      if (e1_valid) shadow[e1_qid].push_back(e1_pd);
    end
  end
`endif

endmodule
