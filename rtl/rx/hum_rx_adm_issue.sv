// Admission stage 0: loaded frames and the replication head take the decision slot.
module hum_rx_adm_issue
  import hum_pkg::*;
  import hum_rx_adm_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type frm_t = hum_pkg::rx_frame_t,
    parameter type slot_t = hum_rx_adm_pkg::adm_slot_t,
    parameter type rec_t = hum_pkg::rx_rep_rec_t
) (
    input logic clk,
    input logic rst_n,

    // SLOT OWNERS AHEAD OF THE FRAME
    input logic  release_req,
    input slot_t release_slot,
    input logic  commit_req,
    input logic  stat_hold,

    // CREDITS
    input logic credit_ok,   // room for one more unicast copy
    input logic frame_room,  // room for one more open frame
    input logic enq_room,    // room for one more replicated copy
    input logic end_room,    // room for one more entry end
    input logic read_room,   // cell reads left for one more replicated copy

    // INGRESS
    input  logic                     frm_valid,
    output logic                     frm_ready,
    input  frm_t                     frm,
    output logic                     load,
    output logic                     issue_frame,
    output logic                     issue_copy,   // unicast copy
    output logic [CFG.functions-1:0] remaining,

    // REPLICATION QUEUE HEAD
    input  logic              head_valid,
    input  rec_t              head_rec,
    input  logic [CELL_W-1:0] head_cell,
    input  logic              head_dead,
    input  logic              head_any,
    input  logic              head_single,
    input  logic [FUNC_W-1:0] head_func,
    input  logic              sweep_valid,
    input  logic [FUNC_W-1:0] sweep_func,
    input  logic              sweep_active,
    output logic              head_take,
    output logic              head_pop,

    // PDS
    input logic [       CNT_W-1:0] pd_avail,
    input logic [       CNT_W-1:0] pd_pending,  // admitted copies not yet enqueued or released
    input logic [ADM_PD_SUM_W-1:0] hr_reserve,

    // PIPELINE
    // Only the valid bits and operations of the later stages are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t s1,
    input  slot_t s2,
    input  slot_t s3,
    input  slot_t s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  rewind,
    output slot_t s0
);

  localparam int unsigned PD_SUM_W = ADM_PD_SUM_W;
  localparam int unsigned REPLAY_DEPTH = 4;

  typedef logic [PD_SUM_W-1:0] pd_sum_t;
  typedef logic [CFG.functions-1:0] bitmap_t;

  // ===========================================================================
  // LOADED FRAME
  // ===========================================================================
  logic                  busy;
  logic                  frame_bad;
  logic    [ PORT_W-1:0] frame_port;
  logic    [CLASS_W-1:0] frame_class;
  logic    [  LEN_W-1:0] frame_len;
  logic    [NCELL_W-1:0] frame_ncells;
  bitmap_t               prefix;
  bitmap_t               first_bit;
  bitmap_t               remaining_next;
  logic    [ FUNC_W-1:0] next_func;
  bitmap_t               load_bitmap;
  logic                  frame_multi;
  logic                  frame_can;
  logic                  accept_held;

  // Lowest function of the loaded frame, by prefix OR
  always_comb begin
    prefix = remaining;
    for (int unsigned span = 1; span < CFG.functions; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    first_bit = remaining & ~(prefix << 1);
    remaining_next = remaining & ~first_bit;
    next_func = '0;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      if (first_bit[f]) next_func = next_func | FUNC_W'(f);
    end
  end

  // Loaded frames take the slot in one cycle each, after the releases. While an
  // FLR sweep runs, replicated frames are accepted at most every other cycle, so
  // that the sweep gets the bitmap RAM's write port at least half the time.
  assign accept_held = sweep_active && s1.valid && (s1.op == OP_ACCEPT);
  assign frame_multi = (remaining_next != '0);
  assign frame_can   = frame_bad || (frame_multi ? !accept_held : credit_ok);
  assign issue_frame = busy && frame_can && !release_req && !commit_req && !stat_hold;
  assign issue_copy  = issue_frame && !frame_bad && !frame_multi;
  assign frm_ready   = (!busy || issue_frame) && frame_room;
  assign load        = frm_valid && frm_ready;
  assign load_bitmap = frm.bitmap[CFG.functions-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      frame_bad <= 1'b0;
      remaining <= '0;
    end else if (load) begin
      busy      <= 1'b1;
      frame_bad <= frm.bad || (load_bitmap == '0);
      remaining <= load_bitmap;
    end else if (issue_frame) begin
      busy      <= 1'b0;
      remaining <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      frame_port   <= frm.port;
      frame_class  <= frm.tclass;
      frame_len    <= frm.len;
      frame_ncells <= frm.ncells;
    end
  end

  // ===========================================================================
  // REPLICATION HEAD
  // ===========================================================================
  logic        rep_started;  // the head entry has issued a copy
  logic        rep_slot;
  logic        rep_finish;
  logic        rep_copy;
  logic        rep_last;
  logic        rep_pd_ok;
  logic  [2:0] copies_ahead;
  logic        rep_free;  // stage 0 left to the replication head
  logic        replay_valid;
  slot_t       replay_slot;
  logic        replay_room;
  logic        replay_take;
  slot_t       head_slot;

  // A copy goes out only while the free PDs outside the headroom reserve cover it
  // and every copy ahead of it, so the head waits instead of being refused. The
  // test is registered for timing, so it counts the copies in stages 1 to 4 and
  // one more for the slot now at stage 0.
  always_comb begin
    copies_ahead = 3'(s1.valid && (s1.op == OP_COPY)) + 3'(s2.valid && (s2.op == OP_COPY)) +
        3'(s3.valid && (s3.op == OP_COPY)) + 3'(s4.valid && (s4.op == OP_COPY));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pd_ok <= 1'b0;
    end else begin
      rep_pd_ok <= pd_sum_t'(pd_avail) >
          (pd_sum_t'(pd_pending) + hr_reserve + pd_sum_t'(copies_ahead) + pd_sum_t'(1));
    end
  end

  // Copies sent back by a wait at stage 3 are issued again before the queue head
  // moves on. They keep the credits they took at their first issue.
  assign rep_free = !issue_frame && !release_req && !commit_req && !stat_hold;
  assign replay_take = rep_free && replay_valid &&
      ((replay_slot.op == OP_FINISH) || replay_slot.swept || rep_pd_ok);

  assign rep_last = head_dead || head_single || !head_any;
  assign rep_slot = head_valid && rep_free && !replay_valid && replay_room &&
      (!rep_last || end_room);
  assign rep_finish = rep_slot && (head_dead || !head_any);
  assign rep_copy = rep_slot && !head_dead && head_any && rep_pd_ok && enq_room && read_room;
  assign head_take = rep_copy;
  assign head_pop = rep_finish || (rep_copy && head_single);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_started <= 1'b0;
    end else if (head_pop) begin
      rep_started <= 1'b0;
    end else if (rep_copy) begin
      rep_started <= 1'b1;
    end
  end

  always_comb begin
    head_slot        = '0;
    head_slot.valid  = rep_finish || rep_copy;
    head_slot.op     = rep_finish ? OP_FINISH : OP_COPY;
    head_slot.rep    = 1'b1;
    head_slot.first  = !rep_started;
    head_slot.last   = head_pop;
    head_slot.func   = head_func;
    head_slot.host   = func_host(CFG, head_func);
    head_slot.tclass = head_rec.tclass;
    head_slot.qid    = queue_of(CFG, head_func, head_rec.tclass);
    head_slot.port   = head_rec.port;
    head_slot.ncells = head_rec.ncells;
    head_slot.len    = head_rec.len;
    head_slot.chain  = head_cell;
    head_slot.copies = head_rec.copies;
    head_slot.dead   = head_dead;
  end

  hum_rx_rep_replay #(
      .slot_t(slot_t),
      .DEPTH (REPLAY_DEPTH)
  ) u_replay (
      .clk         (clk),
      .rst_n       (rst_n),
      .new_valid   (head_slot.valid),
      .new_slot    (head_slot),
      .room        (replay_room),
      .replay_take (replay_take),
      .replay_valid(replay_valid),
      .replay_slot (replay_slot),
      .retire      (s3.valid && s3.rep && !rewind),
      .rewind      (rewind),
      .sweep_start (sweep_valid && !sweep_active),
      .sweep_func  (sweep_func)
  );

  // ===========================================================================
  // SLOT SELECTION
  // ===========================================================================
  always_comb begin
    s0 = '0;
    if (release_req) begin
      s0 = release_slot;
    end else if (issue_frame) begin
      s0.valid  = 1'b1;
      s0.op     = frame_bad ? OP_NONE : (frame_multi ? OP_ACCEPT : OP_COPY);
      s0.first  = 1'b1;
      s0.last   = 1'b1;
      s0.func   = next_func;
      s0.tclass = frame_class;
      s0.qid    = queue_of(CFG, next_func, frame_class);
      s0.port   = frame_port;
      s0.ncells = frame_ncells;
      s0.len    = frame_len;
      s0.host   = func_host(CFG, next_func);
    end else if (replay_take) begin
      s0 = replay_slot;
    end else begin
      s0 = head_slot;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {release_req, issue_frame, replay_take, head_slot.valid}
  ));

  a_release_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_req |-> (release_slot.valid && (release_slot.op == OP_RELEASE)));
`endif

endmodule
