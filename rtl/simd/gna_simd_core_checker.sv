// SIMD core checks

module gna_simd_core_checker
  import gna_pkg::*;
#(
    parameter  int unsigned GroupLanes = 16,
    localparam int unsigned LaneGroups = LanesPerCore / GroupLanes,
    localparam int unsigned WordWidth  = $clog2(AccSlots * BlocksPerSegment)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input logic [FeatureWidth-1:0] features_i,
    input logic                    open_i,
    input logic [AccSlotWidth-1:0] open_slot_i,
    input logic [SegmentWidth-1:0] open_segment_i,
    input logic                    beat_valid_i,
    input logic [AccSlotWidth-1:0] beat_slot_i,
    input logic [  LaneGroups-1:0] acc_write_i,
    input logic [   WordWidth-1:0] acc_write_word_i,
    input logic [  LaneGroups-1:0] acc_read_i,
    input logic [   WordWidth-1:0] acc_read_word_i,
    input logic [  LaneGroups-1:0] drain_read_i,
    input logic [   WordWidth-1:0] drain_read_word_i,
    input logic                    point_load_i,
    input logic [AccSlotWidth-1:0] point_slot_i
);

  localparam int unsigned FlightWidth = ExpBeatsWidth + 1;

  logic [    AccSlots-1:0][SegmentWidth-1:0] segment_q;
  logic [    AccSlots-1:0][ FlightWidth-1:0] flight_q;
  logic [  LaneGroups-1:0]                   write_in_row;
  logic [  LaneGroups-1:0]                   read_in_row;
  logic [  LaneGroups-1:0]                   drain_in_row;
  logic [AccSlotWidth-1:0]                   write_slot;

  // Lane groups of a word that start below the row's end
  function automatic logic [LaneGroups-1:0] groups_in_row(
      logic [FeatureWidth-1:0] features, logic [SegmentWidth-1:0] segment, logic [1:0] block);
    logic [FeatureWidth-1:0] row_groups;
    logic [FeatureWidth-1:0] first_group;
    row_groups  = features >> $clog2(GroupLanes);
    first_group = FeatureWidth'({segment, block}) * FeatureWidth'(BlocksPerSegment);
    for (int unsigned group = 0; group < LaneGroups; group++) begin
      groups_in_row[group] = row_groups > first_group + FeatureWidth'(group);
    end
  endfunction

  assign write_slot = acc_write_word_i[WordWidth-1:2];

  // Record each slot's segment and count its beats not yet written
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      segment_q <= '0;
      flight_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < AccSlots; slot++) begin
        flight_q[slot] <= flight_q[slot]
            + FlightWidth'(beat_valid_i && beat_slot_i == AccSlotWidth'(slot))
            - FlightWidth'(acc_write_i != '0 && write_slot == AccSlotWidth'(slot));
      end
      if (open_i) begin
        segment_q[open_slot_i] <= open_segment_i;
      end
    end
  end

  assign write_in_row = groups_in_row(features_i, segment_q[write_slot], acc_write_word_i[1:0]);
  assign read_in_row = groups_in_row(
      features_i, segment_q[acc_read_word_i[WordWidth-1:2]], acc_read_word_i[1:0]
  );
  assign drain_in_row = groups_in_row(
      features_i, segment_q[drain_read_word_i[WordWidth-1:2]], drain_read_word_i[1:0]
  );

  // Enable no RAM slice past the row's end, in either copy
  write_slices_in_row :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      (acc_write_i & ~write_in_row) == '0)
  else $error("gna_simd_core: write of lane groups %b past the row's end", $sampled(acc_write_i));

  read_slices_in_row :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      (acc_read_i & ~read_in_row) == '0)
  else $error("gna_simd_core: read of lane groups %b past the row's end", $sampled(acc_read_i));

  drain_slices_in_row :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      (drain_read_i & ~drain_in_row) == '0)
  else $error("gna_simd_core: drain of lane groups %b past the row's end", $sampled(drain_read_i));

  // Drain a slot only once every beat it took is written
  drain_after_last_write :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      point_load_i |-> flight_q[point_slot_i] == '0)
  else
    $error("gna_simd_core: drain of slot %0d before its sums are written", $sampled(point_slot_i));

  // Open a slot only once every beat of its previous unit is written
  open_after_last_write :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      open_i |-> flight_q[open_slot_i] == '0)
  else $error("gna_simd_core: open of slot %0d with sums unwritten", $sampled(open_slot_i));

endmodule

bind gna_simd_core gna_simd_core_checker #(
    .GroupLanes(GroupLanes)
) u_core_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (flush_i),
    .features_i       (features_i),
    .open_i           (open_i),
    .open_slot_i      (open_slot_i),
    .open_segment_i   (open_segment_i),
    .beat_valid_i     (beat_valid_i),
    .beat_slot_i      (beat_slot_i),
    .acc_write_i      (acc_write),
    .acc_write_word_i (acc_write_word),
    .acc_read_i       (acc_read),
    .acc_read_word_i  (acc_read_word),
    .drain_read_i     (drain_read),
    .drain_read_word_i(drain_read_word),
    .point_load_i     (point_load),
    .point_slot_i     (point_slot_q)
);
