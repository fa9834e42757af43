// Per-channel bias buffer

module gna_simd_bias
  import gna_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   write_i,
    input  logic  [             5:0]               write_index_i,
    input  beat_t                                  write_data_i,
    input  logic                                   read_i,
    input  logic  [             3:0]               read_block_i,
    output logic  [LanesPerCore-1:0][AccWidth-1:0] read_data_o
);

  localparam int unsigned BeatChannels = BeatWidth / AccWidth;
  localparam int unsigned Banks = LanesPerCore / BeatChannels;
  localparam int unsigned BankDepth = MaxOutputs / LanesPerCore;

  // Store beat i in bank i mod 4 so one read returns a whole block
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [BeatWidth-1:0] rdata;

    gna_ram_1r1w #(
        .Depth(BankDepth),
        .Width(BeatWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write_i && (write_index_i[1:0] == 2'(bank))),
        .waddr_i(write_index_i[5:2]),
        .wdata_i(write_data_i),
        .re_i   (read_i),
        .raddr_i(read_block_i),
        .rdata_o(rdata)
    );

    for (genvar channel = 0; channel < BeatChannels; channel++) begin : g_channel
      assign read_data_o[BeatChannels*bank+channel] = rdata[AccWidth*channel+:AccWidth];
    end
  end

endmodule
