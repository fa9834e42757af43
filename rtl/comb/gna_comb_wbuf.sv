// Weight buffer with its landing buffer

module gna_comb_wbuf
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned RingBeats = WeightBufBytes / BeatBytes,
    parameter int unsigned LandBeats = 256,
    parameter int unsigned BurstSlots = 16,
    localparam int unsigned IndexWidth = $clog2(RingBeats),
    localparam int unsigned SlotWidth = $clog2(BurstSlots),
    localparam int unsigned WordWidth = 8 * Dim
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    // Beats from memory, in arrival order
    input  logic                   push_i,
    input  logic  [ SlotWidth-1:0] push_slot_i,
    input  logic  [IndexWidth-1:0] push_index_i,
    input  beat_t                  push_data_i,
    // Beats written into the weight buffer
    output logic                   written_o,
    output logic  [ SlotWidth-1:0] written_slot_o,
    // Array reads, one word per cycle
    input  logic                   read_i,
    input  logic                   read_half_i,
    input  logic  [IndexWidth-1:0] read_index_i,
    output logic  [ WordWidth-1:0] read_data_o
);

  localparam int unsigned LandAddrWidth = $clog2(LandBeats);
  localparam int unsigned EntryWidth = SlotWidth + IndexWidth + BeatWidth;

  logic  [LandAddrWidth:0]                land_write_q;
  logic  [LandAddrWidth:0]                land_read_q;
  logic                                   land_stored;
  logic                                   land_read;
  logic                                   head_valid_q;
  logic                                   head_pop;
  logic  [  SlotWidth-1:0]                head_slot;
  logic  [ IndexWidth-1:0]                head_index;
  beat_t                                  head_data;
  logic  [            1:0]                done_q;
  logic  [            1:0]                write;
  logic  [            1:0]                half_done;
  logic                                   read_half_q;
  logic  [            1:0][WordWidth-1:0] rdata;

  // Landing buffer. Reservations in the loader keep it from overflowing, so a
  // read never addresses the word being written: the pointers are equal only
  // when it is empty, and a full buffer has no beat in flight.
  assign land_stored = land_write_q != land_read_q;
  assign land_read   = land_stored && (!head_valid_q || head_pop);

  gna_ram_1r1w #(
      .Depth(LandBeats),
      .Width(EntryWidth)
  ) u_land (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(land_write_q[LandAddrWidth-1:0]),
      .wdata_i({push_slot_i, push_index_i, push_data_i}),
      .re_i   (land_read),
      .raddr_i(land_read_q[LandAddrWidth-1:0]),
      .rdata_o({head_slot, head_index, head_data})
  );

  // Hold the head beat in the read register until both halves are written
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      land_write_q <= '0;
      land_read_q  <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        land_write_q <= land_write_q + 1'b1;
      end
      if (land_read) begin
        land_read_q <= land_read_q + 1'b1;
      end
      if (land_read) begin
        head_valid_q <= 1'b1;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Write each half of the head beat while the array reads the other half
  for (genvar h = 0; h < 2; h++) begin : g_half
    assign write[h]     = head_valid_q && !done_q[h] && !(read_i && (read_half_i == 1'(h)));
    assign half_done[h] = done_q[h] || write[h];

    gna_ram_1rw #(
        .Depth(RingBeats),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write[h] || (read_i && (read_half_i == 1'(h)))),
        .we_i   (write[h]),
        .addr_i (write[h] ? head_index : read_index_i),
        .wdata_i(head_data[WordWidth*h+:WordWidth]),
        .rdata_o(rdata[h])
    );
  end

  assign head_pop = head_valid_q && (&half_done);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      done_q <= '0;
    end else if (head_pop) begin
      done_q <= '0;
    end else begin
      done_q <= half_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
    end else if (read_i) begin
      read_half_q <= read_half_i;
    end
  end

  assign read_data_o    = rdata[read_half_q];
  assign written_o      = head_pop;
  assign written_slot_o = head_slot;

endmodule
