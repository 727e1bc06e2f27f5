// APB4 register block with shadowed receive and transmit configuration and global event counters.
module hum_csr
  import hum_pkg::*;
  import hum_csr_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    parameter type tx_config_t = hum_pkg::tx_cfg_t,
    parameter type event_t = hum_pkg::rx_event_t,
    parameter type req_t = hum_pkg::stat_req_t,
    parameter type rsp_t = hum_pkg::stat_rsp_t,
    localparam int unsigned COMMIT_ACKS = 8,  // consumers, unused ones tied high
    localparam int unsigned OVF_W = MAX_HOSTS + 1  // descriptors, then PCIe per host
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,    // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // STATISTICS WINDOW
    output logic stat_req_valid,
    output req_t stat_req,
    input  logic stat_rsp_valid,
    input  rsp_t stat_rsp,

    // CONFIGURATION
    output cfg_t                         cfg,
    output tx_config_t                   tx_cfg,
    output cfg_t                         cfg_shadow,
    output tx_config_t                   tx_cfg_shadow,
    output logic                         commit_req,
    input  logic       [COMMIT_ACKS-1:0] commit_ack,
    output logic                         cfg_commit,

    // EVENTS AND STATUS
    input  logic                   rx_ev_valid,
    input  event_t                 rx_ev,
    input  logic                   err_valid,
    input  logic   [          1:0] tx_err_valid,     // doorbell errors, fetched-frame errors
    input  logic                   db_ovf,
    input  logic                   wdog_enter,
    input  logic                   wdog_end,
    input  logic   [  QUEUE_W-1:0] wdog_last_qid,
    input  logic   [  QUEUE_W-1:0] wdog_drop_count,
    input  logic   [CFG.hosts-1:0] wdog_link_drop,
    input  logic                   init_done,
    input  logic   [    OVF_W-1:0] credit_ovf,
    output logic                   irq,

    // FUNCTION-LEVEL RESET
    output logic                     flr_start_valid,
    output logic [       FUNC_W-1:0] flr_start_func,
    input  logic [CFG.functions-1:0] flr_active,
    input  logic                     flr_done_valid,
    input  logic [       FUNC_W-1:0] flr_done_func
);

  // DECODE
  reg_e                                  sel;
  logic                                  write_ok;
  logic                                  read;
  logic       [  FUNC_W-1:0]             func_index;
  logic       [  FUNC_W-1:0]             tx_func_index;
  logic       [  HOST_W-1:0]             host_index;
  logic       [  PORT_W-1:0]             port_index;
  logic       [ CLASS_W-1:0]             class_index;
  logic       [         2:0]             count_index;
  logic       [  PORT_W-1:0]             cap_port_index;

  // REGISTER CONTENTS
  cfg_t                                  shadow;
  tx_config_t                            tx_shadow;
  logic                                  commit_fire;
  logic                                  commit_done;
  logic       [   INT_W-1:0]             int_status;
  logic       [   INT_W-1:0]             int_enable;
  logic       [COUNTERS-1:0][WORD_W-1:0] count_low;
  logic       [COUNTERS-1:0][WORD_W-1:0] count_high;
  logic                                  flr_ctrl_bad;
  logic       [  FUNC_W-1:0]             flr_func;
  logic                                  flr_done;
  logic       [  FUNC_W-1:0]             flr_last;

  hum_csr_decode #(
      .CFG        (CFG),
      .cfg_t      (cfg_t),
      .tx_config_t(tx_config_t),
      .req_t      (req_t),
      .rsp_t      (rsp_t)
  ) u_decode (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .stat_req_valid (stat_req_valid),
      .stat_req       (stat_req),
      .stat_rsp_valid (stat_rsp_valid),
      .stat_rsp       (stat_rsp),
      .sel            (sel),
      .write_ok       (write_ok),
      .read           (read),
      .func_index     (func_index),
      .tx_func_index  (tx_func_index),
      .host_index     (host_index),
      .port_index     (port_index),
      .class_index    (class_index),
      .count_index    (count_index),
      .cap_port_index (cap_port_index),
      .flr_ctrl_bad   (flr_ctrl_bad),
      .init_done      (init_done),
      .shadow         (shadow),
      .tx_shadow      (tx_shadow),
      .commit_pending (commit_req),
      .commit_done    (commit_done),
      .int_status     (int_status),
      .int_enable     (int_enable),
      .count_low      (count_low),
      .count_high     (count_high),
      .wdog_last_qid  (wdog_last_qid),
      .wdog_drop_count(wdog_drop_count),
      .wdog_link_drop (wdog_link_drop),
      .flr_func       (flr_func),
      .flr_done       (flr_done),
      .flr_last       (flr_last),
      .flr_active     (flr_active)
  );

  // SHADOW CONFIGURATION AND COMMIT
  hum_csr_shadow #(
      .CFG        (CFG),
      .cfg_t      (cfg_t),
      .tx_config_t(tx_config_t)
  ) u_shadow (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel           (sel),
      .write_ok      (write_ok),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .func_index    (func_index),
      .tx_func_index (tx_func_index),
      .host_index    (host_index),
      .port_index    (port_index),
      .class_index   (class_index),
      .cap_port_index(cap_port_index),
      .shadow        (shadow),
      .tx_shadow     (tx_shadow),
      .active        (cfg),
      .tx_active     (tx_cfg),
      .commit_req    (commit_req),
      .commit_ack    (commit_ack),
      .commit_fire   (commit_fire),
      .commit_done   (commit_done),
      .cfg_commit    (cfg_commit)
  );

  // Shadow copies, for consumers that prepare a commit ahead of it
  assign cfg_shadow    = shadow;
  assign tx_cfg_shadow = tx_shadow;

  // INTERRUPTS AND EVENT COUNTERS
  hum_csr_events #(
      .event_t(event_t)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .sel           (sel),
      .write_ok      (write_ok),
      .read          (read),
      .pwdata        (pwdata[15:0]),
      .pstrb         (pstrb[1:0]),
      .count_index   (count_index),
      .rx_ev_valid   (rx_ev_valid),
      .rx_ev         (rx_ev),
      .err_valid     (err_valid),
      .tx_err_valid  (tx_err_valid),
      .db_ovf        (db_ovf),
      .wdog_enter    (wdog_enter),
      .wdog_end      (wdog_end),
      .commit_fire   (commit_fire),
      .flr_done_valid(flr_done_valid),
      .credit_ovf    (credit_ovf),
      .int_status    (int_status),
      .int_enable    (int_enable),
      .irq           (irq),
      .count_low     (count_low),
      .count_high    (count_high)
  );

  // FUNCTION-LEVEL RESET
  hum_csr_flr #(
      .CFG(CFG)
  ) u_flr (
      .clk            (clk),
      .rst_n          (rst_n),
      .sel            (sel),
      .write_ok       (write_ok),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .ctrl_bad       (flr_ctrl_bad),
      .flr_func       (flr_func),
      .flr_done       (flr_done),
      .flr_last       (flr_last),
      .flr_start_valid(flr_start_valid),
      .flr_start_func (flr_start_func),
      .flr_active     (flr_active),
      .flr_done_valid (flr_done_valid),
      .flr_done_func  (flr_done_func)
  );

endmodule
