// Proof harness for the buffer coordinator at a small size

module gna_abc_formal
  import gna_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            stop,
    input logic      [BlockCountWidth-1:0] blocks_per_row,
    input logic                            open_valid,
    input vertex_t                         open_first,
    input logic      [      TileWidth-1:0] open_vertices,
    input logic                            wr_valid,
    input logic                            wr_bank,
    input abc_addr_t                       wr_addr,
    input logic      [                2:0] wr_blocks,
    input logic                            tile_ready,
    input logic                            rd_valid,
    input abc_addr_t                       rd_addr,
    input logic                            release_valid
);

  gna_ctrl_if ctrl ();
  gna_tile_if tile ();
  gna_abcw_if wr ();
  gna_abcr_if rd ();

  always_comb begin
    ctrl.cfg = '0;
    ctrl.cfg.blocks_per_row = blocks_per_row;
    ctrl.stop = stop;
    ctrl.pass_start = 1'b0;
    ctrl.test_mode = 1'b0;
    ctrl.mem_cfg = '0;
  end

  assign tile.open_valid = open_valid;
  assign tile.open_first = open_first;
  assign tile.open_vertices = open_vertices;
  assign wr.valid = wr_valid;
  assign wr.bank = wr_bank;
  assign wr.addr = wr_addr;
  assign wr.blocks = wr_blocks;
  assign wr.data = '0;
  assign rd.tile_ready = tile_ready;
  assign rd.rd_valid = rd_valid;
  assign rd.rd_addr = rd_addr;
  assign rd.release_valid = release_valid;

  gna_abc #(
      .Blocks(16)
  ) u_abc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctrl  (ctrl.abc),
      .tile  (tile.abc),
      .wr    (wr.abc),
      .rd    (rd.abc)
  );

  // Start in reset; the harness alone relies on an initial value
  logic first_cycle = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

endmodule
