// Two-port RAM checks

module gna_ram_1r1w_checker #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Groups = 1,
    parameter bit SameWordRead = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic [   Groups-1:0] we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [   Groups-1:0] re_i,
    input logic [AddrWidth-1:0] raddr_i
);

  // Check from the second edge on and only with known enables. The wrapper sees no
  // reset, and at the first edge its enables and addresses come from registers not
  // yet reset.
  if (!SameWordRead) begin : g_same_word
    same_word_read :
    assert property (@(posedge clk_i) disable iff ($isunknown({we_i, re_i}))
        1'b1 |=> !((we_i != '0) && (re_i != '0) && (waddr_i == raddr_i)))
    else $error("%m: read of the word written in the same cycle");
  end

  write_address_in_range :
  assert property (@(posedge clk_i) disable iff ($isunknown(we_i))
      1'b1 |=> (we_i == '0) || (32'(waddr_i) < Depth))
  else $error("gna_ram_1r1w: write address out of range");

  read_address_in_range :
  assert property (@(posedge clk_i) disable iff ($isunknown(re_i))
      1'b1 |=> (re_i == '0) || (32'(raddr_i) < Depth))
  else $error("gna_ram_1r1w: read address out of range");

endmodule

bind gna_ram_1r1w gna_ram_1r1w_checker #(
    .Depth(Depth),
    .Groups(Groups),
    .SameWordRead(SameWordRead)
) u_ram_checker (
    .clk_i  (clk_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .re_i   (re_i),
    .raddr_i(raddr_i)
);
