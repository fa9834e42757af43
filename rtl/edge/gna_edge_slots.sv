// Reserved-slot tracker of a read ring

module gna_edge_slots #(
    parameter  int unsigned Depth     = 32,
    localparam int unsigned SlotWidth = $clog2(Depth),
    localparam int unsigned PtrWidth  = SlotWidth + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    // Reserved window, from the oldest slot up to the next one to reserve
    input  logic [ PtrWidth-1:0] head_ptr_i,
    input  logic [ PtrWidth-1:0] tail_ptr_i,
    input  logic                 release_i,
    // Read responses
    input  logic                 rsp_valid_i,
    input  logic [SlotWidth-1:0] rsp_slot_i,
    output logic                 rsp_expected_o,
    output logic [    Depth-1:0] filled_o
);

  logic [Depth-1:0] filled_q;
  logic [PtrWidth-1:0] used;
  logic [SlotWidth-1:0] head_slot;
  logic [SlotWidth-1:0] rsp_offset;

  assign used = tail_ptr_i - head_ptr_i;
  assign head_slot = head_ptr_i[SlotWidth-1:0];

  // Fill a slot with its response and empty it as the head moves past
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      filled_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (rsp_valid_i && (rsp_slot_i == SlotWidth'(i))) begin
          filled_q[i] <= 1'b1;
        end else if (release_i && (head_slot == SlotWidth'(i))) begin
          filled_q[i] <= 1'b0;
        end
      end
    end
  end

  // Expect a response only in a reserved slot that is still empty
  assign rsp_offset = rsp_slot_i - head_slot;
  assign rsp_expected_o = (PtrWidth'(rsp_offset) < used) && !filled_q[rsp_slot_i];
  assign filled_o = filled_q;

endmodule
