// Page split of one request

module gna_mem_split
  import gna_pkg::*;
#(
    localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned PageLineWidth = 12 - $clog2(BeatBytes)
) (
    input  logic [     LineWidth-1:0] line_i,
    input  logic [ ReqBeatsWidth-1:0] beats_m1_i,
    input  logic                      second_i,
    output logic [     LineWidth-1:0] piece_line_o,
    output logic [ ReqBeatsWidth-1:0] piece_beats_m1_o,
    output logic [BeatIndexWidth-1:0] piece_start_o,
    output logic                      piece_last_o
);

  logic [PageLineWidth-1:0] offset;
  logic [PageLineWidth:0] end_line;
  logic [ReqBeatsWidth-1:0] first_beats_m1;
  logic crosses;

  // Find the last line of the request within its page
  assign offset = line_i[PageLineWidth-1:0];
  assign end_line = {1'b0, offset} + (PageLineWidth + 1)'(beats_m1_i);
  assign crosses = end_line[PageLineWidth];
  assign first_beats_m1 = ~offset[ReqBeatsWidth-1:0];

  // Select the first piece or the remainder in the next page
  always_comb begin
    if (!second_i) begin
      piece_line_o = line_i;
      piece_beats_m1_o = crosses ? first_beats_m1 : beats_m1_i;
      piece_start_o = '0;
    end else begin
      piece_line_o = {line_i[LineWidth-1:PageLineWidth] + 1'b1, {PageLineWidth{1'b0}}};
      piece_beats_m1_o = ReqBeatsWidth'(end_line[PageLineWidth-1:0]);
      piece_start_o = BeatIndexWidth'(first_beats_m1) + 1'b1;
    end
  end

  assign piece_last_o = !crosses || second_i;

endmodule
