// Charge tables of one port scheduler, filled by the divider, and the weight commit.
module hum_tx_port_sched_charge
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned FIDX_W = $clog2(NF),
    localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1,
    localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1
) (
    input logic clk,
    input logic rst_n,

    // Configuration. Only the weights are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cfg_t cfg,
    input  tx_cfg_t cfg_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    cfg_commit,
    input  logic    commit_req,
    output logic    commit_ack,
    output logic    init_done,
    input  logic    clear_on,    // per-queue RAMs still being cleared
    input  logic    repair,      // a charge did not match its active weight

    // Function charge read at a pick
    input  logic                pick_take,
    input  logic [  FIDX_W-1:0] pick_func,
    output logic [   QUO_W-1:0] charge_quo,
    output logic [WEIGHT_W-1:0] charge_rem,
    output logic [WEIGHT_W-1:0] charge_divisor,
    output logic [      NC-1:0] class_bank,      // active bank of each class's charge

    // Quotients of the active bank, for the finish keys of every search
    output logic [NF-1:0][QUO_W-1:0] func_quo,

    // Class charges to the class picks
    output logic                class_upd_valid,
    output logic                class_upd_bank,
    output logic [  CIDX_W-1:0] class_upd_class,
    output logic [   QUO_W-1:0] upd_quo,
    output logic [WEIGHT_W-1:0] upd_rem,
    output logic [WEIGHT_W-1:0] upd_divisor
);

  localparam int unsigned CHARGE_W = QUO_W + 2 * WEIGHT_W;  // quotient, remainder, divisor
  localparam int unsigned CHARGE_DEPTH = 2 * NF;  // two banks of functions
  localparam int unsigned CHARGE_AW = $clog2(CHARGE_DEPTH);
  localparam int unsigned ENTRIES = NF + NC;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef struct packed {
    logic [QUO_W-1:0]    quo;
    logic [WEIGHT_W-1:0] rem;
    logic [WEIGHT_W-1:0] divisor;
  } charge_t;

  // DIVIDER SWEEPS
  // After reset the active bank is filled from the active weights before the
  // first decision. A commit request fills the other bank from the shadow
  // weights while decisions go on, and the banks swap at the commit. A decision
  // whose charge does not match its active weight, because a shadow weight was
  // written during the commit, is dropped and the active bank is divided again.
  logic                             div_start;
  logic                             div_busy;
  logic                             div_on;  // a sweep was started and has not ended
  logic                             div_shadow;  // the sweep divides the shadow weights
  logic                             div_bank;  // bank the sweep writes
  logic                             div_end;
  logic [ENTRIES-1:0][WEIGHT_W-1:0] div_weight;
  logic                             upd_valid;
  logic [ENTRY_W-1:0]               upd_entry;
  logic                             need_active;  // the active bank must be divided
  logic                             commit_ready;
  logic                             bank;  // active bank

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
      if (repair) need_active <= 1'b1;

      if (cfg_commit) begin
        bank         <= !bank;
        commit_ready <= 1'b0;
      end else if (!commit_req) begin
        commit_ready <= 1'b0;
      end
      commit_ack <= commit_req && commit_ready && !cfg_commit;
    end
  end

  // FUNCTION CHARGES
  // Two banks of function charges: decisions read the active bank while a commit
  // fills the other one.
  logic                    charge_we;
  logic    [CHARGE_AW-1:0] charge_waddr;
  charge_t                 charge_wdata;
  charge_t                 charge_rdata;
  logic    [CHARGE_AW-1:0] charge_raddr;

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

  assign charge_we = upd_valid && (upd_entry < ENTRY_W'(NF));
  assign charge_waddr = div_bank ? CHARGE_AW'(upd_entry) + CHARGE_AW'(NF) : CHARGE_AW'(upd_entry);
  assign charge_wdata = '{quo: upd_quo, rem: upd_rem, divisor: upd_divisor};

  // Every search adds each function's charge to its tag, so the quotients are
  // also kept in flops, in both banks.
  logic [1:0][NF-1:0][QUO_W-1:0] quo_table;

  // BANK FLAG COPIES
  // Each function's quotients and each class's charge select the active bank
  // with a copy of the bank flag of their own. One flag would drive every bit
  // of the function and class keys, and its buffer tree was the longest path.
  logic [NF-1:0] quo_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quo_bank   <= '0;
      class_bank <= '0;
    end else if (cfg_commit) begin
      quo_bank   <= ~quo_bank;
      class_bank <= ~class_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NF; f++) begin
        quo_table[0][f] <= '0;
        quo_table[1][f] <= '0;
      end
    end else if (charge_we) begin
      quo_table[div_bank][FIDX_W'(upd_entry)] <= upd_quo;
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) func_quo[f] = quo_table[quo_bank[f]][f];
  end

  assign charge_quo = charge_rdata.quo;
  assign charge_rem = charge_rdata.rem;
  assign charge_divisor = charge_rdata.divisor;

  // CLASS CHARGES
  assign class_upd_valid = upd_valid && (upd_entry >= ENTRY_W'(NF));
  assign class_upd_bank = div_bank;
  assign class_upd_class = CIDX_W'(upd_entry - ENTRY_W'(NF));

`ifndef SYNTHESIS
  // ASSERTIONS
  a_charge_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take && charge_we |-> (charge_waddr != charge_raddr) || (div_bank == bank));

  a_decide_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> init_done);

  a_bank_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (quo_bank == {NF{bank}}) && (class_bank == {NC{bank}}));

  a_commit_ack_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |-> !div_on || !div_shadow);
`endif

endmodule
