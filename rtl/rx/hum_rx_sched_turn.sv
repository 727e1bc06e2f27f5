// Turn engine of one host link: class grants of each decided turn, byte credit and DWRR deficits.
module hum_rx_sched_turn
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    parameter type turn_t = hum_rx_sched_pkg::sched_turn_t,
    parameter int unsigned GRANT_DEPTH = 4,  // grants the queue manager holds per output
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
    output logic [TAG_W-1:0] serve_start,
    output logic [TAG_W-1:0] serve_finish,

    // Withdraw
    output logic              issue_busy,
    input  logic              hold,
    input  logic              name,
    input  logic  [TAG_W-1:0] join_finish,
    output logic  [TURNS-1:0] withdraw_turns,
    output logic              refund_valid,
    output turn_t             refund_rec,
    output logic  [   NF-1:0] refund_wait,     // a named turn of the function is open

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
  localparam int unsigned HOLD = SETTLE + 1;  // the settled flags are sampled a cycle later
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);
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
    deficit_t visit;  // class deficit after the pick
    logic [CIDX_W-1:0] ptr;  // class pointer before the pick
    logic capped;  // the class deficit may limit the grant
    logic dead;  // issued before a done that spent the turn's credit, takes no frame
    logic [SLOT_W-1:0] slot;  // row entry of its turn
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
  // if the turn was refunded or its function entered FLR (the row then reads as
  // zero), so a done that comes after the FLR ended changes nothing. A turn never
  // starts while its function holds an entry. An entry marked by an FLR, or
  // started from a record the FLR marked, is refunded with nothing given back.
  logic        [    ENTRIES-1:0]             ent_valid;
  logic        [    ENTRIES-1:0]             ent_drop;  // FLR, not written back
  turn_t       [    ENTRIES-1:0]             ent_rec;
  logic        [    ENTRIES-1:0][TURN_W-1:0] ent_turn;
  logic        [    ENTRIES-1:0]             ent_open;  // a grant was issued, so it holds a number
  logic        [    ENTRIES-1:0]             ent_named;
  logic        [    ENTRIES-1:0]             ent_kept;  // a done came back not withdrawn
  logic        [    ENTRIES-1:0]             ent_wait;  // named, and no done has kept it
  logic        [    ENTRIES-1:0]             ent_pulled;  // a done came back withdrawn
  logic        [    ENTRIES-1:0]             ent_more;  // its last done left credit to send
  logic        [    ENTRIES-1:0][HOLD_W-1:0] ent_age;  // cycles until its flags have settled
  logic        [    ENTRIES-1:0]             ent_hold;  // left credit, flags not settled
  logic        [    ENTRIES-1:0]             ent_can;  // its function could send, sampled
  logic        [    ENTRIES-1:0]             ent_resume;  // closed, waiting to go on
  logic        [     TURN_W-1:0]             next_turn;
  logic        [    ENTRIES-1:0][LIDX_W-1:0] ent_func;
  row_t        [    ENTRIES-1:0]             ent_row;
  logic        [     SLOT_W-1:0]             cur;  // entry of the turn being picked
  row_t                                      cur_row;
  logic        [     CIDX_W-1:0]             turn_ptr;

  // TURN ENGINE
  // Class grants of a turn are issued back to back. A grant issued while an
  // earlier grant of the turn is outstanding continues the turn, so the queue
  // manager hands it the credit and descriptors the previous grant left, and a
  // weighted grant carries its class deficit as its own cap. Each class is
  // granted once in a round, and the round ends when the visit comes back to a
  // class granted in it. A turn with nothing left to grant is closed at once
  // while its last grants run, and the next turn starts. A closed turn whose
  // last done leaves credit while its function can still send goes on later
  // from that credit, with no new decision.
  turn_state_e                               turn_state;
  logic        [     LIDX_W-1:0]             turn_func;
  logic        [         NF-1:0]             turn_onehot;  // turn_func decoded
  logic                                      turn_opened;  // its first grant is issued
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
  logic                                      done_live;  // the done of a grant not marked dead
  logic                                      spend_kill;  // the done spent the credit
  logic                                      kill_offer;
  logic        [GRANT_DEPTH-1:0]             kill_pend;
  logic        [    ENTRIES-1:0]             ent_above;  // unfinished, after the joiner
  logic        [    ENTRIES-1:0]             ent_busy;  // picked or a grant in flight

  logic        [         NC-1:0]             func_ne;
  logic        [         NC-1:0]             cand_ne;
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
  deficit_t                                  visit_deficit;
  logic                                      pick_active;
  logic                                      pick_end;
  logic                                      pick_revive;
  logic                                      pick_round;
  logic                                      pick_close;
  logic                                      pick_last;  // the grant issued now is the round's last
  logic                                      turn_close;
  logic                                      turn_end;
  logic                                      turn_drop;  // named and taken back while picked
  logic                                      turn_frozen;  // named, its dones not all back
  logic                                      pick_strict;
  logic                                      pick_weighted;
  logic                                      pick_issue;
  logic                                      pick_cap;  // the class deficit may limit the grant
  logic                                      turn_capped;  // a capped grant is in flight
  logic                                      turn_more;  // a capped grant stopped with credit left
  logic                                      close_held;
  logic                                      pick_again;  // the next round starts behind grants
  logic        [         NC-1:0]             turn_flight;  // classes of the turn in flight
  logic                                      visit_short;
  logic                                      visit_positive;
  logic                                      visit_capped;
  logic        [     CIDX_W-1:0]             pick_class;
  logic        [     CIDX_W-1:0]             pick_next_class;
  logic                                      head_busy;
  logic                                      resume_valid;
  logic                                      resume_go;
  logic        [     SLOT_W-1:0]             resume_slot;

  logic                                      done_turn;
  logic signed [   CREDIT_W+1:0]             done_spend;
  credit_t                                   done_credit_left;

  assign done_info = pend[0];
  assign done_local = done_info.func;
  assign done_withdrawn = (done.reason == GRANT_WITHDRAWN);
  assign done_live = done_valid && !done_info.dead;
  assign turn_credit = cur_row.credit;

  // The function's state is selected by the decoded register, so no bit of
  // turn_func fans out to every function's queues and counts.
  logic turn_flr;
  logic turn_enable;

  always_comb begin
    func_ne     = '0;
    turn_desc   = '0;
    turn_flr    = 1'b0;
    turn_enable = 1'b0;
    for (int unsigned l = 0; l < NF; l++) begin
      func_ne     = func_ne | (q_nonempty[l*NC+:NC] & {NC{turn_onehot[l]}});
      turn_desc   = turn_desc | (desc_cnt[l] & {DESC_W{turn_onehot[l]}});
      turn_flr    = turn_flr | (flr[l] && turn_onehot[l]);
      turn_enable = turn_enable | (func_enable[l] && turn_onehot[l]);
    end
  end

  assign turn_can_send = (|func_ne) && (turn_desc != '0) && !turn_flr && turn_enable;

  always_comb begin
    turn_out    = grant_valid_q && !grant_info_q.dead && (grant_info_q.func == turn_func);
    turn_capped = turn_out && grant_info_q.capped;
    turn_flight = '0;
    if (turn_out) turn_flight[grant_info_q.tclass] = 1'b1;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (pend_valid[k] && !pend[k].dead && (pend[k].func == turn_func)) begin
        turn_out = 1'b1;
        turn_flight[pend[k].tclass] = 1'b1;
        if (pend[k].capped) turn_capped = 1'b1;
      end
    end
  end

  assign turn_exact = !turn_out;
  assign turn_settled = (settle == '0);

  // A grant is issued only into a slot that the queue manager has free, so it is
  // accepted at once and a withdraw never meets a grant on offer.
  assign slot_free = grant_valid_q ? !pend_valid[GRANT_DEPTH-2] : !pend_valid[GRANT_DEPTH-1];
  assign issue_free = (!grant_valid_q || grant_ready) && slot_free && !hold;
  assign issue_busy = grant_valid_q;

  // CLASS CHOICE
  logic          strict_found;
  logic [NC-1:0] class_passed;

  hum_rx_sched_class #(
      .CFG(CFG)
  ) u_class (
      .class_strict  (class_strict),
      .class_quantum (class_quantum),
      .func_ne       (func_ne),
      .issued        (issued),
      .deficit       (cur_row.deficit),
      .ptr           (turn_ptr),
      .credit        (turn_credit),
      .cand_ne       (cand_ne),
      .strict_found  (strict_found),
      .strict_class  (strict_class),
      .weighted_found(weighted_found),
      .weighted_class(weighted_class),
      .visit_deficit (visit_deficit),
      .visit_short   (visit_short),
      .visit_positive(visit_positive),
      .visit_capped  (visit_capped),
      .next_class    (pick_next_class),
      .passed        (class_passed)
  );

  // PICK DECISIONS
  // The end test needs the final credit, and the nonempty flags two cycles after
  // the last done of the function.
  assign pick_active = (turn_state == TURN_PICK) && !turn_frozen;
  assign pick_end = pick_active && turn_exact
      && ((turn_credit <= 0) || (turn_settled && !turn_can_send));
  assign pick_revive = pick_active && !pick_end && turn_exact && turn_settled && turn_dead;
  assign pick_round = pick_active && !pick_end && !turn_dead && turn_exact && turn_settled
      && !strict_found && !weighted_found && (issued != '0);
  // A turn whose credit ran out closes without waiting for the grants queued
  // behind, which end empty. A capped grant can stop with credit left and its
  // queue backlogged, which the next round serves, so the close waits while one
  // is in flight or after one has stopped so.
  assign close_held = turn_capped || turn_more;
  // Once no capped grant is in flight and one has stopped on its cap, the next
  // round starts at once with the classes still in flight left out, so the
  // class left backlogged is granted behind them and the turn can close. The
  // grant takes a frame only if the grants ahead of it leave credit.
  assign pick_again = pick_active && !pick_end && !turn_dead && !turn_exact && turn_settled
      && turn_more && !turn_capped && !strict_found && !weighted_found;
  assign pick_close = pick_active && !turn_exact
      && (turn_dead ? (turn_credit <= 0) : (!close_held && (cand_ne == '0)));
  assign pick_strict = pick_active && !pick_end && !turn_dead && issue_free && strict_found;
  // A weighted class is granted min(C, D) as a grant capped at D. The picks run
  // ahead of the dones as if every grant in flight ends on its cap or runs its
  // queue empty. A grant that spends the credit instead leaves the pointer on its
  // class, and the grants behind it end with no frame and give their quantum
  // back. A class whose quantum would leave it not positive is passed over, or
  // served alone, only with the turn exact and the nonempty flags settled.
  assign pick_weighted = pick_active && !pick_end && !turn_dead && issue_free
      && !strict_found && weighted_found && (!visit_short || (turn_exact && turn_settled));
  assign pick_issue = pick_strict || (pick_weighted && visit_positive);
  assign pick_cap = pick_weighted && visit_capped;
  assign pick_class = pick_strict ? strict_class : weighted_class;
  assign pick_last = pick_issue && !pick_cap && !close_held
      && ((cand_ne & ~(NC'(1) << pick_class)) == '0);

  // A turn closes with its last grants in flight, and the next turn of another
  // function can start in the same cycle.
  assign turn_close = pick_close || pick_last;
  assign turn_end = pick_end || turn_close;

  // SERVICE
  // The oldest unfinished turn that is not waiting as a named turn gives the
  // service virtual times. A turn whose entry has retired before the results of
  // its grants that take no frame gives them from a copy.
  logic [TAG_W-1:0] spent_start;
  logic [TAG_W-1:0] spent_finish;

  always_ff @(posedge clk) begin
    if (spend_kill) begin
      spent_start  <= ent_rec[done_info.slot].start;
      spent_finish <= ent_rec[done_info.slot].finish;
    end
  end

  always_comb begin
    serve_valid  = 1'b0;
    serve_start  = ent_rec[pend[0].slot].start;
    serve_finish = ent_rec[pend[0].slot].finish;
    if (pend_valid[0] && pend[0].dead) begin
      serve_valid  = 1'b1;
      serve_start  = spent_start;
      serve_finish = spent_finish;
    end else if (pend_valid[0] && !ent_wait[pend[0].slot]) begin
      serve_valid = 1'b1;
    end else if (grant_valid_q && grant_info_q.dead) begin
      serve_valid  = 1'b1;
      serve_start  = spent_start;
      serve_finish = spent_finish;
    end else if ((turn_state == TURN_PICK) && !ent_wait[cur]) begin
      serve_valid  = 1'b1;
      serve_start  = ent_rec[cur].start;
      serve_finish = ent_rec[cur].finish;
    end
  end

  // NAMING
  // The mask names the turns that have issued a grant. A turn named before its
  // first grant has nothing in the queue manager and is refunded when it retires.
  logic [TURNS-1:0] name_mask;

  always_comb begin
    name_mask = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic [TAG_W-1:0] diff_finish;
      diff_finish  = ent_rec[e].finish - join_finish;
      ent_above[e] = ent_valid[e] && ent_busy[e] && (diff_finish != '0) && !diff_finish[TAG_W-1];
      if (ent_above[e] && ent_open[e]) name_mask[ent_turn[e]] = 1'b1;
    end
  end

  // A named turn with no grant issued is dropped at once. One with grants issued
  // stops picking until its grants in flight are all done. A done that is not
  // withdrawn keeps the turn, which then goes on as if never named, and a turn
  // whose dones all came back withdrawn is dropped and refunded.
  assign turn_frozen = (turn_state == TURN_PICK) && ent_wait[cur];
  assign turn_drop = (turn_state == TURN_PICK)
      && ((name && ent_above[cur] && !turn_opened) || (turn_frozen && turn_exact));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) withdraw_turns <= '0;
    else withdraw_turns <= name ? name_mask : '0;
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

  logic [NF-1:0] head_onehot;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) head_onehot[l] = (LIDX_W'(turn_head.func) == LIDX_W'(l));
  end

  assign turn_pop = turn_valid && !head_busy && !hold && row_free && head_read && !resume_valid
      && ((turn_state == TURN_IDLE) || (turn_end && (LIDX_W'(turn_head.func) != turn_func)));

  // A closed turn that goes on takes the place of the next turn from the queue,
  // because it was decided earlier. Its flags have settled before it goes on.
  logic [NF-1:0] resume_onehot;

  always_comb begin
    resume_valid = 1'b0;
    resume_slot  = '0;
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (ent_resume[e-1]) begin
        resume_valid = 1'b1;
        resume_slot  = SLOT_W'(e - 1);
      end
    end
    resume_onehot = '0;
    for (int unsigned l = 0; l < NF; l++) resume_onehot[l] = (ent_func[resume_slot] == LIDX_W'(l));
  end

  assign resume_go = resume_valid && !hold
      && ((turn_state == TURN_IDLE) || (turn_end && !turn_drop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_state  <= TURN_IDLE;
      turn_func   <= '0;
      turn_onehot <= NF'(1);
      issued      <= '0;
      turn_dead   <= 1'b0;
      turn_opened <= 1'b0;
      turn_more   <= 1'b0;
      settle      <= '0;
    end else begin
      if (done_turn) settle <= SETTLE_W'(SETTLE);
      else if (settle != '0) settle <= settle - 1'b1;

      if (done_turn && ((done.reason == GRANT_ABORT) || (done.reason == GRANT_DESC)
                        || (done_credit_left <= 0)
                        || (desc_cnt[done_info.func] <= DESC_W'(done.frames)))) begin
        turn_dead <= 1'b1;
      end
      if (pick_issue) turn_opened <= 1'b1;
      if (turn_pop || resume_go || pick_round || pick_revive || pick_again) begin
        turn_more <= 1'b0;
      end else if (done_turn && done_info.capped && (done.frames != '0)
                   && (done.reason == GRANT_CREDIT) && (done_credit_left > 0)) begin
        turn_more <= 1'b1;
      end

      case (turn_state)
        TURN_IDLE: begin
          if (resume_go) begin
            turn_func   <= ent_func[resume_slot];
            turn_onehot <= resume_onehot;
            issued      <= '0;
            turn_dead   <= 1'b0;
            turn_opened <= 1'b1;
            settle      <= '0;
            turn_state  <= TURN_PICK;
          end else if (turn_pop) begin
            turn_func   <= LIDX_W'(turn_head.func);
            turn_onehot <= head_onehot;
            issued      <= '0;
            turn_dead   <= 1'b0;
            turn_opened <= 1'b0;
            settle      <= '0;
            turn_state  <= TURN_PICK;
          end
        end

        TURN_PICK: begin
          if (turn_drop) begin
            turn_state <= TURN_IDLE;
          end else if (resume_go) begin
            turn_func   <= ent_func[resume_slot];
            turn_onehot <= resume_onehot;
            issued      <= '0;
            turn_dead   <= 1'b0;
            turn_opened <= 1'b1;
            settle      <= '0;
          end else if (turn_pop) begin
            turn_func   <= LIDX_W'(turn_head.func);
            turn_onehot <= head_onehot;
            issued      <= '0;
            turn_dead   <= 1'b0;
            turn_opened <= 1'b0;
            settle      <= '0;
          end else if (turn_end) begin
            turn_state <= TURN_IDLE;
          end else if (pick_revive || pick_round) begin
            issued    <= '0;
            turn_dead <= 1'b0;
          end else if (pick_again) begin
            issued <= turn_flight;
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
      grant_q.turn <= ent_open[cur] ? ent_turn[cur] : next_turn;
      grant_q.qid <= queue_of(CFG, host_base + FUNC_W'(turn_func), CLASS_W'(pick_class));
      grant_q.credit <= turn_credit;
      grant_q.cap <= pick_cap ? CREDIT_W'(visit_deficit) : '0;
      grant_q.desc <= turn_desc;
      grant_q.cont <= !turn_exact;
      grant_info_q <= '{
          func: turn_func,
          tclass: pick_class,
          weighted: !pick_strict,
          visit: visit_deficit,
          ptr: turn_ptr,
          capped: pick_cap,
          dead: spend_kill && (done_info.slot == cur),
          slot: cur
      };
    end else if (kill_offer) begin
      grant_info_q.dead <= 1'b1;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant       = grant_q;

  // GRANTS IN FLIGHT
  hum_rx_sched_pend #(
      .info_t     (issued_t),
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_pend (
      .clk       (clk),
      .rst_n     (rst_n),
      .offer     (grant_valid_q),
      .accept    (grant_valid_q && grant_ready),
      .offer_info(grant_info_q),
      .done_valid(done_valid),
      .kill_offer(kill_offer),
      .kill_pend (kill_pend),
      .pend      (pend),
      .pend_valid(pend_valid)
  );

  // ROW RAM
  logic              ram_we;
  logic [LIDX_W-1:0] ram_waddr;
  row_t              ram_wdata;
  row_t              head_row;

  hum_rx_sched_rows #(
      .CFG  (CFG),
      .row_t(row_t)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .flr       (flr),
      .read_valid(turn_valid),
      .read_func (LIDX_W'(turn_head.func)),
      .head_read (head_read),
      .head_row  (head_row),
      .we        (ram_we),
      .waddr     (ram_waddr),
      .wdata     (ram_wdata)
  );

  // ENTRY RETIREMENT
  // An entry retires once its turn is no longer picked or waiting to go on,
  // none of its grants is in flight but those marked dead and the flags after
  // its last done have settled if that done left credit, one entry per cycle.
  logic              retire;
  logic [SLOT_W-1:0] retire_slot;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      ent_busy[e] = ((turn_state == TURN_PICK) && (cur == SLOT_W'(e))) || ent_resume[e]
          || ent_hold[e];
      if (grant_valid_q && !grant_info_q.dead && (grant_info_q.slot == SLOT_W'(e))) begin
        ent_busy[e] = 1'b1;
      end
      for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
        if (pend_valid[k] && !pend[k].dead && (pend[k].slot == SLOT_W'(e))) ent_busy[e] = 1'b1;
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

  // A named turn with every grant withdrawn is refunded and its row left as it
  // was. A named turn that is kept is written back as any other.
  logic ent_refund;

  assign ent_wait     = ent_named & ~ent_kept;
  assign ent_refund   = ent_wait[retire_slot];
  assign refund_valid = retire && ent_refund;

  always_comb begin
    refund_rec     = ent_rec[retire_slot];
    refund_rec.flr = ent_drop[retire_slot];
  end


  // A closed turn whose last done left credit is not written back but goes on
  // when its function can send once the flags have settled. Every other turn
  // that ends with credit left found its function unable to send, so a
  // positive credit is cleared at the write-back. A turn that goes on gives up
  // its number here and takes a new one with its next grant, because it can go
  // on again and again while later turns take numbers, and the counter would
  // come round to the one it held.
  logic resume_set;
  row_t retire_row;

  assign resume_set = retire && ent_more[retire_slot] && ent_can[retire_slot] && !ent_refund
      && !ent_drop[retire_slot] && !flr[ent_func[retire_slot]];

  always_comb begin
    retire_row = ent_row[retire_slot];
    if (retire_row.credit > 0) retire_row.credit = '0;
  end

  assign ram_we    = retire && !resume_set && !ent_drop[retire_slot] && !ent_refund;
  assign ram_waddr = ent_func[retire_slot];
  assign ram_wdata = flr[ent_func[retire_slot]] ? '0 : retire_row;

  always_comb begin
    refund_wait = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (ent_valid[e] && ent_wait[e]) refund_wait[ent_func[e]] = 1'b1;
    end
  end

  // BYTE CREDIT AND CLASS DEFICITS
  // The quantum at a turn's start and the spend at a done.
  //
  // A class that ran empty or was flushed restarts from zero. A granted class
  // keeps its deficit until its done, which writes the deficit its grant carries
  // less the bytes taken, so a grant that ends with no frame leaves it as it
  // was, also when a pick ahead of the dones gave it a quantum. Each pick moves the pointer past
  // its class, as if the grant ends on its cap or runs its queue empty. A done
  // that took frames and spent the credit or the descriptors sets the pointer
  // again: past its class when it ran empty or spent its deficit, on the class
  // otherwise, and for a strict class back to where the pick found it. The
  // turn's grants behind it then take no frame and leave the pointer alone.
  // The first withdrawn done of a kept turn sets the pointer back to where its
  // pick found it, because the withdrawn classes were not served.
  //
  // Once a done has spent the credit, the row is final and the grants of the
  // turn still held are marked dead. Their results change nothing, so the entry
  // retires without waiting for them and the function's next turn can start.
  // An entry in FLR reads zero credit while its grants may still commit frames
  // from before func_stop took effect, so its dones never mark grants dead.
  credit_t               done_base;  // credit of the done's function
  logic                  done_write;
  deficit_t              done_deficit;
  logic                  done_spends;  // the done took the turn's last frame
  logic                  done_gone;  // its queue ran empty or was flushed
  logic                  done_row;  // the entry is not dropped for an FLR
  logic     [CIDX_W-1:0] done_ptr;

  assign cur_row = ent_row[cur];
  assign turn_ptr = cur_row.dwrr_ptr;
  assign done_base = ent_row[done_info.slot].credit;

  assign done_turn = done_live && (done_info.func == turn_func) && (turn_state == TURN_PICK)
      && !done_withdrawn;
  assign done_spend = (CREDIT_W + 2)'(done_base) - (CREDIT_W + 2)'({1'b0, done.bytes});
  assign done_credit_left = credit_clamp(done_spend);
  assign done_write = done_live;

  assign done_deficit = done_info.visit - DEF_W'({1'b0, done.bytes});
  assign done_spends = (done.frames != '0)
      && ((done.reason == GRANT_DESC) || (done_credit_left <= 0));
  assign done_gone = (done.reason == GRANT_EMPTY) || (done.reason == GRANT_ABORT);
  assign done_row = !ent_drop[done_info.slot] && !flr[done_info.func];
  assign spend_kill = done_live && done_row && (done.frames != '0) && (done_credit_left <= 0);
  assign kill_offer = spend_kill && grant_valid_q && (grant_info_q.slot == done_info.slot);

  always_comb begin
    kill_pend = '0;
    for (int unsigned k = 1; k < GRANT_DEPTH; k++) begin
      kill_pend[k] = spend_kill && pend_valid[k] && (pend[k].slot == done_info.slot);
    end
  end

  // A done that leaves credit with descriptors left holds its entry until the
  // nonempty flags have followed it. The flag of a queue that the done ran
  // empty may still be set, and one that a frame refilled in the same cycle
  // stays set, so only the settled flags tell the two apart. The retirement
  // then decides from the sampled flags whether the turn goes on.
  logic          done_more;
  logic [NF-1:0] func_can;

  assign done_more = done_row && func_enable[done_info.func]
      && (desc_cnt[done_info.func] > DESC_W'(done.frames)) && (done_credit_left > 0);

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      func_can[l] = func_enable[l] && !flr[l] && (desc_cnt[l] != '0) && (|q_nonempty[l*NC+:NC]);
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      ent_hold[e] = ent_more[e] && (ent_age[e] != '0) && !ent_drop[e] && !ent_wait[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_age <= '0;
      ent_can <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        ent_can[e] <= func_can[ent_func[e]];
        if (done_live && (done_info.slot == SLOT_W'(e))) ent_age[e] <= HOLD_W'(HOLD);
        else if (ent_age[e] != '0) ent_age[e] <= ent_age[e] - 1'b1;
      end
    end
  end

  assign done_ptr = !done_info.weighted ? done_info.ptr
      : (done_gone || (done_deficit <= 0))
      ? ((done_info.tclass == CIDX_W'(NC - 1)) ? '0 : done_info.tclass + 1'b1)
      : done_info.tclass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid  <= '0;
      ent_drop   <= '0;
      ent_open   <= '0;
      ent_named  <= '0;
      ent_kept   <= '0;
      ent_pulled <= '0;
      ent_more   <= '0;
      ent_resume <= '0;
      ent_turn   <= '0;
      cur        <= '0;
      next_turn  <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (turn_pop && (alloc == SLOT_W'(e))) begin
          ent_valid[e]  <= 1'b1;
          ent_drop[e]   <= turn_head.flr || flr[turn_head.func[LIDX_W-1:0]];
          ent_open[e]   <= 1'b0;
          ent_named[e]  <= 1'b0;
          ent_kept[e]   <= 1'b0;
          ent_pulled[e] <= 1'b0;
          ent_more[e]   <= 1'b0;
          ent_resume[e] <= 1'b0;
        end else if (retire && (retire_slot == SLOT_W'(e))) begin
          ent_valid[e]  <= resume_set;
          ent_resume[e] <= resume_set;
          ent_open[e]   <= 1'b0;
        end else begin
          if (flr[ent_func[e]]) ent_drop[e] <= 1'b1;
          if (done_live && (done_info.slot == SLOT_W'(e))) ent_more[e] <= done_more;
          if (pick_end && (cur == SLOT_W'(e))) ent_more[e] <= 1'b0;
          if ((resume_go && (resume_slot == SLOT_W'(e))) || flr[ent_func[e]]) ent_resume[e] <= 1'b0;
          if (name && ent_above[e]) ent_named[e] <= 1'b1;
          if (done_live && !done_withdrawn && (done_info.slot == SLOT_W'(e))) ent_kept[e] <= 1'b1;
          if (done_live && done_withdrawn && (done_info.slot == SLOT_W'(e))) ent_pulled[e] <= 1'b1;
          if (pick_issue && !ent_open[cur] && (cur == SLOT_W'(e))) begin
            ent_open[e] <= 1'b1;
            ent_turn[e] <= next_turn;
          end
        end
      end
      if (turn_pop) cur <= alloc;
      if (resume_go) cur <= resume_slot;
      if (pick_issue && !ent_open[cur]) next_turn <= next_turn + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (turn_pop && (alloc == SLOT_W'(e))) begin
        ent_func[e]       <= LIDX_W'(turn_head.func);
        ent_rec[e]        <= turn_head;
        ent_row[e]        <= head_row;
        ent_row[e].credit <= credit_clamp((CREDIT_W + 2)'(head_row.credit) + QUANTUM_WIDE);
      end else if (flr[ent_func[e]]) begin
        ent_row[e] <= '0;
      end else begin
        if (pick_active && (cur == SLOT_W'(e))) begin
          if (pick_weighted) begin
            for (int unsigned c = 0; c < NC; c++) begin
              if (class_passed[c]) ent_row[e].deficit[c] <= '0;
            end
            if (visit_deficit <= 0) ent_row[e].deficit[weighted_class] <= visit_deficit;
            ent_row[e].dwrr_ptr <= pick_next_class;
          end
        end
        if (done_write && (done_info.slot == SLOT_W'(e))) begin
          ent_row[e].credit <= done_credit_left;
          if (done_info.weighted && done_gone) ent_row[e].deficit[done_info.tclass] <= '0;
          else if (done_info.weighted && (done.frames != '0))
            ent_row[e].deficit[done_info.tclass] <= done_deficit;
          if (done_spends) ent_row[e].dwrr_ptr <= done_ptr;
          if (done_withdrawn && !ent_pulled[e]) ent_row[e].dwrr_ptr <= done_info.ptr;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_turn_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) turn_onehot == (NF'(1) << turn_func));

  logic [ENTRIES-1:0] ent_sent;  // a done of the turn took a frame
  logic [ENTRIES-1:0] ent_done_kept;  // a done of the turn was not withdrawn
  logic [ENTRIES-1:0] ent_number_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_sent      <= '0;
      ent_done_kept <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (turn_pop && (alloc == SLOT_W'(e))) ent_sent[e] <= 1'b0;
        else if (done_live && (done.frames != '0) && (done_info.slot == SLOT_W'(e)))
          ent_sent[e] <= 1'b1;
        if (turn_pop && (alloc == SLOT_W'(e))) ent_done_kept[e] <= 1'b0;
        else if (done_live && (done.reason != GRANT_WITHDRAWN) && (done_info.slot == SLOT_W'(e)))
          ent_done_kept[e] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) ent_number_hit[e] = (ent_turn[e] == next_turn);
  end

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

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issue |-> issue_free);

  // No turn is named in the cycle one of its grants is on offer, and a named
  // turn issues no further grant until a done has kept it.
  a_withdraw_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) (withdraw_turns != '0) |-> !grant_valid);

  a_named_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issue |-> !ent_wait[cur]);

  a_named_no_issue_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && !grant_info_q.dead) |-> !ent_wait[grant_info_q.slot]);

  // Every decision grants at most one quantum.
  a_turn_quantum :
  assert property (@(posedge clk) disable iff (!rst_n) turn_pop |-> (head_row.credit <= 0));

  a_grant_quantum :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> (grant.credit <= credit_t'(QUANTUM_BYTES)));

  // A cap is a weighted class deficit below the turn's credit.
  a_grant_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && (grant.cap != '0)) |-> grant_info_q.weighted
      && (grant.cap < CREDIT_W'(QUANTUM_BYTES)));

  // A class has one grant in flight at most, and a class is passed over or served
  // alone only with the turn exact and settled.
  a_class_once :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issue |-> !issued[pick_class]);

  a_short_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_weighted && visit_short) |-> turn_exact && turn_settled);

  // A turn with credit left never closes while a capped grant of it is in flight.
  a_close_uncapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (turn_close && !turn_dead) |-> !close_held && !(pick_issue && pick_cap));

  // Once a done has spent the turn's credit or descriptors, the grants of the turn
  // issued before it take no frame, so the pointer it set stays.
  logic [ENTRIES-1:0] ent_spent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_spent <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (done_live && done_row && (done_info.slot == SLOT_W'(e)) && done_spends)
          ent_spent[e] <= 1'b1;
        else if ((turn_pop && (alloc == SLOT_W'(e))) || (pick_issue && (cur == SLOT_W'(e))))
          ent_spent[e] <= 1'b0;
      end
    end
  end

  a_spent_no_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_live && ent_spent[done_info.slot]) |-> (done.frames == '0));

  // A grant marked dead takes no frame and is never withdrawn, since its turn
  // has sent one. Its entry may have retired, and the turn in service it gives
  // is the spent one.
  a_dead_no_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && done_info.dead) |-> (done.frames == '0) && !done_withdrawn);

  a_kill_spent :
  assert property (@(posedge clk) disable iff (!rst_n)
      spend_kill |-> (done_credit_left <= 0) && !done_info.dead);

  // Classes are granted only with their queue not empty.
  a_grant_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issue |-> func_ne[pick_class]);

  a_done_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_live |-> ent_open[done_info.slot] && (done.turn == ent_turn[done_info.slot]));

  // Turn numbers of open entries are distinct.
  a_turn_number_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_issue && !ent_open[cur]) |-> !(|(ent_valid & ent_open & ent_number_hit)));

  // A withdrawn grant took no frame.
  a_withdrawn_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && done_withdrawn) |-> (done.frames == '0) && (done.bytes == '0));

  // Only grants of named turns come back withdrawn.
  a_withdrawn_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_live && done_withdrawn) |-> ent_named[done_info.slot]);

  // A refunded turn sent no frame, and every done of it came back withdrawn.
  a_refund_unsent :
  assert property (@(posedge clk) disable iff (!rst_n) refund_valid |-> !ent_sent[retire_slot]);

  a_refund_all_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid |-> !ent_done_kept[retire_slot]);

  // A turn starts on its own row, never on one its function still holds.
  a_pop_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_pop |-> row_free && head_read && !head_busy);

  a_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_live |-> ent_valid[done_info.slot] && (ent_func[done_info.slot] == done_info.func));

  a_cur_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_active |-> ent_valid[cur] && (ent_func[cur] == turn_func));

  a_pop_with_state :
  assert property (@(posedge clk) disable iff (!rst_n) turn_pop |-> !name);

  // The class visit's tests formed ahead are those of the chosen visit.
  a_visit_tests :
  assert property (@(posedge clk) disable iff (!rst_n)
      (visit_positive == (visit_deficit > 0))
      && (visit_capped == (visit_deficit < deficit_t'(turn_credit))));

  // A closed turn goes on only from a positive credit, never in a naming cycle.
  a_resume_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (resume_go && !ent_drop[resume_slot] && !flr[ent_func[resume_slot]])
      |-> (ent_row[resume_slot].credit > 0));

  a_resume_no_name :
  assert property (@(posedge clk) disable iff (!rst_n) resume_go |-> !name && !turn_pop);
`endif

endmodule
