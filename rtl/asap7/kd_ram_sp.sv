// ============================================================================
// kd_ram_sp.sv
// Single-port RAM tiled from ASAP7 SRAM macros
// ============================================================================

`include "kd_assert.svh"

module kd_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         req_i,
  input  logic                                         we_i,
  input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr_i,
  input  logic [                            WIDTH-1:0] wdata_i,
  output logic [                            WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FlopLimit = 4096;

  // ----------------------------------------------------------------------------
  // Macro catalogue
  // ----------------------------------------------------------------------------

  // Outline in units of 10 nm, from the macro LEF
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  localparam int unsigned MacroCount = 9;
  localparam int unsigned HaloSpan = 400;

  // verilog_format: off
  localparam macro_shape_t Catalogue[MacroCount] = '{
    '{  256,  256,  3325,   8400},  // fakeram7_256x256
    '{   64,  256,  3325,   4680},  // fakeram7_64x256
    '{  256,  128,  1672,   8400},  // fakeram_256x128
    '{  256,   64,  1672,   4200},  // fakeram_256x64
    '{  128,   64,  1672,   2160},  // fakeram7_128x64
    '{  256,   32,   836,   4200},  // fakeram7_256x32
    '{ 2048,   39,  2033,  16660},  // fakeram7_2048x39
    '{  512,    8,   418,   4200},  // fakeram_512x8
    '{   32,   46,   608,   1120}   // fakeram_32x46
  };
  // verilog_format: on

  // The cheapest tiling by footprint with placement halo, then by macro count
  function automatic int unsigned choose_macro();
    longint unsigned best_cost = '1;
    int unsigned     best_tiles = '1;
    int unsigned     best = 0;
    for (int unsigned m = 0; m < MacroCount; m++) begin
      int unsigned     rows;
      int unsigned     cols;
      int unsigned     tiles;
      longint unsigned cost;
      rows = (DEPTH + Catalogue[m].depth - 1) / Catalogue[m].depth;
      cols = (WIDTH + Catalogue[m].width - 1) / Catalogue[m].width;
      tiles = rows * cols;
      cost = 64'(tiles) * 64'(Catalogue[m].size_x + HaloSpan) * 64'(Catalogue[m].size_y + HaloSpan);
      if (cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_cost  = cost;
        best_tiles = tiles;
        best       = m;
      end
    end
    return best;
  endfunction

  localparam int unsigned Choice = choose_macro();
  localparam int unsigned TileDepth = Catalogue[Choice].depth;
  localparam int unsigned TileWidth = Catalogue[Choice].width;
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Cols * TileWidth;

  if (WIDTH * DEPTH <= FlopLimit) begin : g_flops

    // --------------------------------------------------------------------------
    // Small arrays in flops
    // --------------------------------------------------------------------------

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= memory_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // --------------------------------------------------------------------------
    // Address split
    // --------------------------------------------------------------------------

    logic [         Rows-1:0] tile_enable;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [     RowWidth-1:0] row_select;
    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] row_rdata      [Rows];
    logic [  PaddedWidth-1:0] selected_rdata;
    logic                     read_q;
    logic [     RowWidth-1:0] row_q;
    logic [        WIDTH-1:0] hold_q;

    assign tile_addr = TileAddrWidth'(addr_i);

    if (Rows > 1) begin : g_rows
      assign row_select = addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_row
      assign row_select = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_enable
      assign tile_enable[row] = req_i && (row_select == RowWidth'(row));
    end

    assign padded_wdata = PaddedWidth'(wdata_i);

    // --------------------------------------------------------------------------
    // Macro array
    // --------------------------------------------------------------------------

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        case (Choice)
          0: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          1: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          2: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          3: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          4: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          5: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          6: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          7: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          default:
          begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable[row]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[col*TileWidth+:TileWidth]),
              .rd_out (row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
        endcase
      end
    end

    // --------------------------------------------------------------------------
    // Read select and hold
    // --------------------------------------------------------------------------

    // The macro output is undefined after a write or an idle cycle, so the last
    // read is kept in hold_q. read_q has no reset because rdata_o is undefined
    // until the first read anyway.
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        row_q <= row_select;
      end
      if (read_q) begin
        hold_q <= selected_rdata[WIDTH-1:0];
      end
    end

    assign selected_rdata = row_rdata[row_q];
    assign rdata_o        = read_q ? selected_rdata[WIDTH-1:0] : hold_q;

    if (PaddedWidth > WIDTH) begin : g_padding
      logic unused_padding;
      assign unused_padding = ^selected_rdata[PaddedWidth-1:WIDTH];
    end

  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(AddressInRange_A, req_i |-> 32'(addr_i) < DEPTH)

endmodule
