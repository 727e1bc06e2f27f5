// Turn engine of one host link: class grants of each decided turn, byte credit and DWRR deficits.
module hum_rx_sched_turn
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    parameter type turn_t = hum_rx_sched_pkg::sched_turn_t,
    parameter int unsigned GRANT_DEPTH = 4,  // grants the queue manager holds per output
    parameter bit WITHDRAW_GRANTS = 1'b1,  // the queue manager can withdraw grants it holds
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned LIDX_W = $clog2(NF),
    localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1,
    localparam int unsigned DEF_W = WEIGHT_W + $clog2(QUANTUM_BYTES) + 2,
    localparam int unsigned TAG_W = CFG.tag_w
) (
    input logic clk,
    input logic rst_n,

    input logic [FUNC_W-1:0] host_base,

    // Function and class view of the configuration and queues
    input logic [   NF-1:0]             func_enable,
    input logic [   NC-1:0]             class_strict,
    input logic [   NC-1:0][ DEF_W-1:0] class_quantum,
    input logic [NF*NC-1:0]             q_nonempty,
    input logic [   NF-1:0]             flr,
    input logic [   NF-1:0][DESC_W-1:0] desc_cnt,

    // Decided turns
    input  logic  turn_valid,
    output logic  turn_pop,
    input  turn_t turn_head,

    output logic             serve_valid,
    output logic [TAG_W-1:0] serve_tag,

    // Withdraw
    output logic                    issue_busy,
    input  logic                    hold,
    input  logic                    withdraw,
    output logic  [GRANT_DEPTH-1:0] restore_valid,
    output turn_t [GRANT_DEPTH-1:0] restore,

    // Grants
    output logic   grant_valid,
    input  logic   grant_ready,
    output grant_t grant,

    input  logic               done_valid,
    input  done_t              done,
    output logic  [LIDX_W-1:0] done_local
);

  localparam int unsigned SETTLE = 2;  // cycles for q_nonempty to follow a done
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};
  localparam logic signed [CREDIT_W+1:0] QUANTUM_WIDE = (CREDIT_W + 2)'(QUANTUM_BYTES);

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [DEF_W-1:0] deficit_t;

  typedef enum logic {
    TURN_IDLE,
    TURN_PICK
  } turn_state_e;

  // Credit and DWRR state of one function, one row of the function table
  typedef struct packed {
    credit_t           credit;
    deficit_t [NC-1:0] deficit;
    logic [CIDX_W-1:0] dwrr_ptr;
  } row_t;

  localparam int unsigned ENTRIES = GRANT_DEPTH + 1;  // the turn being picked and those in flight
  localparam int unsigned SLOT_W = $clog2(ENTRIES);

  typedef struct packed {
    logic [LIDX_W-1:0] func;
    logic [CIDX_W-1:0] tclass;
    logic weighted;
    deficit_t added;  // deficit given at the pick, taken back if the grant finds no credit
    deficit_t visit;  // class deficit after the pick
    logic last;  // last grant of a closed turn
    logic first;  // first grant of its turn, which carries the turn's records
    logic opens;  // issued with cont clear
    logic gone;  // withdrawn, its done still to come
    turn_t rec;
    logic [SLOT_W-1:0] slot;  // row entry of its function
  } issued_t;

  // Saturate a wide signed sum into a byte credit
  function automatic credit_t credit_clamp(input logic signed [CREDIT_W+1:0] value);
    if (value > (CREDIT_W + 2)'(CREDIT_MAX)) return CREDIT_MAX;
    if (value < (CREDIT_W + 2)'(CREDIT_MIN)) return CREDIT_MIN;
    return CREDIT_W'(value);
  endfunction

  // FUNCTION ROWS
  // The rows live in a 1R1W RAM. A turn copies its function's row into an entry
  // when it starts, and picks and dones work on the entry until the turn has
  // ended and its last grant is done. The entry is then written back, or dropped
  // if the turn was withdrawn or its function entered FLR (the row then reads as
  // zero), so a done that comes after the FLR ended changes nothing. A turn never
  // starts while its function holds an entry.
  logic        [    ENTRIES-1:0]             ent_valid;
  logic        [    ENTRIES-1:0]             ent_drop;  // withdrawn, not written back
  logic        [    ENTRIES-1:0][LIDX_W-1:0] ent_func;
  row_t        [    ENTRIES-1:0]             ent_row;
  logic        [     SLOT_W-1:0]             cur;  // entry of the turn being picked
  row_t                                      cur_row;
  logic        [     CIDX_W-1:0]             turn_ptr;
  logic        [         NF-1:0]             row_clear;  // row reads as zero after reset or FLR

  // TURN ENGINE
  // Class grants of a turn are issued back to back. A grant issued while an
  // earlier grant of the turn is outstanding continues the turn, so the queue
  // manager hands it the credit and descriptors the previous grant left. Each
  // class backlogged at a pick is granted once until the turn's grants are all
  // done. A turn with nothing left to grant is closed at once while its last
  // grants run, and the next turn starts.
  turn_state_e                               turn_state;
  logic        [     LIDX_W-1:0]             turn_func;
  turn_t                                     turn_rec;
  logic                                      turn_opened;  // its first grant is issued
  logic                                      turn_served;  // a grant of the turn reached the head
  logic                                      turn_in_service;
  logic        [         NC-1:0]             issued;  // classes granted in this round of the turn
  logic                                      turn_dead;  // a done of the turn spent its credit
  logic        [   SETTLE_W-1:0]             settle;
  grant_t                                    grant_q;
  logic                                      grant_valid_q;
  issued_t                                   grant_info_q;

  // Grants accepted and not yet done, oldest first
  issued_t     [GRANT_DEPTH-1:0]             pend;
  logic        [GRANT_DEPTH-1:0]             pend_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  issued_t                                   done_info;  // a done reads only the grant's own fields
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      done_withdrawn;

  // Turn closed early: its youngest grant in flight is marked as its last
  logic                                      mark_reg;
  logic        [GRANT_DEPTH-1:0]             mark_pend;

  logic        [         NC-1:0]             func_ne;
  logic        [         NC-1:0]             cand_ne;
  logic        [         NC-1:0]             strict_ne;
  logic        [         NC-1:0]             weighted_ne;
  logic        [     CIDX_W-1:0]             strict_class;
  logic                                      weighted_found;
  logic        [     CIDX_W-1:0]             weighted_class;
  credit_t                                   turn_credit;
  logic        [     DESC_W-1:0]             turn_desc;
  logic                                      turn_can_send;
  logic                                      turn_out;  // a grant of the turn is in flight
  logic                                      turn_exact;  // credit and counts of the turn are final
  logic                                      turn_settled;
  logic                                      slot_free;
  logic                                      issue_free;
  deficit_t                                  pick_deficit;
  deficit_t                                  visit_deficit;
  logic                                      pick_active;
  logic                                      pick_end;
  logic                                      pick_revive;
  logic                                      pick_round;
  logic                                      pick_close;
  logic                                      pick_last;  // the grant issued now is the round's last
  logic                                      turn_close;
  logic                                      turn_end;
  logic                                      turn_drop;  // withdrawn before service
  logic                                      pick_strict;
  logic                                      pick_weighted;
  logic                                      pick_issue;
  logic        [     CIDX_W-1:0]             pick_class;
  logic        [     CIDX_W-1:0]             pick_next_class;
  logic                                      head_busy;

  logic                                      done_turn;
  logic signed [   CREDIT_W+1:0]             done_spend;
  credit_t                                   done_credit_left;

  assign done_info = pend[0];
  assign done_local = done_info.func;
  assign done_withdrawn = (done.reason == GRANT_WITHDRAWN);
  assign func_ne = q_nonempty[turn_func*NC+:NC];
  assign cand_ne = func_ne & ~issued;
  assign strict_ne = cand_ne & class_strict;
  assign weighted_ne = cand_ne & ~class_strict;
  assign turn_credit = cur_row.credit;
  assign turn_desc = desc_cnt[turn_func];
  assign turn_can_send  = (|func_ne) && (turn_desc != '0) && !flr[turn_func]
      && func_enable[turn_func];

  always_comb begin
    turn_out = grant_valid_q && (grant_info_q.func == turn_func);
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (pend_valid[k] && (pend[k].func == turn_func)) turn_out = 1'b1;
    end
  end

  assign turn_exact = !turn_out;
  assign turn_settled = (settle == '0);

  // A grant is issued only into a slot that the queue manager has free, so it is
  // accepted at once and a withdraw never meets a grant on offer.
  assign slot_free = grant_valid_q ? !pend_valid[GRANT_DEPTH-2] : !pend_valid[GRANT_DEPTH-1];
  assign issue_free = (!grant_valid_q || grant_ready) && slot_free && !hold;
  assign issue_busy = grant_valid_q;

  // Strict classes go highest first.
  always_comb begin
    strict_class = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (strict_ne[c]) strict_class = CIDX_W'(c);
    end
  end

  hum_ffs #(
      .N(NC)
  ) u_class_rr (
      .vec  (weighted_ne),
      .ptr  (turn_ptr),
      .found(weighted_found),
      .index(weighted_class)
  );

  // A weighted class is given its quantum when it is visited with no deficit
  // left. If that is still not enough to cover an earlier overshoot, the pick
  // moves on to the next class in the following cycle. A class that is the only
  // one backlogged is served at once and its debt forgiven, because no other
  // class can be owed anything then.
  // Classes already granted in the round still count as backlogged here.
  logic          weighted_alone;
  logic [NC-1:0] weighted_all;

  assign weighted_all = func_ne & ~class_strict;
  assign weighted_alone = (weighted_all != '0) && ((weighted_all & (weighted_all - 1'b1)) == '0);
  assign pick_deficit = cur_row.deficit[weighted_class];
  assign visit_deficit  = (pick_deficit > 0) ? pick_deficit
                        : (weighted_alone && (pick_deficit + class_quantum[weighted_class] <= 0))
                        ? class_quantum[weighted_class]
                        : pick_deficit + class_quantum[weighted_class];
  assign pick_next_class = (weighted_class == CIDX_W'(NC - 1)) ? '0 : weighted_class + 1'b1;

  // PICK DECISIONS
  // The end test needs the final credit, and the nonempty flags two cycles after
  // the last done of the function.
  assign pick_active = (turn_state == TURN_PICK);
  assign pick_end = pick_active && turn_exact
      && ((turn_credit <= 0) || (turn_settled && !turn_can_send));
  assign pick_revive = pick_active && !pick_end && turn_exact && turn_settled && turn_dead;
  assign pick_round = pick_active && !pick_end && !turn_dead && turn_exact && turn_settled
      && !(|strict_ne) && !weighted_found && (issued != '0);
  // A turn whose credit ran out closes without waiting for the grants queued
  // behind, which end empty.
  assign pick_close = pick_active && !turn_exact
      && (turn_dead ? (turn_credit <= 0) : (!(|strict_ne) && !weighted_found));
  assign pick_strict = pick_active && !pick_end && !turn_dead && issue_free && (|strict_ne);
  assign pick_weighted = pick_active && !pick_end && !turn_dead && issue_free
      && !(|strict_ne) && weighted_found && (turn_exact || (visit_deficit > 0));
  assign pick_issue = pick_strict || (pick_weighted && (visit_deficit > 0));
  assign pick_class = pick_strict ? strict_class : weighted_class;
  assign pick_last = pick_issue && ((cand_ne & ~(NC'(1) << pick_class)) == '0);

  // A turn closes with its last grants in flight, and the next turn of another
  // function can start in the same cycle.
  assign turn_close = pick_close || pick_last;
  assign turn_end = pick_end || turn_close;

  // SERVICE
  // A turn is in service once a grant of it is the oldest the queue manager
  // holds, and from then on it is never withdrawn. A turn that ends without a
  // grant while nothing is in flight counts as served too.
  assign turn_in_service = turn_served || (pend_valid[0] && (pend[0].func == turn_func))
      || (!WITHDRAW_GRANTS && turn_opened);
  assign turn_drop = withdraw && pick_active && !turn_in_service;

  always_comb begin
    serve_valid = 1'b0;
    serve_tag   = pend[0].rec.start;
    if (WITHDRAW_GRANTS && pend_valid[0] && pend[0].first && !pend[0].gone) begin
      serve_valid = 1'b1;
    end else if (!WITHDRAW_GRANTS && pick_issue && !turn_opened) begin
      serve_valid = 1'b1;
      serve_tag   = turn_rec.start;
    end else if (pick_end && !turn_opened && !turn_in_service && !(|pend_valid)
                 && !grant_valid_q && !withdraw) begin
      serve_valid = 1'b1;
      serve_tag   = turn_rec.start;
    end
  end

  // Records of the turns a withdraw takes back, oldest first: those whose first
  // grant waits behind the oldest grant, then the turn being picked.
  always_comb begin
    for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) begin
      restore_valid[k] = WITHDRAW_GRANTS && pend_valid[k+1] && pend[k+1].first && !pend[k+1].gone;
      restore[k]       = pend[k+1].rec;
    end
    restore_valid[GRANT_DEPTH-1] = pick_active && !turn_in_service;
    restore[GRANT_DEPTH-1]       = turn_rec;
  end

  // A turn waits until its function holds no entry, which covers its grants in
  // flight, and until the RAM read of its row has been issued.
  logic              row_free;
  logic [SLOT_W-1:0] alloc;
  logic              head_read;

  always_comb begin
    head_busy = 1'b0;
    row_free  = 1'b0;
    alloc     = '0;
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (ent_valid[e-1] && (ent_func[e-1] == LIDX_W'(turn_head.func))) head_busy = 1'b1;
      if (!ent_valid[e-1]) begin
        row_free = 1'b1;
        alloc    = SLOT_W'(e - 1);
      end
    end
  end

  assign turn_pop = turn_valid && !head_busy && !hold && row_free && head_read
      && ((turn_state == TURN_IDLE) || (turn_end && (LIDX_W'(turn_head.func) != turn_func)));

  always_ff @(posedge clk) begin
    if (turn_pop) turn_rec <= turn_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_state  <= TURN_IDLE;
      turn_func   <= '0;
      issued      <= '0;
      turn_dead   <= 1'b0;
      turn_opened <= 1'b0;
      turn_served <= 1'b0;
      settle      <= '0;
    end else begin
      if (done_turn) settle <= SETTLE_W'(SETTLE);
      else if (settle != '0) settle <= settle - 1'b1;

      if (done_turn && ((done.reason == GRANT_ABORT) || (done.reason == GRANT_DESC)
                        || (done_credit_left <= 0))) begin
        turn_dead <= 1'b1;
      end
      if (pick_issue) turn_opened <= 1'b1;
      if (turn_in_service) turn_served <= 1'b1;

      case (turn_state)
        TURN_IDLE: begin
          if (turn_pop) begin
            turn_func   <= LIDX_W'(turn_head.func);
            issued      <= '0;
            turn_dead   <= 1'b0;
            turn_opened <= 1'b0;
            turn_served <= 1'b0;
            settle      <= '0;
            turn_state  <= TURN_PICK;
          end
        end

        TURN_PICK: begin
          if (turn_drop) begin
            turn_state <= TURN_IDLE;
          end else if (turn_pop) begin
            turn_func   <= LIDX_W'(turn_head.func);
            issued      <= '0;
            turn_dead   <= 1'b0;
            turn_opened <= 1'b0;
            turn_served <= 1'b0;
            settle      <= '0;
          end else if (turn_end) begin
            turn_state <= TURN_IDLE;
          end else if (pick_revive || pick_round) begin
            issued    <= '0;
            turn_dead <= 1'b0;
          end else if (pick_issue) begin
            issued[pick_class] <= 1'b1;
          end
        end

        default: turn_state <= TURN_IDLE;
      endcase
    end
  end

  // GRANT
  // The payload is fixed at the pick, so it holds while the grant waits. A grant
  // issued with none of the turn in flight carries the final credit and count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else if (pick_issue) begin
      grant_valid_q <= 1'b1;
    end else if (grant_ready) begin
      grant_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_issue) begin
      grant_q.turn <= TURN_W'(cur);
      grant_q.qid <= queue_of(CFG, host_base + FUNC_W'(turn_func), CLASS_W'(pick_class));
      grant_q.credit <= turn_credit;
      grant_q.desc <= turn_desc;
      grant_q.cont <= !turn_exact;
      grant_info_q <= '{
          func: turn_func,
          tclass: pick_class,
          weighted: !pick_strict,
          added: pick_strict ? '0 : visit_deficit - pick_deficit,
          visit: visit_deficit,
          last: pick_last,
          first: !turn_opened,
          opens: turn_exact,
          gone: 1'b0,
          rec: turn_rec,
          slot: cur
      };
    end else if (mark_reg) begin
      grant_info_q.last <= 1'b1;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant       = grant_q;

  logic unused_done_turn;
  assign unused_done_turn = ^done.turn;

  // GRANTS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
    end else begin
      logic [GRANT_DEPTH-1:0] valid_next;
      valid_next = pend_valid;
      if (done_valid) begin
        for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) valid_next[k] = pend_valid[k+1];
        valid_next[GRANT_DEPTH-1] = 1'b0;
      end
      if (grant_valid_q && grant_ready) begin
        for (int unsigned k = GRANT_DEPTH; k > 0; k--) begin
          if (!valid_next[k-1] && ((k == 1) || valid_next[k-2])) valid_next[k-1] = 1'b1;
        end
      end
      pend_valid <= valid_next;
    end
  end

  // A turn closed with no candidate left marks its youngest grant, which is in
  // the grant register or else the youngest entry in flight.
  always_comb begin
    mark_reg  = pick_close && grant_valid_q;
    mark_pend = '0;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (pick_close && !grant_valid_q && pend_valid[k]
          && ((k + 1 == GRANT_DEPTH) || !pend_valid[k+1])) begin
        mark_pend[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [GRANT_DEPTH-1:0] valid_next;
    issued_t [GRANT_DEPTH-1:0] pend_next;
    issued_t [GRANT_DEPTH-1:0] pend_marked;
    issued_t push_info;
    logic opened;
    pend_marked = pend;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (mark_pend[k]) pend_marked[k].last = 1'b1;
    end
    // The queue manager ends every grant behind the oldest from the first one
    // that opens a turn.
    opened = 1'b0;
    for (int unsigned k = 1; k < GRANT_DEPTH; k++) begin
      opened = opened || pend[k].opens;
      if (WITHDRAW_GRANTS && withdraw && opened) pend_marked[k].gone = 1'b1;
    end
    push_info = grant_info_q;
    if (mark_reg) push_info.last = 1'b1;
    valid_next = pend_valid;
    pend_next  = pend_marked;
    if (done_valid) begin
      for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) begin
        valid_next[k] = pend_valid[k+1];
        pend_next[k]  = pend_marked[k+1];
      end
      valid_next[GRANT_DEPTH-1] = 1'b0;
    end
    if (grant_valid_q && grant_ready) begin
      for (int unsigned k = GRANT_DEPTH; k > 0; k--) begin
        if (!valid_next[k-1] && ((k == 1) || valid_next[k-2])) pend_next[k-1] = push_info;
      end
    end
    pend <= pend_next;
  end

  // ROW RAM
  // The read follows the head of the turn queue, and a turn starts only on a
  // read issued for its own function in the previous cycle. A write to that
  // row in the cycle of the read is forwarded, because the RAM's result is
  // then not defined.
  logic              ram_we;
  logic [LIDX_W-1:0] ram_waddr;
  row_t              ram_wdata;
  row_t              ram_rdata;
  logic [LIDX_W-1:0] read_func_q;
  logic              read_valid_q;
  logic              write_hit_q;
  row_t              write_data_q;
  row_t              head_row;

  hum_ram_1r1w #(
      .DEPTH(NF),
      .WIDTH($bits(row_t))
  ) u_rows (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (turn_valid),
      .raddr(LIDX_W'(turn_head.func)),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_q <= 1'b0;
    else read_valid_q <= turn_valid;
  end

  always_ff @(posedge clk) begin
    read_func_q  <= LIDX_W'(turn_head.func);
    write_hit_q  <= ram_we && (ram_waddr == LIDX_W'(turn_head.func));
    write_data_q <= ram_wdata;
  end

  assign head_read = read_valid_q && (read_func_q == LIDX_W'(turn_head.func));
  assign head_row  = row_clear[read_func_q] ? '0 : (write_hit_q ? write_data_q : ram_rdata);

  // A write-back clears the flag, unless FLR holds the function.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_clear <= '1;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) row_clear[l] <= 1'b1;
        else if (ram_we && (ram_waddr == LIDX_W'(l))) row_clear[l] <= 1'b0;
      end
    end
  end

  // ENTRY RETIREMENT
  // An entry retires once its turn is no longer picked and none of its grants
  // is in flight, one entry per cycle.
  logic [ENTRIES-1:0] ent_busy;
  logic               retire;
  logic [ SLOT_W-1:0] retire_slot;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      ent_busy[e] = pick_active && (cur == SLOT_W'(e));
      if (grant_valid_q && (grant_info_q.slot == SLOT_W'(e))) ent_busy[e] = 1'b1;
      for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
        if (pend_valid[k] && (pend[k].slot == SLOT_W'(e))) ent_busy[e] = 1'b1;
      end
    end
    retire      = 1'b0;
    retire_slot = '0;
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (ent_valid[e-1] && !ent_busy[e-1]) begin
        retire      = 1'b1;
        retire_slot = SLOT_W'(e - 1);
      end
    end
  end

  assign ram_we    = retire && !ent_drop[retire_slot];
  assign ram_waddr = ent_func[retire_slot];
  assign ram_wdata = flr[ent_func[retire_slot]] ? '0 : ent_row[retire_slot];

  // Entries of the turns a withdraw takes back
  logic [ENTRIES-1:0] ent_withdrawn;

  always_comb begin
    ent_withdrawn = '0;
    for (int unsigned k = 1; k < GRANT_DEPTH; k++) begin
      if (withdraw && restore_valid[k-1]) ent_withdrawn[pend[k].slot] = 1'b1;
    end
    if (turn_drop) ent_withdrawn[cur] = 1'b1;
  end

  // BYTE CREDIT AND CLASS DEFICITS
  // The quantum at a turn's start, the spend at a done, and the clear of unused
  // credit when the function has nothing left to send. Credit is still positive
  // after a closed turn's last done only if each of its grants ran its queue
  // empty, so that credit is cleared.
  //
  // A class that ran empty restarts from zero. A pick ahead of the dones may give
  // a class its quantum before the turn is known to reach it, so a grant that ends
  // with no frame for lack of credit takes that quantum back. A class whose visit
  // would not be enough to grant is passed over only with no grant of the turn in
  // flight. Picks run ahead of the dones, so the pointer is set again by each
  // done that took frames: past the class when it ran empty or spent its deficit,
  // and on the class when the function's credit ran out first. A done with no
  // frame that did not find its queue empty leaves the pointer alone, because its
  // grant was issued after the turn's credit ran out. A class is granted once per
  // round and nothing else writes its deficit until its done, so the done starts
  // from the deficit its grant carries.
  credit_t               done_base;  // credit of the done's function
  logic                  done_write;
  deficit_t              done_deficit;
  deficit_t              done_undo;
  deficit_t              done_value;
  logic                  done_moves;
  logic     [CIDX_W-1:0] done_ptr;
  logic     [CIDX_W-1:0] pick_ptr;
  credit_t               credit_done;

  assign cur_row = ent_row[cur];
  assign turn_ptr = cur_row.dwrr_ptr;
  assign done_base = ent_row[done_info.slot].credit;

  assign done_turn = done_valid && (done_info.func == turn_func) && (turn_state == TURN_PICK)
      && !done_withdrawn;
  assign done_spend = (CREDIT_W + 2)'(done_base) - (CREDIT_W + 2)'({1'b0, done.bytes});
  assign done_credit_left = credit_clamp(done_spend);
  assign done_write = done_valid && !done_withdrawn;
  assign credit_done = (((done.reason == GRANT_ABORT) || done_info.last) && (done_credit_left > 0))
      ? '0 : done_credit_left;

  assign done_deficit = done_info.visit - DEF_W'({1'b0, done.bytes});
  assign done_undo = done_info.visit - done_info.added;
  assign done_moves = (done.frames != '0) || (done.reason == GRANT_EMPTY);
  assign done_value = (done.reason == GRANT_EMPTY) ? '0 : (!done_moves ? done_undo : done_deficit);
  assign done_ptr = ((done.reason == GRANT_EMPTY) || (done_deficit <= 0))
      ? ((done_info.tclass == CIDX_W'(NC - 1)) ? '0 : done_info.tclass + 1'b1)
      : done_info.tclass;
  assign pick_ptr = (visit_deficit > 0) ? weighted_class : pick_next_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= '0;
      ent_drop  <= '0;
      cur       <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (turn_pop && (alloc == SLOT_W'(e))) begin
          ent_valid[e] <= 1'b1;
          ent_drop[e]  <= 1'b0;
        end else if (retire && (retire_slot == SLOT_W'(e))) begin
          ent_valid[e] <= 1'b0;
        end else if (ent_withdrawn[e] || flr[ent_func[e]]) begin
          ent_drop[e] <= 1'b1;
        end
      end
      if (turn_pop) cur <= alloc;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (turn_pop && (alloc == SLOT_W'(e))) begin
        ent_func[e]       <= LIDX_W'(turn_head.func);
        ent_row[e]        <= head_row;
        ent_row[e].credit <= credit_clamp((CREDIT_W + 2)'(head_row.credit) + QUANTUM_WIDE);
      end else if (flr[ent_func[e]]) begin
        ent_row[e] <= '0;
      end else begin
        if (pick_active && (cur == SLOT_W'(e))) begin
          if (pick_weighted) begin
            if ((weighted_class != turn_ptr) && !issued[turn_ptr])
              ent_row[e].deficit[turn_ptr] <= '0;
            ent_row[e].deficit[weighted_class] <= visit_deficit;
            ent_row[e].dwrr_ptr <= pick_ptr;
          end
          if (pick_end && (cur_row.credit > 0)) ent_row[e].credit <= '0;
        end
        if (done_write && (done_info.slot == SLOT_W'(e))) begin
          ent_row[e].credit <= credit_done;
          if (done_info.weighted) begin
            ent_row[e].deficit[done_info.tclass] <= done_value;
            if (done_moves) ent_row[e].dwrr_ptr <= done_ptr;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));

  a_grant_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && !grant.cont) |-> (grant.credit > 0));

  a_grant_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && !grant.cont) |-> (grant.desc != '0));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> pend_valid[0]);

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> (done.qid == queue_of(
      CFG, host_base + FUNC_W'(done_info.func), CLASS_W'(done_info.tclass)
  )));

  // The queue manager holds at most GRANT_DEPTH grants of the output.
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && grant_ready) |-> (!pend_valid[GRANT_DEPTH-1] || done_valid));

  a_pend_order :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid[GRANT_DEPTH-1] |-> pend_valid[0]);

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issue |-> issue_free);

  a_withdraw_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !grant_valid);

  // A withdrawn grant took no frame, and its turn was never in service.
  a_withdrawn_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && done_withdrawn) |-> (done.frames == '0) && (done.bytes == '0));

  // Dones report exactly the grants the scheduler counted as withdrawn.
  a_withdrawn_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (done_withdrawn == done_info.gone));

  // A turn starts on its own row, never on one its function still holds.
  a_pop_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_pop |-> row_free && head_read && !head_busy);

  a_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> ent_valid[done_info.slot] && (ent_func[done_info.slot] == done_info.func));

  a_cur_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_active |-> ent_valid[cur] && (ent_func[cur] == turn_func));

  a_pop_with_state :
  assert property (@(posedge clk) disable iff (!rst_n) turn_pop |-> !withdraw);
`endif

endmodule
