// Doorbell FIFOs of four entries per TX queue, with each head's cell count in flops.
module hum_tx_fetch_sched_db
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // PUSH
    input  logic                push_valid,
    input  logic [ QUEUE_W-1:0] push_queue,
    input  logic [   LEN_W-1:0] push_len,
    input  logic [HANDLE_W-1:0] push_handle,
    output logic                push_full,    // queue of push_queue holds four

    // POP
    // The function is known a cycle ahead and the class late in the cycle, so the
    // count and head slot of every class of the function are selected early.
    input  logic                pop_valid,
    input  logic [  FUNC_W-1:0] pop_func,
    input  logic [ CLASS_W-1:0] pop_class,
    output logic [   LEN_W-1:0] pop_len,    // the popped doorbell, one cycle later
    output logic [HANDLE_W-1:0] pop_handle,

    // QUEUE STATE
    output logic [CFG.queues-1:0]              head_valid,
    output logic [CFG.queues-1:0][NCELL_W-1:0] head_cells,
    output logic [CFG.queues-1:0]              nonempty
);

  localparam int unsigned QUEUES = CFG.queues;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);
  localparam int unsigned CLASS_IDX_W = $clog2(CFG.classes);
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned Q_ADDR_W = $clog2(QUEUES);
  localparam int unsigned RAM_DEPTH = QUEUES * ENTRIES;
  localparam int unsigned RAM_ADDR_W = Q_ADDR_W + SLOT_W;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(ENTRIES);

  typedef struct packed {
    logic [LEN_W-1:0]    len;
    logic [HANDLE_W-1:0] handle;
  } entry_t;

  logic [  QUEUES-1:0][COUNT_W-1:0] count;
  logic [  QUEUES-1:0][ SLOT_W-1:0] head_slot;

  // PUSH AND POP TARGETS
  logic [Q_ADDR_W-1:0]              push_addr;
  logic [Q_ADDR_W-1:0]              pop_addr;
  logic [ COUNT_W-1:0]              push_count;
  logic [  SLOT_W-1:0]              push_slot;
  logic [ COUNT_W-1:0]              pop_count;
  logic [  SLOT_W-1:0]              pop_slot;
  logic [  SLOT_W-1:0]              next_slot;
  logic                             same_queue;
  logic                             push_to_empty;
  logic                             refill;
  logic                             refill_bypass;
  logic [ NCELL_W-1:0]              push_cells;

  assign push_addr = Q_ADDR_W'(push_queue);
  logic [CLASSES-1:0][COUNT_W-1:0] row_count;
  logic [CLASSES-1:0][ SLOT_W-1:0] row_slot;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      row_count[c] = count[Q_ADDR_W'({FUNC_IDX_W'(pop_func), CLASS_IDX_W'(c)})];
      row_slot[c]  = head_slot[Q_ADDR_W'({FUNC_IDX_W'(pop_func), CLASS_IDX_W'(c)})];
    end
  end

  assign pop_addr = Q_ADDR_W'({FUNC_IDX_W'(pop_func), CLASS_IDX_W'(pop_class)});
  assign push_count = count[push_addr];
  assign push_slot = head_slot[push_addr] + SLOT_W'(push_count);
  assign push_full = (push_count == FULL_COUNT);
  assign pop_count = row_count[CLASS_IDX_W'(pop_class)];
  assign pop_slot = row_slot[CLASS_IDX_W'(pop_class)];
  assign next_slot = pop_slot + 1'b1;
  assign push_cells = cells_of_len(push_len);

  assign same_queue = push_valid && pop_valid && (push_addr == pop_addr);

  // The pop leaves a head behind when the queue held two or more, or when a push
  // to the same queue lands in the slot after the popped one. That push is not in
  // the RAM yet, so its cell count comes from the push itself.
  assign refill = pop_valid && ((pop_count > COUNT_W'(1)) || same_queue);
  assign refill_bypass = same_queue && (pop_count == COUNT_W'(1));
  assign push_to_empty = push_valid && (push_count == '0);

  // COUNTS AND HEAD SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= '0;
      head_slot <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        if (push_valid && (push_addr == Q_ADDR_W'(q)) && !(pop_valid && (pop_addr == Q_ADDR_W'(q)))) begin
          count[q] <= count[q] + 1'b1;
        end else if (pop_valid && (pop_addr == Q_ADDR_W'(q)) && !(push_valid && (push_addr == Q_ADDR_W'(q)))) begin
          count[q] <= count[q] - 1'b1;
        end
        if (pop_valid && (pop_addr == Q_ADDR_W'(q))) head_slot[q] <= head_slot[q] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) nonempty[q] = (count[q] != '0);
  end

  // DOORBELL RAMS
  // The full entry is read for the fetch, and a second RAM of cell counts gives the
  // next head in the same cycle.
  entry_t               push_entry;
  entry_t               pop_entry;
  logic   [NCELL_W-1:0] next_cells;

  assign push_entry.len = push_len;
  assign push_entry.handle = push_handle;

  hum_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .clk  (clk),
      .we   (push_valid),
      .waddr(RAM_ADDR_W'({push_addr, push_slot})),
      .wdata(push_entry),
      .re   (pop_valid),
      .raddr(RAM_ADDR_W'({pop_addr, pop_slot})),
      .rdata(pop_entry)
  );

  hum_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(NCELL_W)
  ) u_cells_ram (
      .clk  (clk),
      .we   (push_valid),
      .waddr(RAM_ADDR_W'({push_addr, push_slot})),
      .wdata(push_cells),
      .re   (refill),
      .raddr(RAM_ADDR_W'({pop_addr, next_slot})),
      .rdata(next_cells)
  );

  assign pop_len = pop_entry.len;
  assign pop_handle = pop_entry.handle;

  // HEAD REFILL
  logic                refill_q;
  logic                bypass_q;
  logic [Q_ADDR_W-1:0] refill_addr_q;
  logic [ NCELL_W-1:0] bypass_cells_q;
  logic [ NCELL_W-1:0] refill_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
    end else begin
      refill_q <= refill;
    end
  end

  always_ff @(posedge clk) begin
    if (refill) begin
      refill_addr_q  <= pop_addr;
      bypass_q       <= refill_bypass;
      bypass_cells_q <= push_cells;
    end
  end

  assign refill_cells = bypass_q ? bypass_cells_q : next_cells;

  // A popped queue has no valid head until its refill lands in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        if (pop_valid && (pop_addr == Q_ADDR_W'(q))) begin
          head_valid[q] <= 1'b0;
        end else if ((refill_q && (refill_addr_q == Q_ADDR_W'(q))) ||
                     (push_to_empty && (push_addr == Q_ADDR_W'(q)))) begin
          head_valid[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      if (refill_q && (refill_addr_q == Q_ADDR_W'(q))) begin
        head_cells[q] <= refill_cells;
      end else if (push_to_empty && (push_addr == Q_ADDR_W'(q))) begin
        head_cells[q] <= push_cells;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !push_full);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_valid[pop_addr]);

  a_push_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> (32'(push_queue) < QUEUES));

  a_pop_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> ((32'(pop_func) < CFG.functions) && (32'(pop_class) < CLASSES)));

  a_head_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (head_valid & ~nonempty) == '0);

  a_refill_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) refill_q |-> nonempty[refill_addr_q]);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> (push_count <= FULL_COUNT));
`endif

endmodule
