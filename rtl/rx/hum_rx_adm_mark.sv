// Admission stage 6: ECN marking, pending copies, frame records and events.
module hum_rx_adm_mark
  import hum_pkg::*;
  import hum_rx_adm_pkg::*;
#(
    parameter type slot_t = hum_rx_adm_pkg::adm_slot_t,
    parameter type dcsn_t = hum_rx_adm_pkg::adm_dcsn_t,
    parameter type pend_t = hum_rx_adm_pkg::adm_pend_t,
    parameter type frame_t = hum_rx_adm_pkg::adm_frame_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type ev_t = hum_pkg::rx_event_t,
    parameter type cfg_t = hum_pkg::rx_cfg_t
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the ECN fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,

    // STAGE 5
    input slot_t s5,
    input dcsn_t d5,
    /* verilator lint_on UNUSEDSIGNAL */

    // QUEUE DEPTH FROM THE ACCOUNTS
    input logic             acct_depth_valid,
    input logic [CNT_W-1:0] acct_depth,

    // COPIES AND FRAMES TOWARDS THEIR END
    output logic   pend_push,
    output pend_t  pend_in,
    output logic   rep_enq_push,
    output enq_t   rep_enq_in,
    output logic   rec_push,
    output frame_t rec_in,

    // EVENTS
    output logic rx_ev_valid,
    output ev_t  rx_ev
);

  // The last stage carries whole slots, of which only some fields are still read.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t s6;
  dcsn_t d6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  ecn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6 <= '0;
      d6 <= '0;
    end else begin
      s6 <= s5;
      d6 <= d5;
    end
  end

  // MARKING
  assign ecn = d6.admit && !d6.lossless && cfg.ecn_enable[s6.tclass] &&
      (acct_depth > cfg.ecn_thr[s6.tclass]);

  // PENDING COPIES
  assign pend_push = s6.valid && d6.admit && !s6.rep;
  assign pend_in = '{qid: s6.qid, pool: d6.pool, lossless: d6.lossless, ecn: ecn};

  assign rep_enq_push = s6.valid && d6.admit && s6.rep;

  always_comb begin
    rep_enq_in             = '0;
    rep_enq_in.qid         = s6.qid;
    rep_enq_in.pd.head     = s6.chain;
    rep_enq_in.pd.len      = s6.len;
    rep_enq_in.pd.port     = s6.port;
    rep_enq_in.pd.pool     = d6.pool;
    rep_enq_in.pd.hr_frame = d6.frame_hr;
    rep_enq_in.pd.ecn      = ecn;
    rep_enq_in.pd.lossless = d6.lossless;
    rep_enq_in.pd.copies   = s6.copies;
  end

  // FRAME RECORDS
  assign rec_push = s6.valid && d6.frame_kept;
  assign rec_in = '{
          port: s6.port,
          tclass: s6.tclass,
          len: s6.len,
          ncells: s6.ncells,
          hr: d6.frame_hr,
          rep: (s6.op == OP_ACCEPT)
      };

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ev_valid <= 1'b0;
    end else begin
      rx_ev_valid <= s6.valid && ((s6.op == OP_COPY) || ((s6.op == OP_ACCEPT) && !d6.keep));
    end
  end

  always_ff @(posedge clk) begin
    rx_ev.whole  <= (s6.op == OP_ACCEPT);
    rx_ev.count  <= (s6.op == OP_ACCEPT) ? s6.copies : COPY_W'(1);
    rx_ev.func   <= s6.func;
    rx_ev.tclass <= s6.tclass;
    rx_ev.port   <= s6.port;
    rx_ev.len    <= s6.len;
    if (d6.admit) rx_ev.kind <= ecn ? EV_MARK : EV_ADMIT;
    else if (d6.wdog) rx_ev.kind <= EV_DROP_WDOG;
    else if (d6.lossless && !d6.refused) rx_ev.kind <= EV_DROP_LOSSLESS;
    else rx_ev.kind <= EV_DROP_LOSSY;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_depth_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      acct_depth_valid == (s6.valid && (d6.admit || (s6.op == OP_RELEASE))));

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_push && rep_enq_push));
`endif

endmodule
