// Two-port RAM wrapper, one read and one write port

module gna_ram_1r1w
  import gna_ram_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    // Equal slices of the word, each with its own read and write enable
    parameter int unsigned Groups = 1,
    // Set where the instance forwards or discards a read of the word written in the same cycle
    parameter bit SameWordRead = 1'b0,
    // Clear where read data is used only in the cycle after its read
    parameter bit HoldRead = 1'b1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned GroupWidth = Width / Groups
) (
    input  logic                 clk_i,
    input  logic [   Groups-1:0] we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [   Groups-1:0] re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef GNA_ASAP7
  localparam bit MacroLibrary = 1'b1;
`else
  localparam bit MacroLibrary = 1'b0;
`endif
  localparam bit UseMacros = MacroLibrary && (Depth * Width > MaxRegisterBits);

  if (UseMacros) begin : g_macros
    localparam int unsigned Shape = pick_shape(KIND_REGFILE, Depth, Width);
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
    logic [     RowWidth-1:0] write_row;
    logic [     RowWidth-1:0] read_row;
    logic [  PaddedWidth-1:0] wdata_padded;
    logic [  PaddedWidth-1:0] row_rdata      [RowSlots];
    logic [       Groups-1:0] read_q;
    logic [     RowWidth-1:0] read_row_q;
    logic [        Width-1:0] macro_rdata;

    // Split the addresses into row and word in row
    assign write_tile_addr = TileAddrWidth'(waddr_i);
    assign read_tile_addr = TileAddrWidth'(raddr_i);
    assign write_row = RowWidth'(waddr_i >> TileAddrWidth);
    assign read_row = RowWidth'(raddr_i >> TileAddrWidth);
    assign wdata_padded = PaddedWidth'(wdata_i);

    // Place the tiles. A macro is enabled only when a group it holds is, so macros
    // that hold only disabled lanes stay idle.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = (write_row == RowWidth'(r));
      assign row_read  = (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        localparam int unsigned FirstGroup = (c * TileWidth) / GroupWidth;
        localparam int unsigned LastBit = ((c + 1) * TileWidth < Width) ? (c + 1) * TileWidth - 1 : Width - 1;
        localparam int unsigned LastGroup = LastBit / GroupWidth;

        logic                 tile_we;
        logic                 tile_re;
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_we = row_write && (we_i[LastGroup:FirstGroup] != '0);
        assign tile_re = row_read && (re_i[LastGroup:FirstGroup] != '0);
        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Shape)
          9: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (tile_re),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_rdata)
            );
          end
          10: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (tile_re),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_rdata)
            );
          end
          default: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (tile_re),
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

    // Track the row and groups of the last read
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i != '0) begin
        read_row_q <= read_row;
      end
    end

    assign macro_rdata = row_rdata[read_row_q][Width-1:0];

    // Hold each group's last read word while it is not read, as the register array
    // does. The macro's output is not defined then.
    if (HoldRead) begin : g_hold
      logic [Width-1:0] hold_q;

      for (genvar g = 0; g < Groups; g++) begin : g_group
        always_ff @(posedge clk_i) begin
          if (read_q[g]) begin
            hold_q[g*GroupWidth+:GroupWidth] <= macro_rdata[g*GroupWidth+:GroupWidth];
          end
        end

        assign rdata_o[g*GroupWidth+:GroupWidth] = read_q[g] ? macro_rdata[g*GroupWidth+:GroupWidth]
            : hold_q[g*GroupWidth+:GroupWidth];
      end
    end else begin : g_direct
      assign rdata_o = macro_rdata;
    end

  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];
    logic             collision;

    assign collision = (we_i != '0) && (re_i != '0) && (waddr_i == raddr_i);

    always_ff @(posedge clk_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        if (we_i[g]) begin
          mem_q[waddr_i][g*GroupWidth+:GroupWidth] <= wdata_i[g*GroupWidth+:GroupWidth];
        end
      end
    end

    // Model what the macros leave undefined: a read of the word being written, and
    // the output after a cycle without a read where the instance does not hold it
    always_ff @(posedge clk_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        if (re_i[g]) begin
`ifndef SYNTHESIS
          if (collision) begin
            rdata_o[g*GroupWidth+:GroupWidth] <= 'x;
          end else
`endif
          begin
            rdata_o[g*GroupWidth+:GroupWidth] <= mem_q[raddr_i][g*GroupWidth+:GroupWidth];
          end
        end
`ifndef SYNTHESIS
        else if (!HoldRead) begin
          rdata_o[g*GroupWidth+:GroupWidth] <= 'x;
        end
`endif
      end
    end
  end

endmodule
