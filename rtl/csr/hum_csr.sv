// APB4 register block with shadowed receive and transmit configuration and global event counters.
module hum_csr
  import hum_pkg::*;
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
    input  logic                 rx_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  event_t               rx_ev,            // kind and copy count only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 err_valid,
    input  logic   [        1:0] tx_err_valid,     // doorbell errors, fetched-frame errors
    input  logic                 db_ovf,
    input  logic                 wdog_enter,
    input  logic                 wdog_end,
    input  logic   [QUEUE_W-1:0] wdog_last_qid,
    input  logic   [QUEUE_W-1:0] wdog_drop_count,
    input  logic                 init_done,
    input  logic   [  OVF_W-1:0] credit_ovf,
    output logic                 irq,

    // FUNCTION-LEVEL RESET
    output logic                     flr_start_valid,
    output logic [       FUNC_W-1:0] flr_start_func,
    input  logic [CFG.functions-1:0] flr_active,
    input  logic                     flr_done_valid,
    input  logic [       FUNC_W-1:0] flr_done_func
);

  // CONSTANTS
  localparam logic [31:0] ID_VALUE = 32'h4855_4D54;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned COUNTERS = 7;
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_W = 10;  // widest table index in an address
  localparam int unsigned ADD_W = COPY_W + 1;  // widest amount added in one cycle
  localparam logic [ALPHA_W-1:0] ALPHA_MAX = ALPHA_W'(9);
  localparam logic [ALPHA_W-1:0] ALPHA_ONE = ALPHA_W'(6);
  localparam logic [CNT_W-1:0] THRESH_OFF = '1;
  localparam logic [WDOG_TICK_W-1:0] WDOG_TICK_RESET = WDOG_TICK_W'(32'h1_0000);
  localparam logic [WDOG_CNT_W-1:0] WDOG_RECOVERY_RESET = WDOG_CNT_W'(16);
  localparam logic [CNT_W-1:0] TX_QUOTA_RESET = CNT_W'(2 * MAX_FRAME_CELLS);
  localparam logic [CNT_W-1:0] TX_BURST_RESET = '1;
  localparam logic [CNT_W-1:0] TOKEN_PERIOD_RESET = CNT_W'(1024);

  // INT_STATUS and STATUS bit positions
  localparam int unsigned INT_COMMIT = 0;
  localparam int unsigned INT_DB_OVF = 2;
  localparam int unsigned INT_WDOG = 3;
  localparam int unsigned INT_FLR = 4;
  localparam int unsigned INT_WDOG_END = 5;
  localparam int unsigned INT_DESC_OVF = 8;
  localparam int unsigned INT_PCIE_OVF = 12;
  localparam int unsigned INT_W = 16;
  localparam logic [INT_W-1:0] INT_MASK = INT_W'(
      (1 << INT_COMMIT) | (1 << INT_DB_OVF) | (1 << INT_WDOG) | (1 << INT_FLR)
      | (1 << INT_WDOG_END) | (1 << INT_DESC_OVF) | (((1 << MAX_HOSTS) - 1) << INT_PCIE_OVF));

  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_COMMIT_DONE = 2;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_STATUS,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_COMMIT,
    REG_SHARED_SIZE,
    REG_HOST_QUOTA,
    REG_COUNT_LOW,
    REG_COUNT_HIGH,
    REG_CLASS,
    REG_PC_HEADROOM,
    REG_PC_THRESH,
    REG_FUNC,
    REG_WDOG_TICK,
    REG_WDOG_LIMIT,
    REG_WDOG_RECOVERY,
    REG_WDOG_STATUS,
    REG_FLR_CTRL,
    REG_FLR_STATUS,
    REG_REP_LIMIT,
    REG_REP_CELLS,
    REG_TOKEN_PERIOD,
    REG_TX_CLASS,
    REG_TX_PC_CAP,
    REG_TX_FUNC,
    REG_TX_RATE,
    REG_STAT
  } reg_e;

  typedef enum logic [2:0] {
    COUNT_ADMIT         = 3'd0,
    COUNT_DROP_LOSSY    = 3'd1,
    COUNT_DROP_LOSSLESS = 3'd2,
    COUNT_MARK          = 3'd3,
    COUNT_ERROR         = 3'd4,
    COUNT_WDOG_DROP     = 3'd5,
    COUNT_TX_ERROR      = 3'd6
  } count_e;

  // RESET CONFIGURATION
  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = cfg_t'(0);
    for (int unsigned f = 0; f < MAX_FUNCS; f++) begin
      value.func_enable[f] = 1'b1;
      value.func_weight[f] = WEIGHT_W'(1);
      value.func_alpha[f]  = ALPHA_ONE;
    end
    value.shared_size = CNT_W'(CFG.rx_cells);
    for (int unsigned h = 0; h < MAX_HOSTS; h++) begin
      value.host_quota[h] = CNT_W'(CFG.rx_cells);
    end
    for (int unsigned p = 0; p < MAX_PORTS; p++) begin
      for (int unsigned c = 0; c < MAX_CLASSES; c++) begin
        value.headroom[p][c] = CNT_W'(CFG.default_headroom);
        value.xoff_thr[p][c] = THRESH_OFF;
        value.xon_thr[p][c]  = THRESH_OFF;
      end
    end
    for (int unsigned c = 0; c < MAX_CLASSES; c++) begin
      value.ecn_thr[c]      = THRESH_OFF;
      value.class_weight[c] = WEIGHT_W'(1);
    end
    value.wdog_tick     = WDOG_TICK_RESET;
    value.wdog_recovery = WDOG_RECOVERY_RESET;
    value.rep_lossy     = CNT_W'(CFG.rep_entries / 4);
    value.rep_xoff      = CNT_W'(CFG.rep_entries / 2);
    value.rep_cells     = CNT_W'(CFG.rx_cells / 8);
    return value;
  endfunction

  function automatic tx_config_t reset_tx_cfg();
    tx_config_t value;
    value = tx_config_t'(0);
    for (int unsigned f = 0; f < MAX_FUNCS; f++) begin
      value.func_weight[f] = WEIGHT_W'(1);
      value.func_quota[f]  = TX_QUOTA_RESET;
      value.func_burst[f]  = TX_BURST_RESET;
    end
    for (int unsigned c = 0; c < MAX_CLASSES; c++) begin
      value.class_weight[c] = WEIGHT_W'(1);
    end
    for (int unsigned p = 0; p < MAX_PORTS; p++) begin
      for (int unsigned c = 0; c < MAX_CLASSES; c++) begin
        value.pc_cap[p][c] = CNT_W'(CFG.tx_cells / (CFG.ports * CFG.classes));
      end
    end
    value.token_period = TOKEN_PERIOD_RESET;
    return value;
  endfunction

  localparam cfg_t CFG_RESET = reset_cfg();
  localparam tx_config_t TX_CFG_RESET = reset_tx_cfg();

  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    7'd0, 9'(CFG.functions), 4'd0, 4'(CFG.classes), 4'(CFG.ports), 4'(CFG.hosts)
  };

  // Merge one byte lane pair of a 16-bit field.
  function automatic logic [CNT_W-1:0] merge16(
      input logic [CNT_W-1:0] old, input logic [CNT_W-1:0] data, input logic [1:0] strobe);
    logic [CNT_W-1:0] merged;
    merged[7:0]  = strobe[0] ? data[7:0] : old[7:0];
    merged[15:8] = strobe[1] ? data[15:8] : old[15:8];
    return merged;
  endfunction

  // STATE
  // Both configuration copies are flops, because a commit copies every entry of
  // the shadow in one cycle and the consumers index the active tables freely.
  cfg_t                     shadow_q;
  cfg_t                     active_q;
  tx_config_t               tx_shadow_q;
  tx_config_t               tx_active_q;
  logic                     commit_req_q;
  logic                     commit_done_q;
  logic                     cfg_commit_q;
  logic       [  INT_W-1:0] int_status_q;
  logic       [  INT_W-1:0] int_enable_q;
  logic                     irq_q;
  logic       [COUNT_W-1:0] count_q         [COUNTERS];
  logic       [ WORD_W-1:0] count_high_q    [COUNTERS];
  logic                     pready_q;
  logic                     pslverr_q;
  logic       [ WORD_W-1:0] prdata_q;

  // APB DECODE
  reg_e                     sel;
  logic       [INDEX_W-1:0] func_index_wide;
  logic       [ FUNC_W-1:0] func_index;
  logic       [ FUNC_W-1:0] tx_func_index;
  logic       [ HOST_W-1:0] host_index;
  logic       [ PORT_W-1:0] port_index;
  logic       [CLASS_W-1:0] class_index;
  logic       [        2:0] count_index;
  logic       [ PORT_W-1:0] cap_port_index;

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
  logic access;
  logic write;
  logic read;
  logic value_bad;
  logic error;
  logic write_ok;
  logic [FUNC_W-1:0] flr_func_next;  // FLR_CTRL.FUNC after the byte strobes
  logic flr_start_bit;
  logic flr_func_bad;

  assign access = psel && penable && !pready_q;
  assign write  = access && pwrite;
  assign read   = access && !pwrite;

  localparam int unsigned FLR_IDX_W = $clog2(CFG.functions);

  logic [       FUNC_W-1:0] flr_func_q;
  logic [CFG.functions-1:0] flr_done_q;  // completed since the last start
  logic [       FUNC_W-1:0] flr_last_q;

  always_comb begin
    flr_func_next = flr_func_q;
    if (pstrb[0]) flr_func_next[7:0] = pwdata[7:0];
    if (pstrb[1]) flr_func_next[8] = pwdata[8];
    flr_start_bit = pstrb[3] && pwdata[31];
    flr_func_bad  = 32'(flr_func_next) >= CFG.functions;
  end

  always_comb begin
    value_bad = 1'b0;
    unique case (sel)
      REG_FUNC: begin
        value_bad = (pstrb[2] && pwdata[23:16] == 8'd0) || (pstrb[3] && pwdata[27:24] > ALPHA_MAX);
      end
      REG_CLASS: value_bad = pstrb[2] && pwdata[23:16] == 8'd0;
      REG_TX_CLASS: value_bad = pstrb[0] && pwdata[7:0] == 8'd0;
      REG_FLR_CTRL: begin
        value_bad = flr_func_bad || (flr_start_bit && flr_active[FLR_IDX_W'(flr_func_next)]);
      end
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
    status_word[STATUS_COMMIT_PENDING]   = commit_req_q;
    status_word[STATUS_COMMIT_DONE]      = commit_done_q;
    status_word[INT_DESC_OVF]            = int_status_q[INT_DESC_OVF];
    status_word[INT_PCIE_OVF+:MAX_HOSTS] = int_status_q[INT_PCIE_OVF+:MAX_HOSTS];
  end

  always_comb begin
    read_word = '0;
    unique case (sel)
      REG_ID:            read_word = ID_VALUE;
      REG_VERSION:       read_word = VERSION_VALUE;
      REG_BUILD:         read_word = BUILD_VALUE;
      REG_STATUS:        read_word = status_word;
      REG_INT_STATUS:    read_word = WORD_W'(int_status_q);
      REG_INT_ENABLE:    read_word = WORD_W'(int_enable_q);
      REG_COMMIT:        read_word = WORD_W'(commit_req_q);
      REG_SHARED_SIZE:   read_word = WORD_W'(shadow_q.shared_size);
      REG_HOST_QUOTA:    read_word = WORD_W'(shadow_q.host_quota[host_index]);
      REG_COUNT_LOW:     read_word = count_q[count_index][WORD_W-1:0];
      REG_COUNT_HIGH:    read_word = count_high_q[count_index];
      REG_CLASS: begin
        read_word = {
          6'd0,
          shadow_q.class_strict[class_index],
          shadow_q.ecn_enable[class_index],
          shadow_q.class_weight[class_index],
          shadow_q.ecn_thr[class_index]
        };
      end
      REG_PC_HEADROOM: begin
        read_word = {
          shadow_q.lossless[port_index][class_index],
          15'd0,
          shadow_q.headroom[port_index][class_index]
        };
      end
      REG_PC_THRESH: begin
        read_word = {
          shadow_q.xon_thr[port_index][class_index], shadow_q.xoff_thr[port_index][class_index]
        };
      end
      REG_FUNC: begin
        read_word = {
          shadow_q.func_enable[func_index],
          3'd0,
          shadow_q.func_alpha[func_index],
          shadow_q.func_weight[func_index],
          shadow_q.func_min[func_index]
        };
      end
      REG_WDOG_TICK:     read_word = WORD_W'(shadow_q.wdog_tick);
      REG_WDOG_LIMIT:    read_word = WORD_W'(shadow_q.wdog_limit);
      REG_WDOG_RECOVERY: read_word = WORD_W'(shadow_q.wdog_recovery);
      REG_WDOG_STATUS: begin
        read_word = {4'd0, wdog_drop_count, 4'd0, wdog_last_qid};
      end
      REG_FLR_CTRL:      read_word = WORD_W'(flr_func_q);
      REG_FLR_STATUS: begin
        read_word = {
          7'd0,
          flr_last_q,
          13'd0,
          |flr_active,
          flr_done_q[FLR_IDX_W'(flr_func_q)],
          flr_active[FLR_IDX_W'(flr_func_q)]
        };
      end
      REG_REP_LIMIT:     read_word = {shadow_q.rep_xoff, shadow_q.rep_lossy};
      REG_REP_CELLS:     read_word = WORD_W'(shadow_q.rep_cells);
      REG_TOKEN_PERIOD:  read_word = WORD_W'(tx_shadow_q.token_period);
      REG_TX_CLASS: begin
        read_word = {
          12'd0,
          tx_shadow_q.cap_shift[class_index],
          7'd0,
          tx_shadow_q.class_strict[class_index],
          tx_shadow_q.class_weight[class_index]
        };
      end
      REG_TX_PC_CAP:     read_word = WORD_W'(tx_shadow_q.pc_cap[cap_port_index][class_index]);
      REG_TX_FUNC: begin
        read_word = {
          7'd0,
          tx_shadow_q.func_port[tx_func_index],
          tx_shadow_q.func_weight[tx_func_index],
          tx_shadow_q.func_quota[tx_func_index]
        };
      end
      REG_TX_RATE: begin
        read_word = {tx_shadow_q.func_burst[tx_func_index], tx_shadow_q.func_rate[tx_func_index]};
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

  // STATISTICS WINDOW
  assign stat_req_valid = access && (sel == REG_STAT);

  always_comb begin
    stat_req        = '0;
    stat_req.write  = pwrite;
    stat_req.addr   = paddr[STAT_ADDR_W-1:0];
    stat_req.wdata  = pwdata;
    stat_req.strobe = pstrb;
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // SHADOW CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else if (write_ok) begin
      unique case (sel)
        REG_SHARED_SIZE: begin
          shadow_q.shared_size <= merge16(shadow_q.shared_size, pwdata[15:0], pstrb[1:0]);
        end
        REG_HOST_QUOTA: begin
          shadow_q.host_quota[host_index] <=
              merge16(shadow_q.host_quota[host_index], pwdata[15:0], pstrb[1:0]);
        end
        REG_CLASS: begin
          shadow_q.ecn_thr[class_index] <= merge16(
              shadow_q.ecn_thr[class_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[2]) shadow_q.class_weight[class_index] <= pwdata[23:16];
          if (pstrb[3]) begin
            shadow_q.ecn_enable[class_index]   <= pwdata[24];
            shadow_q.class_strict[class_index] <= pwdata[25];
          end
        end
        REG_PC_HEADROOM: begin
          shadow_q.headroom[port_index][class_index] <= merge16(
              shadow_q.headroom[port_index][class_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[3]) shadow_q.lossless[port_index][class_index] <= pwdata[31];
        end
        REG_PC_THRESH: begin
          shadow_q.xoff_thr[port_index][class_index] <= merge16(
              shadow_q.xoff_thr[port_index][class_index], pwdata[15:0], pstrb[1:0]
          );
          shadow_q.xon_thr[port_index][class_index] <= merge16(
              shadow_q.xon_thr[port_index][class_index], pwdata[31:16], pstrb[3:2]
          );
        end
        REG_FUNC: begin
          shadow_q.func_min[func_index] <= merge16(
              shadow_q.func_min[func_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[2]) shadow_q.func_weight[func_index] <= pwdata[23:16];
          if (pstrb[3]) begin
            shadow_q.func_alpha[func_index]  <= pwdata[27:24];
            shadow_q.func_enable[func_index] <= pwdata[31];
          end
        end
        REG_WDOG_TICK: begin
          if (pstrb[0]) shadow_q.wdog_tick[7:0] <= pwdata[7:0];
          if (pstrb[1]) shadow_q.wdog_tick[15:8] <= pwdata[15:8];
          if (pstrb[2]) shadow_q.wdog_tick[23:16] <= pwdata[23:16];
        end
        REG_WDOG_LIMIT: begin
          if (pstrb[0]) shadow_q.wdog_limit <= pwdata[7:0];
        end
        REG_WDOG_RECOVERY: begin
          if (pstrb[0]) shadow_q.wdog_recovery <= pwdata[7:0];
        end
        REG_REP_LIMIT: begin
          shadow_q.rep_lossy <= merge16(shadow_q.rep_lossy, pwdata[15:0], pstrb[1:0]);
          shadow_q.rep_xoff  <= merge16(shadow_q.rep_xoff, pwdata[31:16], pstrb[3:2]);
        end
        REG_REP_CELLS: begin
          shadow_q.rep_cells <= merge16(shadow_q.rep_cells, pwdata[15:0], pstrb[1:0]);
        end
        default: ;
      endcase
    end
  end

  // TX SHADOW CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_shadow_q <= TX_CFG_RESET;
    end else if (write_ok) begin
      unique case (sel)
        REG_TOKEN_PERIOD: begin
          tx_shadow_q.token_period <= merge16(tx_shadow_q.token_period, pwdata[15:0], pstrb[1:0]);
        end
        REG_TX_CLASS: begin
          if (pstrb[0]) tx_shadow_q.class_weight[class_index] <= pwdata[7:0];
          if (pstrb[1]) tx_shadow_q.class_strict[class_index] <= pwdata[8];
          if (pstrb[2]) tx_shadow_q.cap_shift[class_index] <= pwdata[19:16];
        end
        REG_TX_PC_CAP: begin
          tx_shadow_q.pc_cap[cap_port_index][class_index] <=
              merge16(tx_shadow_q.pc_cap[cap_port_index][class_index], pwdata[15:0], pstrb[1:0]);
        end
        REG_TX_FUNC: begin
          tx_shadow_q.func_quota[tx_func_index] <= merge16(
              tx_shadow_q.func_quota[tx_func_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[2]) tx_shadow_q.func_weight[tx_func_index] <= pwdata[23:16];
          if (pstrb[3]) tx_shadow_q.func_port[tx_func_index] <= pwdata[24];
        end
        REG_TX_RATE: begin
          tx_shadow_q.func_rate[tx_func_index] <= merge16(
              tx_shadow_q.func_rate[tx_func_index], pwdata[15:0], pstrb[1:0]
          );
          tx_shadow_q.func_burst[tx_func_index] <= merge16(
              tx_shadow_q.func_burst[tx_func_index], pwdata[31:16], pstrb[3:2]
          );
        end
        default: ;
      endcase
    end
  end

  // COMMIT
  // The copy takes the shadow as it stood before this edge, so a shadow write
  // finishing in the same cycle waits for the next commit.
  logic commit_fire;
  logic commit_write;

  assign commit_fire  = commit_req_q && (&commit_ack);
  assign commit_write = write_ok && (sel == REG_COMMIT) && pstrb[0] && pwdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= CFG_RESET;
      tx_active_q   <= TX_CFG_RESET;
      commit_req_q  <= 1'b0;
      commit_done_q <= 1'b0;
      cfg_commit_q  <= 1'b0;
    end else begin
      cfg_commit_q <= commit_fire;
      if (commit_fire) begin
        active_q      <= shadow_q;
        tx_active_q   <= tx_shadow_q;
        commit_req_q  <= 1'b0;
        commit_done_q <= 1'b1;
      end else if (commit_write && !commit_req_q) begin
        commit_req_q  <= 1'b1;
        commit_done_q <= 1'b0;
      end
    end
  end

  assign cfg             = active_q;
  assign tx_cfg          = tx_active_q;
  assign commit_req      = commit_req_q;
  assign cfg_commit      = cfg_commit_q;

  // Shadow copies, for consumers that prepare a commit ahead of it
  assign cfg_shadow      = shadow_q;
  assign tx_cfg_shadow   = tx_shadow_q;

  // FUNCTION-LEVEL RESET
  // A start in the cycle of the same function's done clears DONE, because the
  // done belongs to the FLR before.
  assign flr_start_valid = write_ok && (sel == REG_FLR_CTRL) && flr_start_bit;
  assign flr_start_func  = flr_func_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_func_q <= '0;
      flr_done_q <= '0;
      flr_last_q <= '0;
    end else begin
      if (write_ok && sel == REG_FLR_CTRL) flr_func_q <= flr_func_next;
      if (flr_done_valid) begin
        flr_done_q[FLR_IDX_W'(flr_done_func)] <= 1'b1;
        flr_last_q                            <= flr_done_func;
      end
      if (flr_start_valid) flr_done_q[FLR_IDX_W'(flr_start_func)] <= 1'b0;
    end
  end

  // INTERRUPTS
  // A new event wins over a write-1-to-clear of the same bit.
  logic [INT_W-1:0] int_set;
  logic [INT_W-1:0] int_clear;

  always_comb begin
    int_set                          = '0;
    int_set[INT_COMMIT]              = commit_fire;
    int_set[INT_DB_OVF]              = db_ovf;
    int_set[INT_WDOG]                = wdog_enter;
    int_set[INT_WDOG_END]            = wdog_end;
    int_set[INT_FLR]                 = flr_done_valid;
    int_set[INT_DESC_OVF]            = credit_ovf[0];
    int_set[INT_PCIE_OVF+:MAX_HOSTS] = credit_ovf[OVF_W-1:1];
    int_clear                        = '0;
    if (write_ok && sel == REG_INT_STATUS) begin
      int_clear[7:0]  = pstrb[0] ? pwdata[7:0] : 8'd0;
      int_clear[15:8] = pstrb[1] ? pwdata[15:8] : 8'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= ((int_status_q & ~int_clear) | int_set) & INT_MASK;
      if (write_ok && sel == REG_INT_ENABLE) begin
        int_enable_q <= merge16(int_enable_q, pwdata[15:0], pstrb[1:0]) & INT_MASK;
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq = irq_q;

  // EVENT COUNTERS
  logic [COUNTERS-1:0][ADD_W-1:0] count_add;
  logic [   ADD_W-1:0]            copies;

  assign copies = rx_ev_valid ? ADD_W'(rx_ev.count) : '0;

  always_comb begin
    count_add = '0;
    if (rx_ev.kind == EV_ADMIT || rx_ev.kind == EV_MARK) count_add[COUNT_ADMIT] = copies;
    if (rx_ev.kind == EV_DROP_LOSSY || rx_ev.kind == EV_DROP_WDOG) begin
      count_add[COUNT_DROP_LOSSY] = copies;
    end
    if (rx_ev.kind == EV_DROP_LOSSLESS) count_add[COUNT_DROP_LOSSLESS] = copies;
    if (rx_ev.kind == EV_MARK) count_add[COUNT_MARK] = copies;
    if (rx_ev.kind == EV_DROP_WDOG) count_add[COUNT_WDOG_DROP] = copies;
    count_add[COUNT_ERROR]    = ADD_W'(err_valid);
    count_add[COUNT_TX_ERROR] = ADD_W'(tx_err_valid[0]) + ADD_W'(tx_err_valid[1]);
  end

  // The high word is latched with the value the low word read returns.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        count_q[k]      <= '0;
        count_high_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        count_q[k] <= count_q[k] + COUNT_W'(count_add[k]);
        if (read && sel == REG_COUNT_LOW && 32'(count_index) == k) begin
          count_high_q[k] <= count_q[k][COUNT_W-1:WORD_W];
        end
      end
    end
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

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit |-> !commit_req && commit_done_q);

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit |=> !cfg_commit);

  a_commit_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_commit |-> $past(commit_req));

  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_commit |-> $stable(active_q));

  a_tx_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_commit |-> $stable(tx_active_q));

  a_int_defined :
  assert property (@(posedge clk) disable iff (!rst_n) ((int_status_q | int_enable_q) & ~INT_MASK) == '0);

  for (genvar f = 0; f < MAX_FUNCS; f++) begin : g_func_valid
    a_func_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_q.func_weight[f] != '0 && shadow_q.func_alpha[f] <= ALPHA_MAX
        && active_q.func_weight[f] != '0 && active_q.func_alpha[f] <= ALPHA_MAX);
  end

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class_valid
    a_class_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_q.class_weight[c] != '0 && active_q.class_weight[c] != '0
        && tx_shadow_q.class_weight[c] != '0 && tx_active_q.class_weight[c] != '0);
  end

  for (genvar f = 0; f < MAX_FUNCS; f++) begin : g_tx_func_valid
    a_tx_func_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_shadow_q.func_weight[f] != '0 && tx_active_q.func_weight[f] != '0
        && 32'(tx_shadow_q.func_port[f]) < CFG.ports && 32'(tx_active_q.func_port[f]) < CFG.ports);
  end

  a_flr_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flr_start_valid |-> (32'(flr_start_func) < CFG.functions && !flr_active[FLR_IDX_W'(flr_start_func)]));

  a_flr_done_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      flr_done_valid |-> 32'(flr_done_func) < CFG.functions);

  a_wdog_status_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wdog_drop_count) <= CFG.queues && 32'(wdog_last_qid) < CFG.queues);
`endif

endmodule
