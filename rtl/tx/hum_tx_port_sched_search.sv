// Function searches of one port scheduler: WFQ among the functions of each open class.
module hum_tx_port_sched_search
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NQ = CFG.queues,
    localparam int unsigned FIDX_W = $clog2(NF),
    localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1,
    localparam int unsigned TAG_W = CFG.tag_w,
    localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1
) (
    input logic clk,
    input logic rst_n,

    // Scheduler state
    input logic [NQ-1:0][ TAG_W-1:0] tag,
    input logic [NC-1:0][ TAG_W-1:0] vtime,
    input logic [NC-1:0][FIDX_W-1:0] rr_ptr,
    input logic [NQ-1:0]             cand,       // registered candidates per queue
    input logic [NF-1:0][ QUO_W-1:0] func_quo,   // charge quotients of the active bank
    input logic [NQ-1:0]             carry,      // the residue adds a unit at the next charge
    input logic [NC-1:0]             keys_want,  // classes ready for a search
    input logic [NC-1:0]             searching,  // classes with a search open

    // Keys taken
    output logic              keys_go,
    output logic [CIDX_W-1:0] keys_class,

    // Result of one class per cycle
    output logic              res_go,
    output logic [CIDX_W-1:0] res_class,
    output logic              res_found,
    output logic [FIDX_W-1:0] res_func,
    input  logic              res_take    // the result is used or dropped now
);

  localparam sel_cfg_t SEL_FUNC = sel_cfg_tx_func(CFG);
  localparam logic [TAG_W-1:0] KEY_BASE = TAG_W'(1) << (TAG_W - 2);  // key of a tag at virtual time
  localparam logic [CIDX_W-1:0] LAST_CLASS = CIDX_W'(NC - 1);

  // KEY STAGE
  logic [CIDX_W-1:0] keys_ptr;
  logic [ TAG_W-1:0] keys_vtime;

  hum_ffs #(
      .N(NC)
  ) u_keys_pick (
      .vec  (keys_want),
      .ptr  (keys_ptr),
      .found(keys_go),
      .index(keys_class)
  );

  assign keys_vtime = vtime[keys_class];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) keys_ptr <= '0;
    else if (keys_go) keys_ptr <= (keys_class == LAST_CLASS) ? '0 : keys_class + 1'b1;
  end

  // More than one bit set, by a tree of (any, many) pairs
  function automatic logic many_set(input logic [NF-1:0] vec);
    logic [NF-1:0] any;
    logic [NF-1:0] many;
    int unsigned width;
    any   = vec;
    many  = '0;
    width = NF;
    for (int unsigned level = 0; level < FIDX_W; level++) begin
      for (int unsigned i = 0; i < (width + 1) / 2; i++) begin
        logic any_pair;
        logic many_pair;
        any_pair = any[2*i] | (((2 * i + 1) < width) ? any[2*i+1] : 1'b0);
        many_pair = many[2*i] | (((2 * i + 1) < width) ? (many[2*i+1] | (any[2*i] & any[2*i+1])) : 1'b0);
        any[i] = any_pair;
        many[i] = many_pair;
      end
      width = (width + 1) / 2;
    end
    return many[0];
  endfunction

  // FUNCTION KEYS OF ONE CLASS
  // The key is the finish tag of the queue's next decision, its start tag plus the
  // charge, taken relative to virtual time and moved up a quarter of the range. The
  // start tag is held within one charge of virtual time, as the decision takes it:
  // a finish tag behind virtual time counts as virtual time, and a start tag more
  // than the quotient and one unit ahead counts as that far ahead. Both only happen
  // after a weight commit or to a queue that refilled while its class was decided.
  logic [    NF-1:0][TAG_W-1:0] func_key_q;
  logic [    NF-1:0]            func_cand_q;
  logic                         func_lone_q;  // one candidate at most
  logic                         launch_valid;
  logic [CIDX_W-1:0]            launch_class;

  logic [    NF-1:0][TAG_W-1:0] func_tag;
  logic [    NF-1:0]            func_extra;
  logic [    NF-1:0][TAG_W-1:0] func_finish;

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) begin
      func_tag[f]   = tag[f*NC+32'(keys_class)];
      func_extra[f] = carry[f*NC+32'(keys_class)];
    end
  end

  // The key needs the held finish only, not whether the start was held ahead.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar f = 0; f < NF; f++) begin : g_bound
    hum_tx_start_bound #(
        .TAG_W(TAG_W),
        .QUO_W(QUO_W)
    ) u_bound (
        .tag    (func_tag[f]),
        .vtime  (keys_vtime),
        .quo    (func_quo[f]),
        .extra  (func_extra[f]),
        .lead   (),
        .finish (func_finish[f]),
        .charged(),
        .high   ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (keys_go) begin
      for (int unsigned f = 0; f < NF; f++) func_key_q[f] <= KEY_BASE + func_finish[f];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_cand_q  <= '0;
      func_lone_q  <= 1'b0;
      launch_valid <= 1'b0;
      launch_class <= '0;
    end else begin
      launch_valid <= keys_go;
      if (keys_go) begin
        logic [NF-1:0] class_cand;
        for (int unsigned f = 0; f < NF; f++) class_cand[f] = cand[f*NC+32'(keys_class)];
        launch_class <= keys_class;
        func_cand_q  <= class_cand;
        func_lone_q  <= !many_set(class_cand);
      end
    end
  end

  // LAUNCH STAGE
  logic                    func_fast_found;
  logic [      FIDX_W-1:0] func_fast_index;
  logic                    func_launch;
  logic                    func_sel_valid;
  logic                    func_sel_found;
  logic [      FIDX_W-1:0] func_sel_index;
  logic [      CIDX_W-1:0] func_sel_class;
  logic                    flight_ready;
  logic                    flight_valid;
  logic [$clog2(NC+1)-1:0] flight_count;

  // A lone candidate is taken without a search.
  hum_ffs #(
      .N(NF)
  ) u_func_fast (
      .vec  (func_lone_q ? func_cand_q : '0),
      .ptr  (rr_ptr[launch_class]),
      .found(func_fast_found),
      .index(func_fast_index)
  );

  assign func_launch = launch_valid && (|func_cand_q) && !func_fast_found;

  hum_wfq_selector #(
      .SEL(SEL_FUNC)
  ) u_func_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (func_launch),
      .in_cand  (func_cand_q),
      .in_key   (func_key_q),
      .in_ptr   (rr_ptr[launch_class]),
      .out_valid(func_sel_valid),
      .out_found(func_sel_found),
      .out_index(func_sel_index),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_tied ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Classes of the searches in flight, in launch order
  hum_fifo #(
      .DEPTH(NC),
      .WIDTH(CIDX_W)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (func_launch),
      .in_ready (flight_ready),
      .in_data  (launch_class),
      .out_valid(flight_valid),
      .out_ready(func_sel_valid),
      .out_data (func_sel_class),
      .count    (flight_count)
  );

  // RESULTS
  // A class with one candidate or none has its result at launch. The selector's result of another class can land in the same cycle.
  logic [    NC-1:0]             res_valid;
  logic [    NC-1:0]             res_found_q;
  logic [    NC-1:0][FIDX_W-1:0] res_func_q;
  logic [CIDX_W-1:0]             res_ptr;

  hum_ffs #(
      .N(NC)
  ) u_res_pick (
      .vec  (res_valid),
      .ptr  (res_ptr),
      .found(res_go),
      .index(res_class)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_ptr <= '0;
    else if (res_go) res_ptr <= (res_class == LAST_CLASS) ? '0 : res_class + 1'b1;
  end

  assign res_found = res_found_q[res_class];
  assign res_func  = res_func_q[res_class];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid   <= '0;
      res_found_q <= '0;
      res_func_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NC; c++) begin
        if (launch_valid && !func_launch && (launch_class == CIDX_W'(c))) begin
          res_valid[c]   <= 1'b1;
          res_found_q[c] <= func_fast_found;
          res_func_q[c]  <= func_fast_index;
        end else if (func_sel_valid && (func_sel_class == CIDX_W'(c))) begin
          res_valid[c]   <= 1'b1;
          res_found_q[c] <= func_sel_found;
          res_func_q[c]  <= func_sel_index;
        end else if ((res_class == CIDX_W'(c)) && res_take) begin
          res_valid[c] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) func_launch |-> flight_ready);

  a_flight_result :
  assert property (@(posedge clk) disable iff (!rst_n) func_sel_valid |-> flight_valid);

  // One search at most per class, and a class being written is never searched.
  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flight_count) <= NC);

  a_launch_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_valid |-> searching[launch_class] && !res_valid[launch_class]);

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      func_sel_valid |-> searching[func_sel_class] && !res_valid[func_sel_class]);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_take |-> res_go);
`endif

endmodule
