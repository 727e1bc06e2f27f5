// Replay window of the replication head: copies issued and not yet past their decision.
module hum_rx_rep_replay
  import hum_pkg::*;
#(
    parameter  type         slot_t = hum_rx_adm_pkg::adm_slot_t,
    parameter  int unsigned DEPTH  = 4,                           // stages 0 to 3
    localparam int unsigned PTR_W  = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // ISSUE AT STAGE 0
    input  logic  new_valid,     // slot taken from the queue head
    input  slot_t new_slot,
    output logic  room,
    input  logic  replay_take,   // slot at the replay pointer issued again
    output logic  replay_valid,
    output slot_t replay_slot,

    // DECISION AT STAGE 3
    input logic retire,  // oldest slot decided
    input logic rewind,  // oldest slot waits, so it and every later slot are issued again

    // FUNCTION-LEVEL RESET SWEEP
    input logic              sweep_start,
    input logic [FUNC_W-1:0] sweep_func
);

  typedef logic [PTR_W-1:0] ptr_t;

  slot_t             slots                                      [DEPTH];
  ptr_t              write_ptr;  // next slot to write
  ptr_t              replay_ptr;  // next slot to issue again
  ptr_t              oldest_ptr;  // oldest slot not yet decided
  logic  [PTR_W-2:0] write_row;
  logic  [PTR_W-2:0] replay_row;

  assign write_row    = write_ptr[PTR_W-2:0];
  assign replay_row   = replay_ptr[PTR_W-2:0];
  assign room         = (32'(ptr_t'(write_ptr - oldest_ptr)) < DEPTH);
  assign replay_valid = (replay_ptr != write_ptr);
  assign replay_slot  = slots[replay_row];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      replay_ptr <= '0;
      oldest_ptr <= '0;
    end else begin
      if (new_valid) write_ptr <= write_ptr + 1'b1;
      if (retire) oldest_ptr <= oldest_ptr + 1'b1;
      if (rewind) replay_ptr <= oldest_ptr;
      else if (replay_take || new_valid) replay_ptr <= replay_ptr + 1'b1;
    end
  end

  // SLOTS
  // A sweep marks the copies of its function already out of the queue, so that they
  // are refused even if they are decided after the sweep has ended.
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (new_valid && (32'(write_row) == k)) begin
        slots[k]       <= new_slot;
        slots[k].swept <= new_slot.swept || (sweep_start && (new_slot.func == sweep_func));
      end else if (sweep_start && (slots[k].func == sweep_func)) begin
        slots[k].swept <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    a_depth_power :
    assert (2 ** (PTR_W - 1) == DEPTH)
    else $fatal(1, "hum_rx_rep_replay: depth must be a power of two");
  end

  a_new_room :
  assert property (@(posedge clk) disable iff (!rst_n) new_valid |-> room);

  a_new_after_replays :
  assert property (@(posedge clk) disable iff (!rst_n) new_valid |-> !replay_valid);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> replay_valid);

  a_decide_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retire || rewind) |-> (oldest_ptr != replay_ptr));

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(retire && rewind));
`endif

endmodule
