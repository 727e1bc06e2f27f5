// Fetch commands towards the DMA engine and outstanding fetches towards TX ingress.
module hum_tx_fetch_sched_out
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type fetch_t = hum_pkg::tx_fetch_t,
    parameter int unsigned COMMANDS = 4,  // commands waiting for the DMA engine
    parameter int unsigned OUTSTANDING = 256,  // fetches not yet answered
    localparam int unsigned CMD_CNT_W = $clog2(COMMANDS + 1),
    localparam int unsigned OUT_CNT_W = $clog2(OUTSTANDING + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                       push_valid,  // the caller keeps both counts below their depth
    input fetch_t                     push,
    input logic   [CFG.functions-1:0] func_stop,

    output logic   m_fetch_valid,
    input  logic   m_fetch_ready,
    output fetch_t m_fetch,

    output logic   ofs_valid,
    input  logic   ofs_ready,
    output fetch_t ofs,
    output logic   ofs_void,   // the head fetch was never sent to the DMA engine

    output logic [CMD_CNT_W-1:0] command_count,
    output logic [OUT_CNT_W-1:0] outstanding_count
);

  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);
  localparam int unsigned SEQ_W = $clog2(OUTSTANDING);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    fetch_t           fetch;
  } command_t;

  logic                       command_in_ready;
  logic     [      SEQ_W-1:0] push_seq;  // outstanding queue entry of the next fetch
  logic     [      SEQ_W-1:0] ofs_seq;  // outstanding queue entry at its head
  command_t                   command_in;
  command_t                   command;
  logic                       command_valid;
  logic                       command_pop;
  logic                       command_void;
  logic                       offer_held;
  logic                       void_outstanding;  // its entry has not left the queue
  logic     [OUTSTANDING-1:0] void_q;

  // COMMAND FIFO
  assign command_in.seq   = push_seq;
  assign command_in.fetch = push;

  hum_fifo #(
      .DEPTH (COMMANDS),
      .data_t(command_t)
  ) u_fetch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (command_in_ready),
      .in_data  (command_in),
      .out_valid(command_valid),
      .out_ready(command_pop),
      .out_data (command),
      .count    (command_count)
  );

  // VOID FETCHES
  // A waiting command of a function that is stopped is dropped here unless it is
  // already on offer, so no fetch of the function leaves once it is stopped. Its
  // outstanding entry stays in order and is marked, and TX ingress releases it
  // without data.
  assign command_void  = command_valid && !offer_held && func_stop[FUNC_IDX_W'(command.fetch.func)];
  assign m_fetch_valid = command_valid && !command_void;
  assign m_fetch       = command.fetch;
  assign command_pop   = (m_fetch_valid && m_fetch_ready) || command_void;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
      push_seq   <= '0;
      ofs_seq    <= '0;
      void_q     <= '0;
    end else begin
      offer_held <= m_fetch_valid && !m_fetch_ready;
      if (push_valid) push_seq <= push_seq + 1'b1;
      if (ofs_valid && ofs_ready) begin
        ofs_seq         <= ofs_seq + 1'b1;
        void_q[ofs_seq] <= 1'b0;
      end
      if (command_void && void_outstanding) void_q[command.seq] <= 1'b1;
    end
  end

  assign void_outstanding = OUT_CNT_W'(SEQ_W'(command.seq - ofs_seq)) < outstanding_count;
  assign ofs_void = void_q[ofs_seq];

  // OUTSTANDING FETCHES
  hum_tx_fetch_sched_ofq #(
      .DEPTH (OUTSTANDING),
      .data_t(fetch_t)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_data  (push),
      .out_valid(ofs_valid),
      .out_ready(ofs_ready),
      .out_data (ofs),
      .count    (outstanding_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> command_in_ready);

  a_outstanding_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (32'(outstanding_count) < OUTSTANDING));

  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_fetch_valid && !m_fetch_ready) |=> (m_fetch_valid && $stable(
      m_fetch
  )));

  a_ofs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ofs_valid && !ofs_ready) |=> (ofs_valid && $stable(
      ofs
  )));

  a_void_not_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_void |-> !(ofs_valid && ofs_ready && (ofs_seq == command.seq)));

  a_void_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ofs_valid && ofs_void && !ofs_ready) |=> (ofs_valid && ofs_void));
`endif

endmodule
