// Bitmap cache checks

module gna_edge_bitmap_checker
  import gna_pkg::*;
#(
    parameter  int unsigned Lines         = 128,
    parameter  int unsigned FillSlots     = 32,
    localparam int unsigned FillWidth     = $clog2(FillSlots),
    localparam int unsigned FillPtrWidth  = FillWidth + 1,
    localparam int unsigned SetWidth      = $clog2(Lines),
    localparam int unsigned WordAddrWidth = AddrWidth - 3,
    localparam int unsigned TagWidth      = WordAddrWidth - 3 - SetWidth
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear_i,
    input logic                    lookup,
    input logic                    allocate,
    input logic [    SetWidth-1:0] set,
    input logic [    TagWidth-1:0] tag,
    input logic                    line_valid,
    input logic                    line_pending,
    input logic [    TagWidth-1:0] line_tag,
    input logic [   FillWidth-1:0] line_fill,
    input logic                    install_valid_q,
    input logic [   FillWidth-1:0] install_slot_q,
    input logic [    SetWidth-1:0] install_set_q,
    input logic                    fill_line,
    input logic [FillPtrWidth-1:0] fill_alloc_q,
    input logic [FillPtrWidth-1:0] fill_alloc_next_q,
    input logic                    r4_valid_q,
    input logic                    r5_allocate_q,
    input logic [    SetWidth-1:0] r5_set,
    input logic [    TagWidth-1:0] r5_tag,
    input logic [   FillWidth-1:0] r5_alloc_slot_q,
    input logic                    move_o,
    input logic [    SetWidth-1:0] next_set,
    input logic                    tag_read,
    input logic                    late_retag,
    input logic                    late_retag_q,
    input logic [    TagWidth-1:0] late_tag_q,
    input logic [   FillSlots-1:0] fill_current_q,
    input logic [   FillSlots-1:0] set_fills,
    input logic [       Lines-1:0] line_pending_q
);

  // Reference line state, retagged in the cycle of the miss
  logic [Lines-1:0] valid_q;
  logic [Lines-1:0] pending_q;
  logic [Lines-1:0][TagWidth-1:0] tag_q;
  logic [Lines-1:0][FillWidth-1:0] fill_q;
  logic reference_fill_line;

  assign reference_fill_line = install_valid_q && pending_q[install_set_q] &&
      (fill_q[install_set_q] == install_slot_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q   <= '0;
      pending_q <= '0;
    end else begin
      if (reference_fill_line) begin
        valid_q[install_set_q]   <= 1'b1;
        pending_q[install_set_q] <= 1'b0;
      end
      if (allocate) begin
        valid_q[set]   <= 1'b0;
        pending_q[set] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      tag_q[set]  <= tag;
      fill_q[set] <= fill_alloc_q[FillWidth-1:0];
    end
  end

  // The delayed retag must look the same to every lookup and every returning line
  lookup_state :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      lookup |-> (line_valid == valid_q[set]) && (line_pending == pending_q[set]) &&
      (!(line_valid || line_pending) || (line_tag == tag_q[set])) &&
      (!line_pending || (line_fill == fill_q[set])))
  else $error("gna_edge_bitmap: lookup sees other line state than an immediate retag gives");

  install_same :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      fill_line == reference_fill_line)
  else $error("gna_edge_bitmap: line install differs from an immediate retag");

  // Tag read and retag of the cycle before
  logic move_q;
  logic tag_read_q;
  logic [SetWidth-1:0] tag_read_set_q;
  logic [TagWidth-1:0] r5_tag_q;
  logic [TagWidth-1:0] late_tag_before_q;

  always_ff @(posedge clk_i) begin
    move_q <= move_o;
    tag_read_q <= tag_read;
    tag_read_set_q <= next_set;
    r5_tag_q <= r5_tag;
    late_tag_before_q <= late_tag_q;
  end

  // Every lookup reads its tag as it enters the stage and not again while it waits
  tag_read_once :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      lookup |-> (move_q ? (tag_read_q && (tag_read_set_q == set)) : !tag_read_q))
  else $error("gna_edge_bitmap: lookup tag not read exactly once as the lookup enters");

  // Leave the tag store idle for an entry that is not looked up
  tag_read_for_lookup :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i) tag_read |=> lookup)
  else $error("gna_edge_bitmap: tag read for an entry that is not looked up");

  // A retag in the cycle of the lookup reaches it past the tag store
  retag_forwarded :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      lookup && r5_allocate_q && (r5_set == set) |->
      !line_valid && line_pending && (line_tag == r5_tag) && (line_fill == r5_alloc_slot_q))
  else $error("gna_edge_bitmap: retag in the lookup cycle not forwarded");

  // A retag in the cycle of the tag read, whose word is undefined, or while the lookup
  // waits is kept beside the word
  late_retag_on_read :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      tag_read && r5_allocate_q && (next_set == r5_set) |-> late_retag)
  else $error("gna_edge_bitmap: retag in the cycle of the tag read not kept");

  late_retag_on_wait :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      r4_valid_q && !move_o && r5_allocate_q && (r5_set == set) |-> late_retag)
  else $error("gna_edge_bitmap: retag during the wait not kept");

  late_retag_stored :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      late_retag |=> late_retag_q && (late_tag_q == r5_tag_q))
  else $error("gna_edge_bitmap: kept retag lost");

  late_retag_held :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      late_retag_q && !move_o && !late_retag |=> late_retag_q && (late_tag_q == late_tag_before_q))
  else $error("gna_edge_bitmap: kept retag dropped while the lookup waits");

  late_retag_used :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      lookup && late_retag_q && !(r5_allocate_q && (r5_set == set)) |-> line_tag == late_tag_q)
  else $error("gna_edge_bitmap: kept retag not used by the lookup");

  // A pending set waits for exactly one marked fill, and a set that is not pending for none
  one_fill_per_set :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      r4_valid_q |-> ((set_fills & (set_fills - 1'b1)) == '0) &&
      ((set_fills != '0) == line_pending_q[set]))
  else $error("gna_edge_bitmap: fill marks out of step with the pending bit");

  // A slot is free of its mark when it is allocated again
  fill_mark_free :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      r5_allocate_q |-> !fill_current_q[r5_alloc_slot_q])
  else $error("gna_edge_bitmap: fill slot allocated while still marked");

  next_fill_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      fill_alloc_next_q == fill_alloc_q + 1'b1)
  else $error("gna_edge_bitmap: next fill slot out of step");

endmodule

bind gna_edge_bitmap gna_edge_bitmap_checker #(
    .Lines    (Lines),
    .FillSlots(FillSlots)
) u_bitmap_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .lookup           (lookup),
    .allocate         (allocate),
    .set              (set),
    .tag              (tag),
    .line_valid       (line_valid),
    .line_pending     (line_pending),
    .line_tag         (line_tag),
    .line_fill        (line_fill),
    .install_valid_q  (install_valid_q),
    .install_slot_q   (install_slot_q),
    .install_set_q    (install_set_q),
    .fill_line        (fill_line),
    .fill_alloc_q     (fill_alloc_q),
    .fill_alloc_next_q(fill_alloc_next_q),
    .r4_valid_q       (r4_valid_q),
    .r5_allocate_q    (r5_allocate_q),
    .r5_set           (r5_set),
    .r5_tag           (r5_tag),
    .r5_alloc_slot_q  (r5_alloc_slot_q),
    .move_o           (move_o),
    .next_set         (next_set),
    .tag_read         (tag_read),
    .late_retag       (late_retag),
    .late_retag_q     (late_retag_q),
    .late_tag_q       (late_tag_q),
    .fill_current_q   (fill_current_q),
    .set_fills        (set_fills),
    .line_pending_q   (line_pending_q)
);
