// APB4 address decode, access checks, read data mux and statistics window of the register block.
module hum_csr_decode
  import hum_pkg::*;
  import hum_csr_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    parameter type tx_config_t = hum_pkg::tx_cfg_t,
    parameter type req_t = hum_pkg::stat_req_t,
    parameter type rsp_t = hum_pkg::stat_rsp_t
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
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // STATISTICS WINDOW
    output logic stat_req_valid,
    output req_t stat_req,
    input  logic stat_rsp_valid,
    input  rsp_t stat_rsp,

    // Decoded access
    output reg_e               sel,
    output logic               write_ok,        // write that takes effect this cycle
    output logic               read,            // first cycle of a read
    output logic [ FUNC_W-1:0] func_index,
    output logic [ FUNC_W-1:0] tx_func_index,
    output logic [ HOST_W-1:0] host_index,
    output logic [ PORT_W-1:0] port_index,
    output logic [CLASS_W-1:0] class_index,
    output logic [        2:0] count_index,
    output logic [ PORT_W-1:0] cap_port_index,
    input  logic               flr_ctrl_bad,    // FLR_CTRL write refused

    // Register contents
    input logic                                       init_done,
    input cfg_t                                       shadow,
    input tx_config_t                                 tx_shadow,
    input logic                                       commit_pending,
    input logic                                       commit_done,
    input logic       [        INT_W-1:0]             int_status,
    input logic       [        INT_W-1:0]             int_enable,
    input logic       [     COUNTERS-1:0][WORD_W-1:0] count_low,
    input logic       [     COUNTERS-1:0][WORD_W-1:0] count_high,
    input logic       [      QUEUE_W-1:0]             wdog_last_qid,
    input logic       [      QUEUE_W-1:0]             wdog_drop_count,
    input logic       [    CFG.hosts-1:0]             wdog_link_drop,
    input logic       [       FUNC_W-1:0]             flr_func,
    input logic                                       flr_done,         // FLR_CTRL.FUNC done
    input logic       [       FUNC_W-1:0]             flr_last,
    input logic       [CFG.functions-1:0]             flr_active
);

  localparam logic [31:0] ID_VALUE = 32'h4855_4D54;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned FLR_IDX_W = $clog2(CFG.functions);
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    7'd0, 9'(CFG.functions), 4'd0, 4'(CFG.classes), 4'(CFG.ports), 4'(CFG.hosts)
  };

  // ADDRESS DECODE
  logic [INDEX_W-1:0] func_index_wide;

  assign func_index_wide = paddr[11:2];
  assign func_index      = FUNC_W'(func_index_wide);
  assign tx_func_index   = paddr[11:3];
  assign cap_port_index  = paddr[5];
  assign host_index      = paddr[3:2];
  assign port_index      = paddr[6];
  assign count_index     = paddr[5:3];

  always_comb begin
    sel         = REG_NONE;
    class_index = paddr[4:2];
    unique case (paddr[15:12])
      4'h0: begin
        unique case (paddr[11:8])
          4'h0: begin
            unique case (paddr[7:2])
              6'h00:   sel = REG_ID;
              6'h01:   sel = REG_VERSION;
              6'h02:   sel = REG_BUILD;
              6'h04:   sel = REG_STATUS;
              6'h05:   sel = REG_INT_STATUS;
              6'h06:   sel = REG_INT_ENABLE;
              6'h07:   sel = REG_COMMIT;
              6'h08:   sel = REG_SHARED_SIZE;
              6'h0C, 6'h0D, 6'h0E, 6'h0F: begin
                if (32'(host_index) < CFG.hosts) sel = REG_HOST_QUOTA;
              end
              6'h10:   sel = REG_WDOG_TICK;
              6'h11:   sel = REG_WDOG_LIMIT;
              6'h12:   sel = REG_WDOG_RECOVERY;
              6'h13:   sel = REG_WDOG_STATUS;
              6'h14:   sel = REG_FLR_CTRL;
              6'h15:   sel = REG_FLR_STATUS;
              6'h16:   sel = REG_REP_LIMIT;
              6'h17:   sel = REG_REP_CELLS;
              6'h18:   sel = REG_TOKEN_PERIOD;
              default: sel = REG_NONE;
            endcase
          end
          4'h1: begin
            if (paddr[7:2] < 6'(2 * COUNTERS)) sel = paddr[2] ? REG_COUNT_HIGH : REG_COUNT_LOW;
          end
          4'h2: begin
            if (paddr[7:5] == 3'd0 && 32'(paddr[4:2]) < CFG.classes) sel = REG_CLASS;
          end
          4'h3: begin
            if (paddr[7:5] == 3'd0 && 32'(paddr[4:2]) < CFG.classes) sel = REG_TX_CLASS;
          end
          4'h6, 4'h7: sel = REG_STAT;
          4'h4: begin
            if (!paddr[7]) begin
              class_index = paddr[5:3];
              if (32'(port_index) < CFG.ports && 32'(paddr[5:3]) < CFG.classes) begin
                sel = paddr[2] ? REG_PC_THRESH : REG_PC_HEADROOM;
              end
            end else if (!paddr[6] && 32'(cap_port_index) < CFG.ports
                && 32'(paddr[4:2]) < CFG.classes) begin
              sel = REG_TX_PC_CAP;
            end
          end
          default: sel = REG_NONE;
        endcase
      end
      4'h1: begin
        if (32'(func_index_wide) < CFG.functions) sel = REG_FUNC;
      end
      4'h2: begin
        if (32'(tx_func_index) < CFG.functions) sel = paddr[2] ? REG_TX_RATE : REG_TX_FUNC;
      end
      default: sel = REG_NONE;
    endcase
  end

  // ACCESS PHASE
  // Every access completes in its second access cycle. Writes, read side effects
  // and the read data register all act at the end of the first.
  logic              pready_q;
  logic              pslverr_q;
  logic [WORD_W-1:0] prdata_q;
  logic              access;
  logic              write;
  logic              value_bad;
  logic              error;

  assign access = psel && penable && !pready_q;
  assign write  = access && pwrite;
  assign read   = access && !pwrite;

  always_comb begin
    value_bad = 1'b0;
    unique case (sel)
      REG_FUNC: begin
        value_bad = (pstrb[2] && pwdata[23:16] == 8'd0) || (pstrb[3] && pwdata[27:24] > ALPHA_MAX);
      end
      REG_CLASS: value_bad = pstrb[2] && pwdata[23:16] == 8'd0;
      REG_TX_CLASS: value_bad = pstrb[0] && pwdata[7:0] == 8'd0;
      REG_FLR_CTRL: value_bad = flr_ctrl_bad;
      REG_TX_FUNC: begin
        value_bad = (pstrb[2] && pwdata[23:16] == 8'd0) || (pstrb[3] && 32'(pwdata[24]) >= CFG.ports);
      end
      default: value_bad = 1'b0;
    endcase
  end

  always_comb begin
    unique case (sel)
      REG_NONE: error = 1'b1;
      REG_STAT: error = stat_rsp.err;
      REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_WDOG_STATUS, REG_COUNT_LOW, REG_COUNT_HIGH,
          REG_FLR_STATUS:
      error = pwrite;
      default: error = pwrite && value_bad;
    endcase
  end

  assign write_ok = write && !error;

  // READ DATA
  logic [WORD_W-1:0] read_word;
  logic [WORD_W-1:0] status_word;

  always_comb begin
    status_word                          = '0;
    status_word[STATUS_INIT_DONE]        = init_done;
    status_word[STATUS_COMMIT_PENDING]   = commit_pending;
    status_word[STATUS_COMMIT_DONE]      = commit_done;
    status_word[INT_DESC_OVF]            = int_status[INT_DESC_OVF];
    status_word[INT_PCIE_OVF+:MAX_HOSTS] = int_status[INT_PCIE_OVF+:MAX_HOSTS];
  end

  always_comb begin
    read_word = '0;
    unique case (sel)
      REG_ID:            read_word = ID_VALUE;
      REG_VERSION:       read_word = VERSION_VALUE;
      REG_BUILD:         read_word = BUILD_VALUE;
      REG_STATUS:        read_word = status_word;
      REG_INT_STATUS:    read_word = WORD_W'(int_status);
      REG_INT_ENABLE:    read_word = WORD_W'(int_enable);
      REG_COMMIT:        read_word = WORD_W'(commit_pending);
      REG_SHARED_SIZE:   read_word = WORD_W'(shadow.shared_size);
      REG_HOST_QUOTA:    read_word = WORD_W'(shadow.host_quota[host_index]);
      REG_COUNT_LOW:     read_word = count_low[count_index];
      REG_COUNT_HIGH:    read_word = count_high[count_index];
      REG_CLASS: begin
        read_word = {
          6'd0,
          shadow.class_strict[class_index],
          shadow.ecn_enable[class_index],
          shadow.class_weight[class_index],
          shadow.ecn_thr[class_index]
        };
      end
      REG_PC_HEADROOM: begin
        read_word = {
          shadow.lossless[port_index][class_index], 15'd0, shadow.headroom[port_index][class_index]
        };
      end
      REG_PC_THRESH: begin
        read_word = {
          shadow.xon_thr[port_index][class_index], shadow.xoff_thr[port_index][class_index]
        };
      end
      REG_FUNC: begin
        read_word = {
          shadow.func_enable[func_index],
          3'd0,
          shadow.func_alpha[func_index],
          shadow.func_weight[func_index],
          shadow.func_min[func_index]
        };
      end
      REG_WDOG_TICK:     read_word = WORD_W'(shadow.wdog_tick);
      REG_WDOG_LIMIT:    read_word = WORD_W'(shadow.wdog_limit);
      REG_WDOG_RECOVERY: read_word = WORD_W'(shadow.wdog_recovery);
      REG_WDOG_STATUS: begin
        read_word = {4'(wdog_link_drop), wdog_drop_count, 4'd0, wdog_last_qid};
      end
      REG_FLR_CTRL:      read_word = WORD_W'(flr_func);
      REG_FLR_STATUS: begin
        read_word = {
          7'd0, flr_last, 13'd0, |flr_active, flr_done, flr_active[FLR_IDX_W'(flr_func)]
        };
      end
      REG_REP_LIMIT:     read_word = {shadow.rep_xoff, shadow.rep_lossy};
      REG_REP_CELLS:     read_word = WORD_W'(shadow.rep_cells);
      REG_TOKEN_PERIOD:  read_word = WORD_W'(tx_shadow.token_period);
      REG_TX_CLASS: begin
        read_word = {
          12'd0,
          tx_shadow.cap_shift[class_index],
          7'd0,
          tx_shadow.class_strict[class_index],
          tx_shadow.class_weight[class_index]
        };
      end
      REG_TX_PC_CAP:     read_word = WORD_W'(tx_shadow.pc_cap[cap_port_index][class_index]);
      REG_TX_FUNC: begin
        read_word = {
          7'd0,
          tx_shadow.func_port[tx_func_index],
          tx_shadow.func_weight[tx_func_index],
          tx_shadow.func_quota[tx_func_index]
        };
      end
      REG_TX_RATE: begin
        read_word = {tx_shadow.func_burst[tx_func_index], tx_shadow.func_rate[tx_func_index]};
      end
      REG_STAT:          read_word = stat_rsp.rdata;
      default:           read_word = '0;
    endcase
  end

  // APB RESPONSE
  // Window accesses complete in the cycle after the statistics unit answers.
  logic done;

  assign done = access && (sel != REG_STAT || stat_rsp_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= done;
      pslverr_q <= done && error;
      prdata_q  <= (read && !error) ? read_word : '0;
    end
  end

  assign pready = pready_q;
  assign pslverr = pslverr_q;
  assign prdata = prdata_q;

  // STATISTICS WINDOW
  assign stat_req_valid = access && (sel == REG_STAT);

  always_comb begin
    stat_req        = '0;
    stat_req.write  = pwrite;
    stat_req.addr   = paddr[STAT_ADDR_W-1:0];
    stat_req.wdata  = pwdata;
    stat_req.strobe = pstrb;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_stat_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) stat_rsp_valid |-> stat_req_valid);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> $past(psel && penable));

  a_master_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && !pready) |=> (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  )));

  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable));

  a_wdog_status_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wdog_drop_count) <= CFG.queues && 32'(wdog_last_qid) < CFG.queues);
`endif

endmodule
