// Two-port RAM wrapper, one read and one write port

module gna_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // Register file shapes of the platform, with their outline in nm
  localparam int unsigned NumShapes = 3;
  localparam longint unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam longint unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam longint unsigned ShapeSizeX[NumShapes] = '{6080, 8360, 8360};
  localparam longint unsigned ShapeSizeY[NumShapes] = '{16800, 28000, 33600};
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

    logic [TileAddrWidth-1:0] write_tile_addr;
    logic [TileAddrWidth-1:0] read_tile_addr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[RowSlots];
    logic read_q;
    logic [RowWidth-1:0] read_row_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    // Split the addresses into row and word in row
    assign write_tile_addr = TileAddrWidth'(waddr_i);
    assign read_tile_addr = TileAddrWidth'(raddr_i);
    assign write_row = RowWidth'(waddr_i >> TileAddrWidth);
    assign read_row = RowWidth'(raddr_i >> TileAddrWidth);
    assign wdata_padded = PaddedWidth'(wdata_i);

    // Place the tiles. The macros do not state what a read of the word written in
    // the same cycle returns, so the old data of the register array is not kept here.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (write_row == RowWidth'(r));
      assign row_re = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Shape)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    for (genvar r = Rows; r < RowSlots; r++) begin : g_spare_row
      assign row_rdata[r] = '0;
    end

    // Track the row of the last read
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Hold the last read word while no read is enabled, as the register array
    // does. The macro's output is not defined then.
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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read of an address written in the same cycle returns the old data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

endmodule
