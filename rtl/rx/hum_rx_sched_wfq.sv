// WFQ decisions of one host link: finish tags, virtual time, charges and turns decided ahead.
module hum_rx_sched_wfq
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type turn_t = hum_rx_sched_pkg::sched_turn_t,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned LIDX_W = $clog2(NF),
    localparam int unsigned TAG_W = CFG.tag_w
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] eligible,
    input logic [NF-1:0] present,   // eligible or waiting for a named turn
    input logic [NF-1:0] flr,

    // Weights, zero taken as one
    input  logic [NF-1:0][WEIGHT_W-1:0] weight,         // active
    input  logic [NF-1:0][WEIGHT_W-1:0] shadow_weight,
    input  logic                        cfg_commit,
    input  logic                        commit_req,
    output logic                        commit_ack,

    // Decided turns
    output logic  turn_valid,
    input  logic  turn_pop,
    output turn_t turn_head,

    // Oldest unfinished turn in the turn engine
    input logic             serve_valid,
    input logic [TAG_W-1:0] serve_start,
    input logic [TAG_W-1:0] serve_finish,

    // Withdraw of the turns decided after a joiner
    input  logic              issue_busy,    // a grant is on offer
    output logic              hold,          // no turn starts, no grant issues
    output logic              name,          // turns after the joiner are named now
    output logic  [TAG_W-1:0] join_finish,
    input  logic              refund_valid,
    input  turn_t             refund_rec
);

  localparam sel_cfg_t SEL = sel_cfg_rx(CFG);
  localparam int unsigned SEL_LAT = hum_wfq_pkg::sel_latency(SEL);
  localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1;
  localparam int unsigned TURN_DEPTH = 4;
  localparam int unsigned TCNT_W = $clog2(TURN_DEPTH + 1);
  localparam logic [LIDX_W-1:0] LAST_LOCAL = LIDX_W'(NF - 1);

  if (TAG_W != hum_rx_sched_pkg::SCHED_TAG_W) begin : g_bad_tag
    $error("hum_rx_sched_wfq: tag width differs from the turn record");
  end

  // WEIGHTS
  // The weight ports reach only registers. The scheduler takes a commit from
  // the registered cfg_commit, a cycle after the active weights change, so the
  // registered active copy is the weight in force in every cycle and the old
  // weights and charges hold together until the take.
  logic [NF-1:0][WEIGHT_W-1:0] weight_n;
  logic [NF-1:0][WEIGHT_W-1:0] shadow_n;
  logic [NF-1:0][WEIGHT_W-1:0] weight_q;  // weight in force
  logic [NF-1:0][WEIGHT_W-1:0] shadow_q;
  logic                        commit_q;  // the commit is taken

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      weight_n[l] = (weight[l] == '0) ? WEIGHT_W'(1) : weight[l];
      shadow_n[l] = (shadow_weight[l] == '0) ? WEIGHT_W'(1) : shadow_weight[l];
    end
  end

  // The reset weight of the register block is one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= {NF{WEIGHT_W'(1)}};
      shadow_q <= {NF{WEIGHT_W'(1)}};
      commit_q <= 1'b0;
    end else begin
      weight_q <= weight_n;
      shadow_q <= shadow_n;
      commit_q <= cfg_commit;
    end
  end

  // PER-FUNCTION STATE
  logic  [        NF-1:0][   TAG_W-1:0] tag;  // finish tag of the last turn
  logic  [        NF-1:0][WEIGHT_W-1:0] residue;
  logic  [        NF-1:0][   QUO_W-1:0] quo;  // active charge
  logic  [        NF-1:0][WEIGHT_W-1:0] rem;
  logic  [        NF-1:0][WEIGHT_W-1:0] divisor;  // weight behind quo and rem
  logic  [        NF-1:0][   QUO_W-1:0] quo_next;  // charge of the shadow weight
  logic  [        NF-1:0][WEIGHT_W-1:0] rem_next;
  logic  [        NF-1:0][WEIGHT_W-1:0] divisor_next;
  logic  [     TAG_W-1:0]               vfin;  // finish tag of the latest decision
  logic  [     TAG_W-1:0]               vserve;  // finish tag of the oldest unfinished turn
  logic  [     TAG_W-1:0]               vname;  // start tag of that turn
  logic  [     TAG_W-1:0]               vname_next;
  logic  [     TAG_W-1:0]               vserve_next;
  turn_t [TURN_DEPTH-1:0]               turn_q;
  logic  [    TCNT_W-1:0]               turn_count;
  logic                                 hold_q;
  logic  [        NF-1:0]               recharge;  // the charge changes this cycle
  logic                                 rekey;

  // The service virtual time is the finish tag of the oldest unfinished turn, as
  // self-clocked fair queuing takes the finish tag of the frame in service. A
  // joiner starts there. Its withdraw names from the start tag of that turn
  // instead, because the scheduler cannot tell whether the turn has sent a
  // frame, and one that has not is taken back. With nothing unfinished in the
  // turn engine the oldest turn is the head of the queue. Both hold while a
  // withdraw is pending, because the turns about to be named would otherwise
  // raise them past the joiner.
  always_comb begin
    vserve_next = vserve;
    vname_next  = vname;
    if (hold_q) begin
      vserve_next = vserve;
      vname_next  = vname;
    end else if (serve_valid) begin
      vserve_next = serve_finish;
      vname_next  = serve_start;
    end else if (turn_count != '0) begin
      vserve_next = turn_q[0].finish;
      vname_next  = turn_q[0].start;
    end
  end

  // NEXT TURN OF EACH FUNCTION
  // Every function's next start, finish and residue are computed in parallel from
  // its own state, so a decision only selects which one is written. The finish of
  // the turn after next is written into the finish array by the winner's own
  // decision, so that its key is ready for the next search without a second add
  // behind the first.
  //
  // A function that has just become eligible starts no earlier than the service
  // virtual time. One that stays eligible keeps its own tag even when the service
  // virtual time passes it, because raising it again would move its finish away
  // each time a turn is served and starve a light function.
  logic [NF-1:0]               present_q;
  logic [NF-1:0]               behind_serve;
  logic [NF-1:0]               behind_serve_next;
  logic [NF-1:0]               behind_name;
  logic [NF-1:0][   TAG_W-1:0] start_of;
  logic [NF-1:0][   TAG_W-1:0] tag_next_of;  // finish of the next turn
  logic [NF-1:0][   TAG_W-1:0] fin_after_of;  // finish of the turn after it
  logic [NF-1:0][WEIGHT_W-1:0] residue_next_of;
  logic [NF-1:0][     QUO_W:0] charge_of;  // charge of the next turn

  // Kept apart from the block below, which the decision reads back through
  // vserve_next.
  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [TAG_W-1:0] lead_serve_next;
      lead_serve_next      = tag[l] - vserve_next;
      behind_serve_next[l] = lead_serve_next[TAG_W-1];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [   TAG_W-1:0] lead_serve;
      logic [   TAG_W-1:0] lead_name;
      logic [  WEIGHT_W:0] sum;
      logic [WEIGHT_W+1:0] twice;
      logic                carry;
      logic [         1:0] extra;
      lead_serve         = tag[l] - vserve;
      behind_serve[l]    = lead_serve[TAG_W-1];
      lead_name          = tag[l] - vname;
      behind_name[l]     = lead_name[TAG_W-1];
      start_of[l]        = (behind_serve[l] && !present_q[l]) ? vserve : tag[l];
      sum                = {1'b0, residue[l]} + {1'b0, rem[l]};
      carry              = (sum >= {1'b0, divisor[l]});
      residue_next_of[l] = carry ? WEIGHT_W'(sum - {1'b0, divisor[l]}) : WEIGHT_W'(sum);
      charge_of[l]       = {1'b0, quo[l]} + (QUO_W + 1)'(carry);
      tag_next_of[l]     = start_of[l] + TAG_W'(quo[l]) + TAG_W'(carry);
      // Two charges add the units that the residue and twice the remainder reach.
      twice              = {2'b00, residue[l]} + {1'b0, rem[l], 1'b0};
      extra              = 2'(twice >= {2'b00, divisor[l]}) + 2'(twice >= {1'b0, divisor[l], 1'b0});
      fin_after_of[l]    = start_of[l] + (TAG_W'(quo[l]) << 1) + TAG_W'(extra);
    end
  end

  // KEYS
  // The finish array and the service virtual time it was taken at are registered
  // together, and the keys are one snapshot of both. A candidate enters the
  // search two cycles after it becomes eligible, with the key of that cycle.
  logic [   NF-1:0][TAG_W-1:0] fin_q;
  logic [TAG_W-1:0]            vref;
  logic [   NF-1:0][TAG_W-1:0] key_q;
  logic [   NF-1:0]            cand_d;
  logic [   NF-1:0]            cand_q;
  logic [   NF-1:0]            take;  // written this cycle, one-hot
  logic [   NF-1:0][TAG_W-1:0] key_lead;
  logic [   NF-1:0][TAG_W-1:0] key_d;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      key_lead[l] = fin_q[l] - vref;
      key_d[l]    = key_lead[l][TAG_W-1] ? '0 : key_lead[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
      fin_q     <= '0;
      vref      <= '0;
      key_q     <= '0;
      cand_d    <= '0;
      cand_q    <= '0;
    end else begin
      present_q <= present;
      vref      <= vserve;
      cand_d    <= eligible;
      cand_q    <= cand_d & eligible;
      key_q     <= key_d;
      for (int unsigned l = 0; l < NF; l++) begin
        fin_q[l] <= take[l] ? fin_after_of[l] : tag_next_of[l];
      end
    end
  end

  // WITHDRAW
  // An eligible function whose next turn finishes below the latest decision
  // joined after turns were decided ahead of it. Its tag and charge are taken
  // from the state before this cycle's decision, which may be its own, and its
  // finish for the naming is formed in the next cycle from the start tag of the
  // oldest unfinished turn. Turn starts and grants then hold until the grant on
  // offer is accepted, so that the queue manager holds every grant of the turns
  // named, and in that cycle every turn decided and not finished whose finish
  // tag is above the joiner's is named. Named turns still queued here are
  // refunded at once, and the decision virtual time goes back to the joiner's
  // finish tag, although a kept named turn finishes above it. Every search running at the name
  // never saw the joiner, so its result is dropped and searched again. The
  // round-robin pointer moves to the joiner, so that it wins a tie with the
  // turns it took back.
  logic [    NF-1:0] below;  // next finish under the latest decision, registered
  logic [    NF-1:0] join_cand;
  logic [    NF-1:0] join_reach;
  logic [    NF-1:0] join_first;
  logic [LIDX_W-1:0] join_index;
  logic [ TAG_W-1:0] join_raw;
  logic [   QUO_W:0] join_charge;
  logic [ TAG_W-1:0] join_raw_q;
  logic [   QUO_W:0] join_charge_q;
  logic              join_present_q;
  logic [ TAG_W-1:0] join_lead;
  logic [ TAG_W-1:0] join_from;  // start the joiner names from
  logic [ TAG_W-1:0] join_finish_q;
  logic [LIDX_W-1:0] join_index_q;
  logic              hold_ready;  // the joiner's finish is registered
  logic              unfinished;
  logic              detect;
  logic [       1:0] cool;  // cycles until the keys follow the refunded tags

  assign unfinished  = serve_valid || (turn_count != '0);
  assign join_cand   = eligible & below;
  assign detect      = unfinished && (|join_cand) && !hold_q && (cool == '0) && !rekey;
  assign name        = hold_q && hold_ready && !issue_busy;
  assign hold        = hold_q;
  assign join_finish = join_finish_q;

  always_comb begin
    join_reach = join_cand;
    for (int unsigned span = 1; span < NF; span = span * 2) begin
      join_reach = join_reach | (join_reach << span);
    end
  end

  assign join_first = join_reach & ~{join_reach[NF-2:0], 1'b0};

  always_comb begin
    join_raw    = '0;
    join_charge = '0;
    join_index  = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      if (join_first[l]) begin
        join_raw    = join_raw | tag[l];
        join_charge = join_charge | charge_of[l];
        join_index  = join_index | LIDX_W'(l);
      end
    end
  end

  assign join_lead = join_raw_q - vname;

  assign join_from = (join_lead[TAG_W-1] && !join_present_q) ? vname : join_raw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q         <= 1'b0;
      hold_ready     <= 1'b0;
      cool           <= '0;
      join_raw_q     <= '0;
      join_charge_q  <= '0;
      join_present_q <= 1'b0;
      join_finish_q  <= '0;
      join_index_q   <= '0;
    end else begin
      if (name) hold_q <= 1'b0;
      else if (detect) hold_q <= 1'b1;
      hold_ready <= hold_q && !name;
      if (name || rekey) cool <= 2'd2;
      else if (cool != '0) cool <= cool - 1'b1;
      if (detect) begin
        join_raw_q     <= join_raw;
        join_charge_q  <= join_charge;
        join_present_q <= present_q[join_index];
        join_index_q   <= join_index;
      end
      if (hold_q && !hold_ready) join_finish_q <= join_from + TAG_W'(join_charge_q);
    end
  end

  // SEARCH
  // One search is in flight at a time. The winner's finish lands in the cycle
  // after the result and its key one cycle later, so the next search waits for
  // both. A function that became eligible while a search ran was not seen by
  // it, so a result whose key is above such a function's key is dropped and
  // searched again, the same test as naming. A change of charges voids the
  // search in flight the same way, because its keys hold the old charges and
  // tags.
  logic              block;
  logic              search_busy;
  logic              search_cool;
  logic              search_void;  // the search in flight started before a withdraw
  logic              search_free;
  logic              launch;
  logic [LIDX_W-1:0] rr_ptr;
  logic              sel_valid;
  logic              sel_found;
  logic [LIDX_W-1:0] sel_index;
  logic [    NF-1:0] cand_launch;  // candidates of the search in flight
  logic [    NF-1:0] joined;  // eligible at some cycle of the search in flight
  logic [    NF-1:0] fresh;
  logic [    NF-1:0] late;  // fresh, with a key under the result's
  logic [ TAG_W-1:0] win_key;
  logic              drop;
  logic              turn_push;
  logic [LIDX_W-1:0] dec_index;
  logic [    NF-1:0] sel_tied;
  logic [    NF-1:0] tied_q;  // tied with the search's winner and not decided yet
  logic [    NF-1:0] tied_onehot;  // next tied function, registered
  logic [ TAG_W-1:0] tied_finish;
  logic              tied_found;
  logic [LIDX_W-1:0] tied_index;
  logic [ TAG_W-1:0] tied_key;  // key_q of the next tied function
  logic              tied_ok;
  logic              tied_late;
  logic              tied_take;
  logic              tied_room;
  logic              tied_clear;

  assign block = hold_q || (cool != '0) || rekey;
  assign search_free = !search_busy && !search_cool && !block && (turn_count < TCNT_W'(TURN_DEPTH))
      && (tied_q == '0);
  assign launch = search_free && (|cand_q);

  hum_wfq_selector #(
      .SEL(SEL)
  ) u_selector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_cand  (cand_q),
      .in_key   (key_q),
      .in_ptr   (rr_ptr),
      .out_valid(sel_valid),
      .out_found(sel_found),
      .out_index(sel_index),
      .out_tied (sel_tied)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_busy <= 1'b0;
      search_cool <= 1'b0;
      search_void <= 1'b0;
      cand_launch <= '0;
      joined      <= '0;
    end else begin
      if (launch) search_busy <= 1'b1;
      else if (sel_valid) search_busy <= 1'b0;
      if (sel_valid) search_void <= 1'b0;
      else if ((name || rekey) && search_busy) search_void <= 1'b1;
      search_cool <= sel_valid || tied_take;
      if (launch) begin
        cand_launch <= cand_q;
        joined      <= '0;
      end else begin
        joined <= joined | eligible;
      end
    end
  end

  always_comb begin
    win_key = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      if (sel_index == LIDX_W'(l)) win_key = win_key | key_q[l];
    end
  end

  assign fresh = (joined | eligible) & ~cand_launch;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      late[l] = fresh[l] && (key_q[l] < win_key);
    end
  end

  assign drop = |late;

  // DECISION
  // A winner that lost its eligibility during the search is dropped uncharged.
  // A winner below the service virtual time is a joiner and starts there, which
  // is also the start its withdraw names from.
  logic [      NF-1:0] sel_onehot;
  logic                win_eligible;
  logic [      NF-1:0] dec_onehot;
  logic                sel_take;
  logic [   TAG_W-1:0] win_start;
  logic [   TAG_W-1:0] win_finish;
  logic [WEIGHT_W-1:0] win_residue;
  logic [WEIGHT_W-1:0] win_divisor;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) sel_onehot[l] = (sel_index == LIDX_W'(l));
  end

  assign sel_take     = !block && sel_valid && sel_found && !search_void && !drop;
  assign dec_onehot   = sel_valid ? sel_onehot : tied_onehot;
  assign take         = dec_onehot & eligible & {NF{sel_take || tied_take}};
  assign dec_index    = sel_valid ? sel_index : tied_index;
  assign win_eligible = |(sel_onehot & eligible);

  // The push is formed without the take vector, because a tied decision is
  // taken only for an eligible function.
  assign turn_push    = (sel_take && win_eligible) || tied_take;

  always_comb begin
    win_start   = '0;
    win_residue = '0;
    win_divisor = '0;
    win_finish  = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      if (dec_onehot[l]) begin
        win_start   = win_start | start_of[l];
        win_residue = win_residue | residue[l];
        win_divisor = win_divisor | divisor[l];
        win_finish  = win_finish | tag_next_of[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfin   <= '0;
      vserve <= '0;
      vname  <= '0;
      rr_ptr <= '0;
    end else begin
      vserve <= vserve_next;
      vname  <= vname_next;
      if (name) begin
        vfin   <= join_finish_q;
        rr_ptr <= join_index_q;
      end else if (turn_push) begin
        vfin   <= win_finish;
        rr_ptr <= (dec_index == LAST_LOCAL) ? '0 : dec_index + 1'b1;
      end
    end
  end

  // JOINER TEST
  // The finish a function would name from is its tag plus its next charge. Its
  // test against vfin is made a cycle ahead against each value vfin can take,
  // and the decision picks one late, to keep the compare off the path into the
  // take. A decision moves vfin to the winner's next finish, and the winner's
  // finish after that is never below it, so the winner's bit is cleared.
  logic [NF-1:0] below_hold;
  logic [NF-1:0] below_push;
  logic [NF-1:0] below_name;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [TAG_W-1:0] fin_name;
      logic [TAG_W-1:0] lead_hold;
      logic [TAG_W-1:0] lead_push;
      logic [TAG_W-1:0] lead_name;
      fin_name      = tag[l] + TAG_W'(charge_of[l]);
      lead_hold     = fin_name - vfin;
      lead_push     = fin_name - win_finish;
      lead_name     = fin_name - join_finish_q;
      below_hold[l] = lead_hold[TAG_W-1];
      below_push[l] = lead_push[TAG_W-1] && !dec_onehot[l];
      below_name[l] = lead_name[TAG_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below <= '0;
    end else if (name) begin
      below <= below_name;
    end else if (turn_push) begin
      below <= below_push;
    end else begin
      below <= below_hold;
    end
  end

  // TURN QUEUE
  // Finish tags rise along the queue between withdraws, and the turns kept at a
  // name are packed to the head in their order.
  turn_t                  push_rec;
  logic  [TURN_DEPTH-1:0] queue_named;
  logic  [    TCNT_W-1:0] queue_kept;

  always_comb begin
    queue_kept = '0;
    for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
      logic [TAG_W-1:0] diff_finish;
      diff_finish = turn_q[k].finish - join_finish_q;
      queue_named[k] = (32'(turn_count) > k) && !diff_finish[TAG_W-1] && (diff_finish != '0);
      if ((32'(turn_count) > k) && !queue_named[k]) queue_kept = queue_kept + 1'b1;
    end
  end

  assign push_rec = '{
          func: LOCAL_W'(dec_index),
          start: win_start,
          finish: win_finish,
          residue: win_residue,
          divisor: win_divisor,
          flr: flr[dec_index]
      };
  assign turn_valid = (turn_count != '0);
  assign turn_head = turn_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_count <= '0;
    end else if (name) begin
      turn_count <= queue_kept;
    end else begin
      turn_count <= turn_count - TCNT_W'(turn_pop) + TCNT_W'(turn_push);
    end
  end

  // The FLR of a function marks its records here, as the turn engine marks its
  // entries. Each record is marked before it moves, so the mark reads only flops.
  // The queue after a pop and the queue without one are both formed, and the
  // pop, which comes late from the turn engine, only selects.
  always_ff @(posedge clk) begin
    turn_t [TURN_DEPTH-1:0] marked;
    turn_t [TURN_DEPTH-1:0] held;
    turn_t [TURN_DEPTH-1:0] popped;
    logic  [    TCNT_W-1:0] fill;
    marked = turn_q;
    for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
      if (flr[turn_q[k].func[LIDX_W-1:0]]) marked[k].flr = 1'b1;
    end
    held = marked;
    fill = '0;
    if (name) begin
      for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
        if ((32'(turn_count) > k) && !queue_named[k]) begin
          held[fill[TCNT_W-2:0]] = marked[k];
          fill = fill + 1'b1;
        end
      end
    end
    popped = marked;
    for (int unsigned k = 0; k + 1 < TURN_DEPTH; k++) popped[k] = marked[k+1];
    for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
      if (turn_push && (32'(turn_count) == k)) held[k] = push_rec;
      if (turn_push && (32'(turn_count) == k + 1)) popped[k] = push_rec;
    end
    turn_q <= turn_pop ? popped : held;
  end

  // REFUNDS
  // Tags rise along the turns of one function, so its named turns are its
  // youngest. They go from the youngest to the oldest, and a function with
  // several turns taken back returns to the state before its oldest. A refund
  // from the turn engine comes later and is always the older turn of its
  // function, whose turns in the queue were refunded with the name. A turn
  // marked by an FLR gives nothing back, so the tag and residue stay as the FLR
  // left them.
  logic [NF-1:0]               refund;
  logic [NF-1:0][   TAG_W-1:0] refund_tag;
  logic [NF-1:0][WEIGHT_W-1:0] refund_residue;
  logic [NF-1:0][WEIGHT_W-1:0] refund_divisor;

  always_comb begin
    refund         = '0;
    refund_tag     = '0;
    refund_residue = '0;
    refund_divisor = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      for (int unsigned k = TURN_DEPTH; k > 0; k--) begin
        if (name && queue_named[k-1] && (turn_q[k-1].func == LOCAL_W'(l))) begin
          refund[l]         = 1'b1;
          refund_tag[l]     = turn_q[k-1].start;
          refund_residue[l] = turn_q[k-1].residue;
          refund_divisor[l] = turn_q[k-1].divisor;
        end
      end
      if (refund_valid && (refund_rec.func == LOCAL_W'(l))) begin
        refund[l]         = 1'b1;
        refund_tag[l]     = refund_rec.start;
        refund_residue[l] = refund_rec.residue;
        refund_divisor[l] = refund_rec.divisor;
      end
    end
  end

  // A named record marked in the cycle it is refunded is marked here too.
  logic [NF-1:0] refund_marked;

  always_comb begin
    refund_marked = flr;
    for (int unsigned l = 0; l < NF; l++) begin
      for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
        if (name && queue_named[k] && turn_q[k].flr && (turn_q[k].func == LOCAL_W'(l))) begin
          refund_marked[l] = 1'b1;
        end
      end
      if (refund_valid && refund_rec.flr && (refund_rec.func == LOCAL_W'(l))) begin
        refund_marked[l] = 1'b1;
      end
    end
  end

  // CHARGE TABLES
  // The divider keeps a second table at the shadow weights, and a commit copies
  // it into the active table in one cycle. An active entry whose weight changed
  // with no matching shadow charge, as after reset, is divided again and
  // written straight into the active table.
  logic [      NF-1:0]               active_stale;
  logic [      NF-1:0]               shadow_stale;
  logic [      NF-1:0][WEIGHT_W-1:0] div_weight;
  logic [      NF-1:0]               commit_take;
  logic                              div_valid;
  logic [  LIDX_W-1:0]               div_local;
  logic [   QUO_W-1:0]               div_quo;
  logic [WEIGHT_W-1:0]               div_rem;
  logic [WEIGHT_W-1:0]               div_divisor;
  logic                              div_active;
  logic                              div_shadow;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      active_stale[l] = (divisor[l] != weight_q[l]);
      shadow_stale[l] = (divisor_next[l] != shadow_q[l]);
      div_weight[l]   = active_stale[l] ? weight_q[l] : shadow_q[l];
      commit_take[l]  = commit_q && (divisor_next[l] == weight_q[l]);
    end
  end

  hum_rx_sched_div #(
      .CFG(CFG)
  ) u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .need      (active_stale | shadow_stale),
      .weight    (div_weight),
      .upd_valid (div_valid),
      .upd_local (div_local),
      .upd_quo   (div_quo),
      .upd_rem   (div_rem),
      .upd_weight(div_divisor)
  );

  assign div_active = div_valid && active_stale[div_local] && (div_divisor == weight_q[div_local]);
  assign div_shadow = div_valid && (div_divisor == shadow_q[div_local]);

  // Until the divider has run after reset, every function is charged as weight one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quo          <= {NF{QUO_W'(QUANTUM_BYTES) << CFG.tag_frac}};
      rem          <= '0;
      divisor      <= {NF{WEIGHT_W'(1)}};
      quo_next     <= {NF{QUO_W'(QUANTUM_BYTES) << CFG.tag_frac}};
      rem_next     <= '0;
      divisor_next <= {NF{WEIGHT_W'(1)}};
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (commit_take[l]) begin
          quo[l]     <= quo_next[l];
          rem[l]     <= rem_next[l];
          divisor[l] <= divisor_next[l];
        end else if (div_active && (div_local == LIDX_W'(l))) begin
          quo[l]     <= div_quo;
          rem[l]     <= div_rem;
          divisor[l] <= div_divisor;
        end
        if (div_shadow && (div_local == LIDX_W'(l))) begin
          quo_next[l]     <= div_quo;
          rem_next[l]     <= div_rem;
          divisor_next[l] <= div_divisor;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_ack <= 1'b0;
    else commit_ack <= commit_req && !(|shadow_stale);
  end

  // TAG FLOOR AND CEILING
  // A backlogged tag trails the decision virtual time by up to one charge. When
  // the charge changes, the tag is raised to one new charge below it, or a
  // light function that turns heavy would win every decision until its tag
  // caught up. Joiners, whose next turn finishes below it, keep their tags for
  // the withdraw. A refund of a turn decided before the function's weight
  // changed is raised the same way.
  logic [   NF-1:0][   QUO_W-1:0] quo_new;
  logic [   NF-1:0][WEIGHT_W-1:0] divisor_new;
  logic [   NF-1:0][   TAG_W-1:0] floor_tag;
  logic [   NF-1:0]               raise_commit;
  logic [   NF-1:0]               raise_refund;
  logic [TAG_W-1:0]               vfin_next;

  assign vfin_next = name ? join_finish_q : vfin;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [TAG_W-1:0] lead_commit;
      logic [TAG_W-1:0] lead_refund;
      quo_new[l]     = quo[l];
      divisor_new[l] = divisor[l];
      if (commit_take[l]) begin
        quo_new[l]     = quo_next[l];
        divisor_new[l] = divisor_next[l];
      end else if (div_active && (div_local == LIDX_W'(l))) begin
        quo_new[l]     = div_quo;
        divisor_new[l] = div_divisor;
      end
      recharge[l] = (divisor_new[l] != divisor[l]);
      floor_tag[l] = vfin_next - TAG_W'(quo_new[l]);
      lead_commit = tag[l] - floor_tag[l];
      lead_refund = refund_tag[l] - floor_tag[l];
      raise_commit[l] = recharge[l] && present[l] && present_q[l] && !below[l]
          && lead_commit[TAG_W-1];
      raise_refund[l] = (refund_divisor[l] != divisor_new[l]) && lead_refund[TAG_W-1];
    end
  end

  assign rekey = |recharge;

  // TAGS
  // Tags of idle functions behind the start of the turn in service are raised
  // to it, so they never wrap, and a function that joins names no turn that
  // starts below it. In the cycle after it becomes eligible its tag is raised
  // to the finish of the turn in service, taken after any move in that cycle.
  // FLR holds a function's tag at the start of the turn in service.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (refund[l] && !refund_marked[l]) begin
          tag[l] <= raise_refund[l] ? floor_tag[l] : refund_tag[l];
        end else if (take[l]) begin
          tag[l] <= tag_next_of[l];
        end else if (flr[l] || (behind_name[l] && !present[l])) begin
          tag[l] <= vname;
        end else if (present[l] && !present_q[l] && behind_serve_next[l]) begin
          tag[l] <= vserve_next;
        end else if (raise_commit[l]) begin
          tag[l] <= floor_tag[l];
        end
      end
    end
  end

  // RESIDUES
  // A residue counts in units of one over the divisor. A commit that changes
  // the divisor restarts it from zero, and a refunded residue counted under a
  // divisor that a commit has since replaced restarts from zero as well, so a
  // residue in units of an old weight never survives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if ((commit_take[l] && (divisor_next[l] != divisor[l]))
            || (div_active && (div_local == LIDX_W'(l)))) begin
          residue[l] <= '0;
        end else if (refund[l] && !refund_marked[l]) begin
          residue[l] <= (refund_divisor[l] == divisor[l]) ? refund_residue[l] : '0;
        end else if (take[l]) begin
          residue[l] <= residue_next_of[l];
        end
      end
    end
  end

  // TIED FUNCTIONS
  // Every function whose key equals the winner's is decided from the same
  // search, one per cycle from the round-robin pointer, as the searches that
  // would follow would decide them. A tied function is decided only while its
  // next finish is still the winner's and no other eligible function has a
  // lower key. Otherwise, and after anything that moves a tag other than a
  // decision, the rest are dropped and searched again.
  //
  // The next tied function and its key are found a cycle ahead and registered,
  // so the test starts from flops. The pointer a load or a tied decision leaves
  // is known in the cycle it is written, and without either the pointer holds.
  logic [    NF-1:0] tied_rest_sel;
  logic [    NF-1:0] tied_rest_take;
  logic              tied_found_sel;
  logic              tied_found_take;
  logic [LIDX_W-1:0] tied_index_sel;
  logic [LIDX_W-1:0] tied_index_take;
  logic              tied_found_held;
  logic              tied_found_win;
  logic [LIDX_W-1:0] tied_index_held;
  logic [LIDX_W-1:0] tied_index_win;
  logic [    NF-1:0] tied_onehot_sel;
  logic [    NF-1:0] tied_onehot_take;
  logic [ TAG_W-1:0] tied_key_held;
  logic [ TAG_W-1:0] tied_key_win;
  logic [ TAG_W-1:0] tied_key_sel;
  logic [ TAG_W-1:0] tied_key_take;
  logic [ TAG_W-1:0] tied_key_hold;
  logic [    NF-1:0] tied_match;  // next finish still the winner's
  logic [    NF-1:0] tied_under;  // key under the tied function's

  assign tied_rest_sel  = sel_tied & ~sel_onehot;
  assign tied_rest_take = tied_q & ~tied_onehot;
  // Both pointers a load can leave are searched, and the winner's eligibility
  // picks one late, because it comes from the turn engine's entries. The
  // pointer past a decided function is taken as the function itself, whose
  // bit is already out of the search, to keep the increment off the path.
  hum_ffs #(
      .N(NF)
  ) u_tied_held (
      .vec  (tied_rest_sel),
      .ptr  (rr_ptr),
      .found(tied_found_held),
      .index(tied_index_held)
  );

  hum_ffs #(
      .N(NF)
  ) u_tied_win (
      .vec  (tied_rest_sel),
      .ptr  (sel_index),
      .found(tied_found_win),
      .index(tied_index_win)
  );

  assign tied_found_sel = win_eligible ? tied_found_win : tied_found_held;
  assign tied_index_sel = win_eligible ? tied_index_win : tied_index_held;
  assign tied_key_sel   = win_eligible ? tied_key_win : tied_key_held;

  hum_ffs #(
      .N(NF)
  ) u_tied_take (
      .vec  (tied_rest_take),
      .ptr  (tied_index),
      .found(tied_found_take),
      .index(tied_index_take)
  );

  always_comb begin
    tied_key_held = '0;
    tied_key_win  = '0;
    tied_key_take = '0;
    tied_key_hold = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      tied_onehot_sel[l]  = tied_found_sel && (tied_index_sel == LIDX_W'(l));
      tied_onehot_take[l] = tied_found_take && (tied_index_take == LIDX_W'(l));
      if (tied_index_held == LIDX_W'(l)) tied_key_held = tied_key_held | key_d[l];
      if (tied_index_win == LIDX_W'(l)) tied_key_win = tied_key_win | key_d[l];
      if (tied_onehot_take[l]) tied_key_take = tied_key_take | key_d[l];
      if (tied_onehot[l]) tied_key_hold = tied_key_hold | key_d[l];
    end
  end

  assign tied_found = |tied_q;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      tied_match[l] = eligible[l] && (tag_next_of[l] == tied_finish);
      tied_under[l] = eligible[l] && !tied_q[l] && (key_q[l] < tied_key);
    end
  end

  assign tied_late = |tied_under;
  assign tied_ok = |(tied_onehot & tied_match) && !tied_late;
  assign tied_room = (turn_count < TCNT_W'(TURN_DEPTH));
  assign tied_clear = block || detect || refund_valid || commit_q || div_valid
      || (tied_found && !tied_ok);
  assign tied_take = tied_found && !tied_clear && tied_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tied_q      <= '0;
      tied_onehot <= '0;
    end else if (sel_take) begin
      tied_q      <= tied_rest_sel;
      tied_onehot <= tied_onehot_sel;
    end else if (tied_clear) begin
      tied_q      <= '0;
      tied_onehot <= '0;
    end else if (tied_take) begin
      tied_q      <= tied_rest_take;
      tied_onehot <= tied_onehot_take;
    end
  end

  // The index and key matter only while tied_q holds a function, so they load
  // without waiting for the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tied_finish <= '0;
      tied_index  <= '0;
      tied_key    <= '0;
    end else if (sel_take) begin
      tied_finish <= win_finish;
      tied_index  <= tied_index_sel;
      tied_key    <= tied_key_sel;
    end else if (tied_room) begin
      tied_index <= tied_index_take;
      tied_key   <= tied_key_take;
    end else begin
      tied_key <= tied_key_hold;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_turn_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_push |-> (turn_count < TCNT_W'(TURN_DEPTH)) || turn_pop);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) turn_pop |-> turn_valid);

  a_no_push_at_name :
  assert property (@(posedge clk) disable iff (!rst_n) name |-> !turn_push && !turn_pop);

  // A turn finishes one charge after its start.
  a_push_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_push |-> ((win_finish - win_start - TAG_W'(quo[dec_index])) <= TAG_W'(1)));

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> $past(launch, SEL_LAT));

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> search_busy);

  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n) sel_found |-> (32'(sel_index) < NF));

  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_push |-> (residue_next_of[dec_index] < divisor[dec_index]));

  a_residue_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      (residue[dec_index] < divisor[dec_index]) || !turn_push);

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take));

  a_push_is_take :
  assert property (@(posedge clk) disable iff (!rst_n) turn_push == (|take));

  // The active weights change only with cfg_commit.
  a_weight_in_force :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !cfg_commit |-> (weight_q == weight_n));

  a_take_matches_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_push |-> take[dec_index] && (residue[dec_index] == win_residue));

  // The finish written by a decision is the winner's next finish after its charge.
  a_finish_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_push && !commit_q && !div_valid && !flr[dec_index] && !refund[dec_index]
      |=> (fin_q[$past(
      dec_index
  )] == tag_next_of[$past(
      dec_index
  )]));

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rr_ptr) < NF);

  // A decision is never made on a search that a joiner's key undercuts.
  a_no_late_joiner :
  assert property (@(posedge clk) disable iff (!rst_n) sel_take |-> !drop);

  a_tied_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(tied_take && sel_valid));

  // The registered tied function and its key are what the pointer and the
  // current keys give, so each tied decision is the one an unregistered test
  // would make.
  logic              tied_ref_found;
  logic [LIDX_W-1:0] tied_ref_index;
  logic              tied_ref_ok;

  hum_ffs #(
      .N(NF)
  ) u_tied_ref (
      .vec  (tied_q),
      .ptr  (rr_ptr),
      .found(tied_ref_found),
      .index(tied_ref_index)
  );

  always_comb begin
    tied_ref_ok = eligible[tied_ref_index] && (tag_next_of[tied_ref_index] == tied_finish);
    for (int unsigned l = 0; l < NF; l++) begin
      if (eligible[l] && !tied_q[l] && (key_q[l] < key_q[tied_ref_index])) tied_ref_ok = 1'b0;
    end
  end

  a_tied_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tied_onehot));

  a_tied_within :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((tied_onehot == '0) == !tied_found) && ((tied_onehot & ~tied_q) == '0));

  a_tied_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      tied_found |-> tied_ref_found && (tied_index == tied_ref_index) && tied_onehot[tied_ref_index]);

  a_tied_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      tied_found |-> (tied_key == key_q[tied_ref_index]));

  a_tied_decision :
  assert property (@(posedge clk) disable iff (!rst_n) tied_found |-> (tied_ok == tied_ref_ok));

  a_hold_ready :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q && !hold_ready |=> hold_q && hold_ready);

  // A refunded turn from the turn engine was charged, so its finish is past its start.
  a_refund_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid |-> (refund_rec.finish != refund_rec.start));

  // A backlogged function raised at a change of charge finishes its next turn
  // exactly at the decision virtual time.
  logic [NF-1:0] floor_met;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      floor_met[l] = ((tag[l] + TAG_W'(quo[l])) == vfin);
    end
  end

  a_commit_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|raise_commit) && !(|(refund | take | flr)) |=> &(floor_met | ~$past(
      raise_commit
  )));

  a_no_take_at_rekey :
  assert property (@(posedge clk) disable iff (!rst_n) rekey |-> !turn_push);

  // The registered joiner test is the compare of the finish array it replaces.
  logic [NF-1:0][TAG_W-1:0] fin_name_ref;
  logic [NF-1:0]            below_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_name_ref <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        fin_name_ref[l] <= take[l] ? fin_after_of[l] : tag[l] + TAG_W'(charge_of[l]);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [TAG_W-1:0] lead_ref;
      lead_ref     = fin_name_ref[l] - vfin;
      below_ref[l] = lead_ref[TAG_W-1];
    end
  end

  a_below_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) below == below_ref);

  a_refund_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid |-> !take[refund_rec.func[LIDX_W-1:0]]);
`endif

endmodule
