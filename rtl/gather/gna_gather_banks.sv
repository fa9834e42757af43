// Window banks with their fill buffers

module gna_gather_banks
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    parameter int unsigned FillDepth = 2
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      flush_i,
    input win_addr_t slot_mask_i,

    // Hit reads, data one cycle later
    input  logic  [WindowBanks-1:0] read_i,
    input  line_t                   read_line_i,
    output beat_t [WindowBanks-1:0] read_data_o,

    // Live fill from a returning beat
    input logic      fill_i,
    input win_addr_t fill_addr_i,
    input beat_t     fill_data_i,

    // Retag of a slot
    input logic      retag_i,
    input win_addr_t retag_addr_i,

    // Writes of this cycle
    output logic  [WindowBanks-1:0] write_o,
    output line_t [WindowBanks-1:0] write_line_o,
    output logic  [WindowBanks-1:0] fill_pop_o,
    output logic  [WindowBanks-1:0] fill_drop_o,
    output logic                    empty_o
);

  logic  [WindowBanks-1:0] empty;
  beat_t [WindowBanks-1:0] write_data;

  for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
    // Buffer fills until the bank has a free cycle
    gna_gather_fill #(
        .Depth(FillDepth)
    ) u_fill (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .slot_mask_i (slot_mask_i),
        .push_i      (fill_i && fill_addr_i[BankWidth-1:0] == BankWidth'(k)),
        .push_addr_i (fill_addr_i),
        .push_data_i (fill_data_i),
        .drop_o      (fill_drop_o[k]),
        .retag_i     (retag_i),
        .retag_addr_i(retag_addr_i),
        .bank_busy_i (read_i[k]),
        .write_o     (write_o[k]),
        .write_line_o(write_line_o[k]),
        .write_data_o(write_data[k]),
        .pop_o       (fill_pop_o[k]),
        .empty_o     (empty[k])
    );

    // Hold one quarter of the window
    gna_ram_1rw #(
        .Depth(BankLines),
        .Width(BeatWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (read_i[k] || write_o[k]),
        .we_i   (!read_i[k]),
        .addr_i (read_i[k] ? read_line_i : write_line_o[k]),
        .wdata_i(write_data[k]),
        .rdata_o(read_data_o[k])
    );
  end

  assign empty_o = &empty;

endmodule
