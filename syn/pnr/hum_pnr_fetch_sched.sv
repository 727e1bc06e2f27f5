// TX fetch scheduler for layout, with only the configuration fields it reads as ports.
module hum_pnr_fetch_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NP = CFG.ports,
    localparam int unsigned CB_COUNT_W = $clog2(cb_cfg_tx(CFG).cells + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // CONFIGURATION FIELDS
    input  logic [NF-1:0][     PORT_W-1:0]            func_port,
    input  logic [NF-1:0][      CNT_W-1:0]            func_quota,
    input  logic [NF-1:0][      CNT_W-1:0]            func_rate,
    input  logic [NC-1:0][CAP_SHIFT_W-1:0]            cap_shift,
    input  logic [NP-1:0][         NC-1:0][CNT_W-1:0] pc_cap,
    input  logic                                      cfg_commit,
    input  logic                                      commit_req,
    output logic                                      commit_ack,
    input  logic [NF-1:0]                             func_enable,
    input  logic [NF-1:0]                             func_stop,
    input  logic [NF-1:0]                             fetch_ok,

    // DOORBELLS
    input  logic                 s_db_valid,
    output logic                 s_db_ready,
    input  tx_db_t               s_db,
    output logic                 m_dbc_valid,
    output logic   [QUEUE_W-1:0] m_dbc_queue,

    // FETCHES
    output logic      m_fetch_valid,
    input  logic      m_fetch_ready,
    output tx_fetch_t m_fetch,
    output logic      ofs_valid,
    input  logic      ofs_ready,
    output tx_fetch_t ofs,
    output logic      ofs_void,
    output logic      fetched_valid,
    output tx_fetch_t fetched,

    // ACCOUNTS
    output logic                                               rsv_valid,
    output acct_copy_t                                         rsv,
    input  logic       [        NF-1:0][ CNT_W-1:0]            func_used,
    input  logic       [CFG.queues-1:0][ CNT_W-1:0]            queue_used,
    input  logic       [        NP-1:0][    NC-1:0][CNT_W-1:0] pc_used,
    input  logic       [     CNT_W-1:0]                        pool_used,
    input  logic       [           1:0]                        freed_valid,
    input  logic       [           1:0][FUNC_W-1:0]            freed_func,

    // CELL BUFFER
    input  logic [CB_COUNT_W-1:0] cb_avail,
    output logic                  cb_rsv_valid,
    output logic [   NCELL_W-1:0] cb_rsv_cells,

    // STATUS
    output logic [NF-1:0] db_pending,
    output logic          db_ovf,
    output logic          err_valid
);

  // Fields the unit does not read are tied off, so they get no pins. The
  // buffer count is zero-extended in the transmit path, which reads neither
  // the function nor the class of an error.
  tx_cfg_t cfg;

  always_comb begin
    cfg = '0;
    for (int unsigned f = 0; f < NF; f++) begin
      cfg.func_port[f]  = func_port[f];
      cfg.func_quota[f] = func_quota[f];
      cfg.func_rate[f]  = func_rate[f];
    end
    for (int unsigned c = 0; c < NC; c++) begin
      cfg.cap_shift[c] = cap_shift[c];
      for (int unsigned p = 0; p < NP; p++) cfg.pc_cap[p][c] = pc_cap[p][c];
    end
  end

  hum_tx_fetch_sched #(
      .CFG(CFG)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .cfg          (cfg),
      .cfg_commit   (cfg_commit),
      .commit_req   (commit_req),
      .commit_ack   (commit_ack),
      .func_enable  (func_enable),
      .func_stop    (func_stop),
      .fetch_ok     (fetch_ok),
      .s_db_valid   (s_db_valid),
      .s_db_ready   (s_db_ready),
      .s_db         (s_db),
      .m_dbc_valid  (m_dbc_valid),
      .m_dbc_queue  (m_dbc_queue),
      .m_fetch_valid(m_fetch_valid),
      .m_fetch_ready(m_fetch_ready),
      .m_fetch      (m_fetch),
      .ofs_valid    (ofs_valid),
      .ofs_ready    (ofs_ready),
      .ofs          (ofs),
      .ofs_void     (ofs_void),
      .fetched_valid(fetched_valid),
      .fetched      (fetched),
      .rsv_valid    (rsv_valid),
      .rsv          (rsv),
      .func_used    (func_used),
      .queue_used   (queue_used),
      .pc_used      (pc_used),
      .pool_used    (pool_used),
      .freed_valid  (freed_valid),
      .freed_func   (freed_func),
      .cb_avail     (CNT_W'(cb_avail)),
      .cb_rsv_valid (cb_rsv_valid),
      .cb_rsv_cells (cb_rsv_cells),
      .db_pending   (db_pending),
      .db_ovf       (db_ovf),
      .err_valid    (err_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .err_func     (),
      .err_class    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
