// Testbench harness that flattens the per-host and per-port buses of hum_top.
module hum_tb_top
  import hum_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    // rx tuser: error, port, bitmap, class, len from bit 0 up
    localparam int unsigned RX_USER_W = 1 + PORT_W + MAX_FUNCS + CLASS_W + LEN_W,
    // host tuser: func, class, len, ecn from bit 0 up
    localparam int unsigned HOST_USER_W = FUNC_W + CLASS_W + LEN_W + 1,
    // port tuser: func, class, len from bit 0 up
    localparam int unsigned PORT_USER_W = FUNC_W + CLASS_W + LEN_W
) (
    input logic clk,
    input logic rst_n,

    // RX INGRESS, SIDEBAND PACKED INTO TUSER
    input  logic [   DATA_W-1:0] s_rx_tdata,
    input  logic [   KEEP_W-1:0] s_rx_tkeep,
    input  logic                 s_rx_tlast,
    input  logic [RX_USER_W-1:0] s_rx_tuser,
    input  logic                 s_rx_tvalid,
    output logic                 s_rx_tready,

    // RX HOST LINKS
    output logic [     DATA_W-1:0] m_host0_tdata,
    output logic [     KEEP_W-1:0] m_host0_tkeep,
    output logic                   m_host0_tlast,
    output logic [HOST_USER_W-1:0] m_host0_tuser,
    output logic                   m_host0_tvalid,
    input  logic                   m_host0_tready,
    output logic [     DATA_W-1:0] m_host1_tdata,
    output logic [     KEEP_W-1:0] m_host1_tkeep,
    output logic                   m_host1_tlast,
    output logic [HOST_USER_W-1:0] m_host1_tuser,
    output logic                   m_host1_tvalid,
    input  logic                   m_host1_tready,
    output logic [     DATA_W-1:0] m_host2_tdata,
    output logic [     KEEP_W-1:0] m_host2_tkeep,
    output logic                   m_host2_tlast,
    output logic [HOST_USER_W-1:0] m_host2_tuser,
    output logic                   m_host2_tvalid,
    input  logic                   m_host2_tready,
    output logic [     DATA_W-1:0] m_host3_tdata,
    output logic [     KEEP_W-1:0] m_host3_tkeep,
    output logic                   m_host3_tlast,
    output logic [HOST_USER_W-1:0] m_host3_tuser,
    output logic                   m_host3_tvalid,
    input  logic                   m_host3_tready,

    // RX CREDIT RETURNS
    input logic                      rx_desc_valid,
    input logic [   FUNC_W-1:0]      rx_desc_func,
    input logic [          7:0]      rx_desc_count,
    input logic [MAX_HOSTS-1:0]      pcie_cred_valid,
    input logic [MAX_HOSTS-1:0][7:0] pcie_cred_cells,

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
    input  logic              s_txd_tuser,
    input  logic              s_txd_tvalid,
    output logic              s_txd_tready,

    // TX NETWORK PORTS
    output logic [     DATA_W-1:0] m_port0_tdata,
    output logic [     KEEP_W-1:0] m_port0_tkeep,
    output logic                   m_port0_tlast,
    output logic [PORT_USER_W-1:0] m_port0_tuser,
    output logic                   m_port0_tvalid,
    input  logic                   m_port0_tready,
    output logic [     DATA_W-1:0] m_port1_tdata,
    output logic [     KEEP_W-1:0] m_port1_tkeep,
    output logic                   m_port1_tlast,
    output logic [PORT_USER_W-1:0] m_port1_tuser,
    output logic                   m_port1_tvalid,
    input  logic                   m_port1_tready,

    // PRIORITY FLOW CONTROL
    output logic [MAX_PORTS-1:0][MAX_CLASSES-1:0] xoff_req,
    input  logic [MAX_PORTS-1:0][MAX_CLASSES-1:0] pause_rx,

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

  localparam hum_cfg_t CFG = SMALL ? HUM_CFG_SMALL : HUM_CFG_LARGE;
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned PORTS = CFG.ports;

  // INPUTS HELD FROM THE FALLING EDGE
  // The testbench drives every input just after a rising edge, and the design samples it at
  // the next one. The harness copies the inputs at the falling edge between, so the design
  // sees the same value at the same edge. Verilator reevaluates the logic that depends
  // combinationally on a top-level input at every evaluation of the model, and cocotb asks
  // for several of those per cycle. Behind these copies that logic runs once per cycle. rst_n
  // is passed straight through, because it is asserted asynchronously.
  logic [       DATA_W-1:0] lat_rx_tdata;
  logic [       KEEP_W-1:0] lat_rx_tkeep;
  logic                     lat_rx_tlast;
  logic [    RX_USER_W-1:0] lat_rx_tuser;
  logic                     lat_rx_tvalid;
  logic [    MAX_HOSTS-1:0] lat_host_tready;
  logic                     lat_rx_desc_valid;
  logic [       FUNC_W-1:0] lat_rx_desc_func;
  logic [              7:0] lat_rx_desc_count;
  logic [    MAX_HOSTS-1:0] lat_pcie_cred_valid;
  logic [MAX_HOSTS-1:0][7:0] lat_pcie_cred_cells;
  logic                     lat_db_valid;
  logic [       FUNC_W-1:0] lat_db_func;
  logic [      CLASS_W-1:0] lat_db_class;
  logic [        LEN_W-1:0] lat_db_len;
  logic [     HANDLE_W-1:0] lat_db_handle;
  logic                     lat_fetch_ready;
  logic [       DATA_W-1:0] lat_txd_tdata;
  logic [       KEEP_W-1:0] lat_txd_tkeep;
  logic                     lat_txd_tlast;
  logic                     lat_txd_tuser;
  logic                     lat_txd_tvalid;
  logic [    MAX_PORTS-1:0] lat_port_tready;
  logic [MAX_PORTS-1:0][MAX_CLASSES-1:0] lat_pause_rx;
  logic [   APB_ADDR_W-1:0] lat_paddr;
  logic                     lat_psel;
  logic                     lat_penable;
  logic                     lat_pwrite;
  logic [             31:0] lat_pwdata;
  logic [              3:0] lat_pstrb;
  logic [              2:0] lat_pprot;

  // Zero until the first falling edge, while rst_n holds the design in reset.
  initial begin
    lat_rx_tdata = '0;
    lat_rx_tkeep = '0;
    lat_rx_tlast = 1'b0;
    lat_rx_tuser = '0;
    lat_rx_tvalid = 1'b0;
    lat_host_tready = '0;
    lat_rx_desc_valid = 1'b0;
    lat_rx_desc_func = '0;
    lat_rx_desc_count = '0;
    lat_pcie_cred_valid = '0;
    lat_pcie_cred_cells = '0;
    lat_db_valid = 1'b0;
    lat_db_func = '0;
    lat_db_class = '0;
    lat_db_len = '0;
    lat_db_handle = '0;
    lat_fetch_ready = 1'b0;
    lat_txd_tdata = '0;
    lat_txd_tkeep = '0;
    lat_txd_tlast = 1'b0;
    lat_txd_tuser = 1'b0;
    lat_txd_tvalid = 1'b0;
    lat_port_tready = '0;
    lat_pause_rx = '0;
    lat_paddr = '0;
    lat_psel = 1'b0;
    lat_penable = 1'b0;
    lat_pwrite = 1'b0;
    lat_pwdata = '0;
    lat_pstrb = '0;
    lat_pprot = '0;
  end

  always @(negedge clk) begin
    lat_rx_tdata <= s_rx_tdata;
    lat_rx_tkeep <= s_rx_tkeep;
    lat_rx_tlast <= s_rx_tlast;
    lat_rx_tuser <= s_rx_tuser;
    lat_rx_tvalid <= s_rx_tvalid;
    lat_host_tready <= {m_host3_tready, m_host2_tready, m_host1_tready, m_host0_tready};
    lat_rx_desc_valid <= rx_desc_valid;
    lat_rx_desc_func <= rx_desc_func;
    lat_rx_desc_count <= rx_desc_count;
    lat_pcie_cred_valid <= pcie_cred_valid;
    lat_pcie_cred_cells <= pcie_cred_cells;
    lat_db_valid <= s_db_valid;
    lat_db_func <= s_db_func;
    lat_db_class <= s_db_class;
    lat_db_len <= s_db_len;
    lat_db_handle <= s_db_handle;
    lat_fetch_ready <= m_fetch_ready;
    lat_txd_tdata <= s_txd_tdata;
    lat_txd_tkeep <= s_txd_tkeep;
    lat_txd_tlast <= s_txd_tlast;
    lat_txd_tuser <= s_txd_tuser;
    lat_txd_tvalid <= s_txd_tvalid;
    lat_port_tready <= {m_port1_tready, m_port0_tready};
    lat_pause_rx <= pause_rx;
    lat_paddr <= paddr;
    lat_psel <= psel;
    lat_penable <= penable;
    lat_pwrite <= pwrite;
    lat_pwdata <= pwdata;
    lat_pstrb <= pstrb;
    lat_pprot <= pprot;
  end

  // SIDEBAND FIELDS
  localparam int unsigned RX_PORT_LSB = 1;
  localparam int unsigned RX_BITMAP_LSB = RX_PORT_LSB + PORT_W;
  localparam int unsigned RX_CLASS_LSB = RX_BITMAP_LSB + MAX_FUNCS;
  localparam int unsigned RX_LEN_LSB = RX_CLASS_LSB + CLASS_W;

  logic [HOSTS-1:0][DATA_W-1:0] host_tdata;
  logic [HOSTS-1:0][KEEP_W-1:0] host_tkeep;
  logic [HOSTS-1:0] host_tlast;
  logic [HOSTS-1:0] host_tvalid;
  logic [HOSTS-1:0] host_tready;
  logic [HOSTS-1:0][FUNC_W-1:0] host_func;
  logic [HOSTS-1:0][CLASS_W-1:0] host_class;
  logic [HOSTS-1:0][LEN_W-1:0] host_len;
  logic [HOSTS-1:0] host_ecn;

  logic [PORTS-1:0][DATA_W-1:0] port_tdata;
  logic [PORTS-1:0][KEEP_W-1:0] port_tkeep;
  logic [PORTS-1:0] port_tlast;
  logic [PORTS-1:0] port_tvalid;
  logic [PORTS-1:0] port_tready;
  logic [PORTS-1:0][FUNC_W-1:0] port_func;
  logic [PORTS-1:0][CLASS_W-1:0] port_class;
  logic [PORTS-1:0][LEN_W-1:0] port_len;

  logic [PORTS-1:0][CFG.classes-1:0] dut_xoff_req;
  logic [PORTS-1:0][CFG.classes-1:0] dut_pause_rx;
  logic [HOSTS-1:0] dut_pcie_cred_valid;
  logic [HOSTS-1:0][7:0] dut_pcie_cred_cells;

  // The gate-level run puts the synthesized netlist of the small build here, without parameters.
`ifdef HUM_GATE
  hum_top dut (
`else
  hum_top #(
      .CFG(CFG)
  ) dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .s_rx_tdata(lat_rx_tdata),
      .s_rx_tkeep(lat_rx_tkeep),
      .s_rx_tlast(lat_rx_tlast),
      .s_rx_tuser(lat_rx_tuser[0]),
      .s_rx_tvalid(lat_rx_tvalid),
      .s_rx_tready(s_rx_tready),
      .s_rx_port(lat_rx_tuser[RX_PORT_LSB+:PORT_W]),
      .s_rx_bitmap(lat_rx_tuser[RX_BITMAP_LSB+:CFG.functions]),
      .s_rx_class(lat_rx_tuser[RX_CLASS_LSB+:CLASS_W]),
      .s_rx_len(lat_rx_tuser[RX_LEN_LSB+:LEN_W]),
      .m_host_tdata(host_tdata),
      .m_host_tkeep(host_tkeep),
      .m_host_tlast(host_tlast),
      .m_host_tvalid(host_tvalid),
      .m_host_tready(host_tready),
      .m_host_func(host_func),
      .m_host_class(host_class),
      .m_host_len(host_len),
      .m_host_ecn(host_ecn),
      .rx_desc_valid(lat_rx_desc_valid),
      .rx_desc_func(lat_rx_desc_func),
      .rx_desc_count(lat_rx_desc_count),
      .pcie_cred_valid(dut_pcie_cred_valid),
      .pcie_cred_cells(dut_pcie_cred_cells),
      .s_db_valid(lat_db_valid),
      .s_db_ready(s_db_ready),
      .s_db_func(lat_db_func),
      .s_db_class(lat_db_class),
      .s_db_len(lat_db_len),
      .s_db_handle(lat_db_handle),
      .m_dbc_valid(m_dbc_valid),
      .m_dbc_queue(m_dbc_queue),
      .m_fetch_valid(m_fetch_valid),
      .m_fetch_ready(lat_fetch_ready),
      .m_fetch_func(m_fetch_func),
      .m_fetch_class(m_fetch_class),
      .m_fetch_len(m_fetch_len),
      .m_fetch_handle(m_fetch_handle),
      .s_txd_tdata(lat_txd_tdata),
      .s_txd_tkeep(lat_txd_tkeep),
      .s_txd_tlast(lat_txd_tlast),
      .s_txd_tuser(lat_txd_tuser),
      .s_txd_tvalid(lat_txd_tvalid),
      .s_txd_tready(s_txd_tready),
      .m_port_tdata(port_tdata),
      .m_port_tkeep(port_tkeep),
      .m_port_tlast(port_tlast),
      .m_port_tvalid(port_tvalid),
      .m_port_tready(port_tready),
      .m_port_func(port_func),
      .m_port_class(port_class),
      .m_port_len(port_len),
      .xoff_req(dut_xoff_req),
      .pause_rx(dut_pause_rx),
      .paddr(lat_paddr),
      .psel(lat_psel),
      .penable(lat_penable),
      .pwrite(lat_pwrite),
      .pwdata(lat_pwdata),
      .pstrb(lat_pstrb),
      .pprot(lat_pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // HOST LINKS
  logic [MAX_HOSTS-1:0][DATA_W-1:0] host_tdata_all;
  logic [MAX_HOSTS-1:0][KEEP_W-1:0] host_tkeep_all;
  logic [MAX_HOSTS-1:0] host_tlast_all;
  logic [MAX_HOSTS-1:0] host_tvalid_all;
  logic [MAX_HOSTS-1:0][HOST_USER_W-1:0] host_tuser_all;
  logic [MAX_HOSTS-1:0] host_tready_all;

  for (genvar h = 0; h < MAX_HOSTS; h++) begin : g_host
    if (h < HOSTS) begin : g_used
      assign host_tdata_all[h] = host_tdata[h];
      assign host_tkeep_all[h] = host_tkeep[h];
      assign host_tlast_all[h] = host_tlast[h];
      assign host_tvalid_all[h] = host_tvalid[h];
      assign host_tuser_all[h] = {host_ecn[h], host_len[h], host_class[h], host_func[h]};
      assign host_tready[h] = host_tready_all[h];
      assign dut_pcie_cred_valid[h] = lat_pcie_cred_valid[h];
      assign dut_pcie_cred_cells[h] = lat_pcie_cred_cells[h];
    end else begin : g_absent
      assign host_tdata_all[h]  = '0;
      assign host_tkeep_all[h]  = '0;
      assign host_tlast_all[h]  = 1'b0;
      assign host_tvalid_all[h] = 1'b0;
      assign host_tuser_all[h]  = '0;
    end
  end

  assign host_tready_all = lat_host_tready;

  assign m_host0_tdata   = host_tdata_all[0];
  assign m_host0_tkeep   = host_tkeep_all[0];
  assign m_host0_tlast   = host_tlast_all[0];
  assign m_host0_tuser   = host_tuser_all[0];
  assign m_host0_tvalid  = host_tvalid_all[0];
  assign m_host1_tdata   = host_tdata_all[1];
  assign m_host1_tkeep   = host_tkeep_all[1];
  assign m_host1_tlast   = host_tlast_all[1];
  assign m_host1_tuser   = host_tuser_all[1];
  assign m_host1_tvalid  = host_tvalid_all[1];
  assign m_host2_tdata   = host_tdata_all[2];
  assign m_host2_tkeep   = host_tkeep_all[2];
  assign m_host2_tlast   = host_tlast_all[2];
  assign m_host2_tuser   = host_tuser_all[2];
  assign m_host2_tvalid  = host_tvalid_all[2];
  assign m_host3_tdata   = host_tdata_all[3];
  assign m_host3_tkeep   = host_tkeep_all[3];
  assign m_host3_tlast   = host_tlast_all[3];
  assign m_host3_tuser   = host_tuser_all[3];
  assign m_host3_tvalid  = host_tvalid_all[3];

  // NETWORK PORTS
  logic [MAX_PORTS-1:0][DATA_W-1:0] port_tdata_all;
  logic [MAX_PORTS-1:0][KEEP_W-1:0] port_tkeep_all;
  logic [MAX_PORTS-1:0] port_tlast_all;
  logic [MAX_PORTS-1:0] port_tvalid_all;
  logic [MAX_PORTS-1:0][PORT_USER_W-1:0] port_tuser_all;
  logic [MAX_PORTS-1:0] port_tready_all;

  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
    if (p < PORTS) begin : g_used
      assign port_tdata_all[p] = port_tdata[p];
      assign port_tkeep_all[p] = port_tkeep[p];
      assign port_tlast_all[p] = port_tlast[p];
      assign port_tvalid_all[p] = port_tvalid[p];
      assign port_tuser_all[p] = {port_len[p], port_class[p], port_func[p]};
      assign port_tready[p] = port_tready_all[p];
      assign dut_pause_rx[p] = lat_pause_rx[p][CFG.classes-1:0];
    end else begin : g_absent
      assign port_tdata_all[p]  = '0;
      assign port_tkeep_all[p]  = '0;
      assign port_tlast_all[p]  = 1'b0;
      assign port_tvalid_all[p] = 1'b0;
      assign port_tuser_all[p]  = '0;
    end
  end

  assign port_tready_all = lat_port_tready;

  assign m_port0_tdata   = port_tdata_all[0];
  assign m_port0_tkeep   = port_tkeep_all[0];
  assign m_port0_tlast   = port_tlast_all[0];
  assign m_port0_tuser   = port_tuser_all[0];
  assign m_port0_tvalid  = port_tvalid_all[0];
  assign m_port1_tdata   = port_tdata_all[1];
  assign m_port1_tkeep   = port_tkeep_all[1];
  assign m_port1_tlast   = port_tlast_all[1];
  assign m_port1_tuser   = port_tuser_all[1];
  assign m_port1_tvalid  = port_tvalid_all[1];

  // PFC REQUESTS
  always_comb begin
    xoff_req = '0;
    for (int p = 0; p < PORTS; p++) begin
      xoff_req[p][CFG.classes-1:0] = dut_xoff_req[p];
    end
  end

endmodule
