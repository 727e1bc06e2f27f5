// Humidity-TM shared-buffer traffic manager.
module hum_top
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // RX INGRESS FROM MAC AND STEERING
    input  logic [      DATA_W-1:0] s_rx_tdata,
    input  logic [      KEEP_W-1:0] s_rx_tkeep,
    input  logic                    s_rx_tlast,
    input  logic                    s_rx_tuser,     // frame error, sampled with tlast
    input  logic                    s_rx_tvalid,
    output logic                    s_rx_tready,
    input  logic [      PORT_W-1:0] s_rx_port,      // sideband, sampled with the first beat
    input  logic [CFG.functions-1:0] s_rx_bitmap,
    input  logic [     CLASS_W-1:0] s_rx_class,
    input  logic [       LEN_W-1:0] s_rx_len,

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
    input logic                              rx_desc_valid,
    input logic [                FUNC_W-1:0] rx_desc_func,
    input logic [                       7:0] rx_desc_count,
    input logic [CFG.hosts-1:0]              pcie_cred_valid,
    input logic [CFG.hosts-1:0][        7:0] pcie_cred_cells,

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
    input  logic              s_txd_tuser,  // fetch error, sampled with tlast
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

  // UNITS NOT BUILT YET
  assign s_rx_tready   = 1'b0;
  assign m_host_tdata  = '0;
  assign m_host_tkeep  = '0;
  assign m_host_tlast  = '0;
  assign m_host_tvalid = '0;
  assign m_host_func   = '0;
  assign m_host_class  = '0;
  assign m_host_len    = '0;
  assign m_host_ecn    = '0;
  assign s_db_ready    = 1'b0;
  assign m_dbc_valid   = 1'b0;
  assign m_dbc_queue   = '0;
  assign m_fetch_valid = 1'b0;
  assign m_fetch_func  = '0;
  assign m_fetch_class = '0;
  assign m_fetch_len   = '0;
  assign m_fetch_handle = '0;
  assign s_txd_tready  = 1'b0;
  assign m_port_tdata  = '0;
  assign m_port_tkeep  = '0;
  assign m_port_tlast  = '0;
  assign m_port_tvalid = '0;
  assign m_port_func   = '0;
  assign m_port_class  = '0;
  assign m_port_len    = '0;
  assign xoff_req      = '0;
  assign prdata        = '0;
  assign pready        = 1'b1;
  assign pslverr       = psel;
  assign irq           = 1'b0;

endmodule
