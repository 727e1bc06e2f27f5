// Single-port RAM, read data registered one cycle after a read.
module hum_ram_1rw #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef HUM_RAM_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
`ifdef HUM_RAM_MACROS
    hum_ram_1rw_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Plain always for the array, because the model's initial block also writes it.
    always @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata <= mem[addr];
    end

`ifndef SYNTHESIS
    // RANDOM POWER-UP CONTENTS
    // The model starts from random data so that a unit relying on contents it
    // never wrote fails in simulation.
    localparam int unsigned FILL_WORDS = (WIDTH + 31) / 32;
    initial begin
      logic [WIDTH-1:0] fill;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned w = 0; w < FILL_WORDS; w++) fill = WIDTH'({fill, $urandom});
        mem[i] = fill;
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The random start state can show an edge at time zero, before any reset was
  // applied to the units that drive these ports, so the checks start after it.
  a_addr_range :
  assert property (@(posedge clk) disable iff ($realtime == 0) (en === 1'b1) |-> (32'(addr) < DEPTH))
  else $error("hum_ram_1rw: address %0d out of range", addr);

  a_ctrl_known :
  assert property (@(posedge clk) disable iff ($realtime == 0) (en === 1'b1) |-> !$isunknown(we))
  else $error("hum_ram_1rw: write enable unknown");
`endif

endmodule
