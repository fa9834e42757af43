// Aggregation buffer coordinator

module gna_abc
  import gna_pkg::*;
#(
    parameter int unsigned Blocks = AbcBlocks
) (
    input logic           clk_i,
    input logic           rst_ni,
          gna_ctrl_if.abc ctrl,
          gna_tile_if.abc tile,
          gna_abcw_if.abc wr,
          gna_abcr_if.abc rd
);

  localparam int unsigned SubBanks = BlocksPerSegment;
  localparam int unsigned SubBankDepth = Blocks / SubBanks;
  localparam int unsigned RowWidth = $clog2(SubBankDepth);
  localparam int unsigned CountWidth = AbcAddrWidth + 1;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_FILLING,
    BANK_FULL,
    BANK_DRAINING
  } bank_state_e;

  bank_state_e [AbcBanks-1:0] state_q;
  logic [AbcBanks-1:0][CountWidth-1:0] expected_q;
  logic [AbcBanks-1:0][CountWidth-1:0] written_q;
  vertex_t [AbcBanks-1:0] first_q;
  logic [AbcBanks-1:0][TileWidth-1:0] vertices_q;
  logic oldest_q;
  logic open_bank;
  logic open_fire;
  logic handover_fire;
  logic [CountWidth-1:0] open_blocks;

  // Copy the pass control near its loads
  logic pass_start;
  logic stop;
  pass_cfg_t pass_cfg;

  gna_ctrl_pipe #(
      .Stages(CtrlLatency)
  ) u_ctrl_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(ctrl.pass_start),
      .stop_i      (ctrl.stop),
      .cfg_i       (ctrl.cfg),
      .pass_start_o(pass_start),
      .stop_o      (stop),
      .cfg_o       (pass_cfg)
  );

  // Tile opening
  assign open_bank = (state_q[0] == BANK_FREE) ? 1'b0 : 1'b1;
  assign tile.open_ready = !stop && ((state_q[0] == BANK_FREE) || (state_q[1] == BANK_FREE));
  assign tile.open_bank = open_bank;
  assign open_fire = tile.open_valid && tile.open_ready;
  assign open_blocks = CountWidth'(tile.open_vertices * pass_cfg.blocks_per_row);

  // Handover of the oldest full bank
  assign rd.tile_valid = (state_q[oldest_q] == BANK_FULL)
      && (state_q[!oldest_q] != BANK_DRAINING) && !stop;
  assign rd.tile_bank = oldest_q;
  assign rd.tile_first = first_q[oldest_q];
  assign rd.tile_vertices = vertices_q[oldest_q];
  assign handover_fire = rd.tile_valid && rd.tile_ready;

  assign wr.ready = rst_ni;

  // Bank states and fill counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= {AbcBanks{BANK_FREE}};
      written_q <= '0;
      expected_q <= '0;
      first_q <= '0;
      vertices_q <= '0;
      oldest_q <= 1'b0;
    end else if (stop) begin
      state_q   <= {AbcBanks{BANK_FREE}};
      written_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < AbcBanks; bank++) begin
        if (open_fire && (open_bank == bank[0])) begin
          state_q[bank] <= BANK_FILLING;
          expected_q[bank] <= open_blocks;
          first_q[bank] <= tile.open_first;
          vertices_q[bank] <= tile.open_vertices;
          written_q[bank] <= '0;
        end else if (state_q[bank] == BANK_FILLING) begin
          if (written_q[bank] == expected_q[bank]) begin
            state_q[bank] <= BANK_FULL;
          end else if (wr.valid && (wr.bank == bank[0])) begin
            written_q[bank] <= written_q[bank] + CountWidth'(wr.blocks);
          end
        end else if (handover_fire && (oldest_q == bank[0])) begin
          state_q[bank] <= BANK_DRAINING;
        end else if ((state_q[bank] == BANK_DRAINING) && rd.release_valid) begin
          state_q[bank] <= BANK_FREE;
        end
      end

      // Track which open tile is oldest
      if (handover_fire) begin
        if (open_fire || (state_q[!oldest_q] != BANK_FREE)) begin
          oldest_q <= !oldest_q;
        end
      end else if (open_fire && (state_q[!open_bank] == BANK_FREE
                                 || state_q[!open_bank] == BANK_DRAINING)) begin
        oldest_q <= open_bank;
      end
    end
  end

  assign ctrl.abc_idle = (state_q[0] == BANK_FREE) && (state_q[1] == BANK_FREE);

  // Sub-bank storage
  abc_addr_t [SubBanks-1:0] block_addr;
  logic [SubBanks-1:0][SubBanks-1:0] block_hit;
  logic [SubBanks-1:0] sub_we;
  logic [SubBanks-1:0][RowWidth-1:0] sub_waddr;
  beat_t [SubBanks-1:0] sub_wdata;
  logic [1:0] rd_sub_q;
  logic rd_bank_q;
  logic rd_valid_q;
  beat_t [AbcBanks-1:0][SubBanks-1:0] ram_rdata;
  beat_t rd_data_q;
  logic [AbcBanks-1:0][SubBanks-1:0] bank_write;
  logic [AbcBanks-1:0][SubBanks-1:0] bank_read;

  // Route each written block to the sub-bank of its address
  always_comb begin
    for (int unsigned slot = 0; slot < SubBanks; slot++) begin
      block_addr[slot] = wr.addr + AbcAddrWidth'(slot);
    end
    for (int unsigned sub = 0; sub < SubBanks; sub++) begin
      sub_we[sub] = 1'b0;
      sub_waddr[sub] = '0;
      sub_wdata[sub] = '0;
      for (int unsigned slot = 0; slot < SubBanks; slot++) begin
        block_hit[sub][slot] = wr.valid && (3'(slot) < wr.blocks)
            && (block_addr[slot][1:0] == sub[1:0]);
        if (block_hit[sub][slot]) begin
          sub_we[sub] = 1'b1;
          sub_waddr[sub] = block_addr[slot][RowWidth+1:2];
          sub_wdata[sub] = wr.data[slot];
        end
      end
    end
  end

  for (genvar bank = 0; bank < AbcBanks; bank++) begin : g_bank
    for (genvar sub = 0; sub < SubBanks; sub++) begin : g_sub
      // Writes reach only a filling bank and reads only the draining bank
      assign bank_write[bank][sub] = sub_we[sub] && (wr.bank == bank[0])
          && (state_q[bank] == BANK_FILLING);
      assign bank_read[bank][sub] = rd.rd_valid && (state_q[bank] == BANK_DRAINING)
          && (rd.rd_addr[1:0] == sub[1:0]);

      gna_ram_1rw #(
          .Depth(SubBankDepth),
          .Width(BeatWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (bank_write[bank][sub] || bank_read[bank][sub]),
          .we_i   (bank_write[bank][sub]),
          .addr_i (bank_write[bank][sub] ? sub_waddr[sub] : rd.rd_addr[RowWidth+1:2]),
          .wdata_i(sub_wdata[sub]),
          .rdata_o(ram_rdata[bank][sub])
      );
    end
  end

  // Read pipeline: RAM, then output register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_sub_q   <= '0;
      rd_bank_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd.rd_valid;
      if (rd.rd_valid) begin
        rd_sub_q  <= rd.rd_addr[1:0];
        rd_bank_q <= (state_q[1] == BANK_DRAINING);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_data_q <= ram_rdata[rd_bank_q][rd_sub_q];
    end
  end

  assign rd.rd_data = rd_data_q;

endmodule
