// Small build of the block: two hosts, one port, 32 VFs and four classes.
module hum_top_small
  import hum_pkg::*;
#(
    localparam hum_cfg_t CFG = HUM_CFG_SMALL
) (
    input logic clk,
    input logic rst_n,

    // RX INGRESS FROM MAC AND STEERING
    input  logic [       DATA_W-1:0] s_rx_tdata,
    input  logic [       KEEP_W-1:0] s_rx_tkeep,
    input  logic                     s_rx_tlast,
    input  logic                     s_rx_tuser,   // frame error, sampled with tlast
    input  logic                     s_rx_tvalid,
    output logic                     s_rx_tready,
    input  logic [       PORT_W-1:0] s_rx_port,    // sideband, sampled with the first beat
    input  logic [CFG.functions-1:0] s_rx_bitmap,
    input  logic [      CLASS_W-1:0] s_rx_class,
    input  logic [        LEN_W-1:0] s_rx_len,

    // RX HOST LINKS TO THE DMA ENGINE
    output logic [CFG.hosts-1:0][ DATA_W-1:0] m_host_tdata,
    output logic [CFG.hosts-1:0][ KEEP_W-1:0] m_host_tkeep,
    output logic [CFG.hosts-1:0]              m_host_tlast,
    output logic [CFG.hosts-1:0]              m_host_tvalid,
    input  logic [CFG.hosts-1:0]              m_host_tready,
    output logic [CFG.hosts-1:0][ FUNC_W-1:0] m_host_func,
    output logic [CFG.hosts-1:0][CLASS_W-1:0] m_host_class,
    output logic [CFG.hosts-1:0][  LEN_W-1:0] m_host_len,
    output logic [CFG.hosts-1:0]              m_host_ecn,

    // RX CREDIT RETURNS FROM THE DMA ENGINE
    input logic                      rx_desc_valid,
    input logic [   FUNC_W-1:0]      rx_desc_func,
    input logic [          7:0]      rx_desc_count,
    input logic [CFG.hosts-1:0]      pcie_cred_valid,
    input logic [CFG.hosts-1:0][7:0] pcie_cred_cells,

    // TX DOORBELLS AND FETCHES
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
    output logic [   LEN_W-1:0] m_fetch_len,
    output logic [HANDLE_W-1:0] m_fetch_handle,

    // TX FETCHED DATA
    input  logic [DATA_W-1:0] s_txd_tdata,
    input  logic [KEEP_W-1:0] s_txd_tkeep,
    input  logic              s_txd_tlast,
    input  logic              s_txd_tuser,   // fetch error, sampled with tlast
    input  logic              s_txd_tvalid,
    output logic              s_txd_tready,

    // TX NETWORK PORTS
    output logic [CFG.ports-1:0][ DATA_W-1:0] m_port_tdata,
    output logic [CFG.ports-1:0][ KEEP_W-1:0] m_port_tkeep,
    output logic [CFG.ports-1:0]              m_port_tlast,
    output logic [CFG.ports-1:0]              m_port_tvalid,
    input  logic [CFG.ports-1:0]              m_port_tready,
    output logic [CFG.ports-1:0][ FUNC_W-1:0] m_port_func,
    output logic [CFG.ports-1:0][CLASS_W-1:0] m_port_class,
    output logic [CFG.ports-1:0][  LEN_W-1:0] m_port_len,

    // PRIORITY FLOW CONTROL
    output logic [CFG.ports-1:0][CFG.classes-1:0] xoff_req,
    input  logic [CFG.ports-1:0][CFG.classes-1:0] pause_rx,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  hum_top #(
      .CFG(CFG)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_rx_tdata(s_rx_tdata),
      .s_rx_tkeep(s_rx_tkeep),
      .s_rx_tlast(s_rx_tlast),
      .s_rx_tuser(s_rx_tuser),
      .s_rx_tvalid(s_rx_tvalid),
      .s_rx_tready(s_rx_tready),
      .s_rx_port(s_rx_port),
      .s_rx_bitmap(s_rx_bitmap),
      .s_rx_class(s_rx_class),
      .s_rx_len(s_rx_len),
      .m_host_tdata(m_host_tdata),
      .m_host_tkeep(m_host_tkeep),
      .m_host_tlast(m_host_tlast),
      .m_host_tvalid(m_host_tvalid),
      .m_host_tready(m_host_tready),
      .m_host_func(m_host_func),
      .m_host_class(m_host_class),
      .m_host_len(m_host_len),
      .m_host_ecn(m_host_ecn),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_func(rx_desc_func),
      .rx_desc_count(rx_desc_count),
      .pcie_cred_valid(pcie_cred_valid),
      .pcie_cred_cells(pcie_cred_cells),
      .s_db_valid(s_db_valid),
      .s_db_ready(s_db_ready),
      .s_db_func(s_db_func),
      .s_db_class(s_db_class),
      .s_db_len(s_db_len),
      .s_db_handle(s_db_handle),
      .m_dbc_valid(m_dbc_valid),
      .m_dbc_queue(m_dbc_queue),
      .m_fetch_valid(m_fetch_valid),
      .m_fetch_ready(m_fetch_ready),
      .m_fetch_func(m_fetch_func),
      .m_fetch_class(m_fetch_class),
      .m_fetch_len(m_fetch_len),
      .m_fetch_handle(m_fetch_handle),
      .s_txd_tdata(s_txd_tdata),
      .s_txd_tkeep(s_txd_tkeep),
      .s_txd_tlast(s_txd_tlast),
      .s_txd_tuser(s_txd_tuser),
      .s_txd_tvalid(s_txd_tvalid),
      .s_txd_tready(s_txd_tready),
      .m_port_tdata(m_port_tdata),
      .m_port_tkeep(m_port_tkeep),
      .m_port_tlast(m_port_tlast),
      .m_port_tvalid(m_port_tvalid),
      .m_port_tready(m_port_tready),
      .m_port_func(m_port_func),
      .m_port_class(m_port_class),
      .m_port_len(m_port_len),
      .xoff_req(xoff_req),
      .pause_rx(pause_rx),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

endmodule
