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

    // Start tag of the oldest unfinished turn in the turn engine
    input logic             serve_valid,
    input logic [TAG_W-1:0] serve_tag,

    // Withdraw of the turns decided after a joiner
    input  logic              issue_busy,    // a grant is on offer
    output logic              hold,          // no turn starts, no grant issues
    output logic              name,          // turns after the joiner are named now
    output logic  [TAG_W-1:0] join_tag,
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
  logic [NF-1:0][WEIGHT_W-1:0] weight_n;
  logic [NF-1:0][WEIGHT_W-1:0] shadow_n;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      weight_n[l] = (weight[l] == '0) ? WEIGHT_W'(1) : weight[l];
      shadow_n[l] = (shadow_weight[l] == '0) ? WEIGHT_W'(1) : shadow_weight[l];
    end
  end

  // PER-FUNCTION STATE
  logic  [        NF-1:0][   TAG_W-1:0] tag;
  logic  [        NF-1:0][WEIGHT_W-1:0] residue;
  logic  [        NF-1:0][   QUO_W-1:0] quo;  // active charge
  logic  [        NF-1:0][WEIGHT_W-1:0] rem;
  logic  [        NF-1:0][WEIGHT_W-1:0] divisor;  // weight behind quo and rem
  logic  [        NF-1:0][   QUO_W-1:0] quo_next;  // charge of the shadow weight
  logic  [        NF-1:0][WEIGHT_W-1:0] rem_next;
  logic  [        NF-1:0][WEIGHT_W-1:0] divisor_next;
  logic  [     TAG_W-1:0]               vtime;  // start tag of the latest decision
  logic  [     TAG_W-1:0]               vserve;  // start tag of the oldest unfinished turn
  logic  [     TAG_W-1:0]               vserve_next;
  turn_t [TURN_DEPTH-1:0]               turn_q;
  logic  [    TCNT_W-1:0]               turn_count;
  logic                                 hold_q;

  // With nothing unfinished in the turn engine the oldest turn is the head of the
  // queue. The service virtual time holds while a withdraw is pending, because
  // the turns about to be named would otherwise raise it past the joiner.
  always_comb begin
    vserve_next = vserve;
    if (hold_q) vserve_next = vserve;
    else if (serve_valid) vserve_next = serve_tag;
    else if (turn_count != '0) vserve_next = turn_q[0].start;
  end

  // KEYS
  logic [NF-1:0][TAG_W-1:0] lead;  // tag minus virtual time, modulo 2^W
  logic [NF-1:0][TAG_W-1:0] lead_serve;
  logic [NF-1:0]            behind;
  logic [NF-1:0]            behind_serve;
  logic [NF-1:0][TAG_W-1:0] key_q;
  logic [NF-1:0]            key_zero_q;  // exactly at virtual time
  logic [NF-1:0]            cand_q;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      lead[l]         = tag[l] - vtime;
      lead_serve[l]   = tag[l] - vserve;
      behind[l]       = lead[l][TAG_W-1];
      behind_serve[l] = lead_serve[l][TAG_W-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NF; l++) begin
      key_q[l]      <= behind[l] ? '0 : lead[l];
      key_zero_q[l] <= (lead[l] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_q <= '0;
    else cand_q <= eligible;
  end

  // WITHDRAW
  // An eligible function below virtual time joined after turns were decided
  // ahead of it. Its start and finish tags are taken from the state before this
  // cycle's decision, which may be its own. Turn starts and grants then hold
  // until the grant on offer is accepted, so that the queue manager holds every
  // grant of the turns named, and in that cycle every turn decided and not
  // finished that comes after the joiner is named: its start tag is above the
  // joiner's, or equal with a finish tag above the joiner's. Named turns still
  // queued here are refunded at once, and virtual time goes back to the joiner's
  // start tag, which no kept turn exceeds. Every search running in the window
  // never saw the joiner, so its result is dropped and searched again.
  logic [   NF-1:0] join_cand;
  logic [   NF-1:0] join_reach;
  logic [   NF-1:0] join_first;
  logic [TAG_W-1:0] join_start;
  logic [TAG_W-1:0] join_end;
  logic [TAG_W-1:0] join_tag_q;
  logic [TAG_W-1:0] join_finish_q;
  logic [TAG_W-1:0] vahead;
  logic [TAG_W-1:0] serve_over;  // service virtual time above the joiner
  logic             ahead;
  logic             detect;
  logic [      1:0] cool;  // cycles until the keys follow the refunded tags

  assign vahead      = vtime - vserve;
  assign ahead       = (vahead != '0) && !vahead[TAG_W-1];
  assign join_cand   = eligible & behind;
  assign detect      = ahead && (|join_cand) && !hold_q && (cool == '0);
  assign name        = hold_q && !issue_busy;
  assign hold        = hold_q;
  assign join_tag    = join_tag_q;
  assign join_finish = join_finish_q;
  assign serve_over  = join_tag_q - vserve;

  always_comb begin
    join_reach = join_cand;
    for (int unsigned span = 1; span < NF; span = span * 2) begin
      join_reach = join_reach | (join_reach << span);
    end
  end

  assign join_first = join_reach & ~{join_reach[NF-2:0], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q        <= 1'b0;
      cool          <= '0;
      join_tag_q    <= '0;
      join_finish_q <= '0;
    end else begin
      if (name) hold_q <= 1'b0;
      else if (detect) hold_q <= 1'b1;
      if (name) cool <= 2'd1;
      else if (cool != '0) cool <= cool - 1'b1;
      if (detect) begin
        join_tag_q    <= join_start;
        join_finish_q <= join_end;
      end
    end
  end

  // SEARCH
  // One search is in flight at a time. The winner's tag lands in the cycle after
  // the result and the keys one cycle later, so the next search waits for both.
  // When some candidate's key is zero, that is the minimum, and the search would
  // return the first such candidate from the pointer. That candidate is then
  // taken at once without a search, and since virtual time stays where it was,
  // decisions can come every cycle while functions sit at virtual time.
  logic              block;
  logic              search_busy;
  logic              search_cool;
  logic              search_void;  // the search in flight started before a withdraw
  logic              search_free;
  logic              launch;
  logic [LIDX_W-1:0] rr_ptr;
  logic [    NF-1:0] rr_upper;  // functions at or after the pointer
  logic              sel_valid;
  logic              sel_found;
  logic [LIDX_W-1:0] sel_index;
  logic              zero_found;
  logic [LIDX_W-1:0] zero_index;
  logic              fast_pick;
  logic              fast_q;  // the last decision was taken without a search
  logic [    NF-1:0] fast_take_q;  // function of that decision, one-hot
  logic [    NF-1:0] fast_mask;
  logic              turn_push;
  logic [LIDX_W-1:0] dec_index;

  assign block = hold_q || (cool != '0);
  assign search_free = !search_busy && !search_cool && !block && (turn_count < TCNT_W'(TURN_DEPTH));
  assign fast_mask = ~fast_take_q;

  // FAST CANDIDATE
  // The first zero key from the pointer is found as a one-hot, so the write
  // enables of the tags and residues need no encode and compare per function.
  // Both windows are searched side by side and the upper one wins if it holds
  // any candidate.
  logic [NF-1:0] zero_all;
  logic [NF-1:0] zero_upper;
  logic [NF-1:0] reach_all;  // at or after the first candidate
  logic [NF-1:0] reach_upper;
  logic [NF-1:0] reach;
  logic [NF-1:0] zero_first;
  logic          zero_wrap;

  assign zero_all   = cand_q & key_zero_q & fast_mask;
  assign zero_upper = zero_all & rr_upper;
  assign zero_found = |zero_all;
  assign zero_wrap  = !(|zero_upper);

  always_comb begin
    reach_all   = zero_all;
    reach_upper = zero_upper;
    for (int unsigned span = 1; span < NF; span = span * 2) begin
      reach_all   = reach_all | (reach_all << span);
      reach_upper = reach_upper | (reach_upper << span);
    end
  end

  assign reach      = zero_wrap ? reach_all : reach_upper;
  assign zero_first = reach & ~{reach[NF-2:0], 1'b0};

  always_comb begin
    zero_index = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      if (zero_first[l]) zero_index = zero_index | LIDX_W'(l);
    end
  end

  assign fast_pick = search_free && zero_found;
  assign launch    = search_free && !fast_q && !zero_found && (|cand_q);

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
      .out_index(sel_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_busy <= 1'b0;
      search_cool <= 1'b0;
      search_void <= 1'b0;
      fast_q      <= 1'b0;
    end else begin
      if (launch) search_busy <= 1'b1;
      else if (sel_valid) search_busy <= 1'b0;
      if (sel_valid) search_void <= 1'b0;
      else if (name && search_busy) search_void <= 1'b1;
      search_cool <= sel_valid;
      fast_q      <= fast_pick && turn_push;
    end
  end

  // DECISION
  // A winner that lost its eligibility during the search is dropped uncharged.
  // A winner below virtual time is a joiner and starts at its own tag, raised to
  // the service virtual time, which is also the start its withdraw names from.
  //
  // Every function's next tag and residue are computed in parallel from its own
  // state, so the pick only selects which one is written. A mux of the tags
  // ahead of the adder would put the whole find-first, the 65-to-1 mux and the
  // adder into one cycle.
  logic [   NF-1:0][   TAG_W-1:0] start_of;
  logic [   NF-1:0][   TAG_W-1:0] tag_next_of;
  logic [   NF-1:0][WEIGHT_W-1:0] residue_next_of;
  logic [TAG_W-1:0]               win_start;
  logic [TAG_W-1:0]               win_finish;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [WEIGHT_W:0] sum;
      logic              carry;
      start_of[l]        = behind_serve[l] ? vserve : tag[l];
      sum                = {1'b0, residue[l]} + {1'b0, rem[l]};
      carry              = (sum >= {1'b0, divisor[l]});
      residue_next_of[l] = carry ? WEIGHT_W'(sum - {1'b0, divisor[l]}) : WEIGHT_W'(sum);
      tag_next_of[l]     = start_of[l] + TAG_W'(quo[l]) + TAG_W'(carry);
    end
  end

  // A function is taken when its one-hot bit is set and it is still eligible.
  // A fast pick starts at virtual time, so virtual time holds.
  logic [      NF-1:0] sel_onehot;
  logic                sel_take;
  logic [      NF-1:0] take;  // written this cycle, one-hot
  logic [      NF-1:0] dec_onehot;
  logic [      NF-1:0] upper_next;
  logic [  LIDX_W-1:0] ptr_next;
  logic [WEIGHT_W-1:0] win_residue;
  logic [WEIGHT_W-1:0] win_divisor;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      sel_onehot[l] = (sel_index == LIDX_W'(l));
    end
  end

  assign sel_take   = !block && sel_valid && sel_found && !search_void;
  assign dec_onehot = fast_pick ? zero_first : sel_onehot;
  assign take       = dec_onehot & eligible & {NF{fast_pick ? !block : sel_take}};
  assign turn_push  = |take;
  assign dec_index  = fast_pick ? zero_index : sel_index;
  assign win_start  = fast_pick ? vtime : start_of[sel_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fast_take_q <= '0;
    else fast_take_q <= fast_pick ? take : '0;
  end

  always_comb begin
    join_start = '0;
    join_end   = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      if (join_first[l]) begin
        join_start = join_start | start_of[l];
        join_end   = join_end | tag_next_of[l];
      end
    end
  end

  always_comb begin
    win_residue = '0;
    win_divisor = '0;
    win_finish  = '0;
    for (int unsigned l = 0; l < NF; l++) begin
      if (dec_onehot[l]) begin
        win_residue = win_residue | residue[l];
        win_divisor = win_divisor | divisor[l];
        win_finish  = win_finish | tag_next_of[l];
      end
    end
  end

  // NEXT POINTER
  // The one-hot of the function after the winner is rotated in, and its
  // window is the prefix OR already built for the search, shifted by one.
  always_comb begin
    ptr_next = '0;
    for (int unsigned l = 0; l + 1 < NF; l++) begin
      if (zero_first[l]) ptr_next = ptr_next | LIDX_W'(l + 1);
    end
    if (!fast_pick) ptr_next = (sel_index == LAST_LOCAL) ? '0 : sel_index + 1'b1;
  end

  always_comb begin
    if (!fast_pick) begin
      for (int unsigned l = 0; l < NF; l++) begin
        upper_next[l] = (32'(sel_index) < l) || (sel_index == LAST_LOCAL);
      end
    end else if (zero_first[NF-1]) begin
      upper_next = '1;
    end else begin
      upper_next = {reach[NF-2:0], 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime    <= '0;
      vserve   <= '0;
      rr_ptr   <= '0;
      rr_upper <= '1;
    end else begin
      // A turn that entered service in the cycle of the detect can have its start
      // above the joiner, and it is named.
      vserve <= (name && serve_over[TAG_W-1]) ? join_tag_q : vserve_next;
      if (name) begin
        vtime <= join_tag_q;
      end else if (turn_push) begin
        vtime    <= win_start;
        rr_ptr   <= ptr_next;
        rr_upper <= upper_next;
      end
    end
  end

  // TURN QUEUE
  // Start tags rise along the queue, but a turn at the joiner's start tag is
  // named by its finish tag, so a kept turn can follow a named one. The turns
  // kept at a name are packed to the head in their order.
  turn_t                  push_rec;
  logic  [TURN_DEPTH-1:0] queue_named;
  logic  [    TCNT_W-1:0] queue_kept;

  always_comb begin
    queue_kept = '0;
    for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
      logic [TAG_W-1:0] diff;
      logic [TAG_W-1:0] diff_finish;
      diff = turn_q[k].start - join_tag_q;
      diff_finish = turn_q[k].finish - join_finish_q;
      queue_named[k] = (32'(turn_count) > k) && !diff[TAG_W-1]
          && ((diff != '0) || ((diff_finish != '0) && !diff_finish[TAG_W-1]));
      if ((32'(turn_count) > k) && !queue_named[k]) queue_kept = queue_kept + 1'b1;
    end
  end

  assign push_rec = '{
          func: LOCAL_W'(dec_index),
          start: win_start,
          finish: win_finish,
          residue: win_residue,
          divisor: win_divisor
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

  always_ff @(posedge clk) begin
    turn_t [TURN_DEPTH-1:0] shifted;
    logic  [    TCNT_W-1:0] fill;
    shifted = turn_q;
    fill    = '0;
    if (name) begin
      for (int unsigned k = 0; k < TURN_DEPTH; k++) begin
        if ((32'(turn_count) > k) && !queue_named[k]) begin
          shifted[fill[TCNT_W-2:0]] = turn_q[k];
          fill = fill + 1'b1;
        end
      end
    end
    if (turn_pop) begin
      for (int unsigned k = 0; k + 1 < TURN_DEPTH; k++) shifted[k] = turn_q[k+1];
    end
    if (turn_push) shifted[turn_count-TCNT_W'(turn_pop)] = push_rec;
    turn_q <= shifted;
  end

  // REFUNDS
  // Tags rise along the turns of one function, so its named turns are its
  // youngest. They go from the youngest to the oldest, and a function with
  // several turns taken back returns to the state before its oldest. A refund
  // from the turn engine comes later and is always the older turn of its
  // function, whose turns in the queue were refunded with the name.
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

  // TAGS
  // Tags behind the turn in service are raised to it, so they never wrap, and a
  // function that joins starts no earlier than the turn in service. FLR holds a
  // function's tag there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (refund[l]) tag[l] <= refund_tag[l];
        else if (take[l]) tag[l] <= tag_next_of[l];
        else if (flr[l] || behind_serve[l]) tag[l] <= vserve;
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
      active_stale[l] = (divisor[l] != weight_n[l]);
      shadow_stale[l] = (divisor_next[l] != shadow_n[l]);
      div_weight[l]   = active_stale[l] ? weight_n[l] : shadow_n[l];
      commit_take[l]  = cfg_commit && (divisor_next[l] == weight_n[l]);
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

  assign div_active = div_valid && active_stale[div_local] && (div_divisor == weight_n[div_local]);
  assign div_shadow = div_valid && (div_divisor == shadow_n[div_local]);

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
        end else if (refund[l]) begin
          residue[l] <= (refund_divisor[l] == divisor[l]) ? refund_residue[l] : '0;
        end else if (take[l]) begin
          residue[l] <= residue_next_of[l];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  function automatic logic [LIDX_W:0] first_from(input logic [NF-1:0] bits,
                                                 input logic [LIDX_W-1:0] start);
    int unsigned position;
    position = 32'(start);
    for (int unsigned k = 0; k < NF; k++) begin
      if (bits[position]) return {1'b1, LIDX_W'(position)};
      position = (position == NF - 1) ? 0 : position + 1;
    end
    return '0;
  endfunction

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

  // A decision without a search leaves virtual time unchanged.
  a_fast_at_vtime :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fast_pick && turn_push) |-> (start_of[zero_index] == vtime));

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take));

  a_take_matches_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_push |-> take[dec_index] && (residue[dec_index] == win_residue));

  a_fast_take_matches :
  assert property (@(posedge clk) disable iff (!rst_n) fast_q == (|fast_take_q));

  a_window_matches_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(rr_ptr) < NF) && (rr_upper == (~NF'(0) << rr_ptr)));

  a_zero_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_found |-> {1'b1, zero_index} == first_from(
      zero_all, rr_ptr
  ));

  a_winner_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n) turn_push |=> !behind_serve[$past(
      dec_index
  )]);

  // A joiner decided in the cycle of its own detect starts at its join tag, so
  // the withdraw it triggers never names its own turn.
  a_joiner_decided_at_join_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (detect && turn_push && |(take & join_first)) |-> (win_start == join_start));

  a_serve_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !vahead[TAG_W-1]);

  a_hold_ends :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q && !issue_busy |-> name);

  // A refunded turn from the turn engine was charged, so its finish is past its start.
  a_refund_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid |-> (refund_rec.finish != refund_rec.start));

  a_refund_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid |-> !take[refund_rec.func[LIDX_W-1:0]]);
`endif

endmodule
