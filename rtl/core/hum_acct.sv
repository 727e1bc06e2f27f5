// Receive buffer accounts, charged by admission and released by the read side.
module hum_acct
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type copy_t = hum_pkg::acct_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // ADMISSION
    input  logic              adm_valid,
    input  logic              adm_release,      // return a copy that was never enqueued
    input  logic              adm_hr,           // the frame's port headroom moves too
    input  copy_t             adm,
    output logic              adm_depth_valid,
    output logic  [CNT_W-1:0] adm_depth,        // queue depth after the operation

    // READ SIDE
    input logic  rel_valid,
    input copy_t rel,
    input logic  rel_stall_out,  // the copy's lossless occupancy has already left
    input logic  hr_rel_valid,
    input hr_t   hr_rel,
    input logic  stall_valid,    // a stopped link's frame leaves its lossless occupancy
    input hr_t   stall,

    // COUNTERS
    output logic [CFG.functions-1:0][      CNT_W-1:0]            func_min_used,
    output logic [CFG.functions-1:0][      CNT_W-1:0]            func_shared_used,
    output logic [CFG.functions-1:0][      CNT_W-1:0]            func_headroom_used,
    output logic [    CFG.hosts-1:0][      CNT_W-1:0]            host_used,
    output logic [        CNT_W-1:0]                             shared_total,
    output logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,
    output logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] lossless_used,
    output logic [  CFG.classes-1:0][      CNT_W-1:0]            class_used,
    output logic [    CFG.ports-1:0][      CNT_W-1:0]            port_used
);

  localparam int unsigned Q_ADDR_W = (CFG.queues > 1) ? $clog2(CFG.queues) : 1;
  localparam int unsigned WIDE_W = CNT_W + 2;
  localparam logic [Q_ADDR_W-1:0] LAST_QUEUE = Q_ADDR_W'(CFG.queues - 1);

  typedef logic [WIDE_W-1:0] wide_t;

  // RELEASE INPUT REGISTERS
  logic  rel_q_valid;
  copy_t rel_q;
  logic  rel_q_stall_out;
  logic  hr_rel_q_valid;
  // Replicated headroom charges are returned to admission, and the top passes
  // only port headroom returns here.
  /* verilator lint_off UNUSEDSIGNAL */
  hr_t   hr_rel_q;
  hr_t   stall_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  stall_q_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_q_valid     <= 1'b0;
      rel_q_stall_out <= 1'b0;
      hr_rel_q_valid  <= 1'b0;
      stall_q_valid   <= 1'b0;
    end else begin
      rel_q_valid     <= rel_valid;
      rel_q_stall_out <= rel_valid && rel_stall_out;
      hr_rel_q_valid  <= hr_rel_valid;
      stall_q_valid   <= stall_valid;
    end
  end

  always_ff @(posedge clk) begin
    rel_q    <= rel;
    hr_rel_q <= hr_rel;
    stall_q  <= stall;
  end

  // OPERATION DECODE
  logic               adm_charge;
  logic               adm_return;
  logic  [HOST_W-1:0] adm_host;
  logic  [HOST_W-1:0] rel_host;
  wide_t              adm_cells;
  wide_t              rel_cells;
  wide_t              hr_rel_cells;

  assign adm_charge   = adm_valid && !adm_release;
  assign adm_return   = adm_valid && adm_release;
  assign adm_host     = func_host(CFG, adm.func);
  assign rel_host     = func_host(CFG, rel_q.func);
  assign adm_cells    = WIDE_W'(adm.ncells);
  assign rel_cells    = WIDE_W'(rel_q.ncells);
  assign hr_rel_cells = WIDE_W'(hr_rel_q.ncells);

  // FLOP COUNTERS
  // Every counter takes the sum of what lands in the cycle, so a charge and a
  // release on one counter both count.
  wide_t [CFG.functions-1:0] min_inc;
  wide_t [CFG.functions-1:0] min_dec;
  wide_t [CFG.functions-1:0] shared_inc;
  wide_t [CFG.functions-1:0] shared_dec;
  wide_t [CFG.functions-1:0] headroom_inc;
  wide_t [CFG.functions-1:0] headroom_dec;
  wide_t [CFG.hosts-1:0] host_inc;
  wide_t [CFG.hosts-1:0] host_dec;
  wide_t total_inc;
  wide_t total_dec;
  wide_t [CFG.ports-1:0][CFG.classes-1:0] port_hr_inc;
  wide_t [CFG.ports-1:0][CFG.classes-1:0] port_hr_dec;
  wide_t [CFG.ports-1:0][CFG.classes-1:0] lossless_inc;
  wide_t [CFG.ports-1:0][CFG.classes-1:0] lossless_dec;
  wide_t [CFG.classes-1:0] class_inc;
  wide_t [CFG.classes-1:0] class_dec;
  wide_t [CFG.ports-1:0] port_inc;
  wide_t [CFG.ports-1:0] port_dec;

  function automatic wide_t amount(input logic hit, input wide_t cells);
    return hit ? cells : '0;
  endfunction

  always_comb begin
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      logic adm_hit;
      logic rel_hit;
      adm_hit = (adm.func == FUNC_W'(f));
      rel_hit = rel_q_valid && (rel_q.func == FUNC_W'(f));
      min_inc[f] = amount(adm_charge && adm_hit && (adm.pool == POOL_MIN), adm_cells);
      min_dec[f] = amount(adm_return && adm_hit && (adm.pool == POOL_MIN), adm_cells) +
          amount(rel_hit && (rel_q.pool == POOL_MIN), rel_cells);
      shared_inc[f] = amount(adm_charge && adm_hit && (adm.pool == POOL_SHARED), adm_cells);
      shared_dec[f] = amount(adm_return && adm_hit && (adm.pool == POOL_SHARED), adm_cells) +
          amount(rel_hit && (rel_q.pool == POOL_SHARED), rel_cells);
      headroom_inc[f] = amount(adm_charge && adm_hit && (adm.pool == POOL_HEADROOM), adm_cells);
      headroom_dec[f] = amount(adm_return && adm_hit && (adm.pool == POOL_HEADROOM), adm_cells) +
          amount(rel_hit && (rel_q.pool == POOL_HEADROOM), rel_cells);
    end

    for (int unsigned h = 0; h < CFG.hosts; h++) begin
      host_inc[h] = amount(adm_charge && (adm_host == HOST_W'(h)), adm_cells);
      host_dec[h] = amount(adm_return && (adm_host == HOST_W'(h)), adm_cells) +
          amount(rel_q_valid && (rel_host == HOST_W'(h)), rel_cells);
    end

    total_inc = amount(adm_charge && (adm.pool == POOL_SHARED), adm_cells);
    total_dec = amount(adm_return && (adm.pool == POOL_SHARED), adm_cells) +
        amount(rel_q_valid && (rel_q.pool == POOL_SHARED), rel_cells);

    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < CFG.classes; c++) begin
        logic adm_hit;
        logic rel_hit;
        logic hr_hit;
        logic stall_hit;
        adm_hit = (adm.port == PORT_W'(p)) && (adm.tclass == CLASS_W'(c));
        rel_hit = rel_q_valid && (rel_q.port == PORT_W'(p)) && (rel_q.tclass == CLASS_W'(c));
        hr_hit = hr_rel_q_valid && (hr_rel_q.port == PORT_W'(p)) &&
            (hr_rel_q.tclass == CLASS_W'(c));
        stall_hit = stall_q_valid && (stall_q.port == PORT_W'(p)) &&
            (stall_q.tclass == CLASS_W'(c));
        port_hr_inc[p][c] = amount(adm_charge && adm_hr && adm_hit, adm_cells);
        port_hr_dec[p][c] = amount(adm_return && adm_hr && adm_hit, adm_cells) +
            amount(hr_hit, hr_rel_cells);
        lossless_inc[p][c] =
            amount(adm_charge && adm_hit && (adm.pool != POOL_HEADROOM), adm_cells);
        lossless_dec[p][c] = amount(adm_return && adm_hit && (adm.pool != POOL_HEADROOM), adm_cells)
            + amount(rel_hit && (rel_q.pool != POOL_HEADROOM) && !rel_q_stall_out, rel_cells) +
            amount(stall_hit, WIDE_W'(stall_q.ncells));
      end
    end

    for (int unsigned c = 0; c < CFG.classes; c++) begin
      class_inc[c] = amount(adm_charge && (adm.tclass == CLASS_W'(c)), adm_cells);
      class_dec[c] = amount(adm_return && (adm.tclass == CLASS_W'(c)), adm_cells) +
          amount(rel_q_valid && (rel_q.tclass == CLASS_W'(c)), rel_cells);
    end

    for (int unsigned p = 0; p < CFG.ports; p++) begin
      port_inc[p] = amount(adm_charge && (adm.port == PORT_W'(p)), adm_cells);
      port_dec[p] = amount(adm_return && (adm.port == PORT_W'(p)), adm_cells) +
          amount(rel_q_valid && (rel_q.port == PORT_W'(p)), rel_cells);
    end
  end

  function automatic logic [CNT_W-1:0] step(input logic [CNT_W-1:0] count, input wide_t inc,
                                            input wide_t dec);
    return CNT_W'(WIDE_W'(count) + inc - dec);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_min_used      <= '0;
      func_shared_used   <= '0;
      func_headroom_used <= '0;
      host_used          <= '0;
      shared_total       <= '0;
      port_hr_used       <= '0;
      lossless_used      <= '0;
      class_used         <= '0;
      port_used          <= '0;
    end else begin
      for (int unsigned f = 0; f < CFG.functions; f++) begin
        func_min_used[f]      <= step(func_min_used[f], min_inc[f], min_dec[f]);
        func_shared_used[f]   <= step(func_shared_used[f], shared_inc[f], shared_dec[f]);
        func_headroom_used[f] <= step(func_headroom_used[f], headroom_inc[f], headroom_dec[f]);
      end
      for (int unsigned h = 0; h < CFG.hosts; h++) begin
        host_used[h] <= step(host_used[h], host_inc[h], host_dec[h]);
      end
      shared_total <= step(shared_total, total_inc, total_dec);
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          port_hr_used[p][c]  <= step(port_hr_used[p][c], port_hr_inc[p][c], port_hr_dec[p][c]);
          lossless_used[p][c] <= step(lossless_used[p][c], lossless_inc[p][c], lossless_dec[p][c]);
        end
      end
      for (int unsigned c = 0; c < CFG.classes; c++) begin
        class_used[c] <= step(class_used[c], class_inc[c], class_dec[c]);
      end
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        port_used[p] <= step(port_used[p], port_inc[p], port_dec[p]);
      end
    end
  end

  // INITIALIZATION SWEEP
  logic                sweep_active;
  logic [Q_ADDR_W-1:0] sweep_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_queue  <= '0;
      init_done    <= 1'b0;
    end else if (sweep_active) begin
      sweep_queue <= sweep_queue + 1'b1;
      if (sweep_queue == LAST_QUEUE) begin
        sweep_active <= 1'b0;
        init_done    <= 1'b1;
      end
    end
  end

  // CHARGED COUNT PIPELINE
  // A charge reads the charged count and the admission copy of the released count
  // in its first cycle and writes the charged count in its second. The RAMs return
  // old data on a same-cycle write, so the write of the cycle before is forwarded.
  logic                charge_valid;
  logic [Q_ADDR_W-1:0] charge_queue;
  logic                charge_down;
  logic [   CNT_W-1:0] charge_cells;
  logic                charge_fwd;  // the charged count was written in the read cycle
  logic [   CNT_W-1:0] charge_fwd_count;
  logic                charge_rel_fwd;  // the released count was written in the read cycle
  logic [   CNT_W-1:0] charge_rel_fwd_count;
  logic [Q_ADDR_W-1:0] adm_queue;
  logic [   CNT_W-1:0] charged_rdata;
  logic [   CNT_W-1:0] released_adm_rdata;
  logic [   CNT_W-1:0] charged_old;
  logic [   CNT_W-1:0] charged_new;
  logic [   CNT_W-1:0] released_seen;

  // RELEASED COUNT PIPELINE
  logic                release_valid;
  logic [Q_ADDR_W-1:0] release_queue;
  logic [   CNT_W-1:0] release_cells;
  logic                release_fwd;
  logic [   CNT_W-1:0] release_fwd_count;
  logic [Q_ADDR_W-1:0] rel_queue;
  logic [   CNT_W-1:0] released_rdata;
  logic [   CNT_W-1:0] released_new;

  assign adm_queue = Q_ADDR_W'(queue_of(CFG, adm.func, adm.tclass));
  assign rel_queue = Q_ADDR_W'(queue_of(CFG, rel_q.func, rel_q.tclass));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid  <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      charge_valid  <= adm_valid;
      release_valid <= rel_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    charge_queue         <= adm_queue;
    charge_down          <= adm_release;
    charge_cells         <= CNT_W'(adm.ncells);
    charge_fwd           <= charge_valid && (charge_queue == adm_queue);
    charge_fwd_count     <= charged_new;
    charge_rel_fwd       <= release_valid && (release_queue == adm_queue);
    charge_rel_fwd_count <= released_new;
    release_queue        <= rel_queue;
    release_cells        <= CNT_W'(rel_q.ncells);
    release_fwd          <= release_valid && (release_queue == rel_queue);
    release_fwd_count    <= released_new;
  end

  assign charged_old   = charge_fwd ? charge_fwd_count : charged_rdata;
  assign charged_new   = charge_down ? (charged_old - charge_cells) : (charged_old + charge_cells);
  assign released_seen = charge_rel_fwd ? charge_rel_fwd_count : released_adm_rdata;
  assign released_new  = (release_fwd ? release_fwd_count : released_rdata) + release_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_depth_valid <= 1'b0;
    end else begin
      adm_depth_valid <= charge_valid;
    end
  end

  always_ff @(posedge clk) begin
    adm_depth <= charged_new - released_seen;
  end

  // QUEUE RAMS
  logic                charged_we;
  logic [Q_ADDR_W-1:0] charged_waddr;
  logic [   CNT_W-1:0] charged_wdata;
  logic                released_we;
  logic [Q_ADDR_W-1:0] released_waddr;
  logic [   CNT_W-1:0] released_wdata;

  assign charged_we     = sweep_active || charge_valid;
  assign charged_waddr  = sweep_active ? sweep_queue : charge_queue;
  assign charged_wdata  = sweep_active ? '0 : charged_new;
  assign released_we    = sweep_active || release_valid;
  assign released_waddr = sweep_active ? sweep_queue : release_queue;
  assign released_wdata = sweep_active ? '0 : released_new;

  hum_ram_1r1w #(
      .DEPTH(CFG.queues),
      .WIDTH(CNT_W)
  ) u_charged (
      .clk  (clk),
      .we   (charged_we),
      .waddr(charged_waddr),
      .wdata(charged_wdata),
      .re   (adm_valid),
      .raddr(adm_queue),
      .rdata(charged_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(CFG.queues),
      .WIDTH(CNT_W)
  ) u_released (
      .clk  (clk),
      .we   (released_we),
      .waddr(released_waddr),
      .wdata(released_wdata),
      .re   (rel_q_valid),
      .raddr(rel_queue),
      .rdata(released_rdata)
  );

  // Second copy of the released count, read by the charge pipeline
  hum_ram_1r1w #(
      .DEPTH(CFG.queues),
      .WIDTH(CNT_W)
  ) u_released_adm (
      .clk  (clk),
      .we   (released_we),
      .waddr(released_waddr),
      .wdata(released_wdata),
      .re   (adm_valid),
      .raddr(adm_queue),
      .rdata(released_adm_rdata)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam wide_t COUNT_LIMIT = WIDE_W'(2 ** CNT_W - 1);

  function automatic logic in_range(input logic [CNT_W-1:0] count, input wide_t inc,
                                    input wide_t dec);
    return (WIDE_W'(count) + inc >= dec) && (WIDE_W'(count) + inc - dec <= COUNT_LIMIT);
  endfunction

  for (genvar f = 0; f < CFG.functions; f++) begin : g_func_check
    a_min_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        func_min_used[f], min_inc[f], min_dec[f]
    ));
    a_shared_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        func_shared_used[f], shared_inc[f], shared_dec[f]
    ));
    a_headroom_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        func_headroom_used[f], headroom_inc[f], headroom_dec[f]
    ));
  end

  for (genvar h = 0; h < CFG.hosts; h++) begin : g_host_check
    a_host_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        host_used[h], host_inc[h], host_dec[h]
    ));
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port_check
    a_port_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        port_used[p], port_inc[p], port_dec[p]
    ));
    for (genvar c = 0; c < CFG.classes; c++) begin : g_class
      a_port_hr_range :
      assert property (@(posedge clk) disable iff (!rst_n) in_range(
          port_hr_used[p][c], port_hr_inc[p][c], port_hr_dec[p][c]
      ));
      a_lossless_range :
      assert property (@(posedge clk) disable iff (!rst_n) in_range(
          lossless_used[p][c], lossless_inc[p][c], lossless_dec[p][c]
      ));
    end
  end

  for (genvar c = 0; c < CFG.classes; c++) begin : g_class_check
    a_class_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        class_used[c], class_inc[c], class_dec[c]
    ));
  end

  a_total_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_range(
      shared_total, total_inc, total_dec
  ));

  // A queue never holds more cells than the buffer or fewer than none
  a_depth_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid |-> (32'(charged_new - released_seen) <= CFG.rx_cells));

  a_no_traffic_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active |-> !(adm_valid || rel_valid || hr_rel_valid || stall_valid));

  // Occupancy that a stopped link took out early is not released again. Every marked
  // release follows its early one, and only MIN and SHARED copies are marked.
  logic [CFG.ports-1:0][CFG.classes-1:0][31:0] stall_out_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_out_cells <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          stall_out_cells[p][c] <= stall_out_cells[p][c] +
              ((stall_q_valid && (stall_q.port == PORT_W'(p)) && (stall_q.tclass == CLASS_W'(c))) ?
              32'(stall_q.ncells) : 32'd0) -
              ((rel_q_stall_out && (rel_q.port == PORT_W'(p)) &&
              (rel_q.tclass == CLASS_W'(c))) ? 32'(rel_q.ncells) : 32'd0);
        end
      end
    end
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_stall_check
    for (genvar c = 0; c < CFG.classes; c++) begin : g_class
      a_stall_released_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rel_q_stall_out && (rel_q.port == PORT_W'(p)) &&
          (rel_q.tclass == CLASS_W'(c))) |-> (stall_out_cells[p][c] +
          ((stall_q_valid && (stall_q.port == PORT_W'(p)) && (stall_q.tclass == CLASS_W'(c))) ?
          32'(stall_q.ncells) : 32'd0) >= 32'(rel_q.ncells)));
    end
  end

  a_stall_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_stall_out |-> rel_valid && (rel.pool != POOL_HEADROOM));

  a_stall_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall_valid |-> ((32'(stall.port) < CFG.ports) && (32'(stall.tclass) < CFG.classes) &&
                       (stall.ncells != '0)));

  a_adm_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid |-> ((32'(adm.func) < CFG.functions) && (32'(adm.tclass) < CFG.classes) &&
                     (32'(adm.port) < CFG.ports) && (adm.ncells != '0)));

  a_rel_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> ((32'(rel.func) < CFG.functions) && (32'(rel.tclass) < CFG.classes) &&
                     (32'(rel.port) < CFG.ports) && (rel.ncells != '0)));
`endif

endmodule
