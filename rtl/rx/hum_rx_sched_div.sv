// Shift-subtract divider for the per-function WFQ charges of one host.
module hum_rx_sched_div
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned LIDX_W = $clog2(NF),
    localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0]               need,   // functions whose charge is out of date
    input logic [NF-1:0][WEIGHT_W-1:0] weight, // divisor of each, never zero

    output logic                upd_valid,
    output logic [  LIDX_W-1:0] upd_local,
    output logic [   QUO_W-1:0] upd_quo,
    output logic [WEIGHT_W-1:0] upd_rem,
    output logic [WEIGHT_W-1:0] upd_weight  // divisor the result was computed from
);

  // The dividend 2048 * 2^F is a single one bit, at the top of the quotient.
  localparam int unsigned DIV_BITS = QUO_W;
  localparam int unsigned STEP_W = $clog2(DIV_BITS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(DIV_BITS - 1);
  localparam logic [LIDX_W-1:0] LAST_LOCAL = LIDX_W'(NF - 1);

  typedef enum logic {
    DIV_IDLE,
    DIV_STEP
  } div_state_e;

  div_state_e                state;
  logic       [  LIDX_W-1:0] local_idx;
  logic       [  LIDX_W-1:0] next_ptr;  // search starts past the last division
  logic       [  STEP_W-1:0] step;
  logic       [WEIGHT_W-1:0] divisor;
  logic       [  WEIGHT_W:0] partial;
  logic       [   QUO_W-2:0] quotient;  // bits taken so far
  logic       [  WEIGHT_W:0] shifted;
  logic                      fits;
  logic                      pick_found;
  logic       [  LIDX_W-1:0] pick_local;
  logic                      last_step;

  // NEXT FUNCTION
  // The result of a division lands in the tables one cycle after the last step,
  // so the search skips the function just divided.
  hum_ffs #(
      .N(NF)
  ) u_pick (
      .vec  (need),
      .ptr  (next_ptr),
      .found(pick_found),
      .index(pick_local)
  );

  // ONE QUOTIENT BIT PER CYCLE
  assign shifted   = {partial[WEIGHT_W-1:0], (step == '0)};
  assign fits      = (shifted >= {1'b0, divisor});
  assign last_step = (state == DIV_STEP) && (step == LAST_STEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= DIV_IDLE;
      local_idx <= '0;
      next_ptr  <= '0;
      step      <= '0;
      divisor   <= WEIGHT_W'(1);
      partial   <= '0;
      quotient  <= '0;
    end else begin
      case (state)
        DIV_IDLE: begin
          if (pick_found) begin
            local_idx <= pick_local;
            divisor   <= weight[pick_local];
            partial   <= '0;
            quotient  <= '0;
            step      <= '0;
            state     <= DIV_STEP;
          end
        end

        DIV_STEP: begin
          partial  <= fits ? shifted - {1'b0, divisor} : shifted;
          quotient <= {quotient[QUO_W-3:0], fits};
          step     <= step + 1'b1;
          if (step == LAST_STEP) begin
            next_ptr <= (local_idx == LAST_LOCAL) ? '0 : local_idx + 1'b1;
            state    <= DIV_IDLE;
          end
        end

        default: state <= DIV_IDLE;
      endcase
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) upd_valid <= 1'b0;
    else upd_valid <= last_step;
  end

  always_ff @(posedge clk) begin
    if (last_step) begin
      upd_local  <= local_idx;
      upd_quo    <= {quotient, fits};
      upd_rem    <= fits ? WEIGHT_W'(shifted - {1'b0, divisor}) : WEIGHT_W'(shifted);
      upd_weight <= divisor;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_local_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(local_idx) < NF);

  a_partial_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == DIV_STEP) |-> (partial < {1'b0, divisor}));

  a_divisor_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) (state == DIV_STEP) |-> (divisor != '0));

  a_result_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid |-> (((QUO_W + WEIGHT_W)'(upd_quo) * upd_weight + (QUO_W + WEIGHT_W)'(upd_rem))
                     == (QUO_W + WEIGHT_W)'(QUANTUM_BYTES) << CFG.tag_frac)
                    && (upd_rem < upd_weight));
`endif

endmodule
