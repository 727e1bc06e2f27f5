// Function pick and row read of the fetch scheduler.
module hum_tx_fetch_sched_pick
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::tx_cfg_t,
    localparam int unsigned SUM_W = CNT_W + 2,  // use plus charges, against a limit
    localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions),
    localparam int unsigned CLASS_IDX_W = $clog2(CFG.classes)
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the port bindings, quotas and caps are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // CANDIDATES
    input logic [CFG.functions-1:0]              live,
    input logic [CFG.functions-1:0]              fetch_ok,
    input logic [   CFG.queues-1:0]              head_valid,
    input logic [   CFG.queues-1:0][NCELL_W-1:0] head_cells,
    input logic [   CFG.queues-1:0]              over_cap,
    input logic [   CFG.queues-1:0]              cap_open,
    input logic [   CFG.queues-1:0]              claimant,
    input logic                                  hold,        // the evaluation holds its row

    // ACCOUNTS
    input logic [CFG.functions-1:0][      CNT_W-1:0]            func_used,
    input logic [   CFG.queues-1:0][      CNT_W-1:0]            queue_used,
    input logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] pc_used,

    // ISSUE AND POP OF THE PREVIOUS CYCLE
    input logic                   fwd_valid,
    input logic [ FUNC_IDX_W-1:0] fwd_func,
    input logic [CLASS_IDX_W-1:0] fwd_class,
    input logic [     PORT_W-1:0] fwd_port,
    input logic [    NCELL_W-1:0] fwd_cells,
    input logic                   fwd2_valid,  // issue two cycles back
    input logic [ FUNC_IDX_W-1:0] fwd2_func,
    input logic [CLASS_IDX_W-1:0] fwd2_class,
    input logic [     PORT_W-1:0] fwd2_port,
    input logic [    NCELL_W-1:0] fwd2_cells,
    input logic                   pop_valid,
    input logic [ FUNC_IDX_W-1:0] pop_func,
    input logic [CLASS_IDX_W-1:0] pop_class,

    // ROW
    output logic                                sel_valid,
    output logic [ FUNC_IDX_W-1:0]              sel_func,
    output logic [CFG.classes-1:0]              sel_head,
    output logic [CFG.classes-1:0][NCELL_W-1:0] sel_cells,
    output logic [CFG.classes-1:0]              sel_claimant,
    output logic [CLASS_IDX_W-1:0]              sel_ptr,
    output logic [     PORT_W-1:0]              sel_port,
    output logic [CFG.classes-1:0][  SUM_W-1:0] sel_room_func,
    output logic [CFG.classes-1:0][  SUM_W-1:0] sel_room_queue,
    output logic [CFG.classes-1:0][  SUM_W-1:0] sel_room_pc
);

  localparam int unsigned FUNCS = CFG.functions;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned QUEUES = CFG.queues;
  localparam int unsigned PORT_IDX_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [FUNC_IDX_W-1:0] func_idx_t;
  typedef logic [CLASS_IDX_W-1:0] class_idx_t;

  // ===========================================================================
  // CANDIDATES
  // ===========================================================================
  // A queue is a candidate while its head is known, it was not found over its
  // function quota or class cap since the last release of its function, and no
  // other queue holds the claim on its (port, class) cap. A claimant waits until
  // its claim fits.
  logic [QUEUES-1:0] ready_queue;
  logic [ FUNCS-1:0] func_cand;

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        ready_queue[f*CLASSES+c] = head_valid[f*CLASSES+c] && !over_cap[f*CLASSES+c] &&
            cap_open[f*CLASSES+c];
      end
      // Functions that may not fetch still drain their doorbells.
      func_cand[f] = live[f] ? (fetch_ok[f] && (|ready_queue[f*CLASSES+:CLASSES])) :
          (|head_valid[f*CLASSES+:CLASSES]);
    end
  end

  // ===========================================================================
  // FUNCTION PICK
  // ===========================================================================
  logic                  pick_valid;
  logic      [FUNCS-1:0] pick_onehot;
  func_idx_t             pick_func;
  logic                  pick_take;
  logic      [FUNCS-1:0] sel_onehot;

  hum_rr_arb #(
      .N(FUNCS)
  ) u_func_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (func_cand),
      .accept     (pick_take),
      .grant      (pick_onehot),
      .grant_valid(pick_valid),
      .grant_index(pick_func)
  );

  assign pick_take = pick_valid && !hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid  <= 1'b0;
      sel_onehot <= '0;
      sel_func   <= '0;
    end else if (!hold) begin
      sel_valid  <= pick_valid;
      sel_onehot <= pick_onehot;
      sel_func   <= pick_func;
    end
  end

  // CLASS POINTERS
  class_idx_t class_pointer[FUNCS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < FUNCS; f++) class_pointer[f] <= '0;
    end else if (pop_valid) begin
      class_pointer[pop_func] <= pop_class + 1'b1;
    end
  end

  // ===========================================================================
  // ROW READ
  // ===========================================================================
  // The selected function's heads and the room left under each of its caps are
  // registered for the evaluation. The accounts show a reservation three cycles
  // after its issue, so the room takes off the issues of the two previous cycles
  // here, and the evaluation takes off the issue of its own previous cycle.
  logic [     CNT_W-1:0]            sel_func_used;
  logic [   CLASSES-1:0][CNT_W-1:0] sel_queue_used;
  logic [PORT_IDX_W-1:0]            sel_port_idx;
  logic [     CNT_W-1:0]            sel_quota;

  // One-hot selection of the row
  always_comb begin
    sel_func_used  = '0;
    sel_queue_used = '0;
    sel_head       = '0;
    sel_cells      = '0;
    sel_claimant   = '0;
    sel_ptr        = '0;
    sel_port       = '0;
    sel_quota      = '0;
    for (int unsigned f = 0; f < FUNCS; f++) begin
      if (sel_onehot[f]) begin
        sel_func_used = sel_func_used | func_used[f];
        sel_ptr = sel_ptr | class_pointer[f];
        sel_port = sel_port | cfg.func_port[f];
        sel_quota = sel_quota | cfg.func_quota[f];
        for (int unsigned c = 0; c < CLASSES; c++) begin
          sel_queue_used[c] = sel_queue_used[c] | queue_used[f*CLASSES+c];
          sel_head[c] = sel_head[c] | head_valid[f*CLASSES+c];
          sel_cells[c] = sel_cells[c] | head_cells[f*CLASSES+c];
          sel_claimant[c] = sel_claimant[c] | claimant[f*CLASSES+c];
        end
      end
    end
  end

  assign sel_port_idx = PORT_IDX_W'(sel_port);

  // Room left for each class's head, negative when it does not fit
  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      automatic logic func_hit = fwd_valid && (fwd_func == sel_func);
      automatic logic queue_hit = func_hit && (fwd_class == class_idx_t'(c));
      automatic
      logic
      pc_hit = fwd_valid && (fwd_port == sel_port) && (fwd_class == class_idx_t'(c));
      automatic logic func_hit2 = fwd2_valid && (fwd2_func == sel_func);
      automatic logic queue_hit2 = func_hit2 && (fwd2_class == class_idx_t'(c));
      automatic
      logic
      pc_hit2 = fwd2_valid && (fwd2_port == sel_port) && (fwd2_class == class_idx_t'(c));
      sel_room_func[c] = sum_t'(sel_quota) - sum_t'(sel_func_used) - sum_t'(sel_cells[c]) -
          (func_hit ? sum_t'(fwd_cells) : '0) - (func_hit2 ? sum_t'(fwd2_cells) : '0);
      sel_room_queue[c] = (sum_t'(sel_quota) >> cfg.cap_shift[c]) - sum_t'(sel_queue_used[c]) -
          sum_t'(sel_cells[c]) - (queue_hit ? sum_t'(fwd_cells) : '0) -
          (queue_hit2 ? sum_t'(fwd2_cells) : '0);
      sel_room_pc[c] = sum_t'(cfg.pc_cap[sel_port_idx][c]) - sum_t'(pc_used[sel_port_idx][c]) -
          sum_t'(sel_cells[c]) - (pc_hit ? sum_t'(fwd_cells) : '0) -
          (pc_hit2 ? sum_t'(fwd2_cells) : '0);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_onehot));

  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sel_onehot));

  a_sel_matches :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> sel_onehot[sel_func]);
`endif

endmodule
