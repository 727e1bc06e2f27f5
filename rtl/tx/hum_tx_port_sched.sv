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
    input done_t done
);

  localparam int unsigned FIDX_W = $clog2(NF);
  localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned QIDX_W = $clog2(NQ);
  localparam int unsigned TAG_W = CFG.tag_w;
  localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1;
  localparam int unsigned CHARGE_W = QUO_W + 2 * WEIGHT_W;  // quotient, remainder, divisor
  localparam int unsigned CHARGE_DEPTH = 2 * NF;  // two banks of functions
  localparam int unsigned CHARGE_AW = $clog2(CHARGE_DEPTH);
  localparam int unsigned GRANT_DEPTH = 8;  // grants the queue manager holds per output
  localparam sel_cfg_t SEL_FUNC = sel_cfg_tx_func(CFG);
  localparam logic [TAG_W-1:0] KEY_BASE = TAG_W'(1) << (TAG_W - 2);  // key of a tag at virtual time

  localparam logic [FIDX_W-1:0] LAST_FUNC = FIDX_W'(NF - 1);
  localparam logic [CIDX_W-1:0] LAST_CLASS = CIDX_W'(NC - 1);
  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};
  localparam logic signed [CREDIT_W+1:0] QUANTUM_WIDE = (CREDIT_W + 2)'(QUANTUM_BYTES);

  typedef logic signed [CREDIT_W-1:0] credit_t;

  typedef struct packed {
    logic [QUO_W-1:0]    quo;
    logic [WEIGHT_W-1:0] rem;
    logic [WEIGHT_W-1:0] divisor;
  } charge_t;

  typedef struct packed {
    logic [QIDX_W-1:0] qid;
    credit_t           credit;
  } pend_t;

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
    credit_t             credit;
    logic                grant;
  } dec_t;

  // Saturate a wide signed sum into a byte credit
  function automatic credit_t credit_clamp(input logic signed [CREDIT_W+1:0] value);
    if (value > (CREDIT_W + 2)'(CREDIT_MAX)) return CREDIT_MAX;
    if (value < (CREDIT_W + 2)'(CREDIT_MIN)) return CREDIT_MIN;
    return CREDIT_W'(value);
  endfunction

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
  logic                      bank;  // active bank of the charge tables
  logic [NQ-1:0]             busy;  // grant in flight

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
  logic hold_valid;  // decision credit write waiting for the port
  logic [QIDX_W-1:0] hold_qid;
  credit_t hold_credit;

  // KEY STAGE
  logic [NC-1:0] keys_want;
  logic keys_go;
  logic [CIDX_W-1:0] keys_class;
  logic [CIDX_W-1:0] keys_ptr;
  logic [TAG_W-1:0] keys_vtime;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) keys_want[c] = (class_state[c] == CLASS_READY);
  end

  hum_ffs #(
      .N(NC)
  ) u_keys_pick (
      .vec  (keys_want),
      .ptr  (keys_ptr),
      .found(keys_go),
      .index(keys_class)
  );

  assign keys_vtime = vtime[keys_class];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) keys_ptr <= '0;
    else if (keys_go) keys_ptr <= (keys_class == LAST_CLASS) ? '0 : keys_class + 1'b1;
  end

  // FUNCTION KEYS OF ONE CLASS
  logic [NF-1:0][TAG_W-1:0] func_key_q;
  logic [NF-1:0] func_behind_q;
  logic [NF-1:0] func_zero_q;
  logic [NF-1:0] func_cand_q;
  logic launch_valid;
  logic [CIDX_W-1:0] launch_class;

  always_ff @(posedge clk) begin
    if (keys_go) begin
      for (int unsigned f = 0; f < NF; f++) begin
        logic [TAG_W-1:0] lead;
        lead = tag[f*NC+32'(keys_class)] - keys_vtime;
        func_key_q[f]    <= (lead[TAG_W-1] && !lead[TAG_W-2]) ? '0 : lead + KEY_BASE;
        func_behind_q[f] <= lead[TAG_W-1];
        func_zero_q[f]   <= (lead == '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_cand_q  <= '0;
      launch_valid <= 1'b0;
      launch_class <= '0;
    end else begin
      launch_valid <= keys_go;
      if (keys_go) begin
        launch_class <= keys_class;
        for (int unsigned f = 0; f < NF; f++) begin
          func_cand_q[f] <= cand_q[f*NC+32'(keys_class)];
        end
      end
    end
  end

  // LAUNCH STAGE
  logic                    func_fast_found;
  logic [      FIDX_W-1:0] func_fast_index;
  logic                    func_launch;
  logic                    func_sel_valid;
  logic                    func_sel_found;
  logic [      FIDX_W-1:0] func_sel_index;
  logic [      CIDX_W-1:0] func_sel_class;
  logic                    flight_ready;
  logic                    flight_valid;
  logic [$clog2(NC+1)-1:0] flight_count;

  hum_ffs #(
      .N(NF)
  ) u_func_fast (
      .vec  (((func_cand_q & func_behind_q) != '0) ? '0 : (func_cand_q & func_zero_q)),
      .ptr  (rr_ptr[launch_class]),
      .found(func_fast_found),
      .index(func_fast_index)
  );

  assign func_launch = launch_valid && (|func_cand_q) && !func_fast_found;

  hum_wfq_selector #(
      .SEL(SEL_FUNC)
  ) u_func_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (func_launch),
      .in_cand  (func_cand_q),
      .in_key   (func_key_q),
      .in_ptr   (rr_ptr[launch_class]),
      .out_valid(func_sel_valid),
      .out_found(func_sel_found),
      .out_index(func_sel_index)
  );

  // Classes of the searches in flight, in launch order
  hum_fifo #(
      .DEPTH(NC),
      .WIDTH(CIDX_W)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (func_launch),
      .in_ready (flight_ready),
      .in_data  (launch_class),
      .out_valid(flight_valid),
      .out_ready(func_sel_valid),
      .out_data (func_sel_class),
      .count    (flight_count)
  );

  // RESULTS
  // A class taken at virtual time, or with no candidate, has its result at
  // launch. The selector's result of another class can land in the same cycle.
  logic [    NC-1:0]             res_valid;
  logic [    NC-1:0]             res_found;
  logic [    NC-1:0][FIDX_W-1:0] res_func;
  logic                          res_go;
  logic [CIDX_W-1:0]             res_class;
  logic [CIDX_W-1:0]             res_ptr;

  hum_ffs #(
      .N(NC)
  ) u_res_pick (
      .vec  (res_valid),
      .ptr  (res_ptr),
      .found(res_go),
      .index(res_class)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_ptr <= '0;
    else if (res_go) res_ptr <= (res_class == LAST_CLASS) ? '0 : res_class + 1'b1;
  end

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
  assign pick_func = res_func[cls];
  assign pick_valid = res_go && res_found[cls];
  assign pick_qid = QIDX_W'(pick_func) * QIDX_W'(NC) + QIDX_W'(cls);
  assign pick_live = func_ok[pick_func] && q_nonempty[pick_qid] && !pause_rx[cls];
  assign pick_ok = pick_valid && pick_live && !busy[pick_qid];
  assign pick_take = pick_ok && write_free;
  assign pick_wait = pick_valid && pick_live && busy[pick_qid];
  assign pick_empty = res_go && !(res_found[cls] && pick_live);
  assign pick_used = pick_ready && (class_state[pick_class] == CLASS_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= '0;
      res_found <= '0;
      res_func  <= '0;
    end else begin
      for (int unsigned c = 0; c < NC; c++) begin
        if (launch_valid && !func_launch && (launch_class == CIDX_W'(c))) begin
          res_valid[c] <= 1'b1;
          res_found[c] <= func_fast_found;
          res_func[c]  <= func_fast_index;
        end else if (func_sel_valid && (func_sel_class == CIDX_W'(c))) begin
          res_valid[c] <= 1'b1;
          res_found[c] <= func_sel_found;
          res_func[c]  <= func_sel_index;
        end else if ((res_class == CIDX_W'(c)) && (pick_take || pick_wait || pick_empty)) begin
          res_valid[c] <= 1'b0;
        end
      end
    end
  end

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

  // PER-QUEUE RAMS
  // Byte credits are written by dones and by decisions that issue no grant, and
  // read at a pick. Residues are written and read by decisions only.
  logic                    credit_we;
  logic    [   QIDX_W-1:0] credit_waddr;
  credit_t                 credit_wdata;
  credit_t                 credit_rdata;
  logic                    credit_fwd;
  credit_t                 credit_fwd_data;
  credit_t                 credit_rd;

  logic                    residue_we;
  logic    [   QIDX_W-1:0] residue_waddr;
  logic    [ WEIGHT_W-1:0] residue_wdata;
  logic    [ WEIGHT_W-1:0] residue_rdata;

  logic                    charge_we;
  logic    [CHARGE_AW-1:0] charge_waddr;
  charge_t                 charge_wdata;
  charge_t                 charge_rdata;
  logic    [CHARGE_AW-1:0] charge_raddr;

  hum_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(CREDIT_W)
  ) u_credit (
      .clk  (clk),
      .we   (credit_we),
      .waddr(credit_waddr),
      .wdata(credit_wdata),
      .re   (pick_take),
      .raddr(pick_qid),
      .rdata(credit_rdata)
  );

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

  // Two banks of function charges: decisions read the active bank while a commit
  // fills the other one.
  assign charge_raddr = bank ? CHARGE_AW'(pick_func) + CHARGE_AW'(NF) : CHARGE_AW'(pick_func);

  hum_ram_1r1w #(
      .DEPTH(CHARGE_DEPTH),
      .WIDTH(CHARGE_W)
  ) u_charge (
      .clk  (clk),
      .we   (charge_we),
      .waddr(charge_waddr),
      .wdata(charge_wdata),
      .re   (pick_take),
      .raddr(charge_raddr),
      .rdata(charge_rdata)
  );

  // A credit write in the cycle of the read is forwarded, because the RAM returns
  // the old value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_fwd <= 1'b0;
    else if (pick_take) begin
      credit_fwd <= (credit_we && (credit_waddr == pick_qid)) || (hold_valid && (hold_qid == pick_qid));
    end
  end

  // A held credit write is newer than one written by a done in the same cycle.
  always_ff @(posedge clk) begin
    if (pick_take) begin
      credit_fwd_data <= (hold_valid && (hold_qid == pick_qid)) ? hold_credit : credit_wdata;
    end
  end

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

  always_comb begin
    if (flr_clear) credit_rd = '0;
    else if (credit_fwd) credit_rd = credit_fwd_data;
    else credit_rd = credit_rdata;
  end

  // DECISION ARITHMETIC
  logic    [   TAG_W-1:0] read_vtime;
  logic    [   TAG_W-1:0] func_lead;
  logic    [   TAG_W-1:0] func_start;
  logic    [WEIGHT_W-1:0] func_residue;
  logic    [  WEIGHT_W:0] func_sum;
  logic                   func_carry;
  logic    [WEIGHT_W-1:0] func_residue_next;
  logic                   func_stale;
  credit_t                credit_next;

  // A residue left from another weight is dropped, which costs at most one unit.
  assign read_vtime = vtime[read_class];
  assign read_qid = QIDX_W'(read_func) * QIDX_W'(NC) + QIDX_W'(read_class);
  assign func_lead = tag[read_qid] - read_vtime;
  assign func_start = (func_lead[TAG_W-1] && !func_lead[TAG_W-2]) ? read_vtime : tag[read_qid];
  assign func_residue = (!flr_clear && (residue_rdata < charge_rdata.divisor)) ? residue_rdata : '0;
  assign func_sum = {1'b0, func_residue} + {1'b0, charge_rdata.rem};
  assign func_carry = (func_sum >= {1'b0, charge_rdata.divisor});
  assign func_residue_next = func_carry ? WEIGHT_W'(func_sum - {1'b0, charge_rdata.divisor})
                                       : WEIGHT_W'(func_sum);
  assign func_stale = (charge_rdata.divisor != weight_or_one(cfg.func_weight[read_func]));

  assign credit_next = credit_clamp((CREDIT_W + 2)'(credit_rd) + QUANTUM_WIDE);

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
    read_dec         = dec_t'('0);
    read_dec.stale   = func_stale;
    read_dec.cls     = read_class;
    read_dec.func    = read_func;
    read_dec.qid     = read_qid;
    read_dec.tag     = func_start + TAG_W'(charge_rdata.quo) + TAG_W'(func_carry);
    read_dec.vtime   = func_lead[TAG_W-1] ? read_vtime : func_start;
    read_dec.residue = func_residue_next;
    // A function short of a quantum of tokens is granted one frame, so it sends
    // at most one frame past its tokens. Its unused credit is dropped.
    read_dec.credit  = ((credit_next > 0) && !send_full[read_func]) ? credit_t'(1) : credit_next;
    read_dec.grant   = (credit_next > 0);
  end

  // The write waits while the grant FIFO or the credit hold is full.
  logic dec_ready;
  logic dec_write;
  logic dec_repair;  // a function charge did not match its active weight
  logic write_leave;
  logic grant_room;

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
  assign dec_ready   = w.grant ? grant_room : !hold_valid;
  assign dec_write   = w_valid && !w.stale && dec_ready;
  assign dec_repair  = w_valid && w.stale;
  assign write_leave = w_valid && (w.stale || dec_ready);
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

  // GRANT
  pend_t pend_in;
  logic [$clog2(GRANT_DEPTH+3)-1:0] pend_count;
  logic [1:0] grant_count;
  pend_t pend_head;
  logic pend_avail;
  logic pend_ready;
  logic done_q_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  done_t done_q;  // frame count not needed
  /* verilator lint_on UNUSEDSIGNAL */

  // A small FIFO keeps the queue manager's ready off the decision's write path.
  grant_t grant_in;

  always_comb begin
    grant_in        = grant_t'('0);
    grant_in.qid    = QUEUE_W'(w_qid);
    grant_in.credit = w.credit;
    grant_in.desc   = '1;
    grant_in.cont   = 1'b0;
  end

  hum_fifo #(
      .DEPTH (2),
      .data_t(grant_t)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_write && w.grant),
      .in_ready (grant_room),
      .in_data  (grant_in),
      .out_valid(grant_valid),
      .out_ready(grant_ready),
      .out_data (grant),
      .count    (grant_count)
  );

  assign pend_in = '{qid: QIDX_W'(grant.qid), credit: grant.credit};


  // The queue manager can take a grant in the cycle of a done, and the done is
  // applied a cycle later, so two entries more than it holds are kept.
  hum_fifo #(
      .DEPTH (GRANT_DEPTH + 2),
      .data_t(pend_t)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid && grant_ready),
      .in_ready (pend_ready),
      .in_data  (pend_in),
      .out_valid(pend_avail),
      .out_ready(done_q_valid),
      .out_data (pend_head),
      .count    (pend_count)
  );

  // DONES AND BYTE CREDIT
  // A done is registered before it is applied. The spent credit is written back,
  // and a positive credit is cleared unless the grant stopped for lack of it.
  logic signed [CREDIT_W+1:0] done_left;
  credit_t                    done_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q_valid <= 1'b0;
    else done_q_valid <= done_valid;
  end

  always_ff @(posedge clk) begin
    if (done_valid) done_q <= done;
  end

  assign done_left = (CREDIT_W + 2)'(pend_head.credit) - (CREDIT_W + 2)'({1'b0, done_q.bytes});
  assign done_credit = ((done_q.reason != GRANT_CREDIT) && (done_left > 0)) ? '0 : credit_clamp(
      done_left
  );

  // A decision's credit write waits for a cycle without a done.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (dec_write && !w.grant) begin
      hold_valid <= 1'b1;
    end else if (!done_q_valid) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_write && !w.grant) begin
      hold_qid    <= w_qid;
      hold_credit <= w.credit;
    end
  end

  assign credit_we = clear_on || done_q_valid || hold_valid;
  assign credit_waddr = clear_on ? clear_qid : (done_q_valid ? pend_head.qid : hold_qid);
  assign credit_wdata = clear_on ? '0 : (done_q_valid ? done_credit : hold_credit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (dec_write && w.grant && (w_qid == QIDX_W'(q))) busy[q] <= 1'b1;
        else if (done_q_valid && (pend_head.qid == QIDX_W'(q))) busy[q] <= 1'b0;
      end
    end
  end

  // CLASS STATE TRANSITIONS
  logic [NC-1:0] wait_done;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      wait_done[c] = done_q_valid && (pend_head.qid == wait_qid[c]);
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
                wait_free[c]   <= {1'b0, done_q_valid && (pend_head.qid == pick_qid)};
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
  // After reset the active bank is filled from the active weights, and the
  // credit and residue RAMs are cleared, before the first decision. A commit request fills the other bank from the shadow
  // weights while decisions go on, and the banks swap at the commit. A decision
  // whose charge does not match its active weight, because a shadow weight was
  // written during the commit, is dropped and the active bank is divided again.
  localparam int unsigned ENTRIES = NF + NC;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  logic                              div_start;
  logic                              div_busy;
  logic                              div_on;  // a sweep was started and has not ended
  logic                              div_shadow;  // the sweep divides the shadow weights
  logic                              div_bank;  // bank the sweep writes
  logic                              div_end;
  logic [ ENTRIES-1:0][WEIGHT_W-1:0] div_weight;
  logic                              upd_valid;
  logic [ ENTRY_W-1:0]               upd_entry;
  logic [   QUO_W-1:0]               upd_quo;
  logic [WEIGHT_W-1:0]               upd_rem;
  logic [WEIGHT_W-1:0]               upd_divisor;
  logic                              need_active;  // the active bank must be divided
  logic                              commit_ready;

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) begin
      div_weight[f] = div_shadow ? cfg_shadow.func_weight[f] : cfg.func_weight[f];
    end
    for (int unsigned c = 0; c < NC; c++) begin
      div_weight[NF+c] = div_shadow ? cfg_shadow.class_weight[c] : cfg.class_weight[c];
    end
  end

  assign div_end   = div_on && !div_busy;
  assign div_start = !div_on && (need_active || (commit_req && !commit_ready && !cfg_commit));

  hum_tx_port_sched_div #(
      .CFG(CFG)
  ) u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (div_start),
      .weight    (div_weight),
      .busy      (div_busy),
      .upd_valid (upd_valid),
      .upd_entry (upd_entry),
      .upd_quo   (upd_quo),
      .upd_rem   (upd_rem),
      .upd_weight(upd_divisor)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_on       <= 1'b0;
      div_shadow   <= 1'b0;
      div_bank     <= 1'b0;
      need_active  <= 1'b1;
      commit_ready <= 1'b0;
      commit_ack   <= 1'b0;
      init_done    <= 1'b0;
      bank         <= 1'b0;
    end else begin
      if (div_start) begin
        div_on      <= 1'b1;
        div_shadow  <= !need_active;
        div_bank    <= need_active ? bank : !bank;
        need_active <= 1'b0;
      end else if (div_end) begin
        div_on <= 1'b0;
        if (div_shadow) commit_ready <= commit_req;
      end
      if (!div_on && !div_shadow && !clear_on && !need_active) begin
        init_done <= 1'b1;
      end
      if (dec_repair || class_repair) need_active <= 1'b1;

      if (cfg_commit) begin
        bank         <= !bank;
        commit_ready <= 1'b0;
      end else if (!commit_req) begin
        commit_ready <= 1'b0;
      end
      commit_ack <= commit_req && commit_ready && !cfg_commit;
    end
  end

  assign charge_we = upd_valid && (upd_entry < ENTRY_W'(NF));
  assign charge_waddr = div_bank ? CHARGE_AW'(upd_entry) + CHARGE_AW'(NF) : CHARGE_AW'(upd_entry);
  assign charge_wdata = '{quo: upd_quo, rem: upd_rem, divisor: upd_divisor};

  // CLASS PICKS AHEAD OF THE FUNCTION SEARCH
  hum_tx_port_sched_class #(
      .CFG(CFG)
  ) u_class (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (init_done),
      .class_elig  (class_elig_q),
      .pause_rx    (pause_rx),
      .class_strict(class_strict),
      .class_weight(class_weight),
      .bank        (bank),
      .upd_valid   (upd_valid && (upd_entry >= ENTRY_W'(NF))),
      .upd_bank    (div_bank),
      .upd_class   (CIDX_W'(upd_entry - ENTRY_W'(NF))),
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
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));

  a_grant_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> (grant.credit > 0));

  a_grant_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !grant.cont);

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && grant_ready) |-> pend_ready && (32'(pend_count) <= GRANT_DEPTH + 1));

  // Every queue marked busy has its grant in the grant FIFO or at the queue manager.
  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      busy
  ) == (32'(pend_count) + 32'(grant_count)));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_q_valid |-> pend_avail);

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_q_valid |-> (QIDX_W'(done_q.qid) == pend_head.qid));

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_q_valid |-> busy[pend_head.qid]);

  a_grant_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_write && w.grant) |-> !busy[w_qid]);

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) func_launch |-> flight_ready);

  a_flight_result :
  assert property (@(posedge clk) disable iff (!rst_n) func_sel_valid |-> flight_valid);

  // One search at most per class, and a class being written is never searched.
  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flight_count) <= NC);

  a_launch_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_valid |-> (class_state[launch_class] == CLASS_SEARCH) && !res_valid[launch_class]);

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      func_sel_valid |-> (class_state[func_sel_class] == CLASS_SEARCH)
      && !res_valid[func_sel_class]);

  a_pick_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take |-> (class_state[cls] == CLASS_SEARCH));

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> w_room);

  a_pick_class_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> !pause_rx[cls]);

  a_pick_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> bound[pick_func]);

  // No credit write meets the read of its own queue while the decision is open.
  a_credit_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && credit_we |-> (credit_waddr != read_qid));

  a_residue_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take && residue_we |-> (residue_waddr != pick_qid));

  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (func_residue_next < charge_rdata.divisor));

  a_charge_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take && charge_we |-> (charge_waddr != charge_raddr) || (div_bank == bank));

  a_decide_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> init_done);

  a_commit_ack_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |-> !div_on || !div_shadow);
`endif

endmodule
