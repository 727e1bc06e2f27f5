// Account and headroom release ports of the read engine's release unit.
module hum_re_accounts
  import hum_pkg::*;
#(
    parameter type rel_t = hum_pkg::acct_copy_t,
    parameter type hr_t  = hum_pkg::acct_hr_t
) (
    input logic clk,
    input logic rst_n,

    // DISCARD RELEASES
    input  logic drop_in_valid,
    output logic drop_in_ready,
    input  rel_t drop_in,

    // COPIES THAT LEFT THE LINK
    input  logic retire_valid,
    output logic retire_ready,
    input  rel_t retire,
    input  logic retire_stall_out, // its lossless occupancy left with drop mode

    // HEADROOM
    input  logic rep_hr_valid,  // a copy count completed a replicated headroom frame
    input  hr_t  rep_hr,
    input  logic uni_hr_valid,  // queued headroom of unicast frames
    output logic uni_hr_ready,
    input  hr_t  uni_hr,

    // ACCOUNTS
    output logic rel_valid,
    output rel_t rel,
    output logic rel_stall_out,
    output logic hr_rel_valid,
    output hr_t  hr_rel
);

  localparam int unsigned DROP_DEPTH = 2;
  localparam int unsigned DROP_CNT_W = $clog2(DROP_DEPTH + 1);

  // DISCARD RELEASES
  logic                  drop_valid;
  rel_t                  drop_out;
  // verilator lint_off UNUSEDSIGNAL
  logic [DROP_CNT_W-1:0] drop_count;  // room is taken from in_ready
  // verilator lint_on UNUSEDSIGNAL
  logic                  drop_take;
  logic                  drop_turn;  // a waiting discard release goes next
  logic                  retire_take;

  hum_fifo #(
      .DEPTH (DROP_DEPTH),
      .data_t(rel_t)
  ) u_drop_rels (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_in_valid),
      .in_ready (drop_in_ready),
      .in_data  (drop_in),
      .out_valid(drop_valid),
      .out_ready(drop_take),
      .out_data (drop_out),
      .count    (drop_count)
  );

  // Discard releases and retires share the account port. When both wait they take
  // turns, so a retire is never held for more than one cycle by discards.
  assign drop_take = drop_valid && (drop_turn || !retire_valid);
  assign retire_ready = !(drop_valid && drop_turn);
  assign retire_take = retire_valid && retire_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_turn <= 1'b0;
    end else if (drop_take) begin
      drop_turn <= 1'b0;
    end else if (retire_take && drop_valid) begin
      drop_turn <= 1'b1;
    end
  end

  // HEADROOM
  // Headroom goes back when the frame's cells are freed, at the count that
  // completes a replicated frame. That count cannot wait, so it goes ahead of the
  // queued headroom of unicast frames.
  assign uni_hr_ready = !rep_hr_valid;

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid     <= 1'b0;
      rel_stall_out <= 1'b0;
      hr_rel_valid  <= 1'b0;
    end else begin
      rel_valid     <= drop_take || retire_take;
      rel_stall_out <= retire_take && retire_stall_out;
      hr_rel_valid  <= rep_hr_valid || uni_hr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_take) begin
      rel <= retire;
    end else if (drop_take) begin
      rel <= drop_out;
    end
    if (rep_hr_valid) begin
      hr_rel <= rep_hr;
    end else if (uni_hr_valid) begin
      hr_rel <= uni_hr;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_rel :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_take && retire_take));

  a_one_hr :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rep_hr_valid) + 32'(uni_hr_valid && uni_hr_ready) <= 1);

  a_drop_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_in_valid |-> drop_in_ready);

  // A retire waits at most one cycle for discard releases.
  a_retire_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retire_valid && !retire_ready) |=> (retire_valid -> retire_ready));
`endif

endmodule
