// Window tag store and block valid bits

module gna_gather_tags
  import gna_pkg::*;
  import gna_gather_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input win_addr_t slot_mask_i,

    // Tag read, one stage ahead of the compare
    input logic                      read_valid_i,
    input win_addr_t                 read_index_i,
    input logic      [WinGroups-1:0] read_group_i,

    // Compare stage
    input logic      cmp_valid_i,
    input win_addr_t cmp_index_i,
    input tag_t      cmp_tag_i,
    input line_t     cmp_line_i,

    // Decision stage results, registered
    output logic                   match_o,
    output logic [WindowBanks-1:0] bank_valid_o,

    // Retag from the decision stage
    input logic      retag_i,
    input win_addr_t retag_index_i,
    input tag_t      retag_tag_i,
    input win_addr_t retag_addr_i,

    // Fill writes of this cycle
    input logic  [WindowBanks-1:0] fill_i,
    input line_t [WindowBanks-1:0] fill_line_i
);

  localparam int unsigned HalfWidth = WinHalfWidth;
  localparam int unsigned HalfCount = WinGroups;

  tag_t read_tag;
  logic [WindowBlocks-1:0] written_q;
  logic [HalfCount-1:0] read_written_q;
  logic [HalfCount-1:0] read_written;
  logic near_same_q;
  logic far_same_q;
  logic cmp_written;
  logic last_retag_q;
  tag_t last_tag_q;
  tag_t cmp_tag;
  logic [WindowBanks-1:0] line_valid;
  logic [WindowBanks-1:0] line_set;
  logic [WindowBanks-1:0] line_clear;
  logic [WindowBlocks-1:0] valid_q;
  logic [WindowBlocks-1:0] valid_set;
  logic [WindowBlocks-1:0] valid_clear;
  logic [HalfCount-1:0] clear_high;
  logic [HalfCount-1:0] clear_low;
  logic match_q;
  logic [WindowBanks-1:0] bank_valid_q;

  // Store one tag per slot. A lookup that meets a retag of its slot takes the
  // retagged tag from the forward below, so the RAM's read data is not used then.
  // The compare uses the read data only in the cycle after the read.
  gna_ram_1r1w #(
      .Depth       (WindowBlocks),
      .Width       (TagWidth),
      .SameWordRead(1'b1),
      .HoldRead    (1'b0)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .we_i   (retag_i),
      .waddr_i(retag_index_i),
      .wdata_i(retag_tag_i),
      .re_i   (read_valid_i),
      .raddr_i(read_index_i),
      .rdata_o(read_tag)
  );

  // Select the group of the read with its one-hot code, in the read stage
  always_comb begin
    read_written = '0;
    for (int g = 0; g < HalfCount; g++) begin
      read_written |= written_q[g*HalfCount+:HalfCount] & {HalfCount{read_group_i[g]}};
    end
  end

  // Mark slots retagged since reset, because the RAM holds no defined tag before
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q      <= '0;
      read_written_q <= '0;
    end else begin
      if (retag_i) begin
        written_q[retag_index_i] <= 1'b1;
      end
      if (read_valid_i) begin
        read_written_q <= read_written;
      end
    end
  end

  // Remember the last retag, whose write the RAM read did not see, and compare slot indices
  // a stage early: the request now read meets the decision stage one and two cycles later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_retag_q <= 1'b0;
      last_tag_q   <= '0;
      near_same_q  <= 1'b0;
      far_same_q   <= 1'b0;
    end else begin
      last_retag_q <= retag_i;
      last_tag_q   <= retag_tag_i;
      near_same_q  <= read_index_i == cmp_index_i;
      far_same_q   <= read_index_i == retag_index_i;
    end
  end

  // Forward retags that the RAM read missed
  always_comb begin
    if (retag_i && near_same_q) begin
      cmp_written = 1'b1;
      cmp_tag = retag_tag_i;
    end else if (last_retag_q && far_same_q) begin
      cmp_written = 1'b1;
      cmp_tag = last_tag_q;
    end else begin
      cmp_written = read_written_q[cmp_index_i[HalfWidth-1:0]];
      cmp_tag = read_tag;
    end
  end

  // Decode the retagged slot in two halves of the window address
  for (genvar h = 0; h < HalfCount; h++) begin : g_half
    assign clear_high[h] = retag_i
        && ((HalfWidth'(h) ^ retag_addr_i[WinAddrWidth-1:HalfWidth])
            & slot_mask_i[WinAddrWidth-1:HalfWidth]) == '0;
    assign clear_low[h] = ((HalfWidth'(h) ^ retag_addr_i[HalfWidth-1:0])
        & slot_mask_i[HalfWidth-1:0]) == '0;
  end

  // Decode fill writes and retag clears per block
  for (genvar a = 0; a < WindowBlocks; a++) begin : g_block
    assign valid_set[a] = fill_i[a%WindowBanks] && fill_line_i[a%WindowBanks] == line_t'(a / WindowBanks);
    assign valid_clear[a] = clear_high[a/HalfCount] && clear_low[a%HalfCount];
  end

  // Update the valid bits
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q | valid_set) & ~valid_clear;
    end
  end

  // Read the line of the compare stage with this cycle's updates applied
  assign line_valid = valid_q[cmp_line_i*WindowBanks+:WindowBanks];
  for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
    assign line_set[k] = fill_i[k] && fill_line_i[k] == cmp_line_i;
    assign line_clear[k] = retag_i
        && (({cmp_line_i, BankWidth'(k)} ^ retag_addr_i) & slot_mask_i) == '0;
  end

  // Register the lookup result
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      match_q      <= 1'b0;
      bank_valid_q <= '0;
    end else if (cmp_valid_i) begin
      match_q      <= cmp_written && cmp_tag == cmp_tag_i;
      bank_valid_q <= (line_valid | line_set) & ~line_clear;
    end
  end

  assign match_o = match_q;
  assign bank_valid_o = bank_valid_q;

endmodule
