// Single-port RAM wrapper

module gna_ram_1rw
  import gna_ram_pkg::*;
#(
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

`ifdef GNA_ASAP7
  localparam bit MacroLibrary = 1'b1;
`else
  localparam bit MacroLibrary = 1'b0;
`endif
  localparam bit UseMacros = MacroLibrary && (Depth * Width > MaxRegisterBits);

  if (UseMacros) begin : g_macros
    localparam int unsigned Shape = pick_shape(KIND_SRAM, Depth, Width);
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
