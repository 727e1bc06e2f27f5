// Transmit fetch scheduler: doorbell checks, cap reservation and one fetch per cycle.
module hum_tx_fetch_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type db_t = hum_pkg::tx_db_t,
    parameter type fetch_t = hum_pkg::tx_fetch_t,
    parameter type copy_t = hum_pkg::acct_copy_t,
    parameter type cfg_t = hum_pkg::tx_cfg_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // CONFIGURATION
    // The fetch scheduler reads the quota, cap and port fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     cfg_commit,
    input  logic                     commit_req,
    output logic                     commit_ack,
    input  logic [CFG.functions-1:0] func_enable,
    input  logic [CFG.functions-1:0] func_stop,
    input  logic [CFG.functions-1:0] fetch_ok,

    // DOORBELLS
    input  logic               s_db_valid,
    output logic               s_db_ready,
    input  db_t                s_db,
    output logic               m_dbc_valid,
    output logic [QUEUE_W-1:0] m_dbc_queue,

    // FETCHES
    output logic m_fetch_valid,
    input logic m_fetch_ready,
    output fetch_t m_fetch,
    output logic ofs_valid,
    input logic ofs_ready,
    output fetch_t ofs,
    output logic ofs_void,  // the head fetch was never sent to the DMA engine
    output logic fetched_valid,
    output fetch_t fetched,

    // ACCOUNTS
    output logic                                                  rsv_valid,
    output copy_t                                                 rsv,
    input  logic  [CFG.functions-1:0][      CNT_W-1:0]            func_used,
    input  logic  [   CFG.queues-1:0][      CNT_W-1:0]            queue_used,
    input  logic  [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] pc_used,
    input  logic  [        CNT_W-1:0]                             pool_used,
    input  logic  [              1:0]                             freed_valid,
    input  logic  [              1:0][     FUNC_W-1:0]            freed_func,

    // CELL BUFFER
    input  logic [  CNT_W-1:0] cb_avail,
    output logic               cb_rsv_valid,
    output logic [NCELL_W-1:0] cb_rsv_cells,

    // STATUS
    output logic [CFG.functions-1:0] db_pending,
    output logic                     db_ovf,
    output logic                     err_valid,
    output logic [       FUNC_W-1:0] err_func,
    output logic [      CLASS_W-1:0] err_class
);

  // SIZES
  localparam int unsigned FUNCS = CFG.functions;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned QUEUES = CFG.queues;
  localparam int unsigned FUNC_IDX_W = $clog2(FUNCS);
  localparam int unsigned CLASS_IDX_W = $clog2(CLASSES);
  localparam int unsigned PORT_IDX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned SUM_W = CNT_W + 2;  // use plus charges, against a limit
  localparam int unsigned FETCH_FIFO = 4;  // fetch commands waiting for the DMA engine
  localparam int unsigned FETCH_CNT_W = $clog2(FETCH_FIFO + 1);
  localparam int unsigned OUTSTANDING = 256;  // fetches not yet answered on s_txd
  localparam int unsigned OUT_CNT_W = $clog2(OUTSTANDING + 1);

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [FUNC_IDX_W-1:0] func_idx_t;
  typedef logic [CLASS_IDX_W-1:0] class_idx_t;

  function automatic logic [QUEUE_W-1:0] queue_id(input func_idx_t func, input class_idx_t tclass);
    return QUEUE_W'({func, tclass});
  endfunction

  // ===========================================================================
  // DOORBELL INPUT AND CREDIT RETURNS
  // ===========================================================================
  logic                      db_push;
  logic       [ QUEUE_W-1:0] db_queue;
  logic       [   LEN_W-1:0] db_len;
  logic       [HANDLE_W-1:0] db_handle;
  logic                      db_full;
  logic                      pop_valid;
  func_idx_t                 eval_func;  // function under evaluation
  class_idx_t                choice;  // its class that is popped
  logic                      credit_room;

  hum_tx_fetch_sched_check #(
      .CFG (CFG),
      .db_t(db_t)
  ) u_doorbell (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .func_enable(func_enable),
      .func_stop  (func_stop),
      .s_db_valid (s_db_valid),
      .s_db_ready (s_db_ready),
      .s_db       (s_db),
      .m_dbc_valid(m_dbc_valid),
      .m_dbc_queue(m_dbc_queue),
      .push_valid (db_push),
      .push_queue (db_queue),
      .push_len   (db_len),
      .push_handle(db_handle),
      .push_full  (db_full),
      .pop_valid  (pop_valid),
      .pop_queue  (queue_id(eval_func, choice)),
      .credit_room(credit_room),
      .db_ovf     (db_ovf),
      .err_valid  (err_valid),
      .err_func   (err_func),
      .err_class  (err_class)
  );

  // ===========================================================================
  // DOORBELL FIFOS
  // ===========================================================================
  logic [   LEN_W-1:0]              pop_len;
  logic [HANDLE_W-1:0]              pop_handle;
  logic [  QUEUES-1:0]              head_valid;
  logic [  QUEUES-1:0][NCELL_W-1:0] head_cells;
  logic [  QUEUES-1:0]              nonempty;

  hum_tx_fetch_sched_db #(
      .CFG(CFG)
  ) u_db (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (db_push),
      .push_queue (db_queue),
      .push_len   (db_len),
      .push_handle(db_handle),
      .push_full  (db_full),
      .pop_valid  (pop_valid),
      .pop_func   (FUNC_W'(eval_func)),
      .pop_class  (CLASS_W'(choice)),
      .pop_len    (pop_len),
      .pop_handle (pop_handle),
      .head_valid (head_valid),
      .head_cells (head_cells),
      .nonempty   (nonempty)
  );

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      db_pending[f] = |nonempty[f*CLASSES+:CLASSES];
    end
  end

  // ===========================================================================
  // FUNCTION PICK AND ROW READ
  // ===========================================================================
  logic       [ QUEUES-1:0]              claimant;
  logic       [ QUEUES-1:0]              cap_open;
  logic       [  PORTS-1:0][CLASSES-1:0] claim_active;
  logic       [ QUEUES-1:0]              over_cap;
  logic       [  FUNCS-1:0]              live;
  logic                                  hold;
  logic                                  fwd_valid;  // issue of the previous cycle
  func_idx_t                             fwd_func;
  class_idx_t                            fwd_class;
  logic       [ PORT_W-1:0]              fwd_port;
  logic       [NCELL_W-1:0]              fwd_cells;
  logic                                  fwd2_valid;  // issue two cycles back
  func_idx_t                             fwd2_func;
  class_idx_t                            fwd2_class;
  logic       [ PORT_W-1:0]              fwd2_port;
  logic       [NCELL_W-1:0]              fwd2_cells;
  logic                                  pop_q_valid;  // pop of the previous cycle
  logic       [  FUNCS-1:0]              freed;

  logic                                  sel_valid;
  func_idx_t                             sel_func;
  logic       [CLASSES-1:0]              sel_head;
  logic       [CLASSES-1:0][NCELL_W-1:0] sel_cells;
  logic       [CLASSES-1:0]              sel_claimant;
  class_idx_t                            sel_ptr;
  logic       [ PORT_W-1:0]              sel_port;
  logic       [CLASSES-1:0][  SUM_W-1:0] sel_room_func;
  logic       [CLASSES-1:0][  SUM_W-1:0] sel_room_queue;
  logic       [CLASSES-1:0][  SUM_W-1:0] sel_room_pc;

  assign live = func_enable & ~func_stop;

  hum_tx_fetch_sched_pick #(
      .CFG  (CFG),
      .cfg_t(cfg_t)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .live          (live),
      .fetch_ok      (fetch_ok),
      .head_valid    (head_valid),
      .head_cells    (head_cells),
      .over_cap      (over_cap),
      .cap_open      (cap_open),
      .claimant      (claimant),
      .hold          (hold),
      .func_used     (func_used),
      .queue_used    (queue_used),
      .pc_used       (pc_used),
      .fwd_valid     (fwd_valid),
      .fwd_func      (fwd_func),
      .fwd_class     (fwd_class),
      .fwd_port      (fwd_port),
      .fwd_cells     (fwd_cells),
      .fwd2_valid    (fwd2_valid),
      .fwd2_func     (fwd2_func),
      .fwd2_class    (fwd2_class),
      .fwd2_port     (fwd2_port),
      .fwd2_cells    (fwd2_cells),
      .pop_valid     (pop_valid),
      .pop_func      (eval_func),
      .pop_class     (choice),
      .sel_valid     (sel_valid),
      .sel_func      (sel_func),
      .sel_head      (sel_head),
      .sel_cells     (sel_cells),
      .sel_claimant  (sel_claimant),
      .sel_ptr       (sel_ptr),
      .sel_port      (sel_port),
      .sel_room_func (sel_room_func),
      .sel_room_queue(sel_room_queue),
      .sel_room_pc   (sel_room_pc)
  );

  // ===========================================================================
  // EVALUATION
  // ===========================================================================
  logic                                      eval_valid;
  logic                                      eval_go;
  logic                                      commit_q;
  logic       [    CLASSES-1:0]              row_head;
  logic       [    CLASSES-1:0][NCELL_W-1:0] row_cells;
  logic       [    CLASSES-1:0]              row_claimant;
  class_idx_t                                row_ptr;
  logic       [     PORT_W-1:0]              row_port;
  logic       [    CLASSES-1:0][  SUM_W-1:0] row_room_func;
  logic       [    CLASSES-1:0][  SUM_W-1:0] row_room_queue;
  logic       [    CLASSES-1:0][  SUM_W-1:0] row_room_pc;
  logic                                      row_fresh;  // read in the previous cycle
  logic                                      row_clean;  // no release landed as it was read

  logic                                      fwd_same;
  logic                                      popped_same;
  logic       [    CLASSES-1:0]              eff_head;
  class_idx_t                                eff_ptr;
  logic       [    CLASSES-1:0][  SUM_W-1:0] eff_room_func;
  logic       [    CLASSES-1:0][  SUM_W-1:0] eff_room_queue;
  logic       [    CLASSES-1:0][  SUM_W-1:0] eff_room_pc;

  logic       [ PORT_IDX_W-1:0]              eval_port_idx;
  logic                                      eval_live;
  logic                                      eval_ok;
  logic       [      FUNCS-1:0]              limited;
  logic                                      token_wait;
  logic       [    CLASSES-1:0]              fit_local;
  logic       [    CLASSES-1:0]              fit_pc;
  logic       [    CLASSES-1:0]              eligible;
  logic       [    CLASSES-1:0]              choice_vec;
  logic       [    CLASSES-1:0]              claim_seen;
  logic       [    CLASSES-1:0]              claim_take;
  logic       [    CLASSES-1:0]              claim_end;
  logic       [    CLASSES-1:0]              set_over;
  logic                                      choice_found;
  logic       [    NCELL_W-1:0]              choice_cells;
  sum_t                                      pool_room;
  sum_t                                      cb_room;
  logic                                      fit_pool;
  logic                                      out_room;
  logic                                      issue;
  logic                                      flush;
  logic       [FETCH_CNT_W-1:0]              fetch_count;
  logic       [  OUT_CNT_W-1:0]              out_count;
  logic                                      issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid <= 1'b0;
      eval_func  <= '0;
      row_fresh  <= 1'b0;
      row_clean  <= 1'b0;
      commit_q   <= 1'b0;
    end else begin
      commit_q <= cfg_commit;
      if (!hold) begin
        eval_valid <= sel_valid;
        eval_func  <= sel_func;
        row_fresh  <= 1'b1;
        row_clean  <= !freed[sel_func];
      end else begin
        row_fresh <= 1'b0;
        row_clean <= 1'b0;
      end
    end
  end

  // A held row keeps the last issue and pop folded in, because nothing else issues
  // while it waits.
  always_ff @(posedge clk) begin
    if (!hold) begin
      row_head       <= sel_head;
      row_cells      <= sel_cells;
      row_claimant   <= sel_claimant;
      row_ptr        <= sel_ptr;
      row_port       <= sel_port;
      row_room_func  <= sel_room_func;
      row_room_queue <= sel_room_queue;
      row_room_pc    <= sel_room_pc;
    end else begin
      row_head       <= eff_head;
      row_ptr        <= eff_ptr;
      row_room_func  <= eff_room_func;
      row_room_queue <= eff_room_queue;
      row_room_pc    <= eff_room_pc;
    end
  end

  // FORWARDING
  assign fwd_same = row_fresh && fwd_valid && (fwd_func == eval_func);
  assign popped_same = row_fresh && pop_q_valid && (fwd_func == eval_func);
  assign eff_ptr = popped_same ? (fwd_class + 1'b1) : row_ptr;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      automatic logic queue_hit = fwd_same && (fwd_class == class_idx_t'(c));
      automatic
      logic
      pc_hit = row_fresh && fwd_valid && (fwd_port == row_port) && (fwd_class == class_idx_t'(c));
      eff_room_func[c] = row_room_func[c] - (fwd_same ? sum_t'(fwd_cells) : '0);
      eff_room_queue[c] = row_room_queue[c] - (queue_hit ? sum_t'(fwd_cells) : '0);
      eff_room_pc[c] = row_room_pc[c] - (pc_hit ? sum_t'(fwd_cells) : '0);
      eff_head[c] = row_head[c] && !(popped_same && (fwd_class == class_idx_t'(c)));
    end
  end

  // FITS
  assign eval_port_idx = PORT_IDX_W'(row_port);
  assign eval_live = live[eval_func];
  // A rate-limited function is not fetched in the two cycles after its last fetch,
  // so a registered fetch_ok has seen that fetch before the next decision.
  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) limited[f] = (cfg.func_rate[f] != '0);
  end

  assign token_wait = limited[eval_func] &&
      ((fwd_valid && (fwd_func == eval_func)) || (fwd2_valid && (fwd2_func == eval_func)));
  assign eval_ok = fetch_ok[eval_func] && !token_wait;

  // The cycle after a commit drops the evaluation, whose row was read under the
  // previous configuration.
  assign eval_go = eval_valid && !commit_q;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      fit_local[c] = !eff_room_func[c][SUM_W-1] && !eff_room_queue[c][SUM_W-1];
      fit_pc[c] = !eff_room_pc[c][SUM_W-1];
      eligible[c] = eff_head[c] && fit_local[c] && fit_pc[c] &&
          (row_claimant[c] || !claim_active[eval_port_idx][c]);
      claim_take[c] = eval_go && eval_live && eval_ok && eff_head[c] && fit_local[c] && !fit_pc[c];
      set_over[c] = eval_go && eval_live && eval_ok && row_clean && eff_head[c] && !fit_local[c];
    end
  end

  // A claim ends when its queue issues, when its function stops or when its head
  // no longer fits the function, so a claimant whose quota is held by a paused
  // class never blocks the cap.
  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      claim_seen[c] = eval_go && row_claimant[c];
      claim_end[c] = eval_go && row_claimant[c] &&
          (!eval_live || (issue && (choice == class_idx_t'(c))) || set_over[c]);
    end
  end

  // CLASS CHOICE
  assign choice_vec = eval_live ? eligible : eff_head;

  hum_ffs #(
      .N(CLASSES)
  ) u_class_ffs (
      .vec  (choice_vec),
      .ptr  (eff_ptr),
      .found(choice_found),
      .index(choice)
  );

  // The pool account shows an issue three cycles after it, and the cell buffer
  // two cycles after it, because the reservation leaves through a register.
  assign choice_cells = row_cells[choice];
  assign pool_room = sum_t'(CFG.tx_cells) - sum_t'(pool_used) -
      (fwd_valid ? sum_t'(fwd_cells) : '0) - (fwd2_valid ? sum_t'(fwd2_cells) : '0);
  assign cb_room = sum_t'(cb_avail) - (fwd_valid ? sum_t'(fwd_cells) : '0);
  assign fit_pool = (sum_t'(choice_cells) <= pool_room) && !cb_room[SUM_W-1] &&
      (sum_t'(choice_cells) <= cb_room);

  // ROOM DOWNSTREAM
  // The fetch record leaves one cycle after the issue, so the issue of the previous
  // cycle counts as taken.
  assign out_room = ((32'(fetch_count) + 32'(issue_q)) < FETCH_FIFO) &&
      ((32'(out_count) + 32'(issue_q)) < OUTSTANDING);

  // DECISION
  // A live function issues its chosen class when every resource fits, and holds
  // the evaluation while the buffer, the fetch outputs or the credit return are
  // short. A function that may not fetch drains one doorbell per evaluation.
  assign issue = eval_go && eval_live && eval_ok && choice_found && fit_pool && out_room &&
      credit_room;
  assign flush = eval_go && !eval_live && choice_found && credit_room;
  assign hold = eval_go && choice_found &&
      (eval_live ? (eval_ok && !(fit_pool && out_room && credit_room)) : !credit_room);

  assign pop_valid = issue || flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q_valid <= 1'b0;
    end else begin
      pop_q_valid <= pop_valid;
    end
  end

  // ===========================================================================
  // CLAIMS AND CAP STATE
  // ===========================================================================
  hum_tx_fetch_sched_claim #(
      .CFG  (CFG),
      .cfg_t(cfg_t)
  ) u_claim (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .cfg_commit  (cfg_commit),
      .live        (live),
      .fetch_ok    (fetch_ok),
      .head_valid  (head_valid),
      .head_cells  (head_cells),
      .over_cap    (over_cap),
      .pc_used     (pc_used),
      .fwd_valid   (fwd_valid),
      .fwd_port    (fwd_port),
      .fwd_class   (CLASS_W'(fwd_class)),
      .fwd_cells   (fwd_cells),
      .fwd2_valid  (fwd2_valid),
      .fwd2_port   (fwd2_port),
      .fwd2_class  (CLASS_W'(fwd2_class)),
      .fwd2_cells  (fwd2_cells),
      .eval_func   (FUNC_W'(eval_func)),
      .eval_port   (row_port),
      .eval_cells  (row_cells),
      .claim_seen  (claim_seen),
      .claim_take  (claim_take),
      .claim_end   (claim_end),
      .claimant    (claimant),
      .cap_open    (cap_open),
      .claim_active(claim_active)
  );

  // Over-cap flags clear once a release of the function has reached the accounts
  // or the queue's head changes.
  always_comb begin
    freed = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (freed_valid[k]) freed[FUNC_IDX_W'(freed_func[k])] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_cap <= '0;
    end else begin
      for (int unsigned f = 0; f < FUNCS; f++) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          automatic logic here = eval_go && (eval_func == func_idx_t'(f));
          over_cap[f*CLASSES+c] <= head_valid[f*CLASSES+c] && !freed[f] && !cfg_commit &&
              (over_cap[f*CLASSES+c] || (here && set_over[c]));
        end
      end
    end
  end

  // ===========================================================================
  // RESERVATION AND FETCH RECORD
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid  <= 1'b0;
      fwd2_valid <= 1'b0;
      issue_q    <= 1'b0;
    end else begin
      fwd_valid  <= issue;
      fwd2_valid <= fwd_valid;
      issue_q    <= issue;
    end
  end

  // The pop of a flush also sets the function, for the row's head mask.
  always_ff @(posedge clk) begin
    if (pop_valid) begin
      fwd_func  <= eval_func;
      fwd_class <= choice;
      fwd_port  <= row_port;
      fwd_cells <= choice_cells;
    end
    fwd2_func  <= fwd_func;
    fwd2_class <= fwd_class;
    fwd2_port  <= fwd_port;
    fwd2_cells <= fwd_cells;
  end

  // The reservations leave a cycle after the issue, from the issue registers, so
  // that no input reaches them in the same cycle.
  assign rsv_valid    = fwd_valid;
  assign cb_rsv_valid = fwd_valid;
  assign cb_rsv_cells = fwd_cells;

  always_comb begin
    rsv        = '0;
    rsv.func   = FUNC_W'(fwd_func);
    rsv.tclass = CLASS_W'(fwd_class);
    rsv.port   = fwd_port;
    rsv.pool   = POOL_MIN;
    rsv.ncells = fwd_cells;
  end

  fetch_t record;

  always_comb begin
    record        = '0;
    record.func   = FUNC_W'(fwd_func);
    record.tclass = CLASS_W'(fwd_class);
    record.port   = fwd_port;
    record.len    = pop_len;
    record.handle = pop_handle;
  end

  assign fetched_valid = issue_q;
  assign fetched = record;

  hum_tx_fetch_sched_out #(
      .CFG        (CFG),
      .fetch_t    (fetch_t),
      .COMMANDS   (FETCH_FIFO),
      .OUTSTANDING(OUTSTANDING)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (issue_q),
      .push             (record),
      .func_stop        (func_stop),
      .m_fetch_valid    (m_fetch_valid),
      .m_fetch_ready    (m_fetch_ready),
      .m_fetch          (m_fetch),
      .ofs_valid        (ofs_valid),
      .ofs_ready        (ofs_ready),
      .ofs              (ofs),
      .ofs_void         (ofs_void),
      .command_count    (fetch_count),
      .outstanding_count(out_count)
  );

  // ===========================================================================
  // CONFIGURATION COMMIT
  // ===========================================================================
  // Every cycle is a decision boundary, because each evaluation reads the active
  // configuration in the cycle it issues.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ack <= 1'b0;
    end else begin
      commit_ack <= commit_req;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_issue_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (fit_local[choice] && fit_pc[choice] && fit_pool && eff_head[choice]));

  a_issue_fetch_ok :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (fetch_ok[eval_func] && eval_live));

  a_issue_limited_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue && limited[eval_func]) |=> !(issue && (eval_func == $past(
      eval_func
  ))) ##1
      !(issue && (eval_func == $past(
      eval_func, 2
  ))));

  a_one_claim_per_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eval_valid && issue) |-> (row_claimant[choice] || !claim_active[eval_port_idx][choice]));

`endif

endmodule
