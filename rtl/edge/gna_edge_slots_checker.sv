// Reserved-slot tracker checks

module gna_edge_slots_checker #(
    parameter  int unsigned Depth     = 32,
    localparam int unsigned SlotWidth = $clog2(Depth),
    localparam int unsigned PtrWidth  = SlotWidth + 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input logic [PtrWidth-1:0] head_ptr_i,
    input logic [PtrWidth-1:0] tail_ptr_i,
    input logic                release_i,
    input logic                rsp_valid_i,
    input logic                rsp_expected_o,
    input logic [   Depth-1:0] filled_q
);

  logic [ PtrWidth-1:0] used;
  logic [SlotWidth-1:0] head_slot;

  assign used = tail_ptr_i - head_ptr_i;
  assign head_slot = head_ptr_i[SlotWidth-1:0];

  window_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      used <= PtrWidth'(Depth))
  else $error("gna_edge_slots: more slots reserved than the ring holds");

  release_reserved :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      release_i |-> (used != '0))
  else $error("gna_edge_slots: release with no slot reserved");

  release_filled :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      release_i |-> filled_q[head_slot])
  else $error("gna_edge_slots: slot released before its response");

  rsp_reserved :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      rsp_valid_i |-> rsp_expected_o)
  else $error("gna_edge_slots: response outside the reserved empty slots");

  // Check that only reserved slots hold data
  for (genvar i = 0; i < Depth; i++) begin : g_slot
    logic [SlotWidth-1:0] offset;

    assign offset = SlotWidth'(i) - head_slot;

    filled_in_window :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
        filled_q[i] |-> (PtrWidth'(offset) < used))
    else $error("gna_edge_slots: slot %0d filled outside the reserved window", i);
  end

endmodule

bind gna_edge_slots gna_edge_slots_checker #(
    .Depth(Depth)
) u_slots_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .head_ptr_i    (head_ptr_i),
    .tail_ptr_i    (tail_ptr_i),
    .release_i     (release_i),
    .rsp_valid_i   (rsp_valid_i),
    .rsp_expected_o(rsp_expected_o),
    .filled_q      (filled_q)
);
