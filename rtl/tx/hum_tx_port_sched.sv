// Transmit scheduler of one network port: ETS among classes, WFQ among functions.
module hum_tx_port_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NQ = CFG.queues
) (
    input logic clk,
    input logic rst_n,

    input logic [PORT_W-1:0] port_id,

    // Configuration. Only the port, weight and class fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cfg_t cfg,
    input  tx_cfg_t cfg_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    cfg_commit,
    input  logic    commit_req,
    output logic    commit_ack,
    output logic    init_done,    // charge table filled after reset

    // Eligibility
    input logic [NQ-1:0] q_nonempty,
    input logic [NF-1:0] func_on,     // enabled and not stopped
    input logic [NF-1:0] send_ok,     // tokens not negative
    input logic [NF-1:0] send_full,   // tokens for a whole quantum
    input logic [NF-1:0] flr,
    input logic [NC-1:0] pause_rx,

    // Grants to the queue manager output of this port
    output logic   grant_valid,
    input  logic   grant_ready,
    output grant_t grant,

    input logic  done_valid,
    input done_t done,

    output logic [NF-1:0] unsent  // a decision of the function is not yet taken
);

  localparam int unsigned FIDX_W = $clog2(NF);
  localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned QIDX_W = $clog2(NQ);
  localparam int unsigned TAG_W = CFG.tag_w;
  localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1;

  localparam logic [FIDX_W-1:0] LAST_FUNC = FIDX_W'(NF - 1);
  localparam logic [CIDX_W-1:0] LAST_CLASS = CIDX_W'(NC - 1);

  typedef logic signed [CREDIT_W-1:0] credit_t;

  typedef enum logic [2:0] {
    CLASS_IDLE,    // no pick of the class open
    CLASS_READY,   // keys wanted, for a new pick or a retry
    CLASS_SEARCH,  // keys taken, search in flight or its result waiting
    CLASS_WAIT,    // the winner's queue still has a grant in flight
    CLASS_WRITE    // the winner is being charged and written
  } class_state_e;

  // A decision between its RAM reads and its write
  typedef struct packed {
    logic                stale;    // charge did not match the active weight
    logic [CIDX_W-1:0]   cls;
    logic [FIDX_W-1:0]   func;
    logic [QIDX_W-1:0]   qid;
    logic [TAG_W-1:0]    tag;
    logic [TAG_W-1:0]    vtime;
    logic [WEIGHT_W-1:0] residue;
    logic                carry;    // the next charge adds a unit
    credit_t             credit;
    logic                grant;
  } dec_t;

  function automatic logic [WEIGHT_W-1:0] weight_or_one(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? WEIGHT_W'(1) : weight;
  endfunction

  // CONFIGURATION VIEW
  logic [NF-1:0] bound;
  logic [NF-1:0] func_ok;
  logic [NC-1:0] class_strict;

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) begin
      bound[f] = (cfg.func_port[f] == port_id);
    end
  end

  assign func_ok      = bound & func_on & send_ok & ~flr;
  assign class_strict = cfg.class_strict[NC-1:0];

  // SCHEDULER STATE
  logic [NQ-1:0][ TAG_W-1:0] tag;
  logic [NC-1:0][ TAG_W-1:0] vtime;
  logic [NC-1:0][FIDX_W-1:0] rr_ptr;
  logic [NC-1:0]             class_bank;  // active bank of each class charge
  logic [NQ-1:0]             busy;  // grant in flight
  logic [NQ-1:0]             carry;  // the residue adds a unit at the next charge
  logic [NF-1:0][ QUO_W-1:0] func_quo;

  // ELIGIBILITY
  // A queue with a grant in flight stays a candidate. When it wins, decisions
  // wait for its done instead of serving later tags first, which would cost a
  // heavily weighted queue its share. Candidates are registered per queue and
  // then per class, and every pick is checked against the live flags.
  logic [NQ-1:0]             cand_q;
  logic [NC-1:0]             class_elig_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q       <= '0;
      class_elig_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NF; f++) begin
        for (int unsigned c = 0; c < NC; c++) begin
          cand_q[f*NC+c] <= func_ok[f] && q_nonempty[f*NC+c];
        end
      end
      for (int unsigned c = 0; c < NC; c++) begin
        logic any;
        any = 1'b0;
        for (int unsigned f = 0; f < NF; f++) any = any | cand_q[f*NC+c];
        class_elig_q[c] <= any && !pause_rx[c];
      end
    end
  end

  // CLASS PICKS
  logic                            pick_ready;  // a class pick waits for the function search
  logic [CIDX_W-1:0]               pick_class;
  logic                            pick_used;  // the function side takes the pick now
  logic                            class_repair;  // a class charge did not match its weight
  logic [    NC-1:0]               class_live;
  logic [    NC-1:0][WEIGHT_W-1:0] class_weight;

  assign class_live   = class_elig_q & ~pause_rx;
  assign class_weight = cfg.class_weight[NC-1:0];

  // FUNCTION DECISION STATE
  // Every class has at most one pick open. Searches of different classes
  // overlap in the function selector, because their keys and candidates are
  // apart. A class stays open until its winner is written, so the next search
  // of the class always sees the winner's new tag.
  class_state_e [NC-1:0] class_state;
  logic [NC-1:0][1:0] retry;  // searches left after one came back empty
  logic [NC-1:0][QIDX_W-1:0] wait_qid;
  logic [NC-1:0][1:0] wait_free;  // the awaited grant has been done for two cycles
  logic read_valid;  // charge, residue and credit reads return
  logic [CIDX_W-1:0] read_class;
  logic [FIDX_W-1:0] read_func;
  logic [QIDX_W-1:0] read_qid;
  logic write_free;  // the read stage takes a winner now
  logic [NQ-1:0] grant_end;  // a grant of the queue ends in the grant queue in FLR
  logic done_apply;  // a registered done is applied now
  logic [QIDX_W-1:0] done_qid;

  // FUNCTION SEARCH
  logic [NC-1:0] keys_want;
  logic [NC-1:0] searching;
  logic keys_go;
  logic [CIDX_W-1:0] keys_class;
  logic res_go;
  logic [CIDX_W-1:0] res_class;
  logic res_found;
  logic [FIDX_W-1:0] res_func;
  logic res_take;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      keys_want[c] = (class_state[c] == CLASS_READY);
      searching[c] = (class_state[c] == CLASS_SEARCH);
    end
  end

  hum_tx_port_sched_search #(
      .CFG(CFG)
  ) u_search (
      .clk       (clk),
      .rst_n     (rst_n),
      .tag       (tag),
      .vtime     (vtime),
      .rr_ptr    (rr_ptr),
      .cand      (cand_q),
      .func_quo  (func_quo),
      .carry     (carry),
      .keys_want (keys_want),
      .searching (searching),
      .keys_go   (keys_go),
      .keys_class(keys_class),
      .res_go    (res_go),
      .res_class (res_class),
      .res_found (res_found),
      .res_func  (res_func),
      .res_take  (res_take)
  );

  // FUNCTION PICK
  // The winner must still be eligible, because the candidates were taken a few
  // cycles earlier.
  logic              pick_valid;
  logic [FIDX_W-1:0] pick_func;
  logic [QIDX_W-1:0] pick_qid;
  logic              pick_live;
  logic              pick_ok;
  logic              pick_take;
  logic              pick_wait;
  logic              pick_empty;
  logic [CIDX_W-1:0] cls;

  assign cls = res_class;
  assign pick_func = res_func;
  assign pick_valid = res_go && res_found;
  assign pick_qid = QIDX_W'(pick_func) * QIDX_W'(NC) + QIDX_W'(cls);
  assign pick_live = func_ok[pick_func] && q_nonempty[pick_qid] && !pause_rx[cls];
  assign pick_ok = pick_valid && pick_live && !busy[pick_qid];
  assign pick_take = pick_ok && write_free;
  assign pick_wait = pick_valid && pick_live && busy[pick_qid];
  assign pick_empty = res_go && !(res_found && pick_live);
  assign pick_used = pick_ready && (class_state[pick_class] == CLASS_IDLE);
  assign res_take = pick_take || pick_wait || pick_empty;

  // RAM CLEAR AFTER RESET
  logic              clear_on;
  logic [QIDX_W-1:0] clear_qid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_on  <= 1'b1;
      clear_qid <= '0;
    end else if (clear_on) begin
      if (clear_qid == QIDX_W'(NQ - 1)) clear_on <= 1'b0;
      else clear_qid <= clear_qid + 1'b1;
    end
  end

  // RESIDUE RAM
  // Residues are written and read by decisions only.
  logic                residue_we;
  logic [  QIDX_W-1:0] residue_waddr;
  logic [WEIGHT_W-1:0] residue_wdata;
  logic [WEIGHT_W-1:0] residue_rdata;

  hum_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(WEIGHT_W)
  ) u_residue (
      .clk  (clk),
      .we   (residue_we),
      .waddr(residue_waddr),
      .wdata(residue_wdata),
      .re   (pick_take),
      .raddr(pick_qid),
      .rdata(residue_rdata)
  );

  // FLR CLEAR
  // The credit and residue of every queue of a function in FLR read as zero at
  // the queue's next decision, so the FLR needs no sweep of the RAMs.
  logic [NQ-1:0] flr_dirty;
  logic          flr_clear;  // the queue being written reads as cleared

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_dirty <= '0;
    end else begin
      for (int unsigned f = 0; f < NF; f++) begin
        for (int unsigned c = 0; c < NC; c++) begin
          if (flr[f]) flr_dirty[f*NC+c] <= 1'b1;
          else if (pick_take && (pick_qid == QIDX_W'(f * NC + c))) flr_dirty[f*NC+c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flr_clear <= 1'b0;
    else if (pick_take) flr_clear <= flr_dirty[pick_qid];
  end

  // DECISION ARITHMETIC
  logic    [   QUO_W-1:0] charge_quo;
  logic    [WEIGHT_W-1:0] charge_rem;
  logic    [WEIGHT_W-1:0] charge_divisor;
  credit_t                credit_next;
  logic    [   TAG_W-1:0] read_vtime;
  logic    [   TAG_W-1:0] func_lead;
  logic    [   TAG_W-1:0] func_charged;  // held finish tag
  logic                   func_high;  // start tag held ahead
  logic    [WEIGHT_W-1:0] func_residue;
  logic    [  WEIGHT_W:0] func_sum;
  logic                   func_carry;
  logic    [WEIGHT_W-1:0] func_residue_next;
  logic                   func_stale;
  logic    [  WEIGHT_W:0] next_sum;

  // A residue left from another weight is dropped, which costs at most one unit.
  assign read_vtime = vtime[read_class];
  assign read_qid = QIDX_W'(read_func) * QIDX_W'(NC) + QIDX_W'(read_class);
  assign func_residue = (!flr_clear && (residue_rdata < charge_divisor)) ? residue_rdata : '0;
  assign func_sum = {1'b0, func_residue} + {1'b0, charge_rem};
  assign func_carry = (func_sum >= {1'b0, charge_divisor});
  assign func_residue_next = func_carry ? WEIGHT_W'(func_sum - {1'b0, charge_divisor})
                                       : WEIGHT_W'(func_sum);
  assign func_stale = (charge_divisor != weight_or_one(cfg.func_weight[read_func]));
  assign next_sum = {1'b0, func_residue_next} + {1'b0, charge_rem};

  // Start tag bounds
  // The start tag is taken within one charge of virtual time, at the weight in force.
  // A queue that stays backlogged at one weight is always inside, so the bounds act
  // only after a commit, or when the queue refilled between the search that took
  // the candidates and the write that moved virtual time.
  /* verilator lint_off PINCONNECTEMPTY */
  hum_tx_start_bound #(
      .TAG_W(TAG_W),
      .QUO_W(QUO_W)
  ) u_func_bound (
      .tag    (tag[read_qid]),
      .vtime  (read_vtime),
      .quo    (charge_quo),
      .extra  (func_carry),
      .lead   (func_lead),
      .finish (),
      .charged(func_charged),
      .high   (func_high)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE STAGE
  // Every read goes on to a two-entry write queue, so the RAM outputs never
  // have to be held. A winner is taken only while the queue has room for it.
  // Decisions in the queue belong to different classes, so a write never
  // changes what a later decision read.
  dec_t              read_dec;
  dec_t              w;  // decision at the head of the write queue
  logic              w_valid;
  logic              w_room;
  logic [       1:0] w_count;
  logic [QIDX_W-1:0] w_qid;

  always_comb begin
    read_dec       = dec_t'('0);
    read_dec.stale = func_stale;
    read_dec.cls   = read_class;
    read_dec.func  = read_func;
    read_dec.qid   = read_qid;
    read_dec.tag   = func_charged;
    if (func_high) read_dec.vtime = read_vtime + TAG_W'(charge_quo) + TAG_W'(1);
    else if (func_lead[TAG_W-1]) read_dec.vtime = read_vtime;
    else read_dec.vtime = tag[read_qid];
    read_dec.residue = func_residue_next;
    read_dec.carry   = (next_sum >= {1'b0, charge_divisor});
    // A function short of a quantum of tokens is granted one frame, so it sends
    // at most one frame past its tokens. Its unused credit is dropped.
    read_dec.credit  = ((credit_next > 0) && !send_full[read_func]) ? credit_t'(1) : credit_next;
    read_dec.grant   = (credit_next > 0);
  end

  logic dec_ready;  // the grant queue or the credit hold has room
  logic dec_write;
  logic dec_repair;  // a function charge did not match its active weight
  logic dec_end;  // the function entered FLR, so the decision ends unwritten
  logic write_leave;

  hum_fifo #(
      .DEPTH (2),
      .data_t(dec_t)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (w_room),
      .in_data  (read_dec),
      .out_valid(w_valid),
      .out_ready(write_leave),
      .out_data (w),
      .count    (w_count)
  );

  assign w_qid       = w.qid;
  assign dec_repair  = w_valid && w.stale;
  assign dec_end     = w_valid && !w.stale && flr[w.func];
  assign dec_write   = w_valid && !w.stale && !flr[w.func] && dec_ready;
  assign write_leave = dec_repair || dec_end || dec_write;
  assign write_free  = (3'(read_valid) + 3'(w_count) - 3'(write_leave)) < 3'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_class <= '0;
      read_func  <= '0;
    end else begin
      read_valid <= pick_take;
      if (pick_take) begin
        read_class <= cls;
        read_func  <= pick_func;
      end
    end
  end

  // TAGS AND VIRTUAL TIMES
  // One class column per cycle is swept, and a tag behind its class's virtual
  // time, or of a function in FLR, is raised to it. Virtual time moves by at most
  // one charge per decision, so tags never fall half the range behind.
  logic [CIDX_W-1:0] sweep_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_class <= '0;
    else sweep_class <= (sweep_class == LAST_CLASS) ? '0 : sweep_class + 1'b1;
  end

  logic [NF-1:0] sweep_raise;

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) begin
      logic [TAG_W-1:0] lead;
      lead = tag[f*NC+32'(sweep_class)] - vtime[sweep_class];
      sweep_raise[f] = flr[f] || (lead[TAG_W-1] && !lead[TAG_W-2])
          || (lead[TAG_W-1] && !(func_ok[f] && q_nonempty[f*NC+32'(sweep_class)]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < NQ; q++) tag[q] <= '0;
    end else begin
      for (int unsigned f = 0; f < NF; f++) begin
        for (int unsigned c = 0; c < NC; c++) begin
          if (dec_write && (w_qid == QIDX_W'(f * NC + c))) begin
            tag[f*NC+c] <= w.tag;
          end else if ((sweep_class == CIDX_W'(c)) && sweep_raise[f]) begin
            tag[f*NC+c] <= vtime[c];
          end
        end
      end
    end
  end

  // The carry of the next charge follows each decision. An FLR clears it with the
  // residue, and a commit clears it for every queue, which can put a queue's next
  // key one unit below its finish tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
    end else begin
      for (int unsigned f = 0; f < NF; f++) begin
        for (int unsigned c = 0; c < NC; c++) begin
          if (dec_write && (w_qid == QIDX_W'(f * NC + c))) carry[f*NC+c] <= w.carry;
          else if (flr[f] || cfg_commit) carry[f*NC+c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime  <= '0;
      rr_ptr <= '0;
    end else if (dec_write) begin
      vtime[w.cls]  <= w.vtime;
      rr_ptr[w.cls] <= (w.func == LAST_FUNC) ? '0 : w.func + 1'b1;
    end
  end

  assign residue_we    = dec_write || clear_on;
  assign residue_waddr = clear_on ? clear_qid : w_qid;
  assign residue_wdata = clear_on ? '0 : w.residue;

  // GRANTS AND BYTE CREDITS
  hum_tx_port_sched_grant #(
      .CFG    (CFG),
      .grant_t(grant_t),
      .done_t (done_t)
  ) u_grant (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_on   (clear_on),
      .clear_qid  (clear_qid),
      .pick_take  (pick_take),
      .pick_qid   (pick_qid),
      .flr_clear  (flr_clear),
      .credit_next(credit_next),
      .read_valid (read_valid),
      .read_qid   (read_qid),
      .dec_ready  (dec_ready),
      .dec_write  (dec_write),
      .dec_grant  (w.grant),
      .dec_drop   (dec_repair || dec_end),
      .dec_qid    (w_qid),
      .dec_credit (w.credit),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant      (grant),
      .done_valid (done_valid),
      .done       (done),
      .done_apply (done_apply),
      .done_qid   (done_qid),
      .busy       (busy),
      .end_hit    (grant_end),
      .flr        (flr),
      .unsent     (unsent)
  );

  // CLASS STATE TRANSITIONS
  // A class whose write leaves now may be picked again in the same cycle.
  logic [NC-1:0] class_open;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      class_open[c] = (class_state[c] != CLASS_IDLE)
          && !((class_state[c] == CLASS_WRITE) && write_leave && (w.cls == CIDX_W'(c)));
    end
  end

  logic [NC-1:0] wait_done;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      wait_done[c] = (done_apply && (done_qid == wait_qid[c])) || grant_end[wait_qid[c]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_state <= {NC{CLASS_IDLE}};
      retry       <= '0;
      wait_qid    <= '0;
      wait_free   <= '0;
    end else begin
      for (int unsigned c = 0; c < NC; c++) begin
        case (class_state[c])
          CLASS_IDLE: begin
            if (pick_used && (pick_class == CIDX_W'(c))) begin
              class_state[c] <= CLASS_READY;
              retry[c]       <= 2'd3;
            end
          end

          CLASS_READY: begin
            if (keys_go && (keys_class == CIDX_W'(c))) class_state[c] <= CLASS_SEARCH;
          end

          CLASS_SEARCH: begin
            if (res_class == CIDX_W'(c)) begin
              if (pick_take) begin
                class_state[c] <= CLASS_WRITE;
              end else if (pick_wait) begin
                // A done in this cycle is the awaited one.
                class_state[c] <= CLASS_WAIT;
                wait_qid[c]    <= pick_qid;
                wait_free[c]   <= {1'b0, done_apply && (done_qid == pick_qid)};
              end else if (pick_empty) begin
                // Candidates are registered, so a class that is still live is
                // tried again a few times before its pick is dropped.
                if (class_live[c] && (retry[c] != '0)) begin
                  retry[c]       <= retry[c] - 1'b1;
                  class_state[c] <= CLASS_READY;
                end else begin
                  class_state[c] <= CLASS_IDLE;
                end
              end
            end
          end

          // The class is searched again once the awaited grant is done and the
          // queue's flags have followed it.
          CLASS_WAIT: begin
            wait_free[c] <= {wait_free[c][0], wait_free[c][0] || wait_done[c]};
            if (wait_free[c][1]) class_state[c] <= CLASS_READY;
          end

          CLASS_WRITE: begin
            if (write_leave && (w.cls == CIDX_W'(c))) class_state[c] <= CLASS_IDLE;
          end

          default: class_state[c] <= CLASS_IDLE;
        endcase
      end
    end
  end

  // CHARGE TABLES AND COMMIT
  logic                div_bank;  // bank the divider writes
  logic                class_upd_valid;
  logic [  CIDX_W-1:0] class_upd_class;
  logic [   QUO_W-1:0] upd_quo;
  logic [WEIGHT_W-1:0] upd_rem;
  logic [WEIGHT_W-1:0] upd_divisor;

  hum_tx_port_sched_charge #(
      .CFG(CFG)
  ) u_charge (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .cfg_shadow     (cfg_shadow),
      .cfg_commit     (cfg_commit),
      .commit_req     (commit_req),
      .commit_ack     (commit_ack),
      .init_done      (init_done),
      .clear_on       (clear_on),
      .repair         (dec_repair || class_repair),
      .pick_take      (pick_take),
      .pick_func      (pick_func),
      .charge_quo     (charge_quo),
      .charge_rem     (charge_rem),
      .charge_divisor (charge_divisor),
      .class_bank     (class_bank),
      .func_quo       (func_quo),
      .class_upd_valid(class_upd_valid),
      .class_upd_bank (div_bank),
      .class_upd_class(class_upd_class),
      .upd_quo        (upd_quo),
      .upd_rem        (upd_rem),
      .upd_divisor    (upd_divisor)
  );

  // CLASS PICKS AHEAD OF THE FUNCTION SEARCH
  hum_tx_port_sched_class #(
      .CFG(CFG)
  ) u_class (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (init_done),
      .class_open  (class_open),
      .class_elig  (class_elig_q),
      .pause_rx    (pause_rx),
      .class_strict(class_strict),
      .class_weight(class_weight),
      .bank        (class_bank),
      .upd_valid   (class_upd_valid),
      .upd_bank    (div_bank),
      .upd_class   (class_upd_class),
      .upd_quo     (upd_quo),
      .upd_rem     (upd_rem),
      .upd_divisor (upd_divisor),
      .pick_ready  (pick_ready),
      .pick_used   (pick_used),
      .pick_class  (pick_class),
      .repair      (class_repair)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pick_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take |-> (class_state[cls] == CLASS_SEARCH));

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> w_room);

  a_pick_class_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> !pause_rx[cls]);

  a_pick_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> bound[pick_func]);

  a_residue_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take && residue_we |-> (residue_waddr != pick_qid));

  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (func_residue_next < charge_divisor));
`endif

endmodule
