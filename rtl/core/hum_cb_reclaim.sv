// Reclaim walker that returns whole chains to the free lists at up to one cell per cycle.
module hum_cb_reclaim
  import hum_pkg::*;
#(
    parameter  cb_cfg_t     CB      = cb_cfg_rx(HUM_CFG_LARGE),
    parameter  type         chain_t = hum_pkg::cb_chain_t,
    localparam int unsigned ROWS    = CB.cells / CB.banks,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned BANK_W  = $clog2(CB.banks),
    localparam int unsigned PTR_W   = $clog2(CB.cells),
    localparam int unsigned COUNT_W = $clog2(CB.cells + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // chains from outside
    input  logic   rcl_in_valid,
    output logic   rcl_in_ready,
    input  chain_t rcl_in,
    input  logic   rcl_rd_valid,
    output logic   rcl_rd_ready,
    input  chain_t rcl_rd,
    input  logic   rcl_rd_held,   // the chain's cells are still in the accounts
    output logic   rcl_held_done, // last cell of a held chain released

    // chains of replicated frames whose last copy ended
    input  logic   last_valid,
    input  chain_t last_chain,
    input  logic   last_held,      // the last end was a discard that keeps its charge
    output logic   last_room,      // room for two more last chains
    output logic   last_held_done, // last cell of a held last chain released

    // link memory
    output logic [CB.banks-1:0] walker_req,
    output logic [   ROW_W-1:0] walker_row,
    input  logic [CB.banks-1:0] walker_gnt,
    input  logic [   PTR_W-1:0] link_rdata [CB.banks],

    // bank of the cell a data read releases in this cycle
    input logic              read_rel_valid,
    input logic [BANK_W-1:0] read_rel_bank,

    // released cell
    output logic             rel_valid,
    output logic [PTR_W-1:0] rel_cell,

    output logic [COUNT_W-1:0] backlog,
    output logic [COUNT_W-1:0] held_backlog  // cells of held chains in the backlog
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Outside chain with its account state
  typedef struct packed {
    logic   held;
    chain_t chain;
  } outer_t;

  // CHAIN QUEUES
  logic                       outer_valid;
  logic                       outer_ready;
  outer_t                     outer_data;
  // verilator lint_off UNUSEDSIGNAL
  logic   [QUEUE_COUNT_W-1:0] outer_count;  // room is taken from in_ready
  logic                       outer_out_valid;
  logic                       outer_out_ready;
  outer_t                     outer_out;
  logic   [              1:0] outer_req;
  logic   [              1:0] outer_grant;
  logic                       outer_grant_valid;
  logic   [              0:0] outer_grant_index;  // the one-hot grant is used
  // verilator lint_on UNUSEDSIGNAL

  outer_t                     last_in;
  logic                       last_in_ready;
  logic   [QUEUE_COUNT_W-1:0] last_count;
  logic                       last_out_valid;
  logic                       last_out_ready;
  outer_t                     last_out;

  // Both outside ports share one queue. A request is offered to the queue only
  // while it has room, so the granted payload never changes under backpressure.
  assign outer_req = init_done ? {rcl_in_valid, rcl_rd_valid} : 2'b00;
  assign outer_valid = outer_grant_valid && outer_ready;
  assign outer_data.held = outer_grant[0] && rcl_rd_held;
  assign outer_data.chain = outer_grant[0] ? rcl_rd : rcl_in;
  assign rcl_rd_ready = init_done && outer_ready && outer_grant[0];
  assign rcl_in_ready = init_done && outer_ready && outer_grant[1];

  hum_rr_arb #(
      .N(2)
  ) u_outer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (outer_req),
      .accept     (outer_valid),
      .grant      (outer_grant),
      .grant_valid(outer_grant_valid),
      .grant_index(outer_grant_index)
  );

  hum_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(outer_t)
  ) u_outer_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outer_valid),
      .in_ready (outer_ready),
      .in_data  (outer_data),
      .out_valid(outer_out_valid),
      .out_ready(outer_out_ready),
      .out_data (outer_out),
      .count    (outer_count)
  );

  assign last_in.held  = last_held;
  assign last_in.chain = last_chain;

  hum_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(outer_t)
  ) u_last_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (last_valid),
      .in_ready (last_in_ready),
      .in_data  (last_in),
      .out_valid(last_out_valid),
      .out_ready(last_out_ready),
      .out_data (last_out),
      .count    (last_count)
  );

  assign last_room = (last_count <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2));

  // WALKER
  logic                 active;
  logic                 active_held;
  logic                 active_last;  // the chain came from the last queue
  logic   [  PTR_W-1:0] current;
  logic   [NCELL_W-1:0] left;  // cells of the chain not yet released
  logic                 link_pending;  // current arrives on the link read of link_bank
  logic   [ BANK_W-1:0] link_bank;

  logic   [  PTR_W-1:0] current_now;
  logic   [ BANK_W-1:0] current_bank;
  logic                 need_link;
  logic                 blocked;
  logic                 step;
  logic                 finish;
  logic                 load;
  logic   [        1:0] pick_req;
  logic   [        1:0] pick_grant;
  logic                 pick_valid;
  logic                 pick_held;
  // verilator lint_off UNUSEDSIGNAL
  logic   [        0:0] pick_index;  // the one-hot grant is used
  // verilator lint_on UNUSEDSIGNAL
  chain_t               pick;

  assign current_now = link_pending ? link_rdata[link_bank] : current;
  assign current_bank = current_now[BANK_W-1:0];
  assign need_link = (left != NCELL_W'(1));

  // The walker gives way to a data read releasing a cell in the same bank, so a
  // bank never takes two released cells in one cycle.
  assign blocked = read_rel_valid && (read_rel_bank == current_bank);

  always_comb begin
    for (int unsigned b = 0; b < CB.banks; b++) begin
      walker_req[b] = active && !blocked && need_link && (current_bank == BANK_W'(b));
    end
  end
  assign walker_row = current_now[PTR_W-1:BANK_W];

  assign step = active && !blocked && (!need_link || walker_gnt[current_bank]);
  assign finish = step && !need_link;
  assign rel_valid = step;
  assign rel_cell = current_now;

  // NEXT CHAIN
  assign pick_req = {outer_out_valid, last_out_valid};
  assign load = (!active || finish) && pick_valid;
  assign pick = pick_grant[0] ? last_out.chain : outer_out.chain;
  assign pick_held = pick_grant[0] ? last_out.held : outer_out.held;
  assign rcl_held_done = finish && active_held && !active_last;
  assign last_held_done = finish && active_held && active_last;
  assign last_out_ready = load && pick_grant[0];
  assign outer_out_ready = load && pick_grant[1];

  hum_rr_arb #(
      .N(2)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_req),
      .accept     (load),
      .grant      (pick_grant),
      .grant_valid(pick_valid),
      .grant_index(pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      active_held  <= 1'b0;
      active_last  <= 1'b0;
      current      <= '0;
      left         <= '0;
      link_pending <= 1'b0;
      link_bank    <= '0;
    end else begin
      if (load) begin
        active       <= 1'b1;
        active_held  <= pick_held;
        active_last  <= pick_grant[0];
        current      <= PTR_W'(pick.head);
        left         <= pick.ncells;
        link_pending <= 1'b0;
      end else if (finish) begin
        active       <= 1'b0;
        active_held  <= 1'b0;
        active_last  <= 1'b0;
        link_pending <= 1'b0;
      end else if (step) begin
        left         <= left - 1'b1;
        link_pending <= 1'b1;
        link_bank    <= current_bank;
      end else begin
        current      <= current_now;
        link_pending <= 1'b0;
      end
    end
  end

  // BACKLOG
  logic [COUNT_W-1:0] backlog_in;

  assign backlog_in = (outer_valid ? COUNT_W'(outer_data.chain.ncells) : '0) +
      (last_valid ? COUNT_W'(last_chain.ncells) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog <= '0;
    end else begin
      backlog <= backlog + backlog_in - COUNT_W'(step);
    end
  end

  // A held chain's cells are counted in its accounts until the walker has freed them,
  // so they are kept apart from the cells that admission must count as returning.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_backlog <= '0;
    end else begin
      held_backlog <= held_backlog +
          ((outer_valid && outer_data.held) ? COUNT_W'(outer_data.chain.ncells) : '0) +
          ((last_valid && last_held) ? COUNT_W'(last_chain.ncells) : '0) -
          COUNT_W'(step && active_held);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_last_room :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid |-> last_in_ready);

  a_chain_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (outer_valid |-> (outer_data.chain.ncells != '0)) and
      (last_valid |-> (last_chain.ncells != '0)));

  a_active_left :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (left != '0));

  a_held_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) held_backlog <= backlog);

  a_backlog_covers_walker :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(left) <= backlog || !active);

  a_rcl_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rcl_in_valid && !rcl_in_ready) |=> (rcl_in_valid && $stable(
      rcl_in
  )));

  a_rcl_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rcl_rd_valid && !rcl_rd_ready) |=> (rcl_rd_valid && $stable(
      rcl_rd
  )));
`endif

endmodule
