// Shift-subtract divider for the per-function WFQ charge of one host.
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

    input logic                        start,  // divide every function again
    input logic [NF-1:0][WEIGHT_W-1:0] weight,

    output logic                upd_valid,
    output logic [  LIDX_W-1:0] upd_local,
    output logic [   QUO_W-1:0] upd_quo,
    output logic [WEIGHT_W-1:0] upd_rem,
    output logic [WEIGHT_W-1:0] upd_weight  // divisor, zero taken as one
);

  // The dividend 2048 * 2^F is a single one bit, at the top of the quotient.
  localparam int unsigned DIV_BITS = QUO_W;
  localparam int unsigned STEP_W = $clog2(DIV_BITS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(DIV_BITS - 1);
  localparam logic [LIDX_W-1:0] LAST_LOCAL = LIDX_W'(NF - 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_LOAD,
    DIV_STEP
  } div_state_e;

  div_state_e                state;
  logic                      restart;  // a commit arrived mid-sweep
  logic       [  LIDX_W-1:0] local_idx;
  logic       [  STEP_W-1:0] step;
  logic       [WEIGHT_W-1:0] divisor;
  logic       [  WEIGHT_W:0] partial;
  logic       [   QUO_W-2:0] quotient;  // bits taken so far
  logic       [  WEIGHT_W:0] shifted;
  logic                      fits;

  // ONE QUOTIENT BIT PER CYCLE
  assign shifted = {partial[WEIGHT_W-1:0], (step == '0)};
  assign fits    = (shifted >= {1'b0, divisor});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= DIV_LOAD;
      restart   <= 1'b0;
      local_idx <= '0;
      step      <= '0;
      divisor   <= WEIGHT_W'(1);
      partial   <= '0;
      quotient  <= '0;
    end else begin
      case (state)
        DIV_IDLE: begin
          if (start) begin
            local_idx <= '0;
            state     <= DIV_LOAD;
          end
        end

        DIV_LOAD: begin
          divisor  <= (weight[local_idx] == '0) ? WEIGHT_W'(1) : weight[local_idx];
          partial  <= '0;
          quotient <= '0;
          step     <= '0;
          restart  <= start;
          state    <= DIV_STEP;
        end

        DIV_STEP: begin
          partial  <= fits ? shifted - {1'b0, divisor} : shifted;
          quotient <= {quotient[QUO_W-3:0], fits};
          step     <= step + 1'b1;
          if (step == LAST_STEP) begin
            if (restart || start) begin
              local_idx <= '0;
              state     <= DIV_LOAD;
            end else if (local_idx == LAST_LOCAL) begin
              state <= DIV_IDLE;
            end else begin
              local_idx <= local_idx + 1'b1;
              state     <= DIV_LOAD;
            end
          end else if (start) begin
            restart <= 1'b1;
          end
        end

        default: state <= DIV_IDLE;
      endcase
    end
  end

  // RESULT
  // Written back in the cycle after the last step. A result computed under a
  // superseded weight is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= (state == DIV_STEP) && (step == LAST_STEP) && !restart && !start;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == DIV_STEP) && (step == LAST_STEP)) begin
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
