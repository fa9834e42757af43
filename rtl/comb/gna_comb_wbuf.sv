// Weight buffer with its staging buffer

module gna_comb_wbuf
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned RingBeats = WeightBufBytes / BeatBytes,
    parameter int unsigned StageDepth = 32,
    localparam int unsigned IndexWidth = $clog2(RingBeats),
    localparam int unsigned StageCountWidth = $clog2(StageDepth + 1),
    localparam int unsigned WordWidth = 8 * Dim
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    // Beats from memory
    input  logic                        push_i,
    input  logic                        push_parity_i,
    input  logic  [     IndexWidth-1:0] push_index_i,
    input  beat_t                       push_data_i,
    output logic  [StageCountWidth-1:0] stage_count_o,
    output logic                        written_o,
    output logic                        written_parity_o,
    // Array reads, one word per cycle
    input  logic                        read_i,
    input  logic                        read_half_i,
    input  logic  [     IndexWidth-1:0] read_index_i,
    output logic  [      WordWidth-1:0] read_data_o
);

  localparam int unsigned EntryWidth = 1 + IndexWidth + BeatWidth;

  logic                                  stage_empty;
  logic                                  stage_pop;
  logic                                  head_parity;
  logic  [IndexWidth-1:0]                head_index;
  beat_t                                 head_data;
  logic  [           1:0]                done_q;
  logic  [           1:0]                write;
  logic  [           1:0]                half_done;
  logic                                  read_half_q;
  logic  [           1:0][WordWidth-1:0] rdata;

  // Reservations in the loader keep the staging buffer from overflowing
  /* verilator lint_off PINCONNECTEMPTY */
  gna_fifo #(
      .Width(EntryWidth),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .wdata_i({push_parity_i, push_index_i, push_data_i}),
      .full_o (),
      .pop_i  (stage_pop),
      .rdata_o({head_parity, head_index, head_data}),
      .empty_o(stage_empty),
      .count_o(stage_count_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write each half of the head beat while the array reads the other half
  for (genvar h = 0; h < 2; h++) begin : g_half
    assign write[h]     = !stage_empty && !done_q[h] && !(read_i && (read_half_i == 1'(h)));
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

  assign stage_pop = !stage_empty && (&half_done);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      done_q <= '0;
    end else if (stage_pop) begin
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

  assign read_data_o      = rdata[read_half_q];
  assign written_o        = stage_pop;
  assign written_parity_o = head_parity;

endmodule
