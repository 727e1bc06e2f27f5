// Transmit ingress of the small build with its records in plain ports.
module hum_txi_tb
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = HUM_CFG_SMALL
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init_done,
    input  logic                     ofs_valid,
    output logic                     ofs_ready,
    input  logic [       FUNC_W-1:0] ofs_func,
    input  logic [      CLASS_W-1:0] ofs_class,
    input  logic [       PORT_W-1:0] ofs_port,
    input  logic [        LEN_W-1:0] ofs_len,
    input  logic                     ofs_void,
    input  logic [       DATA_W-1:0] s_txd_tdata,
    input  logic [       KEEP_W-1:0] s_txd_tkeep,
    input  logic                     s_txd_tlast,
    input  logic                     s_txd_tuser,
    input  logic                     s_txd_tvalid,
    output logic                     s_txd_tready,
    output logic                     wr_valid,
    input  logic                     wr_ready,
    output logic                     wr_sop,
    output logic [             31:0] wr_word,         // first word of the cell
    input  logic [       CELL_W-1:0] wr_ptr,
    input  logic [CFG.functions-1:0] flr,
    output logic                     rcl_in_valid,
    input  logic                     rcl_in_ready,
    output logic [       CELL_W-1:0] rcl_head,
    output logic [      NCELL_W-1:0] rcl_ncells,
    output logic                     rsv_ret_valid,
    output logic [      NCELL_W-1:0] rsv_ret_cells,
    output logic                     enq_valid,
    input  logic                     enq_ready,
    output logic [      QUEUE_W-1:0] enq_qid,
    output logic [       CELL_W-1:0] enq_head,
    output logic [        LEN_W-1:0] enq_len,
    output logic [       PORT_W-1:0] enq_port,
    output logic [       COPY_W-1:0] enq_copies,
    output logic                     drop_valid,
    output logic [       FUNC_W-1:0] drop_func,
    output logic [      CLASS_W-1:0] drop_class,
    output logic [       PORT_W-1:0] drop_port,
    output logic [      NCELL_W-1:0] drop_cells,
    output logic                     tok_drop_valid,
    output logic [       FUNC_W-1:0] tok_drop_func,
    output logic [        LEN_W-1:0] tok_drop_len,
    output logic                     err_valid,
    output logic [       FUNC_W-1:0] err_func,
    output logic [      CLASS_W-1:0] err_class,

    // A frame check driven on its own
    input  logic               fc_beat_valid,
    input  logic               fc_sop,
    input  logic               fc_last,
    input  logic [ KEEP_W-1:0] fc_keep,
    input  logic               fc_user,
    input  logic [NCELL_W-1:0] fc_ncells,
    input  logic [ KEEP_W-1:0] fc_last_keep,
    output logic               fc_write,
    output logic               fc_drop
);

  tx_fetch_t  ofs;
  cb_wr_t     wr;
  cb_chain_t  rcl_in;
  qm_enq_t    enq;
  acct_copy_t drop;

  always_comb begin
    ofs        = '0;
    ofs.func   = ofs_func;
    ofs.tclass = ofs_class;
    ofs.port   = ofs_port;
    ofs.len    = ofs_len;
  end

  assign wr_sop     = wr.sop;
  assign wr_word    = wr.data[31:0];
  assign rcl_head   = rcl_in.head;
  assign rcl_ncells = rcl_in.ncells;
  assign enq_qid    = enq.qid;
  assign enq_head   = enq.pd.head;
  assign enq_len    = enq.pd.len;
  assign enq_port   = enq.pd.port;
  assign enq_copies = enq.pd.copies;
  assign drop_func  = drop.func;
  assign drop_class = drop.tclass;
  assign drop_port  = drop.port;
  assign drop_cells = drop.ncells;

  hum_tx_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .hold          (1'b0),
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
      .flr           (flr),
      .drop_valid    (drop_valid),
      .drop          (drop),
      .tok_drop_valid(tok_drop_valid),
      .tok_drop_func (tok_drop_func),
      .tok_drop_len  (tok_drop_len),
      .err_valid     (err_valid),
      .err_func      (err_func),
      .err_class     (err_class)
  );

  hum_frame_check u_check_alone (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(fc_beat_valid),
      .sop       (fc_sop),
      .last      (fc_last),
      .keep      (fc_keep),
      .user      (fc_user),
      .ncells    (fc_ncells),
      .last_keep (fc_last_keep),
      .write     (fc_write),
      .drop      (fc_drop)
  );

endmodule
