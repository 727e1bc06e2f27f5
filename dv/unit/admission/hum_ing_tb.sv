// Receive ingress of the small build with its records in plain ports.
module hum_ing_tb
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = HUM_CFG_SMALL
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init_done,
    input  logic [       DATA_W-1:0] s_rx_tdata,
    input  logic [       KEEP_W-1:0] s_rx_tkeep,
    input  logic                     s_rx_tlast,
    input  logic                     s_rx_tuser,
    input  logic                     s_rx_tvalid,
    output logic                     s_rx_tready,
    input  logic [       PORT_W-1:0] s_rx_port,
    input  logic [CFG.functions-1:0] s_rx_bitmap,
    input  logic [      CLASS_W-1:0] s_rx_class,
    input  logic [        LEN_W-1:0] s_rx_len,
    output logic                     frm_valid,
    input  logic                     frm_ready,
    output logic [        LEN_W-1:0] frm_len,
    output logic [      NCELL_W-1:0] frm_ncells,
    input  logic                     dec_valid,
    input  logic                     dec_keep,
    output logic                     eop_valid,
    output logic [       CELL_W-1:0] eop_head,
    output logic [      NCELL_W-1:0] eop_written,
    output logic                     eop_drop,
    output logic                     wr_valid,
    input  logic                     wr_ready,
    output logic                     wr_sop,
    output logic [             31:0] wr_word,        // first word of the cell
    input  logic [       CELL_W-1:0] wr_ptr,
    output logic                     rcl_in_valid,
    input  logic                     rcl_in_ready,
    output logic [       CELL_W-1:0] rcl_head,
    output logic [      NCELL_W-1:0] rcl_ncells,
    output logic                     rsv_ret_valid,
    output logic [      NCELL_W-1:0] rsv_ret_cells,
    output logic                     err_valid
);

  rx_frame_t frm;
  rx_eop_t   eop;
  cb_wr_t    wr;
  cb_chain_t rcl_in;
  rx_event_t err;

  assign frm_len     = frm.len;
  assign frm_ncells  = frm.ncells;
  assign eop_head    = eop.head;
  assign eop_written = eop.written;
  assign eop_drop    = eop.drop;
  assign wr_sop      = wr.sop;
  assign wr_word     = wr.data[31:0];
  assign rcl_head    = rcl_in.head;
  assign rcl_ncells  = rcl_in.ncells;

  hum_rx_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_rx_tdata   (s_rx_tdata),
      .s_rx_tkeep   (s_rx_tkeep),
      .s_rx_tlast   (s_rx_tlast),
      .s_rx_tuser   (s_rx_tuser),
      .s_rx_tvalid  (s_rx_tvalid),
      .s_rx_tready  (s_rx_tready),
      .s_rx_port    (s_rx_port),
      .s_rx_bitmap  (s_rx_bitmap),
      .s_rx_class   (s_rx_class),
      .s_rx_len     (s_rx_len),
      .frm_valid    (frm_valid),
      .frm_ready    (frm_ready),
      .frm          (frm),
      .dec_valid    (dec_valid),
      .dec_keep     (dec_keep),
      .eop_valid    (eop_valid),
      .eop          (eop),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr           (wr),
      .wr_ptr       (wr_ptr),
      .rcl_in_valid (rcl_in_valid),
      .rcl_in_ready (rcl_in_ready),
      .rcl_in       (rcl_in),
      .rsv_ret_valid(rsv_ret_valid),
      .rsv_ret_cells(rsv_ret_cells),
      .err_valid    (err_valid),
      .err          (err)
  );

endmodule
