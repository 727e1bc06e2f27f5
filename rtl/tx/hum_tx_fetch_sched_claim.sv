// Claims on the (port, class) caps of the fetch scheduler, handed on in round-robin order.
module hum_tx_fetch_sched_claim
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::tx_cfg_t
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the port bindings and the (port, class) caps are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cfg_commit,

    // FUNCTIONS AND QUEUES
    input logic [CFG.functions-1:0]                             live,
    input logic [CFG.functions-1:0]                             fetch_ok,
    input logic [   CFG.queues-1:0]                             head_valid,
    input logic [   CFG.queues-1:0][    NCELL_W-1:0]            head_cells,
    input logic [   CFG.queues-1:0]                             over_cap,
    input logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] pc_used,

    // ISSUES OF THE TWO PREVIOUS CYCLES
    input logic               fwd_valid,
    input logic [ PORT_W-1:0] fwd_port,
    input logic [CLASS_W-1:0] fwd_class,
    input logic [NCELL_W-1:0] fwd_cells,
    input logic               fwd2_valid,
    input logic [ PORT_W-1:0] fwd2_port,
    input logic [CLASS_W-1:0] fwd2_class,
    input logic [NCELL_W-1:0] fwd2_cells,

    // EVALUATION
    input logic [     FUNC_W-1:0]              eval_func,
    input logic [     PORT_W-1:0]              eval_port,
    input logic [CFG.classes-1:0][NCELL_W-1:0] eval_cells,
    input logic [CFG.classes-1:0]              claim_seen,  // the claimant's row is evaluated
    input logic [CFG.classes-1:0]              claim_take,  // head fits its function, not the cap
    input logic [CFG.classes-1:0]              claim_end,   // the claimant is done with the cap

    // CLAIM STATE
    output logic [CFG.queues-1:0]                  claimant,
    output logic [CFG.queues-1:0]                  cap_open,     // registered pick term
    output logic [ CFG.ports-1:0][CFG.classes-1:0] claim_active
);

  // SIZES
  localparam int unsigned FUNCS = CFG.functions;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned QUEUES = CFG.queues;
  localparam int unsigned CAPS = PORTS * CLASSES;
  localparam int unsigned FUNC_IDX_W = $clog2(FUNCS);
  localparam int unsigned CLASS_IDX_W = $clog2(CLASSES);
  localparam int unsigned PORT_IDX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned CAP_IDX_W = (CAPS > 1) ? $clog2(CAPS) : 1;
  localparam int unsigned SUM_W = CNT_W + 2;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [FUNC_IDX_W-1:0] func_idx_t;
  typedef logic [CLASS_IDX_W-1:0] class_idx_t;
  typedef logic [PORT_IDX_W-1:0] port_idx_t;

  logic [PORTS-1:0][CLASSES-1:0] claim_valid;
  logic [PORTS-1:0][CLASSES-1:0] claim_pass;  // held with no owner while handed on
  logic [PORTS-1:0][CLASSES-1:0][FUNC_W-1:0] claim_func;
  logic [PORTS-1:0][CLASSES-1:0][NCELL_W-1:0] claim_cells;
  logic [PORTS-1:0][CLASSES-1:0] claim_fresh;  // handed on, its owner not yet evaluated
  logic [PORTS-1:0][CLASSES-1:0] claim_active_q;
  logic [PORTS-1:0][CLASSES-1:0] claim_fits_q;

  port_idx_t eval_port_idx;
  logic [CLASSES-1:0] take;
  logic [CLASSES-1:0] hand_on;

  assign eval_port_idx = port_idx_t'(eval_port);

  // ===========================================================================
  // CLAIM TERMS
  // ===========================================================================
  // A claim stands only while its function can fetch, so a function held by its
  // tokens or by an FLR never blocks the others. A claim being handed on blocks
  // the cap until its next owner is known.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        claim_active[p][c] = claim_valid[p][c] && (claim_pass[p][c] ||
            (fetch_ok[func_idx_t'(claim_func[p][c])] && live[func_idx_t'(claim_func[p][c])]));
      end
    end
  end

  // The pick reads registered terms, because the evaluation checks them again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_active_q <= '0;
      claim_fits_q   <= '0;
    end else begin
      claim_active_q <= claim_active;
      for (int unsigned p = 0; p < PORTS; p++) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          claim_fits_q[p][c] <= (sum_t'(pc_used[p][c]) + sum_t'(claim_cells[p][c])) <=
              sum_t'(cfg.pc_cap[p][c]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        cap_open[f*CLASSES+c] = claimant[f*CLASSES+c] ?
            (claim_fits_q[port_idx_t'(cfg.func_port[f])][c] ||
             claim_fresh[port_idx_t'(cfg.func_port[f])][c]) :
            !claim_active_q[port_idx_t'(cfg.func_port[f])][c];
      end
    end
  end

  // ===========================================================================
  // TAKE AND END
  // ===========================================================================
  // A stale row can repeat the end of a claim that has already been handed on, so
  // an end counts only from the owner of a claim that is not being handed on.
  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      take[c] = claim_take[c] && !claim_valid[eval_port_idx][c];
      hand_on[c] = claim_end[c] && claim_valid[eval_port_idx][c] &&
          !claim_pass[eval_port_idx][c] && (claim_func[eval_port_idx][c] == eval_func);
    end
  end

  // ===========================================================================
  // HAND-ON SEARCH
  // ===========================================================================
  // When a claim ends, the cap stays blocked while the next owner is searched for,
  // so queues that fit cannot take the cells freed under the claim. The search
  // picks one cap, then reads the room left under it, then finds the first
  // function after the last owner whose head on that cap does not fit the room
  // and is not known over its quota or class cap. The last owner's own head waits
  // for the next claim that it takes itself, so claimants of one cap take turns.
  // A new owner is evaluated once before its claim fits, and passes the claim on
  // if its head is over its quota or class cap.
  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_ROOM,
    SEARCH_FIND
  } search_state_t;

  search_state_t                              search_state;
  port_idx_t                                  search_port;
  class_idx_t                                 search_class;
  func_idx_t                                  search_from;
  logic                                       room_none;  // the cap is full or over
  logic                                       room_wide;  // room for any frame
  logic          [  NCELL_W-1:0]              room_cells;
  logic          [     CAPS-1:0]              pass_vec;
  logic                                       pass_found;
  logic          [CAP_IDX_W-1:0]              pass_index;
  port_idx_t                                  pass_port;
  class_idx_t                                 pass_class;
  logic                                       fwd_hit;
  logic                                       fwd2_hit;
  sum_t                                       search_room;
  logic          [    FUNCS-1:0]              waiting;
  logic          [    FUNCS-1:0][NCELL_W-1:0] waiting_cells;
  logic                                       next_found;
  func_idx_t                                  next_func;
  logic          [  NCELL_W-1:0]              next_cells;
  logic                                       search_done;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned c = 0; c < CLASSES; c++) pass_vec[p*CLASSES+c] = claim_pass[p][c];
    end
  end

  hum_ffs #(
      .N(CAPS)
  ) u_pass_ffs (
      .vec  (pass_vec),
      .ptr  ('0),
      .found(pass_found),
      .index(pass_index)
  );

  always_comb begin
    pass_port  = '0;
    pass_class = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        if (pass_index == CAP_IDX_W'(p * CLASSES + c)) begin
          pass_port  = port_idx_t'(p);
          pass_class = class_idx_t'(c);
        end
      end
    end
  end

  // The accounts show a reservation three cycles after its issue, so the issues of
  // the two previous cycles against the cap are taken off the room. The last owner's
  // final issue is still one of them when the search starts right after the hand-on,
  // and nothing else against the cap issues while its claim is handed on. The room
  // is registered in three parts to keep the find short. Releases landing after it
  // is read only make it smaller than it is.
  assign fwd_hit = fwd_valid && (fwd_port == PORT_W'(search_port)) &&
      (fwd_class == CLASS_W'(search_class));
  assign fwd2_hit = fwd2_valid && (fwd2_port == PORT_W'(search_port)) &&
      (fwd2_class == CLASS_W'(search_class));
  assign search_room = sum_t'(cfg.pc_cap[search_port][search_class]) -
      sum_t'(pc_used[search_port][search_class]) - (fwd_hit ? sum_t'(fwd_cells) : '0) -
      (fwd2_hit ? sum_t'(fwd2_cells) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_state <= SEARCH_IDLE;
      search_port  <= '0;
      search_class <= '0;
      search_from  <= '0;
      room_none    <= 1'b0;
      room_wide    <= 1'b0;
      room_cells   <= '0;
    end else if (cfg_commit) begin
      search_state <= SEARCH_IDLE;
    end else begin
      case (search_state)
        SEARCH_IDLE: begin
          if (pass_found) begin
            search_state <= SEARCH_ROOM;
            search_port  <= pass_port;
            search_class <= pass_class;
            search_from  <= func_idx_t'(claim_func[pass_port][pass_class]);
          end
        end
        SEARCH_ROOM: begin
          search_state <= SEARCH_FIND;
          room_none    <= search_room[SUM_W-1] || (search_room == '0);
          room_wide    <= !search_room[SUM_W-1] && (search_room > sum_t'(MAX_FRAME_CELLS));
          room_cells   <= NCELL_W'(search_room);
        end
        default: search_state <= SEARCH_IDLE;
      endcase
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      waiting_cells[f] = head_cells[f*CLASSES+32'(search_class)];
      waiting[f] = (port_idx_t'(cfg.func_port[f]) == search_port) &&
          (func_idx_t'(f) != search_from) && live[f] && fetch_ok[f] &&
          head_valid[f*CLASSES+32'(search_class)] && !over_cap[f*CLASSES+32'(search_class)] &&
          (room_none || (!room_wide && (waiting_cells[f] > room_cells)));
    end
  end

  hum_ffs #(
      .N(FUNCS)
  ) u_next_ffs (
      .vec  (waiting),
      .ptr  (search_from + 1'b1),
      .found(next_found),
      .index(next_func)
  );

  assign next_cells  = waiting_cells[next_func];
  assign search_done = (search_state == SEARCH_FIND) && !cfg_commit;

  // ===========================================================================
  // CLAIM STATE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid <= '0;
      claim_pass  <= '0;
      claim_fresh <= '0;
      claim_func  <= '0;
      claim_cells <= '0;
    end else if (cfg_commit) begin
      claim_valid <= '0;
      claim_pass  <= '0;
      claim_fresh <= '0;
    end else begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        if (claim_seen[c] && (claim_func[eval_port_idx][c] == eval_func)) begin
          claim_fresh[eval_port_idx][c] <= 1'b0;
        end
        if (take[c]) begin
          claim_valid[eval_port_idx][c] <= 1'b1;
          claim_func[eval_port_idx][c]  <= eval_func;
          claim_cells[eval_port_idx][c] <= eval_cells[c];
        end
        if (hand_on[c]) claim_pass[eval_port_idx][c] <= 1'b1;
      end
      if (search_done) begin
        claim_pass[search_port][search_class]  <= 1'b0;
        claim_valid[search_port][search_class] <= next_found;
        claim_fresh[search_port][search_class] <= next_found;
        claim_func[search_port][search_class]  <= FUNC_W'(next_func);
        claim_cells[search_port][search_class] <= next_cells;
      end
    end
  end

  // Claimant flags follow the claims.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimant <= '0;
    end else begin
      for (int unsigned f = 0; f < FUNCS; f++) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          automatic logic here = (eval_func == FUNC_W'(f));
          automatic port_idx_t p = port_idx_t'(cfg.func_port[f]);
          if (cfg_commit || !claim_valid[p][c]) claimant[f*CLASSES+c] <= 1'b0;
          if (!cfg_commit && here && take[c]) claimant[f*CLASSES+c] <= 1'b1;
          if (here && hand_on[c]) claimant[f*CLASSES+c] <= 1'b0;
          if (search_done && next_found && (next_func == func_idx_t'(f)) &&
              (search_class == class_idx_t'(c)) && (p == search_port)) begin
            claimant[f*CLASSES+c] <= 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_search_of_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (search_state != SEARCH_IDLE) |-> claim_pass[search_port][search_class]);

  a_pass_held :
  assert property (@(posedge clk) disable iff (!rst_n) (claim_pass & ~claim_valid) == '0);

  // Every claimant flag belongs to the owner of a claim that is not being handed on.
  logic [QUEUES-1:0] stray;

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        automatic port_idx_t p = port_idx_t'(cfg.func_port[f]);
        stray[f*CLASSES+c] = claimant[f*CLASSES+c] && !(claim_valid[p][c] && !claim_pass[p][c] &&
            (claim_func[p][c] == FUNC_W'(f)));
      end
    end
  end

  a_claimant_owns :
  assert property (@(posedge clk) disable iff (!rst_n) stray == '0);

  a_next_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (search_done && next_found) |-> (func_idx_t'(next_func) != search_from));
`endif

endmodule
