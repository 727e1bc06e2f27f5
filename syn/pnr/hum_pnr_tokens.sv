// TX token buckets for layout, with only the configuration fields they read as ports.
module hum_pnr_tokens
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.functions
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION FIELDS
    input logic [   NF-1:0][CNT_W-1:0] func_rate,
    input logic [   NF-1:0][CNT_W-1:0] func_burst,
    input logic [CNT_W-1:0]            token_period,

    input logic [NF-1:0] flr,

    // DEQUEUES, FETCHES AND DROPS
    input logic                   deq_valid,
    input qm_deq_t                deq,
    input logic                   fetch_valid,
    input tx_fetch_t              fetch,
    input logic                   drop_valid,
    input logic      [FUNC_W-1:0] drop_func,
    input logic      [ LEN_W-1:0] drop_len,

    output logic [NF-1:0] send_ok,
    output logic [NF-1:0] send_full,
    output logic [NF-1:0] fetch_ok
);

  // Fields the unit does not read are tied off, so they get no pins. The
  // transmit path fills only the function and length of a dropped frame.
  tx_cfg_t   cfg;
  tx_fetch_t drop;

  always_comb begin
    cfg = '0;
    for (int unsigned f = 0; f < NF; f++) begin
      cfg.func_rate[f]  = func_rate[f];
      cfg.func_burst[f] = func_burst[f];
    end
    cfg.token_period = token_period;
    drop = '0;
    drop.func = drop_func;
    drop.len = drop_len;
  end

  hum_tx_tokens #(
      .CFG(CFG)
  ) u_tokens (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .flr        (flr),
      .deq_valid  (deq_valid),
      .deq        (deq),
      .fetch_valid(fetch_valid),
      .fetch      (fetch),
      .drop_valid (drop_valid),
      .drop       (drop),
      .send_ok    (send_ok),
      .send_full  (send_full),
      .fetch_ok   (fetch_ok)
  );

endmodule
