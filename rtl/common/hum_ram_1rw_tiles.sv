// Single-port RAM tiled from the ASAP7 single-port SRAM macros.
module hum_ram_1rw_tiles #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO TABLE
  // Depth, width and footprint in nm from the macro LEFs. The footprint includes
  // the 2 um placement halo on every side, so many small macros do not win on
  // array area alone.
  localparam int unsigned KINDS = 9;
  localparam int unsigned KIND_DEPTH[KINDS] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int unsigned KIND_WIDTH[KINDS] = '{39, 256, 32, 34, 64, 256, 21, 25, 28};
  localparam int unsigned KIND_X_NM[KINDS] = '{
      20330,
      33250,
      8360,
      8930,
      16720,
      33250,
      5510,
      13110,
      14630
  };
  localparam int unsigned KIND_Y_NM[KINDS] = '{
      166600,
      84000,
      42000,
      42000,
      21600,
      46800,
      11200,
      6000,
      6000
  };
  localparam int unsigned HALO_NM = 4000;

  // Smallest total footprint wins, then the fewest macros.
  function automatic int unsigned pick_kind();
    longint unsigned best_area;
    int unsigned     best_count;
    int unsigned     best;
    best_area  = '1;
    best_count = '1;
    best       = 0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      int unsigned     count;
      longint unsigned area;
      count = ((DEPTH + KIND_DEPTH[k] - 1) / KIND_DEPTH[k]) *
          ((WIDTH + KIND_WIDTH[k] - 1) / KIND_WIDTH[k]);
      area = longint'(count) * longint'(KIND_X_NM[k] + HALO_NM) * longint'(KIND_Y_NM[k] + HALO_NM);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best_area  = area;
        best_count = count;
        best       = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind();
  localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0]             word;
  logic [       ROW_W-1:0]             row;
  logic [        ROWS-1:0]             row_enable;
  logic [      WIDE_W-1:0]             wide_wdata;
  logic [        ROWS-1:0][WIDE_W-1:0] row_rdata;
  logic                                read_q;
  logic [       ROW_W-1:0]             row_q;
  logic [       WIDTH-1:0]             selected;
  logic [       WIDTH-1:0]             hold_q;

  // ADDRESS SPLIT
  assign word = MACRO_ADDR_W'(addr);
  if (ROWS > 1) begin : g_rows
    assign row = ROW_W'(addr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign row = '0;
  end

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_enable[r] = en && (row == ROW_W'(r));
    end
  end

  assign wide_wdata = WIDE_W'(wdata);

  // MACRO ARRAY
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      case (KIND)
        0: begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        1: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        2: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        3: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        5: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        6: begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        7: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        default:
        begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk   (clk),
              .ce_in (row_enable[r]),
              .we_in (we),
              .addr_in(word),
              .wd_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      endcase
    end
  end

  // READ DATA
  // The macro output is not held after a write or an idle cycle, so the last
  // read is kept in a register to give the wrapper's hold behaviour.
  always_ff @(posedge clk) begin
    read_q <= en && !we;
    if (en && !we) row_q <= row;
    if (read_q) hold_q <= selected;
  end

  assign selected = row_rdata[row_q][WIDTH-1:0];
  assign rdata    = read_q ? selected : hold_q;

endmodule
