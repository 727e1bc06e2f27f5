// Fetch scheduler and TX accounts of a two-port test build, with records in plain ports.
module hum_txf_tb
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = '{
        hosts: 2,
        ports: 2,
        funcs_per_host: 17,
        functions: 34,
        classes: 4,
        queues: 136,
        rx_cells: 4096,
        rx_banks: 8,
        tx_cells: 2048,
        tx_banks: 8,
        tag_w: 20,
        tag_frac: 4,
        skid_beats: 16,
        egress_frames: 16,
        default_headroom: 416,
        rep_entries: 512
    }
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // CONFIGURATION WRITES
    input logic cfg_we,
    input logic [2:0] cfg_field,  // 0 port, 1 quota, 2 cap shift, 3 (port, class) cap, 4 rate
    input logic [7:0] cfg_index,
    input logic [CNT_W-1:0] cfg_value,
    input logic cfg_commit,
    input logic commit_req,
    output logic commit_ack,

    input logic [CFG.functions-1:0] func_enable,
    input logic [CFG.functions-1:0] func_stop,
    input logic [CFG.functions-1:0] fetch_ok,

    input  logic                s_db_valid,
    output logic                s_db_ready,
    input  logic [  FUNC_W-1:0] s_db_func,
    input  logic [ CLASS_W-1:0] s_db_class,
    input  logic [   LEN_W-1:0] s_db_len,
    input  logic [HANDLE_W-1:0] s_db_handle,
    output logic                m_dbc_valid,
    output logic [ QUEUE_W-1:0] m_dbc_queue,

    output logic                m_fetch_valid,
    input  logic                m_fetch_ready,
    output logic [  FUNC_W-1:0] m_fetch_func,
    output logic [ CLASS_W-1:0] m_fetch_class,
    output logic [  PORT_W-1:0] m_fetch_port,
    output logic [   LEN_W-1:0] m_fetch_len,
    output logic [HANDLE_W-1:0] m_fetch_handle,
    output logic                ofs_valid,
    input  logic                ofs_ready,
    output logic [HANDLE_W-1:0] ofs_handle,
    output logic                ofs_void,
    output logic                fetched_valid,
    output logic [  FUNC_W-1:0] fetched_func,
    output logic [   LEN_W-1:0] fetched_len,

    output logic               rsv_valid,
    output logic [ FUNC_W-1:0] rsv_func,
    output logic [CLASS_W-1:0] rsv_class,
    output logic [ PORT_W-1:0] rsv_port,
    output logic [NCELL_W-1:0] rsv_cells,

    input logic               rel_valid,
    input logic [ FUNC_W-1:0] rel_func,
    input logic [CLASS_W-1:0] rel_class,
    input logic [ PORT_W-1:0] rel_port,
    input logic [NCELL_W-1:0] rel_cells,
    input logic               drop_valid,
    input logic [ FUNC_W-1:0] drop_func,
    input logic [CLASS_W-1:0] drop_class,
    input logic [ PORT_W-1:0] drop_port,
    input logic [NCELL_W-1:0] drop_cells,

    input  logic [  CNT_W-1:0] cb_avail,
    output logic               cb_rsv_valid,
    output logic [NCELL_W-1:0] cb_rsv_cells,

    output logic [        CFG.functions-1:0]            db_pending,
    output logic                                        db_ovf,
    output logic                                        err_valid,
    output logic [               FUNC_W-1:0]            err_func,
    output logic [              CLASS_W-1:0]            err_class,
    output logic [                CNT_W-1:0]            pool_used,
    output logic [        CFG.functions-1:0][CNT_W-1:0] func_used_flat,
    output logic [           CFG.queues-1:0][CNT_W-1:0] queue_used_flat,
    output logic [CFG.ports*CFG.classes-1:0][CNT_W-1:0] pc_used_flat
);

  tx_cfg_t                                                cfg;
  tx_db_t                                                 s_db;
  tx_fetch_t                                              m_fetch;
  tx_fetch_t                                              ofs;
  tx_fetch_t                                              fetched;
  acct_copy_t                                             rsv;
  acct_copy_t                                             rel;
  acct_copy_t                                             drop;
  logic       [          1:0]                             freed_valid;
  logic       [          1:0][     FUNC_W-1:0]            freed_func;
  logic       [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] pc_used;

  // CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (cfg_we) begin
      case (cfg_field)
        3'd0: cfg.func_port[cfg_index] <= PORT_W'(cfg_value);
        3'd1: cfg.func_quota[cfg_index] <= cfg_value;
        3'd2: cfg.cap_shift[cfg_index] <= CAP_SHIFT_W'(cfg_value);
        3'd3: cfg.pc_cap[cfg_index[3]][cfg_index[2:0]] <= cfg_value;
        default: cfg.func_rate[cfg_index] <= cfg_value;
      endcase
    end
  end

  assign s_db.func = s_db_func;
  assign s_db.tclass = s_db_class;
  assign s_db.len = s_db_len;
  assign s_db.handle = s_db_handle;

  assign m_fetch_func = m_fetch.func;
  assign m_fetch_class = m_fetch.tclass;
  assign m_fetch_port = m_fetch.port;
  assign m_fetch_len = m_fetch.len;
  assign m_fetch_handle = m_fetch.handle;
  assign ofs_handle = ofs.handle;
  assign fetched_func = fetched.func;
  assign fetched_len = fetched.len;

  assign rsv_func = rsv.func;
  assign rsv_class = rsv.tclass;
  assign rsv_port = rsv.port;
  assign rsv_cells = rsv.ncells;

  always_comb begin
    rel = '0;
    rel.func = rel_func;
    rel.tclass = rel_class;
    rel.port = rel_port;
    rel.ncells = rel_cells;
    drop = '0;
    drop.func = drop_func;
    drop.tclass = drop_class;
    drop.port = drop_port;
    drop.ncells = drop_cells;
  end

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < CFG.classes; c++) pc_used_flat[p*CFG.classes+c] = pc_used[p][c];
    end
  end

  hum_tx_fetch_sched #(
      .CFG(CFG)
  ) u_sched (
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
      .func_used    (func_used_flat),
      .queue_used   (queue_used_flat),
      .pc_used      (pc_used),
      .pool_used    (pool_used),
      .freed_valid  (freed_valid),
      .freed_func   (freed_func),
      .cb_avail     (cb_avail),
      .cb_rsv_valid (cb_rsv_valid),
      .cb_rsv_cells (cb_rsv_cells),
      .db_pending   (db_pending),
      .db_ovf       (db_ovf),
      .err_valid    (err_valid),
      .err_func     (err_func),
      .err_class    (err_class)
  );

  hum_tx_acct #(
      .CFG(CFG)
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
      .func_used  (func_used_flat),
      .queue_used (queue_used_flat),
      .pc_used    (pc_used),
      .pool_used  (pool_used)
  );

endmodule
