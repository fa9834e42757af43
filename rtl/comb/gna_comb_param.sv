// Bias and scale buffer

module gna_comb_param
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    localparam int unsigned Parts = Dim / 16,
    localparam int unsigned Entries = MaxOutputs / Dim,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned ColBlockWidth = $clog2(Entries + 1),
    localparam int unsigned ParamIndexWidth = $clog2(MaxOutputs / 16),
    localparam int unsigned ScaleWordWidth = ScaleWidth + ShiftWidth
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        flush_i,
    // Beats of 16 channels from memory
    input  logic                                        write_i,
    input  logic                                        write_bias_i,
    input  logic  [ParamIndexWidth-1:0]                 write_index_i,
    input  beat_t                                       write_data_i,
    // Column block leaving the array, and the array's hold a cycle ahead of its copy here
    input  logic                                        hold_i,
    input  logic                                        mark_i,
    input  logic  [  ColBlockWidth-1:0]                 mark_col_block_i,
    output logic  [            Dim-1:0][          31:0] bias_o,
    output logic  [            Dim-1:0][ScaleWidth-1:0] scale_o,
    output logic  [            Dim-1:0][ShiftWidth-1:0] shift_o
);

  localparam int unsigned PartWidth = $clog2(Parts) > 0 ? $clog2(Parts) : 1;
  localparam int unsigned MarkDelay = 5;

  logic                                            write_q;
  logic                                            write_bias_q;
  logic  [ParamIndexWidth-1:0]                     write_index_q;
  beat_t                                           write_data_q;
  logic  [               15:0][ScaleWordWidth-1:0] scale_words;
  logic  [      MarkDelay-1:0]                     mark_q;
  logic  [      MarkDelay-1:0][ ColBlockWidth-1:0] mark_block_q;
  logic                                            hold_q;
  logic                                            mark_read;
  logic  [     EntryWidth-1:0]                     write_entry;
  logic  [      PartWidth-1:0]                     write_part;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      write_bias_q  <= write_bias_i;
      write_index_q <= write_index_i;
      write_data_q  <= write_data_i;
    end
  end

  for (genvar i = 0; i < 16; i++) begin : g_word
    assign scale_words[i] = write_data_q[32*i+:ScaleWordWidth];
  end

  if (Parts > 1) begin : g_parts
    assign write_entry = EntryWidth'(write_index_q >> $clog2(Parts));
    assign write_part  = write_index_q[PartWidth-1:0];
  end else begin : g_single
    assign write_entry = EntryWidth'(write_index_q);
    assign write_part  = '0;
  end

  // Read the column block five cycles after its last feature enters the array. The
  // delay holds with the array, so the lanes take the block's parameters with its first
  // result however long the array is held.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_i;
    end
  end

  // Drop the marks in flight at a flush, and read nothing in its cycle, so that no read
  // of the parameter RAM follows a stop
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      mark_q <= '0;
    end else if (!hold_q) begin
      mark_q <= {mark_q[MarkDelay-2:0], mark_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if ((mark_i || (|mark_q[MarkDelay-2:0])) && !hold_q) begin
      mark_block_q <= {mark_block_q[MarkDelay-2:0], mark_col_block_i};
    end
  end

  assign mark_read = mark_q[MarkDelay-1] && !hold_q && !flush_i;

  for (genvar p = 0; p < Parts; p++) begin : g_part
    logic [15:0][              31:0] bias_rdata;
    logic [15:0][ScaleWordWidth-1:0] scale_rdata;
    logic                            bias_we;
    logic                            scale_we;

    assign bias_we  = write_q && write_bias_q && (write_part == PartWidth'(p));
    assign scale_we = write_q && !write_bias_q && (write_part == PartWidth'(p));

    gna_ram_1rw #(
        .Depth(Entries),
        .Width(16 * 32)
    ) u_bias (
        .clk_i  (clk_i),
        .en_i   (bias_we || mark_read),
        .we_i   (bias_we),
        .addr_i (bias_we ? write_entry : EntryWidth'(mark_block_q[MarkDelay-1])),
        .wdata_i(write_data_q),
        .rdata_o(bias_rdata)
    );

    gna_ram_1rw #(
        .Depth(Entries),
        .Width(16 * ScaleWordWidth)
    ) u_scale (
        .clk_i  (clk_i),
        .en_i   (scale_we || mark_read),
        .we_i   (scale_we),
        .addr_i (scale_we ? write_entry : EntryWidth'(mark_block_q[MarkDelay-1])),
        .wdata_i(scale_words),
        .rdata_o(scale_rdata)
    );

    for (genvar i = 0; i < 16; i++) begin : g_channel
      assign bias_o[16*p+i]  = bias_rdata[i];
      assign scale_o[16*p+i] = scale_rdata[i][ScaleWidth-1:0];
      assign shift_o[16*p+i] = scale_rdata[i][ScaleWordWidth-1:ScaleWidth];
    end
  end

endmodule
