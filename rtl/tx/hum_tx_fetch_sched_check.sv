// Doorbell checks and per-queue credit returns of the fetch scheduler.
module hum_tx_fetch_sched_check
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type db_t = hum_pkg::tx_db_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [CFG.functions-1:0] func_enable,
    input logic [CFG.functions-1:0] func_stop,

    // DOORBELL PORT
    input  logic               s_db_valid,
    output logic               s_db_ready,
    input  db_t                s_db,
    output logic               m_dbc_valid,
    output logic [QUEUE_W-1:0] m_dbc_queue,

    // DOORBELL FIFOS
    output logic                push_valid,
    output logic [ QUEUE_W-1:0] push_queue,
    output logic [   LEN_W-1:0] push_len,
    output logic [HANDLE_W-1:0] push_handle,
    input  logic                push_full,
    input  logic                pop_valid,
    input  logic [ QUEUE_W-1:0] pop_queue,
    output logic                credit_room,  // a pop can return its credit

    // STATUS
    output logic               db_ovf,
    output logic               err_valid,
    output logic [ FUNC_W-1:0] err_func,
    output logic [CLASS_W-1:0] err_class
);

  localparam int unsigned FUNCS = CFG.functions;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned FUNC_IDX_W = $clog2(FUNCS);
  localparam int unsigned DBC_FIFO = 2;  // credit returns of each source
  localparam int unsigned DBC_CNT_W = $clog2(DBC_FIFO + 1);

  // ===========================================================================
  // DOORBELL INPUT
  // ===========================================================================
  logic                 db_q_valid;
  db_t                  db_q;
  logic                 db_bad;
  logic                 db_no_queue;
  logic                 db_off;
  logic                 db_discard;
  logic [DBC_CNT_W-1:0] discard_count;
  logic [DBC_CNT_W-1:0] pop_ret_count;

  // Ready from registers, with room for a discard of the doorbell held now. The
  // end of the sweep is registered too, so that no input reaches the ready.
  logic                 init_q;

  assign s_db_ready = init_q && ((32'(discard_count) + 32'(db_q_valid)) < DBC_FIFO);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b0;
      db_q_valid <= 1'b0;
    end else begin
      init_q     <= init_done;
      db_q_valid <= s_db_valid && s_db_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (s_db_valid && s_db_ready) db_q <= s_db;
  end

  // CHECKS
  // A doorbell that names no queue has no credit to return, because its queue
  // number could alias a real queue.
  assign db_no_queue = (32'(db_q.tclass) >= CLASSES) || (32'(db_q.func) >= FUNCS);
  assign db_bad = db_no_queue || (db_q.len < LEN_W'(MIN_FRAME)) || (db_q.len > LEN_W'(MAX_FRAME));
  assign db_off = !func_enable[FUNC_IDX_W'(db_q.func)] || func_stop[FUNC_IDX_W'(db_q.func)];
  assign push_queue = QUEUE_W'(db_q.func) * QUEUE_W'(CLASSES) + QUEUE_W'(db_q.tclass);
  assign push_valid = db_q_valid && !db_bad && !db_off && !push_full;
  assign push_len = db_q.len;
  assign push_handle = db_q.handle;
  assign db_discard = db_q_valid && !db_no_queue && (db_bad || db_off);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_ovf    <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      db_ovf    <= db_q_valid && !db_bad && !db_off && push_full;
      err_valid <= db_q_valid && db_bad;
    end
  end

  always_ff @(posedge clk) begin
    err_func  <= db_q.func;
    err_class <= db_q.tclass;
  end

  // ===========================================================================
  // CREDIT RETURNS
  // ===========================================================================
  logic [QUEUE_W-1:0] discard_queue;
  logic [QUEUE_W-1:0] pop_ret_queue;
  logic               discard_out;
  logic               pop_ret_out;
  logic               discard_in_ready;
  logic               pop_ret_in_ready;
  logic               take_discard;
  logic               prefer_discard;

  hum_fifo #(
      .DEPTH(DBC_FIFO),
      .WIDTH(QUEUE_W)
  ) u_discard_ret (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_discard),
      .in_ready (discard_in_ready),
      .in_data  (push_queue),
      .out_valid(discard_out),
      .out_ready(take_discard),
      .out_data (discard_queue),
      .count    (discard_count)
  );

  hum_fifo #(
      .DEPTH(DBC_FIFO),
      .WIDTH(QUEUE_W)
  ) u_pop_ret (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pop_valid),
      .in_ready (pop_ret_in_ready),
      .in_data  (pop_queue),
      .out_valid(pop_ret_out),
      .out_ready(!take_discard),
      .out_data (pop_ret_queue),
      .count    (pop_ret_count)
  );

  assign credit_room  = (32'(pop_ret_count) < DBC_FIFO);

  // The two sources alternate when both wait.
  assign take_discard = discard_out && (!pop_ret_out || prefer_discard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_discard <= 1'b0;
      m_dbc_valid    <= 1'b0;
    end else begin
      if (discard_out && pop_ret_out) prefer_discard <= !take_discard;
      m_dbc_valid <= discard_out || pop_ret_out;
    end
  end

  always_ff @(posedge clk) begin
    m_dbc_queue <= take_discard ? discard_queue : pop_ret_queue;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_db_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_db_valid && !s_db_ready) |=> (s_db_valid && $stable(
      s_db
  )));

  a_no_db_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_db_ready);

  a_discard_room :
  assert property (@(posedge clk) disable iff (!rst_n) db_discard |-> discard_in_ready);

  a_pop_ret_room :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_ret_in_ready);
`endif

endmodule
