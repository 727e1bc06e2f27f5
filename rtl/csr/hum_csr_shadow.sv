// Shadow configuration tables of the register block and their commit to the active copies.
module hum_csr_shadow
  import hum_pkg::*;
  import hum_csr_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    parameter type tx_config_t = hum_pkg::tx_cfg_t,
    localparam int unsigned COMMIT_ACKS = 8  // consumers, unused ones tied high
) (
    input logic clk,
    input logic rst_n,

    // Decoded write
    input reg_e               sel,
    input logic               write_ok,
    input logic [       31:0] pwdata,
    input logic [        3:0] pstrb,
    input logic [ FUNC_W-1:0] func_index,
    input logic [ FUNC_W-1:0] tx_func_index,
    input logic [ HOST_W-1:0] host_index,
    input logic [ PORT_W-1:0] port_index,
    input logic [CLASS_W-1:0] class_index,
    input logic [ PORT_W-1:0] cap_port_index,

    // Tables
    output cfg_t       shadow,
    output tx_config_t tx_shadow,
    output cfg_t       active,
    output tx_config_t tx_active,

    // Commit
    output logic                   commit_req,
    input  logic [COMMIT_ACKS-1:0] commit_ack,
    output logic                   commit_fire,  // the copy is taken at this edge
    output logic                   commit_done,
    output logic                   cfg_commit
);

  localparam logic [ALPHA_W-1:0] ALPHA_ONE = ALPHA_W'(6);
  localparam logic [CNT_W-1:0] THRESH_OFF = '1;
  localparam logic [WDOG_TICK_W-1:0] WDOG_TICK_RESET = WDOG_TICK_W'(32'h1_0000);
  localparam logic [WDOG_CNT_W-1:0] WDOG_RECOVERY_RESET = WDOG_CNT_W'(16);
  localparam logic [CNT_W-1:0] TX_QUOTA_RESET = CNT_W'(2 * MAX_FRAME_CELLS);
  localparam logic [CNT_W-1:0] TX_BURST_RESET = '1;
  localparam logic [CNT_W-1:0] TOKEN_PERIOD_RESET = CNT_W'(1024);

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

  // BUILD VIEW
  // The decoder writes no entry past the build's functions, hosts, ports and
  // classes. Every reader takes those entries at their reset values, so that
  // synthesis keeps no flops for them in the small build.
  function automatic cfg_t build_view(input cfg_t value);
    cfg_t view;
    view = CFG_RESET;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      view.func_enable[f] = value.func_enable[f];
      view.func_weight[f] = value.func_weight[f];
      view.func_min[f]    = value.func_min[f];
      view.func_alpha[f]  = value.func_alpha[f];
    end
    view.shared_size = value.shared_size;
    for (int unsigned h = 0; h < CFG.hosts; h++) view.host_quota[h] = value.host_quota[h];
    for (int unsigned c = 0; c < CFG.classes; c++) begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        view.lossless[p][c] = value.lossless[p][c];
        view.headroom[p][c] = value.headroom[p][c];
        view.xoff_thr[p][c] = value.xoff_thr[p][c];
        view.xon_thr[p][c]  = value.xon_thr[p][c];
      end
      view.ecn_enable[c]   = value.ecn_enable[c];
      view.ecn_thr[c]      = value.ecn_thr[c];
      view.class_strict[c] = value.class_strict[c];
      view.class_weight[c] = value.class_weight[c];
    end
    view.wdog_tick     = value.wdog_tick;
    view.wdog_limit    = value.wdog_limit;
    view.wdog_recovery = value.wdog_recovery;
    view.rep_lossy     = value.rep_lossy;
    view.rep_xoff      = value.rep_xoff;
    view.rep_cells     = value.rep_cells;
    return view;
  endfunction

  function automatic tx_config_t build_tx_view(input tx_config_t value);
    tx_config_t view;
    view = TX_CFG_RESET;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      view.func_port[f]   = value.func_port[f];
      view.func_weight[f] = value.func_weight[f];
      view.func_quota[f]  = value.func_quota[f];
      view.func_rate[f]   = value.func_rate[f];
      view.func_burst[f]  = value.func_burst[f];
    end
    for (int unsigned c = 0; c < CFG.classes; c++) begin
      view.class_weight[c] = value.class_weight[c];
      view.class_strict[c] = value.class_strict[c];
      view.cap_shift[c]    = value.cap_shift[c];
      for (int unsigned p = 0; p < CFG.ports; p++) view.pc_cap[p][c] = value.pc_cap[p][c];
    end
    view.token_period = value.token_period;
    return view;
  endfunction

  // STATE
  // Both configuration copies are flops, because a commit copies every entry of
  // the shadow in one cycle and the consumers index the active tables freely.
  cfg_t       shadow_q;
  cfg_t       active_q;
  tx_config_t tx_shadow_q;
  tx_config_t tx_active_q;
  logic       commit_req_q;
  logic       commit_done_q;
  logic       cfg_commit_q;
  cfg_t       shadow_view;
  tx_config_t tx_shadow_view;

  assign shadow_view    = build_view(shadow_q);
  assign tx_shadow_view = build_tx_view(tx_shadow_q);

  // SHADOW CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else if (write_ok) begin
      unique case (sel)
        REG_SHARED_SIZE: begin
          shadow_q.shared_size <= merge16(shadow_view.shared_size, pwdata[15:0], pstrb[1:0]);
        end
        REG_HOST_QUOTA: begin
          shadow_q.host_quota[host_index] <=
              merge16(shadow_view.host_quota[host_index], pwdata[15:0], pstrb[1:0]);
        end
        REG_CLASS: begin
          shadow_q.ecn_thr[class_index] <= merge16(
              shadow_view.ecn_thr[class_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[2]) shadow_q.class_weight[class_index] <= pwdata[23:16];
          if (pstrb[3]) begin
            shadow_q.ecn_enable[class_index]   <= pwdata[24];
            shadow_q.class_strict[class_index] <= pwdata[25];
          end
        end
        REG_PC_HEADROOM: begin
          shadow_q.headroom[port_index][class_index] <= merge16(
              shadow_view.headroom[port_index][class_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[3]) shadow_q.lossless[port_index][class_index] <= pwdata[31];
        end
        REG_PC_THRESH: begin
          shadow_q.xoff_thr[port_index][class_index] <= merge16(
              shadow_view.xoff_thr[port_index][class_index], pwdata[15:0], pstrb[1:0]
          );
          shadow_q.xon_thr[port_index][class_index] <= merge16(
              shadow_view.xon_thr[port_index][class_index], pwdata[31:16], pstrb[3:2]
          );
        end
        REG_FUNC: begin
          shadow_q.func_min[func_index] <= merge16(
              shadow_view.func_min[func_index], pwdata[15:0], pstrb[1:0]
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
          shadow_q.rep_lossy <= merge16(shadow_view.rep_lossy, pwdata[15:0], pstrb[1:0]);
          shadow_q.rep_xoff  <= merge16(shadow_view.rep_xoff, pwdata[31:16], pstrb[3:2]);
        end
        REG_REP_CELLS: begin
          shadow_q.rep_cells <= merge16(shadow_view.rep_cells, pwdata[15:0], pstrb[1:0]);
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
          tx_shadow_q.token_period <=
              merge16(tx_shadow_view.token_period, pwdata[15:0], pstrb[1:0]);
        end
        REG_TX_CLASS: begin
          if (pstrb[0]) tx_shadow_q.class_weight[class_index] <= pwdata[7:0];
          if (pstrb[1]) tx_shadow_q.class_strict[class_index] <= pwdata[8];
          if (pstrb[2]) tx_shadow_q.cap_shift[class_index] <= pwdata[19:16];
        end
        REG_TX_PC_CAP: begin
          tx_shadow_q.pc_cap[cap_port_index][class_index] <=
              merge16(tx_shadow_view.pc_cap[cap_port_index][class_index], pwdata[15:0], pstrb[1:0]);
        end
        REG_TX_FUNC: begin
          tx_shadow_q.func_quota[tx_func_index] <= merge16(
              tx_shadow_view.func_quota[tx_func_index], pwdata[15:0], pstrb[1:0]
          );
          if (pstrb[2]) tx_shadow_q.func_weight[tx_func_index] <= pwdata[23:16];
          if (pstrb[3]) tx_shadow_q.func_port[tx_func_index] <= pwdata[24];
        end
        REG_TX_RATE: begin
          tx_shadow_q.func_rate[tx_func_index] <= merge16(
              tx_shadow_view.func_rate[tx_func_index], pwdata[15:0], pstrb[1:0]
          );
          tx_shadow_q.func_burst[tx_func_index] <= merge16(
              tx_shadow_view.func_burst[tx_func_index], pwdata[31:16], pstrb[3:2]
          );
        end
        default: ;
      endcase
    end
  end

  // COMMIT
  // The copy takes the shadow as it stood before this edge, so a shadow write
  // finishing in the same cycle waits for the next commit.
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
        active_q      <= shadow_view;
        tx_active_q   <= tx_shadow_view;
        commit_req_q  <= 1'b0;
        commit_done_q <= 1'b1;
      end else if (commit_write && !commit_req_q) begin
        commit_req_q  <= 1'b1;
        commit_done_q <= 1'b0;
      end
    end
  end

  assign shadow      = shadow_view;
  assign tx_shadow   = tx_shadow_view;
  assign active      = build_view(active_q);
  assign tx_active   = build_tx_view(tx_active_q);
  assign commit_req  = commit_req_q;
  assign commit_done = commit_done_q;
  assign cfg_commit  = cfg_commit_q;

`ifndef SYNTHESIS
  // ASSERTIONS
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
`endif

endmodule
