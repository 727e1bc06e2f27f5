// Transmit cell accounts, reserved at fetch and released at read-out or drop.
module hum_tx_acct
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type copy_t = hum_pkg::acct_copy_t
) (
    input logic clk,
    input logic rst_n,

    // RESERVE AND RELEASE
    input logic  rsv_valid,
    input copy_t rsv,
    input logic  rel_valid,   // frame read out
    input copy_t rel,
    input logic  drop_valid,  // frame dropped by TX ingress
    input copy_t drop,

    // RELEASES APPLIED THIS CYCLE
    output logic [1:0]             freed_valid,
    output logic [1:0][FUNC_W-1:0] freed_func,

    // ACCOUNTS
    output logic [CFG.functions-1:0][      CNT_W-1:0]            func_used,
    output logic [   CFG.queues-1:0][      CNT_W-1:0]            queue_used,
    output logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] pc_used,
    output logic [        CNT_W-1:0]                             pool_used
);

  localparam int unsigned FUNCS = CFG.functions;
  localparam int unsigned QUEUES = CFG.queues;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned FUNC_IDX_W = $clog2(FUNCS);
  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUES);
  localparam int unsigned CLASS_IDX_W = $clog2(CLASSES);
  localparam int unsigned PORT_IDX_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  typedef logic [CNT_W-1:0] count_t;

  // INPUT REGISTERS
  logic  rsv_q_valid;
  logic  rel_q_valid;
  logic  drop_q_valid;
  // The pool field is not used on the transmit side.
  /* verilator lint_off UNUSEDSIGNAL */
  copy_t rsv_q;
  copy_t rel_q;
  copy_t drop_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_q_valid  <= 1'b0;
      rel_q_valid  <= 1'b0;
      drop_q_valid <= 1'b0;
    end else begin
      rsv_q_valid  <= rsv_valid;
      rel_q_valid  <= rel_valid;
      drop_q_valid <= drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsv_valid) rsv_q <= rsv;
    if (rel_valid) rel_q <= rel;
    if (drop_valid) drop_q <= drop;
  end

  assign freed_valid = {drop_q_valid, rel_q_valid};
  assign freed_func  = {drop_q.func, rel_q.func};

  // UPDATE TARGETS
  // Each array is written at up to three entries per cycle. The value written to
  // an entry nets every operation that hits it, so a reservation and a release of
  // one account in one cycle move it by the difference.
  logic   [ FUNC_IDX_W-1:0] rsv_func;
  logic   [ FUNC_IDX_W-1:0] rel_func;
  logic   [ FUNC_IDX_W-1:0] drop_func;
  logic   [QUEUE_IDX_W-1:0] rsv_queue;
  logic   [QUEUE_IDX_W-1:0] rel_queue;
  logic   [QUEUE_IDX_W-1:0] drop_queue;
  count_t                   rsv_cells;
  count_t                   rel_cells;
  count_t                   drop_cells;

  assign rsv_func   = FUNC_IDX_W'(rsv_q.func);
  assign rel_func   = FUNC_IDX_W'(rel_q.func);
  assign drop_func  = FUNC_IDX_W'(drop_q.func);
  assign rsv_queue  = QUEUE_IDX_W'({rsv_func, CLASS_IDX_W'(rsv_q.tclass)});
  assign rel_queue  = QUEUE_IDX_W'({rel_func, CLASS_IDX_W'(rel_q.tclass)});
  assign drop_queue = QUEUE_IDX_W'({drop_func, CLASS_IDX_W'(drop_q.tclass)});
  assign rsv_cells  = rsv_q_valid ? count_t'(rsv_q.ncells) : '0;
  assign rel_cells  = rel_q_valid ? count_t'(rel_q.ncells) : '0;
  assign drop_cells = drop_q_valid ? count_t'(drop_q.ncells) : '0;

  // FUNCTION ACCOUNTS
  logic   func_rel_first;  // the release is the first write to its entry
  logic   func_drop_first;
  count_t func_rsv_value;
  count_t func_rel_value;
  count_t func_drop_value;

  assign func_rel_first = rel_q_valid && !(rsv_q_valid && (rel_func == rsv_func));
  assign func_drop_first = drop_q_valid && !(rsv_q_valid && (drop_func == rsv_func)) &&
      !(rel_q_valid && (drop_func == rel_func));
  assign func_rsv_value = func_used[rsv_func] + rsv_cells -
      ((rel_func == rsv_func) ? rel_cells : '0) - ((drop_func == rsv_func) ? drop_cells : '0);
  assign func_rel_value = func_used[rel_func] - rel_cells -
      ((drop_func == rel_func) ? drop_cells : '0);
  assign func_drop_value = func_used[drop_func] - drop_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_used <= '0;
    end else begin
      if (rsv_q_valid) func_used[rsv_func] <= func_rsv_value;
      if (func_rel_first) func_used[rel_func] <= func_rel_value;
      if (func_drop_first) func_used[drop_func] <= func_drop_value;
    end
  end

  // QUEUE ACCOUNTS
  // A queue is one class of one function, so these are the class cap accounts.
  logic   queue_rel_first;
  logic   queue_drop_first;
  count_t queue_rsv_value;
  count_t queue_rel_value;
  count_t queue_drop_value;

  assign queue_rel_first = rel_q_valid && !(rsv_q_valid && (rel_queue == rsv_queue));
  assign queue_drop_first = drop_q_valid && !(rsv_q_valid && (drop_queue == rsv_queue)) &&
      !(rel_q_valid && (drop_queue == rel_queue));
  assign queue_rsv_value = queue_used[rsv_queue] + rsv_cells -
      ((rel_queue == rsv_queue) ? rel_cells : '0) -
      ((drop_queue == rsv_queue) ? drop_cells : '0);
  assign queue_rel_value = queue_used[rel_queue] - rel_cells -
      ((drop_queue == rel_queue) ? drop_cells : '0);
  assign queue_drop_value = queue_used[drop_queue] - drop_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < QUEUES; q++) queue_used[q] <= '0;
    end else begin
      if (rsv_q_valid) queue_used[rsv_queue] <= queue_rsv_value;
      if (queue_rel_first) queue_used[rel_queue] <= queue_rel_value;
      if (queue_drop_first) queue_used[drop_queue] <= queue_drop_value;
    end
  end

  // PORT AND CLASS ACCOUNTS AND THE POOL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_used   <= '0;
      pool_used <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          automatic
          logic
          rsv_hit = (PORT_IDX_W'(rsv_q.port) == PORT_IDX_W'(p)) &&
              (CLASS_IDX_W'(rsv_q.tclass) == CLASS_IDX_W'(c));
          automatic
          logic
          rel_hit = (PORT_IDX_W'(rel_q.port) == PORT_IDX_W'(p)) &&
              (CLASS_IDX_W'(rel_q.tclass) == CLASS_IDX_W'(c));
          automatic
          logic
          drop_hit = (PORT_IDX_W'(drop_q.port) == PORT_IDX_W'(p)) &&
              (CLASS_IDX_W'(drop_q.tclass) == CLASS_IDX_W'(c));
          pc_used[p][c] <= pc_used[p][c] + (rsv_hit ? rsv_cells : '0) -
              (rel_hit ? rel_cells : '0) - (drop_hit ? drop_cells : '0);
        end
      end
      pool_used <= pool_used + rsv_cells - rel_cells - drop_cells;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  function automatic logic [CNT_W+1:0] total_of(input logic [FUNCS-1:0][CNT_W-1:0] used);
    logic [CNT_W+1:0] sum;
    sum = '0;
    for (int unsigned f = 0; f < FUNCS; f++) sum = sum + (CNT_W + 2)'(used[f]);
    return sum;
  endfunction

  // A release past zero would wrap, so every written value stays within the buffer.
  a_func_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rsv_q_valid ? 32'(func_rsv_value) : 0) <= CFG.tx_cells) &&
      ((func_rel_first ? 32'(func_rel_value) : 0) <= CFG.tx_cells) &&
      ((func_drop_first ? 32'(func_drop_value) : 0) <= CFG.tx_cells));

  a_queue_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rsv_q_valid ? 32'(queue_rsv_value) : 0) <= CFG.tx_cells) &&
      ((queue_rel_first ? 32'(queue_rel_value) : 0) <= CFG.tx_cells) &&
      ((queue_drop_first ? 32'(queue_drop_value) : 0) <= CFG.tx_cells));

  a_pool_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(pool_used) + 32'(rsv_cells)) >= (32'(rel_cells) + 32'(drop_cells)));

  a_pool_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pool_used) <= CFG.tx_cells);

  a_functions_sum_to_pool :
  assert property (@(posedge clk) disable iff (!rst_n) total_of(
      func_used
  ) == (CNT_W + 2)'(pool_used));

  a_rsv_range :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_q_valid |-> (32'(rsv_q.func) < FUNCS));

  a_rel_range :
  assert property (@(posedge clk) disable iff (!rst_n) rel_q_valid |-> (32'(rel_q.func) < FUNCS));

  a_drop_range :
  assert property (@(posedge clk) disable iff (!rst_n) drop_q_valid |-> (32'(drop_q.func) < FUNCS));
`endif

endmodule
