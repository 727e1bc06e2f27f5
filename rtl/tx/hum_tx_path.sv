// Transmit traffic manager: doorbells and fetches in, frames out on the network ports.
module hum_tx_path
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::tx_cfg_t,
    parameter type db_t = hum_pkg::tx_db_t,
    parameter type fetch_t = hum_pkg::tx_fetch_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic init_done,    // every unit of the block is initialized
    output logic tx_init_done,

    // CONFIGURATION
    input  cfg_t                     cfg,
    input  cfg_t                     cfg_shadow,
    input  logic                     cfg_commit,
    input  logic                     commit_req,
    output logic                     fetch_commit_ack,
    output logic                     port_commit_ack,
    input  logic [CFG.functions-1:0] func_enable,
    input  logic [CFG.functions-1:0] func_stop,

    // DOORBELLS AND FETCHES
    input  logic                 s_db_valid,
    output logic                 s_db_ready,
    input  db_t                  s_db,
    output logic                 m_dbc_valid,
    output logic   [QUEUE_W-1:0] m_dbc_queue,
    output logic                 m_fetch_valid,
    input  logic                 m_fetch_ready,
    output fetch_t               m_fetch,

    // FETCHED DATA
    input  logic [DATA_W-1:0] s_txd_tdata,
    input  logic [KEEP_W-1:0] s_txd_tkeep,
    input  logic              s_txd_tlast,
    input  logic              s_txd_tuser,
    input  logic              s_txd_tvalid,
    output logic              s_txd_tready,

    // NETWORK PORTS
    output logic [CFG.ports-1:0][     DATA_W-1:0] m_port_tdata,
    output logic [CFG.ports-1:0][     KEEP_W-1:0] m_port_tkeep,
    output logic [CFG.ports-1:0]                  m_port_tlast,
    output logic [CFG.ports-1:0]                  m_port_tvalid,
    input  logic [CFG.ports-1:0]                  m_port_tready,
    output logic [CFG.ports-1:0][     FUNC_W-1:0] m_port_func,
    output logic [CFG.ports-1:0][    CLASS_W-1:0] m_port_class,
    output logic [CFG.ports-1:0][      LEN_W-1:0] m_port_len,
    input  logic [CFG.ports-1:0][CFG.classes-1:0] pause_rx,
    input  logic [CFG.ports-1:0]                  port_hold_next,  // statistics holds
    input  logic                                  drop_hold,

    // FUNCTION-LEVEL RESET
    input logic flush_valid,
    output logic flush_ready,
    input logic [QUEUE_W-1:0] flush_qid,
    output logic flush_done_valid,
    output logic [QUEUE_W-1:0] flush_done_qid,
    output logic [CFG.functions-1:0][CNT_W-1:0] func_used,
    output logic [CFG.functions-1:0] db_pending,
    output logic [CFG.functions-1:0] grant_unsent,  // port scheduler decisions not yet taken

    // EVENTS
    output logic [        1:0] err_valid,   // doorbell error, fetched frame error
    output logic [ FUNC_W-1:0] drop_func,   // fetched frame of err_valid[1]
    output logic [CLASS_W-1:0] drop_class,
    output logic [  LEN_W-1:0] drop_len,
    output logic               db_ovf,

    // QUEUE STATE FOR THE STATISTICS
    output logic [CFG.queues-1:0] tx_nonempty
);

  localparam hum_cfg_t RE = cfg_tx_view(CFG);
  localparam cb_cfg_t CB = cb_cfg_tx(CFG);
  localparam qm_cfg_t QM = qm_cfg_tx(CFG);
  localparam int unsigned CB_COUNT_W = $clog2(CB.cells + 1);

  // INITIALIZATION
  logic                 cb_init_done;
  logic                 qm_init_done;
  logic [CFG.ports-1:0] sched_init_done;

  // The port schedulers fill their charge tables after the sweep ends, which takes
  // longer in the large build. Frames fetched meanwhile wait in their queues, so
  // the ports need not hold off the block's other inputs.
  assign tx_init_done = cb_init_done && qm_init_done;

  // FETCH AND ACCOUNTS
  logic                                                           ofs_valid;
  logic                                                           ofs_ready;
  fetch_t                                                         ofs;
  logic                                                           ofs_void;
  logic                                                           fetched_valid;
  fetch_t                                                         fetched;
  logic                                                           rsv_valid;
  acct_copy_t                                                     rsv;
  logic           [   CFG.queues-1:0][      CNT_W-1:0]            queue_used;
  logic           [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] pc_used;
  logic           [        CNT_W-1:0]                             pool_used;
  logic           [              1:0]                             freed_valid;
  logic           [              1:0][     FUNC_W-1:0]            freed_func;
  logic           [CFG.functions-1:0]                             fetch_ok;
  logic           [CFG.functions-1:0]                             send_ok;
  logic           [CFG.functions-1:0]                             send_full;
  logic                                                           fetch_err_valid;
  logic           [       FUNC_W-1:0]                             fetch_err_func;
  logic           [      CLASS_W-1:0]                             fetch_err_class;
  logic                                                           ingress_err_valid;
  logic           [       FUNC_W-1:0]                             ingress_err_func;
  logic           [      CLASS_W-1:0]                             ingress_err_class;
  logic                                                           drop_valid;
  acct_copy_t                                                     drop;
  logic           [    CFG.ports-1:0]                             sched_commit_ack;

  // CELL BUFFER
  logic           [   CB_COUNT_W-1:0]                             cb_avail;
  logic                                                           cb_rsv_valid;
  logic           [      NCELL_W-1:0]                             cb_rsv_cells;
  logic                                                           rsv_ret_valid;
  logic           [      NCELL_W-1:0]                             rsv_ret_cells;
  logic                                                           wr_valid;
  logic                                                           wr_ready;
  cb_wr_t                                                         wr;
  logic           [       CELL_W-1:0]                             wr_ptr;
  logic                                                           rcl_in_valid;
  logic                                                           rcl_in_ready;
  cb_chain_t                                                      rcl_in;
  logic                                                           walk_valid;
  logic                                                           walk_ready;
  cb_walk_t                                                       walk;
  logic                                                           walk_rsp_valid;
  cb_walk_rsp_t                                                   walk_rsp;
  logic                                                           rd_valid;
  logic                                                           rd_ready;
  cb_rd_t                                                         rd;
  logic                                                           rd_rsp_valid;
  cb_rd_rsp_t                                                     rd_rsp;
  logic                                                           copy_valid;
  logic                                                           copy_ready;
  cb_copy_t                                                       copy;
  logic                                                           copy_rsp_valid;
  logic                                                           copy_rsp_last;
  logic                                                           copy_rsp_hr;
  logic                                                           adm_end_ready;
  logic                                                           pcie_refund_valid;
  logic           [       HOST_W-1:0]                             pcie_refund_host;
  logic           [      NCELL_W-1:0]                             pcie_refund_cells;
  logic                                                           rcl_rd_valid;
  logic                                                           rcl_rd_ready;
  cb_chain_t                                                      rcl_rd;
  logic                                                           rcl_rd_held;
  logic                                                           rcl_held_done;
  logic           [   CB_COUNT_W-1:0]                             cb_free_cells;
  logic           [   CB_COUNT_W-1:0]                             cb_reserved_cells;
  logic           [   CB_COUNT_W-1:0]                             cb_reclaim_backlog;

  // QUEUE MANAGER
  logic           [         PD_W-1:0]                             pd_avail;
  logic                                                           enq_valid;
  logic                                                           enq_ready;
  qm_enq_t                                                        enq;
  logic           [    QM.queues-1:0]                             q_nonempty;
  logic           [    CFG.ports-1:0]                             grant_valid;
  logic           [    CFG.ports-1:0]                             grant_ready;
  qm_grant_t      [    CFG.ports-1:0]                             grant;
  logic           [    CFG.ports-1:0]                             done_valid;
  qm_grant_done_t [    CFG.ports-1:0]                             done;
  logic           [    CFG.ports-1:0][     PCIE_W-1:0]            pcie_credit;
  logic           [    CFG.ports-1:0]                             pcie_take_valid;
  logic           [    CFG.ports-1:0][    NCELL_W-1:0]            pcie_take_cells;
  logic                                                           deq_valid;
  logic                                                           deq_ready;
  qm_deq_t                                                        deq;
  logic           [    CFG.ports-1:0]                             slot_free;
  logic                                                           flush_room;

  // READ SIDE
  logic                                                           rel_valid;
  acct_copy_t                                                     rel;
  logic                                                           hr_rel_valid;
  acct_hr_t                                                       hr_rel;
  logic           [    CFG.ports-1:0]                             egress_valid;
  rx_beat_t                                                       egress_beat;
  logic           [    CFG.ports-1:0]                             egress_pop;
  logic           [    CFG.ports-1:0]                             egress_frame_end;
  logic           [    CFG.ports-1:0]                             port_ecn;
  fetch_t                                                         tok_drop;
  logic                                                           tok_drop_valid;
  logic           [       FUNC_W-1:0]                             tok_drop_func;
  logic           [        LEN_W-1:0]                             tok_drop_len;
  logic                                                           deq_send;

  // FETCH SCHEDULER
  hum_tx_fetch_sched #(
      .CFG    (CFG),
      .db_t   (db_t),
      .fetch_t(fetch_t),
      .copy_t (acct_copy_t),
      .cfg_t  (cfg_t)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .cfg          (cfg),
      .cfg_commit   (cfg_commit),
      .commit_req   (commit_req),
      .commit_ack   (fetch_commit_ack),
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
      .err_valid    (fetch_err_valid),
      .err_func     (fetch_err_func),
      .err_class    (fetch_err_class)
  );

  // ACCOUNTS
  hum_tx_acct #(
      .CFG   (CFG),
      .copy_t(acct_copy_t)
  ) u_acct (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsv_valid  (rsv_valid),
      .rsv        (rsv),
      .rel_valid  (rel_valid),
      .rel        (rel),
      .drop_valid (drop_valid),
      .drop       (drop),
      .freed_valid(freed_valid),
      .freed_func (freed_func),
      .func_used  (func_used),
      .queue_used (queue_used),
      .pc_used    (pc_used),
      .pool_used  (pool_used)
  );

  // INGRESS
  hum_tx_ingress #(
      .CFG    (CFG),
      .fetch_t(fetch_t)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .hold          (drop_hold),
      .ofs_valid     (ofs_valid),
      .ofs_ready     (ofs_ready),
      .ofs           (ofs),
      .ofs_void      (ofs_void),
      .s_txd_tdata   (s_txd_tdata),
      .s_txd_tkeep   (s_txd_tkeep),
      .s_txd_tlast   (s_txd_tlast),
      .s_txd_tuser   (s_txd_tuser),
      .s_txd_tvalid  (s_txd_tvalid),
      .s_txd_tready  (s_txd_tready),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr            (wr),
      .wr_ptr        (wr_ptr),
      .rcl_in_valid  (rcl_in_valid),
      .rcl_in_ready  (rcl_in_ready),
      .rcl_in        (rcl_in),
      .rsv_ret_valid (rsv_ret_valid),
      .rsv_ret_cells (rsv_ret_cells),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq           (enq),
      .flr           (func_stop),
      .drop_valid    (drop_valid),
      .drop          (drop),
      .tok_drop_valid(tok_drop_valid),
      .tok_drop_func (tok_drop_func),
      .tok_drop_len  (tok_drop_len),
      .err_valid     (ingress_err_valid),
      .err_func      (ingress_err_func),
      .err_class     (ingress_err_class)
  );

  assign err_valid  = {ingress_err_valid, fetch_err_valid};
  assign drop_func  = ingress_err_func;
  assign drop_class = ingress_err_class;
  assign drop_len   = tok_drop_len;

  // TOKEN BUCKETS
  always_comb begin
    tok_drop      = '0;
    tok_drop.func = tok_drop_func;
    tok_drop.len  = tok_drop_len;
  end

  assign deq_send = deq_valid && deq_ready;

  hum_tx_tokens #(
      .CFG    (CFG),
      .fetch_t(fetch_t)
  ) u_tokens (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .flr        (func_stop),
      .deq_valid  (deq_send),
      .deq        (deq),
      .fetch_valid(fetched_valid),
      .fetch      (fetched),
      .drop_valid (tok_drop_valid),
      .drop       (tok_drop),
      .send_ok    (send_ok),
      .send_full  (send_full),
      .fetch_ok   (fetch_ok)
  );

  // CELL BUFFER
  hum_cell_buffer #(
      .CB(CB)
  ) u_cell_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (cb_init_done),
      .cb_avail          (cb_avail),
      .rsv_valid         (cb_rsv_valid),
      .rsv_cells         (cb_rsv_cells),
      .rsv_ret_valid     (rsv_ret_valid),
      .rsv_ret_cells     (rsv_ret_cells),
      .wr_valid          (wr_valid),
      .wr_ready          (wr_ready),
      .wr                (wr),
      .wr_ptr            (wr_ptr),
      .walk_valid        (walk_valid),
      .walk_ready        (walk_ready),
      .walk              (walk),
      .walk_rsp_valid    (walk_rsp_valid),
      .walk_rsp          (walk_rsp),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd                (rd),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .copy_valid        (copy_valid),
      .copy_ready        (copy_ready),
      .copy              (copy),
      .copy_rsp_valid    (copy_rsp_valid),
      .copy_rsp_last     (copy_rsp_last),
      .copy_rsp_hr       (copy_rsp_hr),
      .rcl_in_valid      (rcl_in_valid),
      .rcl_in_ready      (rcl_in_ready),
      .rcl_in            (rcl_in),
      .rcl_rd_valid      (rcl_rd_valid),
      .rcl_rd_ready      (rcl_rd_ready),
      .rcl_rd            (rcl_rd),
      .rcl_rd_held       (rcl_rd_held),
      .rcl_held_done     (rcl_held_done),
      .free_cells        (cb_free_cells),
      .reserved_cells    (cb_reserved_cells),
      .reclaim_backlog   (cb_reclaim_backlog),
      /* verilator lint_off PINCONNECTEMPTY */
      .rcl_last_held_done(),
      .reclaim_held      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // PORT CELL BUDGET
  // Each port takes the queue manager's PCIe credit input as a budget of two
  // maximum frames. A committed frame's cells stay charged until its last beat leaves
  // the port, so after pause_rx rises at most 18,432 bytes of the class still start.
  // The slot count alone would let 16 jumbo frames wait behind a pause.
  localparam int unsigned PORT_BUDGET = 2 * MAX_FRAME_CELLS;
  localparam int unsigned BUDGET_W = $clog2(PORT_BUDGET + 1);

  logic [CFG.ports-1:0][BUDGET_W-1:0] budget_charged;
  logic [CFG.ports-1:0][ NCELL_W-1:0] budget_last_take;
  logic [CFG.ports-1:0][ NCELL_W-1:0] budget_end_cells;
  logic [CFG.ports-1:0][ NCELL_W-1:0] budget_refund_cells;

  // Each frame returns its own cells, taken from the length on the port as its last
  // beat leaves, or from the refund of a frame that the read engine discarded. The
  // slots cannot be used, because a discarded frame's slot can return before an
  // earlier frame has left.
  for (genvar p = 0; p < CFG.ports; p++) begin : g_budget
    assign budget_end_cells[p] = egress_frame_end[p] ? cells_of_len(m_port_len[p]) : '0;
    assign budget_refund_cells[p] =
        (pcie_refund_valid && (32'(pcie_refund_host) == p)) ? pcie_refund_cells : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        budget_charged[p]   <= '0;
        budget_last_take[p] <= '0;
      end else begin
        budget_charged[p] <= budget_charged[p] +
            (pcie_take_valid[p] ? BUDGET_W'(pcie_take_cells[p]) : '0) -
            BUDGET_W'(budget_end_cells[p]) - BUDGET_W'(budget_refund_cells[p]);
        budget_last_take[p] <= pcie_take_valid[p] ? pcie_take_cells[p] : '0;
      end
    end

    // The queue manager takes off the previous cycle's take itself.
    assign pcie_credit[p] = PCIE_W'(PORT_BUDGET) - PCIE_W'(budget_charged[p]) +
        PCIE_W'(budget_last_take[p]);
  end

  // QUEUE MANAGER
  assign tx_nonempty = q_nonempty;

  hum_queue_mgr #(
      .QM(QM)
  ) u_queue_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (qm_init_done),
      .pd_avail        (pd_avail),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .q_nonempty      (q_nonempty),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .done_valid      (done_valid),
      .done            (done),
      .withdraw_turns  ('0),
      .pause           (pause_rx),
      .func_stop       (func_stop),
      .pcie_credit     (pcie_credit),
      .pcie_take_valid (pcie_take_valid),
      .pcie_take_cells (pcie_take_cells),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq             (deq),
      .slot_free       (slot_free),
      .flush_room      (flush_room),
      .flush_valid     (flush_valid),
      .flush_ready     (flush_ready),
      .flush_qid       (flush_qid),
      .flush_yield     (1'b0),
      .flush_done_valid(flush_done_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .flush_done_more (),
      /* verilator lint_on PINCONNECTEMPTY */
      .flush_done_qid  (flush_done_qid)
  );

  // READ ENGINE
  hum_read_engine #(
      .CFG(RE)
  ) u_read_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .deq_valid         (deq_valid),
      .deq_ready         (deq_ready),
      .deq               (deq),
      .slot_free         (slot_free),
      .flush_room        (flush_room),
      .flr               (func_stop),
      .link_drop         ('0),
      .inflight_func     ('0),
      // Every TX frame holds its TX account until it leaves, so the FLR needs no
      // in-flight answer from the port contexts.
      /* verilator lint_off PINCONNECTEMPTY */
      .inflight_hit      (),
      /* verilator lint_on PINCONNECTEMPTY */
      // Port frames carry no headroom charge, and no watchdog judges the ports.
      /* verilator lint_off PINCONNECTEMPTY */
      .held_valid        (),
      .held_hr           (),
      .held_left         (),
      .held_head         (),
      .hr_entries        (),
      .stall_valid       (),
      .stall             (),
      .rel_stall_out     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .walk_valid        (walk_valid),
      .walk_ready        (walk_ready),
      .walk              (walk),
      .walk_rsp_valid    (walk_rsp_valid),
      .walk_rsp          (walk_rsp),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd                (rd),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .copy_valid        (copy_valid),
      .copy_ready        (copy_ready),
      .copy              (copy),
      .copy_rsp_valid    (copy_rsp_valid),
      .copy_rsp_last     (copy_rsp_last),
      .copy_rsp_hr       (copy_rsp_hr),
      .adm_end_valid     (1'b0),
      .adm_end_ready     (adm_end_ready),
      .adm_end           ('0),
      .adm_end_hr        ('0),
      .rcl_rd_valid      (rcl_rd_valid),
      .rcl_rd_ready      (rcl_rd_ready),
      .rcl_rd            (rcl_rd),
      .rcl_rd_held       (rcl_rd_held),
      .rcl_held_done     (rcl_held_done),
      .rcl_last_held_done(1'b0),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .hr_rel_valid      (hr_rel_valid),
      .hr_rel            (hr_rel),
      // TX fetches reserve their cells, so nothing waits on the cells in reclaim.
      /* verilator lint_off PINCONNECTEMPTY */
      .reclaim_cells     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pcie_refund_valid (pcie_refund_valid),
      .pcie_refund_host  (pcie_refund_host),
      .pcie_refund_cells (pcie_refund_cells),
      // No port link is judged, so nothing is discarded for a link.
      /* verilator lint_off PINCONNECTEMPTY */
      .link_discard_valid(),
      .link_discard_qid  (),
      .link_discard_len  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .egress_valid      (egress_valid),
      .egress_beat       (egress_beat),
      .egress_pop        (egress_pop),
      .egress_frame_end  (egress_frame_end)
  );

  // PORT SCHEDULERS AND LINKS
  logic [CFG.ports-1:0][CFG.functions-1:0] port_unsent;

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    hum_tx_port_sched #(
        .CFG(CFG)
    ) u_sched (
        .clk        (clk),
        .rst_n      (rst_n),
        .port_id    (PORT_W'(p)),
        .cfg        (cfg),
        .cfg_shadow (cfg_shadow),
        .cfg_commit (cfg_commit),
        .commit_req (commit_req),
        .commit_ack (sched_commit_ack[p]),
        .init_done  (sched_init_done[p]),
        .q_nonempty (q_nonempty),
        .func_on    (func_enable & ~func_stop),
        .send_ok    (send_ok),
        .send_full  (send_full),
        .flr        (func_stop),
        .pause_rx   (pause_rx[p]),
        .grant_valid(grant_valid[p]),
        .grant_ready(grant_ready[p]),
        .grant      (grant[p]),
        .done_valid (done_valid[p]),
        .done       (done[p]),
        .unsent     (port_unsent[p])
    );

    // The read engine sees a beat leave from the link handshake, so that tready
    // reaches no output of the adapter.
    assign egress_pop[p]       = m_port_tvalid[p] && m_port_tready[p];
    assign egress_frame_end[p] = egress_pop[p] && m_port_tlast[p];

    hum_egress #(
        .CFG(RE)
    ) u_egress (
        .clk       (clk),
        .rst_n     (rst_n),
        .beat_valid(egress_valid[p]),
        .beat      (egress_beat),
        .hold_next (port_hold_next[p]),
        .m_tdata   (m_port_tdata[p]),
        .m_tkeep   (m_port_tkeep[p]),
        .m_tlast   (m_port_tlast[p]),
        .m_tvalid  (m_port_tvalid[p]),
        .m_tready  (m_port_tready[p]),
        .m_func    (m_port_func[p]),
        .m_class   (m_port_class[p]),
        .m_len     (m_port_len[p]),
        .m_ecn     (port_ecn[p])
    );
  end

  assign port_commit_ack = &sched_commit_ack;

  always_comb begin
    grant_unsent = '0;
    for (int unsigned p = 0; p < CFG.ports; p++) grant_unsent = grant_unsent | port_unsent[p];
  end

  // UNUSED
  // Frames on TX are never replicated and never use headroom, so admission reports no
  // copy ends.
  logic unused;

  assign unused = ^{pd_avail, hr_rel_valid, hr_rel, adm_end_ready,
                    sched_init_done, port_ecn, fetch_err_func, fetch_err_class,
                    cb_free_cells, cb_reserved_cells, cb_reclaim_backlog};

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) deq_send |-> (deq.pd.copies <= COPY_W'(1)));
  assert property (@(posedge clk) disable iff (!rst_n) !hr_rel_valid);

  for (genvar p = 0; p < CFG.ports; p++) begin : g_budget_check
    a_budget_return :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(budget_end_cells[p]) + 32'(budget_refund_cells[p])) <= 32'(budget_charged[p]));

    a_budget_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(budget_charged[p]) <= PORT_BUDGET);
  end
`endif

endmodule
