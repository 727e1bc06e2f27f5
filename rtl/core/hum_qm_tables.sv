// Queue tables of the queue manager: head and tail pointers, enqueue, free PDs and the PD store.
module hum_qm_tables
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type entry_t = logic [63:0],
    localparam int unsigned QID_W = $clog2(QM.queues),
    localparam int unsigned PD_AW = $clog2(QM.pds)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // ENQUEUE
    output logic [PD_W-1:0] pd_avail,
    input  logic            enq_valid,
    output logic            enq_ready,
    input  enq_t            enq,

    // Enqueue writing its PD now
    output logic             e1_valid,
    output logic [QID_W-1:0] e1_qid,
    output logic [PD_AW-1:0] e1_dummy,

    // QUEUE STATE
    output logic [QM.queues-1:0] q_nonempty,
    input  logic                 q_clear_valid,
    input  logic [    QID_W-1:0] q_clear_qid,

    // HEAD AND TAIL READ AT GRANT START, DATA ONE CYCLE LATER
    input  logic             start_valid,
    input  logic [QID_W-1:0] start_qid,
    output logic [PD_AW-1:0] start_head,
    output logic [PD_AW-1:0] start_tail,

    // HEAD WRITE AT EACH DEQUEUE
    input logic             head_we,
    input logic [QID_W-1:0] head_qid,
    input logic [PD_AW-1:0] head_ptr,

    // PD READ, DATA ONE CYCLE LATER
    input  logic               rd_valid,
    input  logic   [PD_AW-1:0] rd_addr,
    output entry_t             rd_data,

    // PD RETURN
    input logic             free_valid,
    input logic [PD_AW-1:0] free_idx
);

  localparam int unsigned PD_BANKS = 8;
  localparam logic [QID_W-1:0] LAST_QID = QID_W'(QM.queues - 1);

  // INIT SWEEP
  logic [QID_W-1:0] init_qid;

  // POINTER TABLES
  logic head_wr;
  logic [QID_W-1:0] head_waddr;
  logic [PD_AW-1:0] head_wdata;
  logic [PD_AW-1:0] head_rdata;
  logic tail_we;
  logic [QID_W-1:0] tail_waddr;
  logic [PD_AW-1:0] tail_wdata;
  logic [PD_AW-1:0] tail_enq_rdata;
  logic [PD_AW-1:0] tail_deq_rdata;
  logic [QID_W-1:0] start_qid_q;

  // Last tail write, for reads issued in the same cycle
  logic last_tail_valid;
  logic [QID_W-1:0] last_tail_qid;
  logic [PD_AW-1:0] last_tail_ptr;

  // ENQUEUE PIPELINE
  logic enq_fire;
  logic free_avail;
  logic [PD_AW-1:0] free_alloc_idx;
  pd_t e1_pd;
  logic [PD_AW-1:0] e1_tail;  // old dummy, written now

  // PD STORE
  entry_t pd_wr_data;
  logic pd_buffer_high;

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
  assign head_wr    = !init_done || head_we;
  assign head_waddr = init_done ? head_qid : init_qid;
  assign head_wdata = init_done ? head_ptr : PD_AW'(init_qid);

  assign tail_we    = !init_done || e1_valid;
  assign tail_waddr = init_done ? e1_qid : init_qid;
  assign tail_wdata = init_done ? e1_dummy : PD_AW'(init_qid);

  hum_ram_1r1w #(
      .DEPTH(QM.queues),
      .WIDTH(PD_AW)
  ) u_head (
      .clk  (clk),
      .we   (head_wr),
      .waddr(head_waddr),
      .wdata(head_wdata),
      .re   (start_valid),
      .raddr(start_qid),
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
      .re   (start_valid),
      .raddr(start_qid),
      .rdata(tail_deq_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tail_valid <= 1'b0;
    end else begin
      last_tail_valid <= tail_we;
    end
  end

  always_ff @(posedge clk) begin
    last_tail_qid <= tail_waddr;
    last_tail_ptr <= tail_wdata;
    if (start_valid) start_qid_q <= start_qid;
  end

  // The tail RAMs may see a read and a write of one queue in the same cycle, and
  // the macro does not say what it returns then, so the write is forwarded here.
  // The head RAM never does, because a queue is read at grant start only while no
  // grant or flush holds it, and only a holder writes it.
  assign start_head = head_rdata;
  assign start_tail = (last_tail_valid && (last_tail_qid == start_qid_q)) ?
      last_tail_ptr : tail_deq_rdata;

  // ENQUEUE
  // E0 reads the tail and takes a new dummy. E1 writes the PD into the old dummy and
  // moves the tail to the new one.
  assign enq_ready = init_done && free_avail && !pd_buffer_high;
  assign enq_fire = enq_valid && enq_ready;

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
  assign pd_wr_data = entry_t'({e1_pd, e1_dummy});

  hum_qm_free_list #(
      .QM(QM)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .avail     (free_avail),
      .alloc_idx (free_alloc_idx),
      .alloc     (enq_fire),
      .free_valid(free_valid),
      .free_idx  (free_idx),
      .free_count(pd_avail)
  );

  hum_qm_pd_store #(
      .QM(QM),
      .WIDTH($bits(entry_t)),
      .BANKS(PD_BANKS),
      .BUFFER_DEPTH(4)
  ) u_pd_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (e1_valid),
      .wr_addr    (e1_tail),
      .wr_data    (pd_wr_data),
      .rd_valid   (rd_valid),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .buffer_high(pd_buffer_high)
  );

  // QUEUE STATE
  // An enqueue in the cycle of the emptying dequeue moves the tail first, so the
  // dequeue does not see the queue empty and set and clear never meet.
  always_comb begin
    q_set   = '0;
    q_clear = '0;
    if (e1_valid) q_set[e1_qid] = 1'b1;
    if (q_clear_valid) q_clear[q_clear_qid] = 1'b1;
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
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> (enq_valid && $stable(
      enq
  )));

  a_enq_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) enq_fire |-> init_done);

  // The head RAM is never read and written at one address in the same cycle.
  a_head_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_wr && start_valid) |-> (head_waddr != start_qid));

  a_set_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (e1_valid && q_clear_valid) |-> (e1_qid != q_clear_qid));

  a_start_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> init_done);
`endif

endmodule
