// Buffer accounts and their shadow sums with free inputs, for the proof.
module hum_acct_formal
  import hum_pkg::*;
#(
    parameter bit CHECK_FUNCS = 1'b1,
    parameter bit CHECK_POOLS = 1'b1,
    parameter bit CHECK_PORTS = 1'b1,
    parameter bit CHECK_PAIRS = 1'b1,
    parameter bit CHECK_DEPTH = 1'b1,
    localparam hum_cfg_t CFG = hum_formal_pkg::FORMAL_CFG
) (
    input logic clk,
    input logic rst_n,

    // counters under proof, any fixed choice
    input logic [$clog2(CFG.functions)-1:0] watch_func,
    input logic [$clog2(CFG.hosts)-1:0] watch_host,
    input logic [$clog2(CFG.ports)-1:0] watch_port,
    input logic [$clog2(CFG.classes)-1:0] watch_class,

    input logic       adm_valid,
    input logic       adm_release,
    input logic       adm_hr,
    input acct_copy_t adm,
    input logic       rel_valid,
    input acct_copy_t rel,
    input logic       hr_rel_valid,
    input acct_hr_t   hr_rel
);

  logic init_done;
  logic adm_depth_valid;
  logic [CNT_W-1:0] adm_depth;
  logic [CFG.functions-1:0][CNT_W-1:0] func_min_used;
  logic [CFG.functions-1:0][CNT_W-1:0] func_shared_used;
  logic [CFG.functions-1:0][CNT_W-1:0] func_headroom_used;
  logic [CFG.hosts-1:0][CNT_W-1:0] host_used;
  logic [CNT_W-1:0] shared_total;
  logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used;
  logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] lossless_used;
  logic [CFG.classes-1:0][CNT_W-1:0] class_used;
  logic [CFG.ports-1:0][CNT_W-1:0] port_used;

  // RESET
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
  end

  logic [$clog2(
CFG.functions
)+$clog2(
CFG.hosts
)+$clog2(
CFG.ports
)+$clog2(
CFG.classes
)-1:0] watch_first;

  always_ff @(posedge clk) begin
    if (first_cycle) watch_first <= {watch_func, watch_host, watch_port, watch_class};
  end

  always_comb begin
    if (!first_cycle) assume ({watch_func, watch_host, watch_port, watch_class} == watch_first);
  end

  // INPUT CONTRACT
  function automatic logic copy_ok(input acct_copy_t copy);
    return (32'(copy.func) < CFG.functions) && (32'(copy.tclass) < CFG.classes) &&
        (32'(copy.port) < CFG.ports) && (copy.ncells != '0) && (copy.pool != 2'd3);
  endfunction

  always_comb begin
    if (!init_done) assume (!adm_valid && !rel_valid && !hr_rel_valid);
    if (adm_valid) assume (copy_ok(adm));
    if (rel_valid) assume (copy_ok(rel));
    if (hr_rel_valid) begin
      assume ((32'(hr_rel.tclass) < CFG.classes) && (32'(hr_rel.port) < CFG.ports));
    end
  end

  hum_acct #(
      .CFG(CFG)
  ) u_acct (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .adm_valid         (adm_valid),
      .adm_release       (adm_release),
      .adm_hr            (adm_hr),
      .adm               (adm),
      .adm_depth_valid   (adm_depth_valid),
      .adm_depth         (adm_depth),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .rel_stall_out     (1'b0),
      .hr_rel_valid      (hr_rel_valid),
      .hr_rel            (hr_rel),
      .stall_valid       (1'b0),
      .stall             ('0),
      .func_min_used     (func_min_used),
      .func_shared_used  (func_shared_used),
      .func_headroom_used(func_headroom_used),
      .host_used         (host_used),
      .shared_total      (shared_total),
      .port_hr_used      (port_hr_used),
      .lossless_used     (lossless_used),
      .class_used        (class_used),
      .port_used         (port_used)
  );

  hum_acct_check #(
      .CFG        (CFG),
      .CHECK_FUNCS(CHECK_FUNCS),
      .CHECK_POOLS(CHECK_POOLS),
      .CHECK_PORTS(CHECK_PORTS),
      .CHECK_PAIRS(CHECK_PAIRS),
      .CHECK_DEPTH(CHECK_DEPTH)
  ) u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .watch_func        (watch_func),
      .watch_host        (watch_host),
      .watch_port        (watch_port),
      .watch_class       (watch_class),
      .adm_valid         (adm_valid),
      .adm_release       (adm_release),
      .adm_hr            (adm_hr),
      .adm               (adm),
      .adm_depth_valid   (adm_depth_valid),
      .adm_depth         (adm_depth),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .hr_rel_valid      (hr_rel_valid),
      .hr_rel            (hr_rel),
      .func_min_used     (func_min_used),
      .func_shared_used  (func_shared_used),
      .func_headroom_used(func_headroom_used),
      .host_used         (host_used),
      .shared_total      (shared_total),
      .port_hr_used      (port_hr_used),
      .lossless_used     (lossless_used),
      .class_used        (class_used),
      .port_used         (port_used)
  );

  // DEPTH LEMMAS
  // The counts read from the queue RAMs, directly or forwarded, equal the shadow
  // sums. Each is proved in its own step, so the depth check needs no long chain.
  logic [CNT_W-1:0] released_old;

  assign released_old = u_acct.release_fwd ? u_acct.release_fwd_count : u_acct.released_rdata;

  always_ff @(posedge clk) begin
    if (rst_n && CHECK_DEPTH) begin
      if (u_acct.charge_valid) begin
        a_charged_read : assert (u_acct.charged_old == u_check.charged_before);
        a_released_read : assert (u_acct.released_seen == u_check.released_before);
        a_charged_written :
        assert (u_acct.charged_new == u_check.queue_charged[u_acct.charge_queue]);
      end
      if (u_acct.release_valid) begin
        a_released_kept : assert (released_old == u_check.queue_released[u_check.late_queue]);
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_charge_meets_release :
      cover (u_acct.charge_valid && u_acct.release_valid &&
                                      (u_acct.charge_queue == u_acct.release_queue));
      c_depth_forwarded : cover (u_acct.charge_valid && u_acct.charge_fwd && u_acct.charge_rel_fwd);
    end
  end

endmodule
