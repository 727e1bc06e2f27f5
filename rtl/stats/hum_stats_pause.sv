// Pause time of every queue of one direction, kept as differences of free-running pair counts.
module hum_stats_pause
  import hum_pkg::*;
  import hum_stats_pkg::*;
#(
    parameter stat_pause_cfg_t PAUSE = '{queues: 136, classes: 4, pairs: 1},
    parameter type op_t = hum_stats_pkg::stat_op_t,
    localparam int unsigned QID_W = $clog2(PAUSE.queues),
    localparam int unsigned FUNCS = PAUSE.queues / PAUSE.classes,
    localparam int unsigned PAIR_W = (PAUSE.pairs > 1) ? $clog2(PAUSE.pairs) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // QUEUE STATE
    input logic [PAUSE.queues-1:0] nonempty,
    input logic [FUNCS-1:0][PAIR_W-1:0] func_pair,  // pair a queue takes when it fills
    input logic [PAUSE.pairs-1:0][PAUSE.classes-1:0] paused,

    // WINDOW ACCESS
    input  logic                    acc_valid,  // pulse, one access at a time
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                     acc,        // read or write of the counter of queue acc.addr
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    rsp_valid,
    output logic [STAT_COUNT_W-1:0] rsp_value   // count of the cycles before the access
);

  localparam int unsigned CLASS_SHIFT = $clog2(PAUSE.classes);
  localparam int unsigned FUNC_IDX_W = QID_W - CLASS_SHIFT;
  localparam int unsigned HISTORY = 3;  // counter writes kept for forwarding
  localparam int unsigned HALF = STAT_COUNT_W / 2;

  typedef logic [STAT_COUNT_W-1:0] count_t;
  typedef count_t [PAUSE.pairs-1:0] pair_counts_t;

  typedef struct packed {
    logic [PAIR_W-1:0] pair;
    count_t            start;  // pair count when the queue turned non-empty
  } start_t;

  typedef struct packed {
    logic             valid;
    logic [QID_W-1:0] qid;
    count_t           value;
  } write_t;

  typedef struct packed {
    logic                  write;
    logic [QID_W-1:0]      qid;
    logic [STAT_BYTES-1:0] bytes;
    count_t                wdata;
  } access_t;

  function automatic logic [FUNC_IDX_W-1:0] func_of(input logic [QID_W-1:0] qid);
    return FUNC_IDX_W'(qid >> CLASS_SHIFT);
  endfunction

  // Every pair count of the queue's class
  function automatic pair_counts_t class_counts(
      input count_t [PAUSE.pairs-1:0][PAUSE.classes-1:0] counts,
      input logic [CLASS_SHIFT-1:0] tclass);
    pair_counts_t picked;
    for (int unsigned p = 0; p < PAUSE.pairs; p++) picked[p] = counts[p][tclass];
    return picked;
  endfunction

  // The newest of the history entries that has the queue, else the value read
  function automatic count_t forward(input count_t read, input logic [QID_W-1:0] qid,
                                     input write_t [HISTORY-1:0] writes);
    count_t value;
    value = read;
    for (int i = HISTORY - 1; i >= 0; i--) begin
      if (writes[i].valid && writes[i].qid == qid) value = writes[i].value;
    end
    return value;
  endfunction

  // Carry-select add, to halve the carry chain in front of the RAM write
  function automatic count_t add_count(input count_t a, input count_t b);
    logic [  HALF:0] low;
    logic [HALF-1:0] high;
    logic [HALF-1:0] high_plus_one;
    low = {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]};
    high = a[STAT_COUNT_W-1:HALF] + b[STAT_COUNT_W-1:HALF];
    high_plus_one = HALF'(({a[STAT_COUNT_W-1:HALF], 1'b1} + {b[STAT_COUNT_W-1:HALF], 1'b1}) >> 1);
    return {low[HALF] ? high_plus_one : high, low[HALF-1:0]};
  endfunction

  function automatic count_t pick_pair(input pair_counts_t counts, input logic [PAIR_W-1:0] pair);
    return (PAUSE.pairs > 1) ? counts[pair] : counts[0];
  endfunction

  // Bit B of every queue number, for the encoders
  function automatic logic [PAUSE.queues-1:0] index_bit(input int unsigned b);
    logic [PAUSE.queues-1:0] mask;
    for (int unsigned q = 0; q < PAUSE.queues; q++) mask[q] = 1'(q >> b);
    return mask;
  endfunction

  // ===========================================================================
  // INITIALIZATION SWEEP
  // ===========================================================================
  logic             init_busy;
  logic [QID_W-1:0] init_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_addr <= '0;
    end else if (init_busy) begin
      init_addr <= init_addr + QID_W'(1);
      if (32'(init_addr) == PAUSE.queues - 1) init_busy <= 1'b0;
    end
  end

  assign init_done = !init_busy;

  // ===========================================================================
  // PAIR COUNTS
  // ===========================================================================
  // The levels are registered first, so in any cycle k the count holds the paused
  // cycles before k - 1. A transition seen in cycle t is taken one cycle later,
  // which then reads the count of the cycles before t.
  logic   [PAUSE.pairs-1:0][PAUSE.classes-1:0] paused_q;
  count_t [PAUSE.pairs-1:0][PAUSE.classes-1:0] pair_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused_q   <= '0;
      pair_count <= '0;
    end else begin
      paused_q <= paused;
      for (int unsigned p = 0; p < PAUSE.pairs; p++) begin
        for (int unsigned c = 0; c < PAUSE.classes; c++) begin
          pair_count[p][c] <= pair_count[p][c] + count_t'(paused_q[p][c]);
        end
      end
    end
  end

  // ===========================================================================
  // TRANSITIONS
  // ===========================================================================
  // The queue manager sets one bit (enqueue) and clears one (dequeue or flush)
  // per cycle at most, so each change vector is one-hot and is encoded by OR.
  logic [PAUSE.queues-1:0] seen;  // bitmap of the cycle before
  logic [PAUSE.queues-1:0] rise;
  logic [PAUSE.queues-1:0] fall;
  logic [       QID_W-1:0] rise_qid;
  logic [       QID_W-1:0] fall_qid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else begin
      seen <= nonempty;
    end
  end

  assign rise = nonempty & ~seen;
  assign fall = seen & ~nonempty;

  for (genvar b = 0; b < QID_W; b++) begin : g_encode
    localparam logic [PAUSE.queues-1:0] BIT_SET = index_bit(b);
    assign rise_qid[b] = |(rise & BIT_SET);
    assign fall_qid[b] = |(fall & BIT_SET);
  end

  // ===========================================================================
  // PIPELINE
  // ===========================================================================
  // Stage E issues the RAM reads and writes the start of a rise, stage D
  // registers the read data, stage X takes the difference and stage A adds it to
  // the counter and writes it back. An access also runs A2, which adds the
  // counter, and R, which answers and writes the offset of a write.
  logic                                   e_rise;
  logic                                   e_fall;
  logic                                   e_acc;
  logic         [  QID_W-1:0]             e_rise_qid;
  logic         [  QID_W-1:0]             e_fall_qid;
  access_t                                e_op;
  logic                                   e_ne;  // queue not empty before the access
  logic         [  FUNCS-1:0][PAIR_W-1:0] func_pair_q;

  logic                                   d_fall;
  logic                                   d_acc;
  logic         [  QID_W-1:0]             d_fall_qid;
  access_t                                d_op;
  logic                                   d_ne;
  pair_counts_t                           d_fall_counts;
  pair_counts_t                           d_acc_counts;

  logic                                   x_fall;
  logic                                   x_acc;
  logic         [  QID_W-1:0]             x_fall_qid;
  access_t                                x_op;
  logic                                   x_ne;
  pair_counts_t                           x_fall_counts;
  pair_counts_t                           x_acc_counts;
  start_t                                 x_fall_start;
  start_t                                 x_acc_start;
  count_t                                 x_fall_count;
  count_t                                 x_acc_count;
  count_t                                 x_acc_base;

  logic                                   a_fall;
  logic                                   a_acc;
  logic         [  QID_W-1:0]             a_fall_qid;
  access_t                                a_op;
  count_t                                 a_fall_diff;
  count_t                                 a_acc_diff;
  count_t                                 a_fall_count;
  count_t                                 a_acc_count;
  count_t                                 a_acc_base;
  logic                                   a_fall_newest;  // stage A of the cycle before has it
  logic                                   a_acc_newest;

  logic                                   a2_acc;
  access_t                                a2_op;
  count_t                                 a2_partial;  // offset plus running difference
  count_t                                 a2_diff;
  count_t                                 a2_count;

  logic                                   r_acc;
  access_t                                r_op;
  count_t                                 r_value;
  count_t                                 r_counted;  // counter plus running difference

  write_t       [HISTORY-1:0]             history;  // counter writes, entry 0 the newest

  // RAM ports
  start_t                                 rise_entry;
  start_t                                 fall_start_rdata;
  start_t                                 acc_start_rdata;
  count_t                                 fall_count_rdata;
  count_t                                 acc_count_rdata;
  count_t                                 base_rdata;
  count_t                                 fall_sum;
  logic                                   count_we;
  logic         [  QID_W-1:0]             count_waddr;
  count_t                                 count_wdata;
  logic                                   base_we;
  logic         [  QID_W-1:0]             base_waddr;
  count_t                                 base_wdata;
  count_t                                 new_value;
  count_t                                 new_base;
  logic                                   m_valid;  // write merged a cycle after stage R
  logic         [  QID_W-1:0]             m_qid;
  count_t                                 m_value;
  count_t                                 m_counted;
  logic                                   w_base_valid;  // offset written two cycles after stage R
  logic         [  QID_W-1:0]             w_base_qid;
  count_t                                 w_base_value;

  // STAGE E
  logic         [  QID_W-1:0]             e_acc_qid;
  logic         [ PAIR_W-1:0]             rise_pair;

  assign e_acc_qid = e_op.qid;
  assign rise_pair = (PAUSE.pairs > 1) ? func_pair_q[func_of(e_rise_qid)] : '0;

  always_comb begin
    rise_entry.pair  = rise_pair;
    rise_entry.start = pick_pair(class_counts(pair_count, CLASS_SHIFT'(e_rise_qid)), rise_pair);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_rise <= 1'b0;
      e_fall <= 1'b0;
      e_acc  <= 1'b0;
      d_fall <= 1'b0;
      d_acc  <= 1'b0;
      x_fall <= 1'b0;
      x_acc  <= 1'b0;
      a_fall <= 1'b0;
      a_acc  <= 1'b0;
      a2_acc <= 1'b0;
      r_acc  <= 1'b0;
    end else begin
      e_rise <= |rise;
      e_fall <= |fall;
      e_acc  <= acc_valid;
      d_fall <= e_fall;
      d_acc  <= e_acc;
      x_fall <= d_fall;
      x_acc  <= d_acc;
      a_fall <= x_fall;
      a_acc  <= x_acc;
      a2_acc <= a_acc;
      r_acc  <= a2_acc;
    end
  end

  always_ff @(posedge clk) begin
    e_rise_qid  <= rise_qid;
    e_fall_qid  <= fall_qid;
    func_pair_q <= func_pair;
    if (acc_valid) begin
      e_op <= '{
          write: acc.kind == STAT_OP_WRITE,
          qid: QID_W'(acc.addr),
          bytes: acc.bytes,
          wdata: acc.wdata
      };
      e_ne <= seen[QID_W'(acc.addr)];
    end

    // STAGE D
    d_fall_qid    <= e_fall_qid;
    d_fall_counts <= class_counts(pair_count, CLASS_SHIFT'(e_fall_qid));
    if (e_acc) begin
      d_op         <= e_op;
      d_ne         <= e_ne;
      d_acc_counts <= class_counts(pair_count, CLASS_SHIFT'(e_acc_qid));
    end

    // STAGE X
    x_fall_qid    <= d_fall_qid;
    x_fall_counts <= d_fall_counts;
    x_fall_start  <= fall_start_rdata;
    x_fall_count  <= fall_count_rdata;
    if (d_acc) begin
      x_op         <= d_op;
      x_ne         <= d_ne;
      x_acc_counts <= d_acc_counts;
      x_acc_start  <= acc_start_rdata;
      x_acc_count  <= acc_count_rdata;
      x_acc_base   <= base_rdata;
    end

    // STAGE A
    a_fall_qid <= x_fall_qid;
    a_fall_diff <= pick_pair(x_fall_counts, x_fall_start.pair) - x_fall_start.start;
    a_fall_count <= forward(x_fall_count, x_fall_qid, history);
    a_fall_newest <= a_fall && a_fall_qid == x_fall_qid;
    a_acc_newest <= a_fall && a_fall_qid == x_op.qid;
    if (x_acc) begin
      a_op        <= x_op;
      a_acc_diff  <= x_ne ? pick_pair(x_acc_counts, x_acc_start.pair) - x_acc_start.start : '0;
      a_acc_count <= forward(x_acc_count, x_op.qid, history);
      a_acc_base  <= x_acc_base;
    end

    // STAGE A2
    if (a_acc) begin
      a2_op      <= a_op;
      a2_partial <= a_acc_base + a_acc_diff;
      a2_diff    <= a_acc_diff;
      a2_count   <= a_acc_newest ? history[0].value : a_acc_count;
    end

    // STAGE R
    if (a2_acc) begin
      r_op      <= a2_op;
      r_value   <= a2_partial + a2_count;
      r_counted <= a2_count + a2_diff;
    end
  end

  // STAGE A: FORWARD AND ADD
  // The sum is registered in the history and written to the RAM from there, in
  // the cycle after stage A. A read in stage E therefore misses the sums of the
  // three operations ahead of it, which are the history in stage X, and the sum
  // of the one just ahead, which is the newest history entry in stage A.
  assign fall_sum = add_count(a_fall_newest ? history[0].value : a_fall_count, a_fall_diff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history[0] <= '{valid: a_fall, qid: a_fall_qid, value: fall_sum};
      for (int unsigned i = 1; i < HISTORY; i++) history[i] <= history[i-1];
    end
  end

  // STAGE R: ANSWER, AND THE OFFSET OF A WRITE
  // A write keeps the counter and moves the offset by what the write changes, so
  // it never meets a fall on the counter's write port.
  assign new_value = merge_bytes(r_value, r_op.wdata, r_op.bytes);
  assign new_base  = m_value - m_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid      <= 1'b0;
      w_base_valid <= 1'b0;
    end else begin
      m_valid      <= r_acc && r_op.write;
      w_base_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_acc) begin
      m_qid     <= r_op.qid;
      m_value   <= new_value;
      m_counted <= r_counted;
    end
    if (m_valid) begin
      w_base_qid   <= m_qid;
      w_base_value <= new_base;
    end
  end

  assign rsp_valid   = r_acc;
  assign rsp_value   = r_value;

  // ===========================================================================
  // RAMS
  // ===========================================================================
  // Start and counter are kept in two copies, one read by the falls and one by
  // the accesses, so an access never waits for a transition.
  assign count_we    = init_busy || history[0].valid;
  assign count_waddr = init_busy ? init_addr : history[0].qid;
  assign count_wdata = init_busy ? '0 : history[0].value;
  assign base_we     = init_busy || w_base_valid;
  assign base_waddr  = init_busy ? init_addr : w_base_qid;
  assign base_wdata  = init_busy ? '0 : w_base_value;

  hum_ram_1r1w #(
      .DEPTH(PAUSE.queues),
      .WIDTH($bits(start_t))
  ) u_start_fall (
      .clk  (clk),
      .we   (e_rise),
      .waddr(e_rise_qid),
      .wdata(rise_entry),
      .re   (e_fall),
      .raddr(e_fall_qid),
      .rdata(fall_start_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(PAUSE.queues),
      .WIDTH($bits(start_t))
  ) u_start_acc (
      .clk  (clk),
      .we   (e_rise),
      .waddr(e_rise_qid),
      .wdata(rise_entry),
      .re   (e_acc),
      .raddr(e_acc_qid),
      .rdata(acc_start_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(PAUSE.queues),
      .WIDTH(STAT_COUNT_W)
  ) u_count_fall (
      .clk  (clk),
      .we   (count_we),
      .waddr(count_waddr),
      .wdata(count_wdata),
      .re   (e_fall),
      .raddr(e_fall_qid),
      .rdata(fall_count_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(PAUSE.queues),
      .WIDTH(STAT_COUNT_W)
  ) u_count_acc (
      .clk  (clk),
      .we   (count_we),
      .waddr(count_waddr),
      .wdata(count_wdata),
      .re   (e_acc),
      .raddr(e_acc_qid),
      .rdata(acc_count_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(PAUSE.queues),
      .WIDTH(STAT_COUNT_W)
  ) u_base (
      .clk  (clk),
      .we   (base_we),
      .waddr(base_waddr),
      .wdata(base_wdata),
      .re   (e_acc),
      .raddr(e_acc_qid),
      .rdata(base_rdata)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  logic acc_busy;

  assign acc_busy = e_acc || d_acc || x_acc || a_acc || a2_acc || r_acc || m_valid || w_base_valid;

  a_one_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rise));

  a_one_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fall));

  a_no_change_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> (nonempty == '0));

  a_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !init_busy);

  // The offset is written two cycles after stage R and read in stage E, so one
  // access at a time.
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !acc_busy);

  a_access_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid |-> (32'(acc.addr) < PAUSE.queues && acc.kind != STAT_OP_ADD));

  a_pair_range :
  assert property (@(posedge clk) disable iff (!rst_n) e_rise |-> (32'(rise_pair) < PAUSE.pairs));
`endif

endmodule
