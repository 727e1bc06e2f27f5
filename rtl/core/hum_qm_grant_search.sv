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
    input logic       [SLOTS-1:0] act_hot,       // active slot, one-hot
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

  // Per-slot terms, by slot
  logic [SLOTS-1:0] inherit;  // takes the credit left ahead of it
  logic [SLOTS-1:0] dead_ok;  // ends when its credit is left
  logic [SLOTS-1:0] dead_spent;  // ends when its credit is spent
  logic [SLOTS-1:0] live_ok;  // can send when its credit is left

  // Ring positions behind the active grant, by distance
  logic [SLOTS-1:0] inherit_at;
  logic [SLOTS-1:0] own_ok_at;
  logic [SLOTS-1:0] dead_ok_at;
  logic [SLOTS-1:0] dead_spent_at;
  logic [SLOTS-1:0] live_ok_at;
  logic [SLOTS-1:0][PD_AW-1:0] ptr_at;
  logic [PD_AW-1:0] ptr_act;

  // Search results by value of the credit passed on, by distance
  logic [1:0][SLOTS-1:0] ok;
  logic [1:0][SLOTS-1:0] dead;
  logic [1:0][SLOTS-1:0] pass;  // every grant between the active one and this one ends
  logic [1:0][SLOTS-1:0] take;  // first grant that does not end and can send

  // PER-SLOT TERMS
  // The terms are formed before the rotation by the active pointer, so that only
  // the rotation and the search itself follow the pointer.
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      inherit[k]    = cont[k] || gone[k];
      dead_ok[k]    = occupied[k]
          && (gone[k] || (!hold[k] && (aborted[k] || (ready[k] && (stop[k] || !ne[k])))));
      dead_spent[k] = occupied[k] && (gone[k] || (!hold[k] && (aborted[k] || ready[k])));
      live_ok[k]    = ready[k] && !gone[k] && !hold[k] && !stop[k] && ne[k];
    end
  end

  // ROTATION
  always_comb begin
    ptr_act = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (act_hot[k]) ptr_act = ptr_act | ptr[k];
    end
    for (int unsigned d = 0; d < SLOTS; d++) begin
      inherit_at[d]    = 1'b0;
      own_ok_at[d]     = 1'b0;
      dead_ok_at[d]    = 1'b0;
      dead_spent_at[d] = 1'b0;
      live_ok_at[d]    = 1'b0;
      ptr_at[d]        = '0;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        logic [IDX_W-1:0] j;
        j = IDX_W'(k + d);
        if (act_hot[k]) begin
          inherit_at[d]    = inherit_at[d] | inherit[j];
          own_ok_at[d]     = own_ok_at[d] | own_ok[j];
          dead_ok_at[d]    = dead_ok_at[d] | dead_ok[j];
          dead_spent_at[d] = dead_spent_at[d] | dead_spent[j];
          live_ok_at[d]    = live_ok_at[d] | live_ok[j];
          ptr_at[d]        = ptr_at[d] | ptr[j];
        end
      end
    end
  end

  // SEARCH FOR BOTH CREDIT VALUES
  // A grant that inherits sees the credit of the last grant ahead of it that does
  // not, or the credit passed on by the active one. Each position takes that grant
  // directly, in a sum of products, rather than through a chain along the ring.
  // The PD pointer of a switch is selected along with the target, so that no
  // select by the target index follows the search on the read address path. With
  // no grant behind that can send, the active grant's pointer stands in.
  always_comb begin
    for (int unsigned x = 0; x < 2; x++) begin
      ok[x] = '0;
      dead[x] = '0;
      pass[x] = '0;
      take[x] = '0;
      for (int unsigned d = 1; d < SLOTS; d++) begin
        logic through;
        through = 1'b1;
        for (int j = int'(d); j >= 1; j--) begin
          if (!inherit_at[j] && own_ok_at[j] && through) ok[x][d] = 1'b1;
          through = through && inherit_at[j];
        end
        if ((x == 1) && through) ok[x][d] = 1'b1;
        dead[x][d] = ok[x][d] ? dead_ok_at[d] : dead_spent_at[d];
        pass[x][d] = 1'b1;
        for (int unsigned j = 1; j < d; j++) pass[x][d] = pass[x][d] && dead[x][j];
        take[x][d] = pass[x][d] && !dead[x][d] && live_ok_at[d] && ok[x][d];
      end

      chain_end[x] = pass[x] & dead[x];
      chain_live[x] = |take[x];
      chain_ptr[x] = chain_live[x] ? '0 : ptr_act;
      for (int unsigned d = 1; d < SLOTS; d++) begin
        if (take[x][d]) chain_ptr[x] = chain_ptr[x] | ptr_at[d];
      end

      chain_tgt[x] = act + PTR_W'(SLOTS);
      for (int d = SLOTS - 1; d >= 1; d--) begin
        if (pass[x][d] && !dead[x][d]) chain_tgt[x] = act + PTR_W'(d);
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
