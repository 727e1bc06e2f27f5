// Grant engine of one output: held grants, the output's PD read stream and grant results.
module hum_qm_grant_engine
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    parameter int unsigned SLOTS = 8,
    parameter int unsigned GRANTS = 8,  // grants taken and not reported, a power of two
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    localparam int unsigned QID_W = $clog2(QM.queues),
    localparam int unsigned PD_AW = $clog2(QM.pds),
    localparam int unsigned FUNCS = QM.queues / QM.classes
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // GRANTS
    input  logic                    grant_valid,
    output logic                    grant_ready,
    input  grant_t                  grant,
    input  logic                    grant_held,      // another holder has the queue
    output logic                    done_valid,
    output done_t                   done,
    input  logic   [     TURNS-1:0] withdraw_turns,
    input  logic   [QM.classes-1:0] pause,
    input  logic   [     FUNCS-1:0] func_stop,
    input  logic                    yield_valid,     // a flush waits for this queue
    input  logic   [     QID_W-1:0] yield_qid,

    // Queues held, for the exclusion of other holders
    output logic [SLOTS-1:0]            hold_valid,
    output logic [SLOTS-1:0][QID_W-1:0] hold_qid,

    // HEAD AND TAIL READ, DATA IN THE NEXT CYCLE
    output logic             start_req,
    output logic [QID_W-1:0] start_qid,
    input  logic             start_gnt,
    input  logic [PD_AW-1:0] start_head,
    input  logic [PD_AW-1:0] start_tail,

    // Enqueue writing its PD now
    input logic             e1_valid,
    input logic [QID_W-1:0] e1_qid,
    input logic [PD_AW-1:0] e1_dummy,

    // OUTPUT CREDITS
    input  logic [ PCIE_W-1:0] pcie_credit,
    output logic               pcie_take_valid,
    output logic [NCELL_W-1:0] pcie_take_cells,
    input  logic               slot_free,

    // PD READ
    output logic             rd_req,
    input  logic             rd_gnt,
    output logic             rd_fire,
    output logic [PD_AW-1:0] rd_addr,
    input  logic [LEN_W-1:0] rd_len,
    input  logic [PD_AW-1:0] rd_next,

    // COMMIT
    output logic             commit,
    output logic [QID_W-1:0] commit_qid,
    output logic [PD_AW-1:0] commit_addr,
    output logic             commit_empties
);

  localparam int unsigned IDX_W = $clog2(SLOTS);
  localparam int unsigned DONE_IDX_W = $clog2(GRANTS);
  localparam int unsigned DONE_PTR_W = DONE_IDX_W + 1;
  localparam int unsigned PTR_W = IDX_W + 1;  // slot pointers carry a wrap bit
  localparam int unsigned SLOT_W = $clog2(QM.egress_frames + 1);
  localparam int unsigned CLASS_SHIFT = $clog2(QM.classes);
  localparam int unsigned FUNC_IDX_W = $clog2(FUNCS);
  localparam int unsigned ROOM_W = 7;  // PCIe room in cells, saturated past any frame
  localparam logic [ROOM_W-1:0] ROOM_MAX = '1;
  // A grant takes fewer bytes than its credit plus one frame, so a cap of all ones is
  // never reached and stands for no cap.
  localparam logic [CREDIT_W-1:0] CAP_NONE = '1;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_WAIT,   // waits for the head and tail read
    SLOT_HEAD,   // head and tail return
    SLOT_READY,
    SLOT_FOLLOW  // waits for the grant ahead of it on the same queue to end
  } slot_state_e;

  // SLOTS
  slot_state_e state[SLOTS];
  logic [TURN_W-1:0] turn[SLOTS];
  logic [QID_W-1:0] qid[SLOTS];
  logic cont[SLOTS];
  logic signed [CREDIT_W-1:0] own_credit[SLOTS];
  logic [DESC_W-1:0] own_desc[SLOTS];
  logic [CREDIT_W-1:0] own_cap[SLOTS];
  logic own_ok[SLOTS];  // credit positive and descriptors left
  logic own_desc_zero[SLOTS];
  logic [PD_AW-1:0] ptr[SLOTS];  // next PD to read
  logic [PD_AW-1:0] tail[SLOTS];
  logic [IDX_W-1:0] pred[SLOTS];  // grant ahead on the same queue, for a follower
  logic filled[SLOTS];  // a PD sits at ptr
  logic stop[SLOTS];
  grant_end_e stop_reason[SLOTS];
  logic withdrawn[SLOTS];
  logic aborted[SLOTS];  // stopped by func_stop or a flush, queue given up

  // OUTPUT STATE
  logic [PTR_W-1:0] act;  // oldest grant not ended
  logic [PTR_W-1:0] wr;  // next slot to fill
  logic started;  // active grant has taken a frame
  logic signed [CREDIT_W-1:0] run_credit;  // left by the last grant to end or commit
  logic [DESC_W-1:0] run_desc;
  logic run_ok;
  logic run_desc_zero;
  logic [CREDIT_W-1:0] run_cap;  // cap left of the active grant after its first frame
  logic [CREDIT_W-1:0] cur_bytes;
  logic [DESC_W-1:0] cur_frames;
  logic rdq;  // PD read for the active grant returns now
  logic [PD_AW-1:0] rdq_addr;
  logic wait_known;  // active grant waits for PCIe credit with its length known
  logic [LEN_W-1:0] wait_len;
  logic [SLOT_W-1:0] slot_count;
  logic [NCELL_W-1:0] take_prev;  // cells taken in the previous cycle

  // TURNS
  logic [TURNS-1:0] turn_started;  // a frame of the turn has been committed
  logic [TURN_W-1:0] last_turn;  // turn of the last grant taken
  logic last_turn_valid;
  logic [TURNS-1:0] withdraw_q;  // withdraw of the previous cycle
  logic [SLOTS-1:0] slot_started;  // started bit of the slot's turn, kept per slot

  // PER-SLOT VIEW
  logic [SLOTS-1:0] e1_hit;
  logic [SLOTS-1:0] ne;
  logic [PD_AW-1:0] tail_live[SLOTS];
  logic [SLOTS-1:0] ready;
  logic [SLOTS-1:0] occupied;
  logic [SLOTS-1:0] held_back;  // turn named now and not started
  logic [SLOTS-1:0] withdraw_due;  // named in the previous cycle and not started
  logic [SLOTS-1:0] withdraw_now;
  logic [SLOTS-1:0] abort_hit;

  // ACTIVE GRANT
  logic [IDX_W-1:0] a;
  logic act_held;
  logic a_ready;
  logic a_inherit;
  logic signed [CREDIT_W-1:0] eff_credit;
  logic [DESC_W-1:0] eff_desc;
  logic [CREDIT_W-1:0] eff_cap;
  logic [SLOTS-1:0] act_hot;  // active slot, one-hot
  logic [CREDIT_W-1:0] act_cap;
  logic eff_ok;
  logic eff_desc_zero;
  logic [PCIE_W:0] room_full;
  logic [ROOM_W-1:0] room;
  logic [LEN_W-1:0] room_bytes;
  logic fits_wait;
  logic a_live_idle;
  logic a_stop_end;
  logic a_dead;
  logic a_withdraw;
  logic [SLOTS-1:0] ok_if_active;  // end and read terms of each slot as the active one
  logic [SLOTS-1:0] stop_end_if_active;
  logic [SLOTS-1:0] dead_if_active;
  logic [SLOTS-1:0] idle_if_active;

  // COMMIT
  logic [LEN_W-1:0] len;
  logic fits;
  logic credit_more;
  logic desc_more;
  logic cap_more;
  logic pass_ok;  // credit and descriptors passed on are left
  logic left_ok;
  logic empty_after;
  logic finish;
  logic a_end;
  grant_end_e a_reason;
  logic signed [CREDIT_W-1:0] credit_left;
  logic [DESC_W-1:0] desc_left;

  // SUCCESSOR SEARCH
  logic [SLOTS-1:0] cont_vec;
  logic [SLOTS-1:0] stop_vec;
  grant_end_e [SLOTS-1:0] stop_reason_vec;
  logic [SLOTS-1:0] gone_vec;
  logic [SLOTS-1:0] hold_vec;
  logic [SLOTS-1:0] aborted_vec;
  logic [SLOTS-1:0] own_ok_vec;
  logic [SLOTS-1:0] own_desc_zero_vec;
  logic [1:0] chain_live;  // by value of the credit passed on
  logic chain_sel;
  logic zero_first;
  logic [SLOTS-1:0] ended_now;  // by ring position, the active one excluded
  logic [PTR_W-1:0] tgt;
  logic tgt_live;
  logic [IDX_W-1:0] tgt_idx;
  grant_end_e [SLOTS-1:0] chain_reason;
  logic base_found;  // a grant that starts a turn ended in the search
  logic [IDX_W-1:0] base_idx;

  // READ AND START
  logic [SLOTS-1:0][PD_AW-1:0] ptr_vec;
  logic [1:0][PD_AW-1:0] switch_addr;  // by value of the credit passed on
  logic early_end;  // active grant ends with no commit now
  logic send_on;  // the commit now leaves the grant sending
  logic idle_fire;
  logic [PD_AW-1:0] idle_addr;
  logic slot_room;
  logic has_wait;
  logic [IDX_W-1:0] wait_idx;
  logic accept;
  logic start_new;

  // FOLLOWERS
  logic acc_follow;
  logic [IDX_W-1:0] acc_pred;
  logic [SLOTS-1:0] end_at;  // by slot
  logic [PD_AW-1:0] pass_ptr[SLOTS];
  logic [SLOTS-1:0] pass_ne;
  logic [SLOTS-1:0] follow_take;

  // DONE FIFO
  done_t done_fifo[GRANTS];
  logic [DONE_PTR_W-1:0] done_rd;
  logic [DONE_PTR_W-1:0] done_wr;
  logic [DONE_PTR_W-1:0] done_count;
  logic [PTR_W-1:0] held_count;
  logic [SLOTS-1:0] end_vec;  // by ring distance, the active grant first
  done_t end_rec[SLOTS];
  logic [IDX_W:0] end_count;

  // PER-SLOT VIEW
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      e1_hit[k]     = e1_valid && (e1_qid == qid[k]);
      ne[k]         = filled[k] || e1_hit[k];
      tail_live[k]  = e1_hit[k] ? e1_dummy : tail[k];
      ready[k]      = (state[k] == SLOT_READY);
      occupied[k]   = (state[k] != SLOT_FREE);
      held_back[k]  = withdraw_turns[turn[k]] && !slot_started[k];
      hold_valid[k] = occupied[k] && !aborted[k] && (state[k] != SLOT_FOLLOW);
      hold_qid[k]   = qid[k];
    end
  end

  // A grant of a stopped function or of a queue that a flush waits for gives up
  // its queue in the next cycle, wherever it sits in the ring, and from then on
  // can only end with no further frame. Its done still goes out in grant order,
  // so the scheduler sees it as any other stopped grant.
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      logic [FUNC_IDX_W-1:0] func;
      func = FUNC_IDX_W'(qid[k] >> CLASS_SHIFT);
      abort_hit[k] = func_stop[func] || (yield_valid && (yield_qid == qid[k]));
    end
  end

  // WITHDRAW
  // A withdraw takes whole turns. It is decided in the cycle after the naming, from
  // the started bits, which by then hold the frames committed in the naming cycle. In
  // the naming cycle a grant of a named turn not yet started reads no PD and does not
  // end, so no frame of a turn that is withdrawn commits after the naming cycle.
  // The active grant's own withdraw is a_withdraw.
  assign withdraw_now = withdraw_due & ~act_hot;

  // ACTIVE GRANT
  // A continuing grant, and any grant once it has taken a frame, works on the
  // running credit. The cap belongs to the grant alone and is never passed on.
  assign a = act[IDX_W-1:0];
  assign act_held = (act != wr);
  assign a_ready = act_held && ready[a];
  assign a_inherit = cont[a] || started;
  assign eff_credit = a_inherit ? run_credit : own_credit[a];
  assign eff_desc = a_inherit ? run_desc : own_desc[a];
  assign eff_desc_zero = a_inherit ? run_desc_zero : own_desc_zero[a];

  // The cap is selected by a one-hot copy of the active pointer, so that its
  // select load stays off act, which drives the PD read address path.
  always_comb begin
    act_cap = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (act_hot[k]) act_cap = act_cap | own_cap[k];
    end
  end

  assign eff_cap = started ? run_cap : act_cap;

  // The take of the previous cycle is not in pcie_credit yet. A frame fits when its
  // length is at most 128 bytes per cell of room, which keeps the add of the cell
  // count off the PD read path.
  assign room_full = (PCIE_W + 1)'(pcie_credit) - (PCIE_W + 1)'(take_prev);
  assign room = room_full[PCIE_W] ? '0 :
      ((room_full >= (PCIE_W + 1)'(ROOM_MAX)) ? ROOM_MAX : room_full[ROOM_W-1:0]);
  assign room_bytes = {room, 7'd0};
  assign fits_wait = (wait_len <= room_bytes);

  // The end and read terms of the active grant are formed for every slot and
  // selected by the one-hot active pointer last, so that they do not wait for the
  // select tree of the active pointer.
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      withdraw_due[k] = occupied[k] && withdraw_q[turn[k]] && !slot_started[k];
      ok_if_active[k] = (cont[k] || started) ? run_ok : own_ok[k];
      stop_end_if_active[k] = !held_back[k] && ((ready[k] && stop[k]) || aborted[k]);
      dead_if_active[k] = ready[k] && !rdq && !started && !held_back[k] && !stop[k]
          && (!ne[k] || !ok_if_active[k]);
      idle_if_active[k] = ready[k] && !rdq && !stop[k] && !held_back[k] && !withdraw_due[k]
          && ne[k] && ok_if_active[k] && (!wait_known || fits_wait);
    end
  end

  assign eff_ok = |(act_hot & ok_if_active);
  assign a_withdraw = act_held && |(act_hot & withdraw_due);
  assign a_stop_end = act_held && |(act_hot & stop_end_if_active);
  assign a_dead = act_held && |(act_hot & dead_if_active);
  assign a_live_idle = act_held && |(act_hot & idle_if_active);

  // COMMIT
  // Reads are issued only against a free output slot, so a returning PD waits only
  // for PCIe credit or ends on a stop.
  assign len = rd_len;
  assign fits = (len <= room_bytes);
  assign credit_more = (eff_credit > $signed({2'b00, len}));
  assign desc_more = (eff_desc > DESC_W'(1));
  assign cap_more = (eff_cap > CREDIT_W'(len));
  assign pass_ok = credit_more && desc_more;
  assign left_ok = pass_ok && cap_more;
  assign empty_after = (rd_next == tail_live[a]);
  assign commit = rdq && !stop[a] && fits;
  assign finish = commit && (empty_after || !left_ok);
  assign early_end = a_stop_end || a_dead || a_withdraw;
  assign send_on = !empty_after && left_ok;
  assign a_end = finish || early_end;
  assign credit_left = eff_credit - $signed({2'b00, len});
  assign desc_left = eff_desc - 1'b1;

  always_comb begin
    if (a_withdraw) a_reason = GRANT_WITHDRAWN;
    else if (a_stop_end) a_reason = stop_reason[a];
    else if (finish && empty_after) a_reason = GRANT_EMPTY;
    else if (finish && !desc_more) a_reason = GRANT_DESC;
    else if (finish) a_reason = GRANT_CREDIT;
    else if (!ne[a]) a_reason = GRANT_EMPTY;
    else if (eff_desc_zero) a_reason = GRANT_DESC;
    else a_reason = GRANT_CREDIT;
  end

  // SUCCESSOR SEARCH
  // Behind an ending grant, ready grants that cannot send end in the same cycle,
  // and the first grant that can send takes the read. Continuing grants see the
  // credit passed on, which for a finishing grant depends on the PD read now, so
  // the search runs for both values and the PD picks one at the end.
  // The search looks only behind the active grant, where a withdraw due is a
  // withdraw now, so its view of withdraws does not depend on the active pointer.
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      cont_vec[k]          = cont[k];
      stop_vec[k]          = stop[k];
      stop_reason_vec[k]   = stop_reason[k];
      gone_vec[k]          = withdrawn[k] || withdraw_due[k];
      hold_vec[k]          = held_back[k];
      aborted_vec[k]       = aborted[k];
      own_ok_vec[k]        = own_ok[k];
      own_desc_zero_vec[k] = own_desc_zero[k];
      ptr_vec[k]           = ptr[k];
    end
  end

  assign chain_sel  = finish ? pass_ok : eff_ok;
  assign zero_first = finish ? !desc_more : eff_desc_zero;

  hum_qm_grant_search #(
      .SLOTS(SLOTS),
      .PD_AW(PD_AW)
  ) u_search (
      .act          (act),
      .act_hot      (act_hot),
      .occupied     (occupied),
      .ready        (ready),
      .ne           (ne),
      .stop         (stop_vec),
      .stop_reason  (stop_reason_vec),
      .cont         (cont_vec),
      .gone         (gone_vec),
      .hold         (hold_vec),
      .aborted      (aborted_vec),
      .own_ok       (own_ok_vec),
      .own_desc_zero(own_desc_zero_vec),
      .ptr          (ptr_vec),
      .a_end        (a_end),
      .chain_sel    (chain_sel),
      .zero_first   (zero_first),
      .chain_live   (chain_live),
      .ended_now    (ended_now),
      .chain_ptr    (switch_addr),
      .tgt          (tgt),
      .tgt_live     (tgt_live),
      .chain_reason (chain_reason),
      .base_found   (base_found),
      .base_idx     (base_idx)
  );

  assign tgt_idx = tgt[IDX_W-1:0];

  // PD READ
  // The successor of the PD that returns now is read straight from the read data,
  // so one queue streams at one frame per cycle. When the grant ends, the read goes
  // to the first grant behind it that can send.
  // The PD read data decides between these late. Both switch targets and the read
  // without a commit are selected beforehand, so the compares of the read data
  // drive only the last selects of the read address and the read enable.
  assign slot_room = (slot_count > SLOT_W'(rdq));
  assign rd_req = init_done && slot_room && (rdq || a_live_idle || (early_end && chain_live[eff_ok]));
  assign idle_fire = a_live_idle || (early_end && chain_live[eff_ok]);
  assign idle_addr = early_end ? switch_addr[eff_ok] : ptr[a];
  assign rd_fire = rd_gnt && (commit ? (send_on || chain_live[pass_ok]) : idle_fire);
  assign rd_addr = commit ? (send_on ? rd_next : switch_addr[pass_ok]) : idle_addr;

  // FOLLOWERS
  // A grant of a queue that an earlier grant of this output holds takes no head read.
  // It follows the newest such grant and takes that grant's PD pointer, tail and
  // empty flag as it ends, so a stale head is never read. A grant that ends before
  // its head read is known passes nothing, and its follower then reads the head,
  // which no grant ahead of it has moved. The successor search stops at a follower,
  // which reads its first PD in the cycle after its grant ahead ends. Reading it in
  // the same cycle from the last frame's next pointer put one more select on the PD
  // read address, which is the engine's critical path.
  always_comb begin
    acc_follow = 1'b0;
    acc_pred   = '0;
    for (int unsigned d = 0; d < SLOTS; d++) begin
      logic [IDX_W-1:0] k;
      k = IDX_W'(act + PTR_W'(d));
      if ((PTR_W'(d) < held_count) && !aborted[k] && (qid[k] == QID_W'(grant.qid))) begin
        acc_follow = 1'b1;
        acc_pred   = k;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      end_at[k]   = end_vec[IDX_W'(IDX_W'(k)-act[IDX_W-1:0])];
      pass_ptr[k] = ((IDX_W'(k) == a) && commit) ? rd_next : ptr[k];
      pass_ne[k]  = ((IDX_W'(k) == a) && commit) ? !empty_after : ne[k];
    end
    for (int unsigned k = 0; k < SLOTS; k++) begin
      follow_take[k] = (state[k] == SLOT_FOLLOW) && end_at[pred[k]] && !end_at[k];
    end
  end


  assign commit_qid = qid[a];
  assign commit_addr = rdq_addr;
  assign commit_empties = commit && empty_after;
  assign pcie_take_valid = commit;
  assign pcie_take_cells = cells_of_len(len);

  // START
  // Head and tail reads go in grant order. A grant that arrives with no other
  // waiting may start in the cycle it is taken.
  always_comb begin
    has_wait = 1'b0;
    wait_idx = '0;
    for (int d = SLOTS - 1; d >= 0; d--) begin
      logic [IDX_W-1:0] k;
      k = IDX_W'(act + PTR_W'(d));
      if ((state[k] == SLOT_WAIT) && !withdrawn[k] && !withdraw_now[k] && !aborted[k]
          && !((d == 0) && a_withdraw)) begin
        has_wait = 1'b1;
        wait_idx = k;
      end
    end
  end

  // Every grant held will push one result, so a grant is taken only while the done
  // FIFO has room for the results of all of them. The result sent now leaves room.
  assign held_count = wr - act;
  assign grant_ready = init_done && (state[wr[IDX_W-1:0]] == SLOT_FREE) && !grant_held
      && (32'(held_count) + 32'(done_count) < GRANTS + 32'(done_valid));
  assign accept = grant_valid && grant_ready;
  assign start_req = has_wait || (accept && !acc_follow);
  assign start_qid = has_wait ? qid[wait_idx] : QID_W'(grant.qid);
  assign start_new = start_gnt && !has_wait;

  // DONE FIFO
  // A grant's slot is freed when it ends, and its result waits here. The grants that
  // end in one cycle are the active one and those right behind it, so their results
  // go in at consecutive places in grant order.
  always_comb begin
    end_vec = '0;
    end_vec[0] = act_held && a_end;
    end_rec[0].turn = turn[a];
    end_rec[0].qid = QUEUE_W'(qid[a]);
    end_rec[0].bytes = cur_bytes + (commit ? CREDIT_W'(len) : '0);
    end_rec[0].frames = cur_frames + DESC_W'(commit);
    end_rec[0].reason = a_reason;
    for (int unsigned d = 1; d < SLOTS; d++) begin
      logic [IDX_W-1:0] k;
      k = IDX_W'(act + PTR_W'(d));
      end_vec[d] = ended_now[d];
      end_rec[d].turn = turn[k];
      end_rec[d].qid = QUEUE_W'(qid[k]);
      end_rec[d].bytes = '0;
      end_rec[d].frames = '0;
      end_rec[d].reason = chain_reason[k];
    end
    end_count = '0;
    for (int unsigned d = 0; d < SLOTS; d++) end_count = end_count + (IDX_W + 1)'(end_vec[d]);
  end

  assign done_count = done_wr - done_rd;
  assign done_valid = (done_count != '0);
  assign done = done_fifo[done_rd[DONE_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_rd <= '0;
      done_wr <= '0;
    end else begin
      done_wr <= done_wr + DONE_PTR_W'(end_count);
      if (done_valid) done_rd <= done_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned d = 0; d < SLOTS; d++) begin
      if (end_vec[d]) done_fifo[DONE_IDX_W'(done_wr+DONE_PTR_W'(d))] <= end_rec[d];
    end
  end

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        state[k]     <= SLOT_FREE;
        withdrawn[k] <= 1'b0;
        aborted[k]   <= 1'b0;
      end
    end else begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (withdraw_now[k]) withdrawn[k] <= 1'b1;
        if (occupied[k] && abort_hit[k]) aborted[k] <= 1'b1;
        if (state[k] == SLOT_HEAD) state[k] <= SLOT_READY;
        if (has_wait && start_gnt && (IDX_W'(k) == wait_idx)) state[k] <= SLOT_HEAD;
      end
      for (int unsigned d = 1; d < SLOTS; d++) begin
        if (ended_now[d]) state[IDX_W'(act+PTR_W'(d))] <= SLOT_FREE;
      end
      if (act_held && a_end) state[a] <= SLOT_FREE;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (follow_take[k]) state[k] <= ready[pred[k]] ? SLOT_READY : SLOT_WAIT;
      end
      if (accept && acc_follow) begin
        if (!end_at[acc_pred]) state[wr[IDX_W-1:0]] <= SLOT_FOLLOW;
        else state[wr[IDX_W-1:0]] <= ready[acc_pred] ? SLOT_READY : SLOT_WAIT;
      end else if (accept) begin
        state[wr[IDX_W-1:0]] <= start_new ? SLOT_HEAD : SLOT_WAIT;
      end
      if (accept) begin
        withdrawn[wr[IDX_W-1:0]] <= 1'b0;
        aborted[wr[IDX_W-1:0]]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      // Stops act from the cycle after the input, on every held grant of the
      // function, class or flushed queue.
      stop[k] <= abort_hit[k] || aborted[k] || pause[CLASS_SHIFT'(qid[k])];
      stop_reason[k] <= (abort_hit[k] || aborted[k]) ? GRANT_ABORT : GRANT_PAUSED;

      if (e1_hit[k]) begin
        tail[k]   <= e1_dummy;
        filled[k] <= 1'b1;
      end
      if (state[k] == SLOT_HEAD) begin
        ptr[k]    <= start_head;
        tail[k]   <= e1_hit[k] ? e1_dummy : start_tail;
        filled[k] <= (start_head != start_tail) || e1_hit[k];
      end
    end

    if (commit) begin
      ptr[a]    <= rd_next;
      filled[a] <= !empty_after;
    end

    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (follow_take[k] && ready[pred[k]]) begin
        ptr[k]    <= pass_ptr[pred[k]];
        tail[k]   <= tail_live[pred[k]];
        filled[k] <= pass_ne[pred[k]];
      end
    end
    if (accept) pred[wr[IDX_W-1:0]] <= acc_pred;
    if (accept && acc_follow && end_at[acc_pred] && ready[acc_pred]) begin
      ptr[wr[IDX_W-1:0]]    <= pass_ptr[acc_pred];
      tail[wr[IDX_W-1:0]]   <= tail_live[acc_pred];
      filled[wr[IDX_W-1:0]] <= pass_ne[acc_pred];
    end

    if (accept) begin
      turn[wr[IDX_W-1:0]]          <= grant.turn;
      qid[wr[IDX_W-1:0]]           <= QID_W'(grant.qid);
      cont[wr[IDX_W-1:0]]          <= grant.cont;
      own_credit[wr[IDX_W-1:0]]    <= grant.credit;
      own_desc[wr[IDX_W-1:0]]      <= grant.desc;
      own_cap[wr[IDX_W-1:0]]       <= (grant.cap == '0) ? CAP_NONE : grant.cap;
      own_ok[wr[IDX_W-1:0]]        <= (grant.credit > 0) && (grant.desc != '0);
      own_desc_zero[wr[IDX_W-1:0]] <= (grant.desc == '0);
    end
  end

  // OUTPUT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act           <= '0;
      act_hot       <= SLOTS'(1);
      wr            <= '0;
      started       <= 1'b0;
      run_credit    <= '0;
      run_desc      <= '0;
      run_ok        <= 1'b0;
      run_desc_zero <= 1'b1;
      run_cap       <= '0;
      cur_bytes     <= '0;
      cur_frames    <= '0;
      rdq           <= 1'b0;
      wait_known    <= 1'b0;
      slot_count    <= SLOT_W'(QM.egress_frames);
      take_prev     <= '0;
    end else begin
      if (accept) wr <= wr + 1'b1;
      rdq        <= rd_fire;
      slot_count <= slot_count - SLOT_W'(commit) + SLOT_W'(slot_free);
      take_prev  <= commit ? pcie_take_cells : '0;

      if (commit) begin
        run_credit    <= credit_left;
        run_desc      <= desc_left;
        run_ok        <= pass_ok;
        run_desc_zero <= !desc_more;
        run_cap       <= eff_cap - CREDIT_W'(len);
        cur_bytes     <= cur_bytes + CREDIT_W'(len);
        cur_frames    <= cur_frames + 1'b1;
        started       <= 1'b1;
        wait_known    <= 1'b0;
      end else if (rdq && !stop[a]) begin
        wait_known <= 1'b1;
      end

      if (act_held && a_end) begin
        act        <= tgt;
        act_hot    <= SLOTS'(1) << tgt_idx;
        started    <= 1'b0;
        cur_bytes  <= '0;
        cur_frames <= '0;
        wait_known <= 1'b0;
        if (base_found) begin
          run_credit    <= own_credit[base_idx];
          run_desc      <= own_desc[base_idx];
          run_ok        <= own_ok[base_idx];
          run_desc_zero <= own_desc_zero[base_idx];
        end else if (!commit && !a_inherit && !a_withdraw) begin
          run_credit    <= own_credit[a];
          run_desc      <= own_desc[a];
          run_ok        <= own_ok[a];
          run_desc_zero <= own_desc_zero[a];
        end
      end
    end
  end

  // TURN STATE
  // A turn number is reused only for a new turn, so its started bit clears when a
  // grant of that number follows a grant of another. Each slot keeps a copy of its
  // turn's bit, which keeps the turn lookup off the successor search.
  logic same_turn;

  assign same_turn = last_turn_valid && (grant.turn == last_turn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_started    <= '0;
      slot_started    <= '0;
      last_turn       <= '0;
      last_turn_valid <= 1'b0;
      withdraw_q      <= '0;
    end else begin
      withdraw_q <= withdraw_turns;
      if (accept) begin
        last_turn       <= grant.turn;
        last_turn_valid <= 1'b1;
        if (!same_turn) turn_started[grant.turn] <= 1'b0;
      end
      if (commit) turn_started[turn[a]] <= 1'b1;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (commit && (turn[k] == turn[a])) slot_started[k] <= 1'b1;
      end
      if (accept) begin
        slot_started[wr[IDX_W-1:0]] <= same_turn
            && (turn_started[grant.turn] || (commit && (turn[a] == grant.turn)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) rdq_addr <= rd_addr;
    if (rdq && !commit) wait_len <= len;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam int unsigned RING = 2 ** PTR_W;

  // A scheduler may take back a grant on offer once its function is stopped.
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && !grant_ready && !func_stop[FUNC_IDX_W'(grant.qid >> CLASS_SHIFT)])
      |=> (grant_valid && $stable(
      grant
  )));

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_count) <= SLOTS);

  // Every held grant finds room for its result
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_count) + 32'(done_count) <= GRANTS);

  a_done_power :
  assert property (@(posedge clk) GRANTS == 2 ** DONE_IDX_W);

  logic [SLOTS-1:0] head_vec;

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) head_vec[k] = (state[k] == SLOT_HEAD);
  end

  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_vec));

  // Slots outside the held part of the ring are free
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot_assert
    a_free_outside :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(IDX_W'(IDX_W'(k) - act[IDX_W-1:0])) >= 32'(held_count)) |-> (state[k] == SLOT_FREE));
  end

  // A follower's grant ahead holds the same queue and is older
  for (genvar k = 0; k < SLOTS; k++) begin : g_follow_assert
    a_follow_pred :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[k] == SLOT_FOLLOW) |-> (occupied[pred[k]] && (qid[pred[k]] == qid[k])
        && (32'(IDX_W'(pred[k] - act[IDX_W-1:0])) < 32'(IDX_W'(IDX_W'(k) - act[IDX_W-1:0])))));
  end

  // The active grant never waits for a hand-over
  a_active_not_following :
  assert property (@(posedge clk) disable iff (!rst_n) act_held |-> (state[a] != SLOT_FOLLOW));

  c_follow_take :
  cover property (@(posedge clk) disable iff (!rst_n) |follow_take);

  a_read_active :
  assert property (@(posedge clk) disable iff (!rst_n) rdq |-> (a_ready && ne[a]));

  a_start_granted :
  assert property (@(posedge clk) disable iff (!rst_n) start_gnt |-> start_req);

  a_commit_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (slot_count != '0));

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_count) <= QM.egress_frames);

  a_pcie_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (32'(pcie_take_cells) + 32'(take_prev) <= 32'(pcie_credit)));

  // The late selects of the read give the read of the plain form
  logic cont_read;
  logic switch_read;

  assign cont_read   = commit && !finish;
  assign switch_read = a_end && tgt_live;

  a_read_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_fire == (rd_gnt && (cont_read || switch_read || a_live_idle)))
      && (rd_addr == (cont_read ? rd_next : (switch_read ? ptr[tgt_idx] : ptr[a]))));

  a_fire_granted :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> (rd_gnt && rd_req));

  // Every grant that sends a frame has credit, descriptors and cap left
  a_commit_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> ((eff_credit > 0) && (eff_desc != '0) && (eff_cap != '0)));

  a_act_hot :
  assert property (@(posedge clk) disable iff (!rst_n) act_hot == (SLOTS'(1) << a));

  // A grant that its cap ends passes on the credit it left
  c_cap_end :
  cover property (@(posedge clk) disable iff (!rst_n) finish && !empty_after && pass_ok);

  a_ring_size :
  assert property (@(posedge clk) RING == 2 * SLOTS);

  // Withdraw
  a_withdraw_offered :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && withdraw_turns[grant.turn]));

  a_withdrawn_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !withdrawn[a]);

  a_withdrawn_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && (done.reason == GRANT_WITHDRAWN)) |-> ((done.frames == '0) && (done.bytes == '0)));

  for (genvar k = 0; k < SLOTS; k++) begin : g_started_assert
    a_slot_started_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        occupied[k] |-> (slot_started[k] == turn_started[turn[k]]));
  end

  a_withdraw_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n) a_withdraw |-> (!started && !commit));

  // No frame of a turn that the previous cycle named unstarted commits now
  a_withdraw_no_late_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> !(withdraw_q[turn[a]] && !turn_started[turn[a]]));

  // Shadow of the frames of every turn, kept apart from the started bits. A turn
  // number starts over when a grant of it follows a grant of another number.
  logic [TURNS-1:0] sva_turn_deq;  // a frame of the turn committed
  logic [TURNS-1:0] sva_turn_wd;  // a grant of the turn ended withdrawn
  logic [TURN_W-1:0] sva_last_turn;
  logic sva_last_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_turn_deq   <= '0;
      sva_turn_wd    <= '0;
      sva_last_turn  <= '0;
      sva_last_valid <= 1'b0;
    end else begin
      if (grant_valid && grant_ready) begin
        sva_last_turn  <= grant.turn;
        sva_last_valid <= 1'b1;
        if (!sva_last_valid || (grant.turn != sva_last_turn)) begin
          sva_turn_deq[grant.turn] <= 1'b0;
          sva_turn_wd[grant.turn]  <= 1'b0;
        end
      end
      if (commit) sva_turn_deq[turn[a]] <= 1'b1;
      if (done_valid && (done.reason == GRANT_WITHDRAWN)) sva_turn_wd[done.turn] <= 1'b1;
    end
  end

  // A grant ended withdrawn belongs to a turn with no frame, the frame of this cycle
  // included.
  a_withdrawn_turn_unsent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (act_held && a_end && (a_reason == GRANT_WITHDRAWN)) |-> !sva_turn_deq[turn[a]]);

  for (genvar k = 0; k < SLOTS; k++) begin : g_withdraw_assert
    a_withdrawn_slot_unsent :
    assert property (@(posedge clk) disable iff (!rst_n)
        withdraw_now[k] |-> !(sva_turn_deq[turn[k]] || (commit && (turn[a] == turn[k]))));
  end

  // No frame is committed for a turn after a withdrawn done of it
  a_no_commit_after_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !sva_turn_wd[turn[a]]);

  // The first frame of a turn against a withdraw naming the turn: in the same cycle
  // (kept), one cycle before (the read is held back and the turn withdrawn) and one
  // cycle after (kept).
  logic first_deq;
  logic [TURN_W-1:0] first_turn_prev;
  logic first_deq_prev;
  logic read_lost;

  assign first_deq = commit && !turn_started[turn[a]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_deq_prev <= 1'b0;
    else first_deq_prev <= first_deq;
  end

  always_ff @(posedge clk) first_turn_prev <= turn[a];

  assign read_lost = (a_ready && held_back[a] && !rdq && !stop[a] && ne[a] && eff_ok)
      || (act_held && a_end && !tgt_live && held_back[tgt_idx] && ready[tgt_idx]
          && ne[tgt_idx]);

  c_withdraw_first_deq_same :
  cover property (@(posedge clk) disable iff (!rst_n) first_deq && withdraw_turns[turn[a]]);

  c_withdraw_first_deq_before :
  cover property (@(posedge clk) disable iff (!rst_n) read_lost);

  c_withdraw_first_deq_after :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_deq_prev && withdraw_turns[first_turn_prev]);

  // Progress: a ready active grant that can send asks for its read in the same cycle.
  a_send_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (init_done && slot_room && a_live_idle) |-> rd_req);

  // A grant that gave up its queue reads nothing more and ends with no further frame
  for (genvar k = 0; k < SLOTS; k++) begin : g_abort_assert
    a_abort_no_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        (aborted[k] && (state[k] == SLOT_WAIT)) |=> (state[k] != SLOT_HEAD));

    a_abort_no_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (aborted[k] && (a == IDX_W'(k)) && act_held) |-> !commit);

    a_abort_released :
    assert property (@(posedge clk) disable iff (!rst_n) aborted[k] |-> !hold_valid[k]);

    a_abort_stops :
    assert property (@(posedge clk) disable iff (!rst_n) aborted[k] |-> stop[k]);

    // A stop of a held grant gives up its queue in the next cycle
    a_stop_releases :
    assert property (@(posedge clk) disable iff (!rst_n)
        (occupied[k] && abort_hit[k]) |=> !hold_valid[k]);
  end
`endif

endmodule
