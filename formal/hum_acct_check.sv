// Shadow sums of the charges and releases that the buffer accounts must equal.
module hum_acct_check
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type copy_t = hum_pkg::acct_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    parameter bit CHECK_FUNCS = 1'b1,
    parameter bit CHECK_POOLS = 1'b1,
    parameter bit CHECK_PORTS = 1'b1,
    parameter bit CHECK_PAIRS = 1'b1,
    parameter bit CHECK_DEPTH = 1'b1,
    localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions),
    localparam int unsigned HOST_IDX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1,
    localparam int unsigned PORT_IDX_W = (CFG.ports > 1) ? $clog2(CFG.ports) : 1,
    localparam int unsigned CLASS_IDX_W = $clog2(CFG.classes)
) (
    input logic clk,
    input logic rst_n,

    // counters compared in this cycle
    input logic [ FUNC_IDX_W-1:0] watch_func,
    input logic [ HOST_IDX_W-1:0] watch_host,
    input logic [ PORT_IDX_W-1:0] watch_port,
    input logic [CLASS_IDX_W-1:0] watch_class,

    input logic              adm_valid,
    input logic              adm_release,
    input logic              adm_hr,
    input copy_t             adm,
    input logic              adm_depth_valid,
    input logic  [CNT_W-1:0] adm_depth,

    input logic  rel_valid,
    input copy_t rel,
    input logic  hr_rel_valid,
    input hr_t   hr_rel,

    input logic [CFG.functions-1:0][      CNT_W-1:0]            func_min_used,
    input logic [CFG.functions-1:0][      CNT_W-1:0]            func_shared_used,
    input logic [CFG.functions-1:0][      CNT_W-1:0]            func_headroom_used,
    input logic [    CFG.hosts-1:0][      CNT_W-1:0]            host_used,
    input logic [        CNT_W-1:0]                             shared_total,
    input logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,
    input logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] lossless_used,
    input logic [  CFG.classes-1:0][      CNT_W-1:0]            class_used,
    input logic [    CFG.ports-1:0][      CNT_W-1:0]            port_used
);

  typedef logic [CNT_W-1:0] count_t;

  function automatic int unsigned host_of(input logic [FUNC_W-1:0] func);
    int unsigned host;
    host = 0;
    for (int unsigned h = 1; h < CFG.hosts; h++) begin
      if (32'(func) >= h * CFG.funcs_per_host) host = h;
    end
    return host;
  endfunction

  // EVENTS
  // Charges count in the cycle after they are offered. Releases pass one input
  // register first, so they count one cycle later.
  logic  rel_seen_valid;
  copy_t rel_seen;
  logic  hr_seen_valid;
  hr_t   hr_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_seen_valid <= 1'b0;
      hr_seen_valid  <= 1'b0;
    end else begin
      rel_seen_valid <= rel_valid;
      hr_seen_valid  <= hr_rel_valid;
    end
  end

  always_ff @(posedge clk) begin
    rel_seen <= rel;
    hr_seen  <= hr_rel;
  end

  // SHADOW COUNTERS
  // Each counter moves by its charges less its returns and releases of the cycle.
  count_t [CFG.functions-1:0][2:0] pool_sum;  // by pool code
  count_t [CFG.hosts-1:0] host_sum;
  count_t total_sum;
  count_t [CFG.ports-1:0][CFG.classes-1:0] port_hr_sum;
  count_t [CFG.ports-1:0][CFG.classes-1:0] lossless_sum;
  count_t [CFG.classes-1:0] class_sum;
  count_t [CFG.ports-1:0] port_sum;

  function automatic count_t moved(input count_t count, input logic up, input logic down,
                                   input logic released, input logic [NCELL_W-1:0] adm_cells,
                                   input logic [NCELL_W-1:0] rel_cells);
    logic [CNT_W+1:0] added;
    logic [CNT_W+1:0] taken;
    added = up ? (CNT_W + 2)'(adm_cells) : '0;
    taken = (down ? (CNT_W + 2)'(adm_cells) : '0) + (released ? (CNT_W + 2)'(rel_cells) : '0);
    return CNT_W'((CNT_W + 2)'(count) + added - taken);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_sum     <= '0;
      host_sum     <= '0;
      total_sum    <= '0;
      port_hr_sum  <= '0;
      lossless_sum <= '0;
      class_sum    <= '0;
      port_sum     <= '0;
    end else begin
      for (int unsigned f = 0; f < CFG.functions; f++) begin
        for (int unsigned pool = 0; pool < 3; pool++) begin
          automatic logic adm_hit = adm_valid && (32'(adm.func) == f) && (32'(adm.pool) == pool);
          automatic
          logic
          rel_hit = rel_seen_valid && (32'(rel_seen.func) == f) && (32'(rel_seen.pool) == pool);
          pool_sum[f][pool] <= moved(
              pool_sum[f][pool],
              adm_hit && !adm_release,
              adm_hit && adm_release,
              rel_hit,
              adm.ncells,
              rel_seen.ncells
          );
        end
      end
      for (int unsigned h = 0; h < CFG.hosts; h++) begin
        automatic logic adm_hit = adm_valid && (host_of(adm.func) == h);
        automatic logic rel_hit = rel_seen_valid && (host_of(rel_seen.func) == h);
        host_sum[h] <= moved(
            host_sum[h],
            adm_hit && !adm_release,
            adm_hit && adm_release,
            rel_hit,
            adm.ncells,
            rel_seen.ncells
        );
      end
      begin
        automatic logic adm_hit = adm_valid && (adm.pool == POOL_SHARED);
        automatic logic rel_hit = rel_seen_valid && (rel_seen.pool == POOL_SHARED);
        total_sum <= moved(
            total_sum,
            adm_hit && !adm_release,
            adm_hit && adm_release,
            rel_hit,
            adm.ncells,
            rel_seen.ncells
        );
      end
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        automatic logic adm_port = adm_valid && (32'(adm.port) == p);
        automatic logic rel_port = rel_seen_valid && (32'(rel_seen.port) == p);
        port_sum[p] <= moved(
            port_sum[p],
            adm_port && !adm_release,
            adm_port && adm_release,
            rel_port,
            adm.ncells,
            rel_seen.ncells
        );
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          automatic logic adm_hit = adm_port && (32'(adm.tclass) == c);
          automatic logic rel_hit = rel_port && (32'(rel_seen.tclass) == c);
          automatic logic adm_lossless = adm_hit && (adm.pool != POOL_HEADROOM);
          automatic
          logic
          hr_hit = hr_seen_valid && (32'(hr_seen.port) == p) && (32'(hr_seen.tclass) == c);
          lossless_sum[p][c] <= moved(
              lossless_sum[p][c],
              adm_lossless && !adm_release,
              adm_lossless && adm_release,
              rel_hit && (rel_seen.pool != POOL_HEADROOM),
              adm.ncells,
              rel_seen.ncells
          );
          port_hr_sum[p][c] <= moved(
              port_hr_sum[p][c],
              adm_hit && adm_hr && !adm_release,
              adm_hit && adm_hr && adm_release,
              hr_hit,
              adm.ncells,
              hr_seen.ncells
          );
        end
      end
      for (int unsigned c = 0; c < CFG.classes; c++) begin
        automatic logic adm_hit = adm_valid && (32'(adm.tclass) == c);
        automatic logic rel_hit = rel_seen_valid && (32'(rel_seen.tclass) == c);
        class_sum[c] <= moved(
            class_sum[c],
            adm_hit && !adm_release,
            adm_hit && adm_release,
            rel_hit,
            adm.ncells,
            rel_seen.ncells
        );
      end
    end
  end

  logic funcs_ok;
  logic pools_ok;
  logic ports_ok;
  logic pairs_ok;

  always_comb begin
    funcs_ok = 1'b1;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      if (32'(watch_func) == f) begin
        funcs_ok = (func_min_used[f] == pool_sum[f][POOL_MIN]) &&
            (func_shared_used[f] == pool_sum[f][POOL_SHARED]) &&
            (func_headroom_used[f] == pool_sum[f][POOL_HEADROOM]);
      end
    end

    pools_ok = (shared_total == total_sum);
    for (int unsigned h = 0; h < CFG.hosts; h++) begin
      if (32'(watch_host) == h) pools_ok &= (host_used[h] == host_sum[h]);
    end

    ports_ok = 1'b1;
    pairs_ok = 1'b1;
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < CFG.classes; c++) begin
        if ((32'(watch_port) == p) && (32'(watch_class) == c)) begin
          ports_ok = (port_used[p] == port_sum[p]) && (class_used[c] == class_sum[c]);
          pairs_ok = (port_hr_used[p][c] == port_hr_sum[p][c]) &&
              (lossless_used[p][c] == lossless_sum[p][c]);
        end
      end
    end
  end

  // QUEUE DEPTH
  // The depth returned for a charge holds every charge up to and including it,
  // and the releases offered two or more cycles before it.
  localparam int unsigned Q_ADDR_W = (CFG.queues > 1) ? $clog2(CFG.queues) : 1;

  logic                    rel_late_valid;
  copy_t                   rel_late;
  count_t [CFG.queues-1:0] queue_charged;
  count_t [CFG.queues-1:0] queue_released;  // releases offered two cycles ago or earlier
  count_t [           1:0] depth_expect;  // for the charges of one and two cycles ago
  count_t                  charged_before;  // counts seen by the charge of the cycle before
  count_t                  released_before;
  logic   [  Q_ADDR_W-1:0] adm_queue;
  logic   [  Q_ADDR_W-1:0] late_queue;
  count_t                  charged_now;
  count_t                  released_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rel_late_valid <= 1'b0;
    else rel_late_valid <= rel_seen_valid;
  end

  always_ff @(posedge clk) rel_late <= rel_seen;

  assign adm_queue = Q_ADDR_W'(queue_of(CFG, adm.func, adm.tclass));
  assign late_queue = Q_ADDR_W'(queue_of(CFG, rel_late.func, rel_late.tclass));
  assign charged_now = adm_release ? (queue_charged[adm_queue] - CNT_W'(adm.ncells)) :
      (queue_charged[adm_queue] + CNT_W'(adm.ncells));

  assign released_now = queue_released[adm_queue] +
      ((rel_late_valid && (late_queue == adm_queue)) ? CNT_W'(rel_late.ncells) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_charged  <= '0;
      queue_released <= '0;
    end else begin
      if (adm_valid) queue_charged[adm_queue] <= charged_now;
      if (rel_late_valid) begin
        queue_released[late_queue] <= queue_released[late_queue] + CNT_W'(rel_late.ncells);
      end
    end
  end

  always_ff @(posedge clk) begin
    depth_expect[0] <= charged_now - released_now;
    depth_expect[1] <= depth_expect[0];
    charged_before  <= queue_charged[adm_queue];
    released_before <= released_now;
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (CHECK_FUNCS) a_func_counters : assert (funcs_ok);
      if (CHECK_POOLS) a_pool_counters : assert (pools_ok);
      if (CHECK_PORTS) a_port_counters : assert (ports_ok);
      if (CHECK_PAIRS) a_pair_counters : assert (pairs_ok);
      if (CHECK_DEPTH && adm_depth_valid) a_depth : assert (adm_depth == depth_expect[1]);
    end
  end
`else
  if (CHECK_FUNCS) begin : g_funcs
    a_func_counters :
    assert property (@(posedge clk) disable iff (!rst_n) funcs_ok)
    else
      $error(
          "hum_acct_check: function %0d counters differ from their charges less releases",
          watch_func
      );
  end

  if (CHECK_POOLS) begin : g_pools
    a_pool_counters :
    assert property (@(posedge clk) disable iff (!rst_n) pools_ok)
    else
      $error(
          "hum_acct_check: shared total or host %0d differs from its charges less releases",
          watch_host
      );
  end

  if (CHECK_PORTS) begin : g_ports
    a_port_counters :
    assert property (@(posedge clk) disable iff (!rst_n) ports_ok)
    else
      $error(
          "hum_acct_check: port %0d or class %0d count differs from its charges less releases",
          watch_port,
          watch_class
      );
  end

  if (CHECK_PAIRS) begin : g_pairs
    a_pair_counters :
    assert property (@(posedge clk) disable iff (!rst_n) pairs_ok)
    else
      $error(
          "hum_acct_check: port %0d class %0d headroom or lossless count differs from its sums",
          watch_port,
          watch_class
      );
  end

  if (CHECK_DEPTH) begin : g_depth
    a_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_depth_valid |-> (adm_depth == depth_expect[1]))
    else
      $error(
          "hum_acct_check: depth %0d, charges less releases give %0d", adm_depth, depth_expect[1]
      );
  end
`endif

endmodule
