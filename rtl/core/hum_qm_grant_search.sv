// Successor search of a grant engine: the grants that end behind an ending grant and the one that reads next.
module hum_qm_grant_search
  import hum_pkg::*;
#(
    parameter  int unsigned SLOTS = 8,
    parameter  int unsigned PD_AW = 15,
    localparam int unsigned IDX_W = $clog2(SLOTS),
    localparam int unsigned PTR_W = IDX_W + 1
) (
    // RING
    input logic       [PTR_W-1:0] act,
    input logic       [SLOTS-1:0] occupied,
    input logic       [SLOTS-1:0] ready,
    input logic       [SLOTS-1:0] ne,
    input logic       [SLOTS-1:0] stop,
    input grant_end_e [SLOTS-1:0] stop_reason,
    input logic       [SLOTS-1:0] cont,
    input logic       [SLOTS-1:0] gone,          // withdrawn now or before
    input logic       [SLOTS-1:0] hold,          // named now and not started, neither reads nor ends
    input logic       [SLOTS-1:0] aborted,
    input logic       [SLOTS-1:0] own_ok,
    input logic       [SLOTS-1:0] own_desc_zero,
    input logic       [SLOTS-1:0][PD_AW-1:0] ptr,

    // ACTIVE GRANT
    input logic a_end,
    input logic chain_sel,  // credit passed on is positive with descriptors left
    input logic zero_first, // no descriptor passed on

    // RESULT
    output logic       [      1:0] chain_live,    // by value of the credit passed on
    output logic       [SLOTS-1:0] ended_now,     // by ring position, the active one excluded
    output logic       [1:0][PD_AW-1:0] chain_ptr,  // PD read on a switch, the active one's if none
    output logic       [PTR_W-1:0] tgt,
    output logic                   tgt_live,
    output grant_end_e [SLOTS-1:0] chain_reason,
    output logic                   base_found,    // a grant that starts a turn ended
    output logic       [IDX_W-1:0] base_idx
);

  logic [1:0][SLOTS-1:0] chain_end;
  logic [1:0][PTR_W-1:0] chain_tgt;

  // SEARCH FOR BOTH CREDIT VALUES
  // The PD pointer of a switch is selected along with the target, so that no
  // select by the target index follows the search on the read address path. With
  // no grant behind that can send, the active grant's pointer stands in.
  always_comb begin
    for (int unsigned x = 0; x < 2; x++) begin
      logic ok_prev;
      logic pass;
      ok_prev = (x == 1);
      pass = 1'b1;
      chain_end[x] = '0;
      chain_tgt[x] = act + PTR_W'(SLOTS);
      chain_ptr[x] = ptr[act[IDX_W-1:0]];
      chain_live[x] = 1'b0;
      for (int unsigned d = 1; d < SLOTS; d++) begin
        logic [IDX_W-1:0] k;
        logic ok;
        logic dead;
        logic live;
        k = IDX_W'(act + PTR_W'(d));
        ok = (cont[k] || gone[k]) ? ok_prev : own_ok[k];
        ok_prev = ok;
        dead = occupied[k] && (gone[k]
            || (!hold[k] && (aborted[k] || (ready[k] && (stop[k] || !ne[k] || !ok)))));
        live = ready[k] && !gone[k] && !hold[k] && !stop[k] && ne[k] && ok;
        if (pass) begin
          if (dead) begin
            chain_end[x][d] = 1'b1;
          end else begin
            chain_tgt[x]  = act + PTR_W'(d);
            chain_ptr[x]  = live ? ptr[k] : ptr[act[IDX_W-1:0]];
            chain_live[x] = live;
          end
        end
        pass = pass && dead;
      end
    end
  end

  assign ended_now = a_end ? chain_end[chain_sel] : '0;
  assign tgt = chain_tgt[chain_sel];
  assign tgt_live = chain_live[chain_sel];

  // REASONS AND CREDIT BASE
  // The last grant ended here that starts a turn passes its own credit on. Withdrawn
  // grants pass nothing, so the credit before them goes through.
  always_comb begin
    logic zero_prev;
    zero_prev  = zero_first;
    base_found = 1'b0;
    base_idx   = '0;
    for (int unsigned k = 0; k < SLOTS; k++) chain_reason[k] = GRANT_EMPTY;
    for (int unsigned d = 1; d < SLOTS; d++) begin
      logic [IDX_W-1:0] k;
      logic zero;
      k = IDX_W'(act + PTR_W'(d));
      zero = (cont[k] || gone[k]) ? zero_prev : own_desc_zero[k];
      zero_prev = zero;
      if (gone[k]) chain_reason[k] = GRANT_WITHDRAWN;
      else if (stop[k]) chain_reason[k] = stop_reason[k];
      else if (!ne[k]) chain_reason[k] = GRANT_EMPTY;
      else if (zero) chain_reason[k] = GRANT_DESC;
      else chain_reason[k] = GRANT_CREDIT;
      if (ended_now[d] && !cont[k] && !gone[k]) begin
        base_found = 1'b1;
        base_idx   = k;
      end
    end
  end

endmodule
