// Single-port RAM wrapper

module gna_ram_1rw #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Macro shapes of the platform, with their outline in nm
  localparam int unsigned NumShapes = 9;
  localparam longint unsigned ShapeDepth[NumShapes] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam longint unsigned ShapeWidth[NumShapes] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint unsigned ShapeSizeX[NumShapes] = '{
      5510,
      13110,
      14630,
      33250,
      16720,
      8360,
      8930,
      33250,
      20330
  };
  localparam longint unsigned ShapeSizeY[NumShapes] = '{
      11200,
      6000,
      6000,
      46800,
      21600,
      42000,
      42000,
      84000,
      166600
  };
  localparam longint unsigned HaloNm = 2000;

  // Pick the shape whose tiling takes the least area, halos included
  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best = 0;
    best_area = '1;
    for (int unsigned i = 0; i < NumShapes; i++) begin
      area = ((64'(Depth) + ShapeDepth[i] - 1) / ShapeDepth[i])
           * ((64'(Width) + ShapeWidth[i] - 1) / ShapeWidth[i])
           * (ShapeSizeX[i] + 2 * HaloNm) * (ShapeSizeY[i] + 2 * HaloNm);
      if (area < best_area) begin
        best_area = area;
        best = i;
      end
    end
    return best;
  endfunction

`ifdef GNA_ASAP7
  // Arrays up to this size stay in registers
  localparam int unsigned MaxRegisterBits = 4096;
  localparam bit UseMacros = (Depth * Width > MaxRegisterBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macros
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned TileDepth = 32'(ShapeDepth[Shape]);
    localparam int unsigned TileWidth = 32'(ShapeWidth[Shape]);
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 2 ** RowWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[RowSlots];
    logic read;
    logic read_q;
    logic [RowWidth-1:0] read_row_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    // Split the address into row and word in row
    assign tile_addr = TileAddrWidth'(addr_i);
    assign row = RowWidth'(addr_i >> TileAddrWidth);
    assign wdata_padded = PaddedWidth'(wdata_i);

    // Place the tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Shape)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    for (genvar r = Rows; r < RowSlots; r++) begin : g_spare_row
      assign row_rdata[r] = '0;
    end

    // Track the row of the last read
    assign read = en_i && !we_i;

    always_ff @(posedge clk_i) begin
      read_q <= read;
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        read_row_q <= row;
      end
    end

    // Hold the last read word through writes and idle cycles, as the register array
    // does. The macro's output is not defined after them.
    assign macro_rdata = row_rdata[read_row_q][Width-1:0];

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;

  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
