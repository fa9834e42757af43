// Valid lane groups of a block

module gna_simd_lanes
  import gna_pkg::*;
#(
    parameter  int unsigned GroupLanes = 16,
    localparam int unsigned LaneGroups = LanesPerCore / GroupLanes
) (
    input  logic [FeatureWidth-1:0] features_i,
    input  logic [SegmentWidth-1:0] segment_i,
    input  logic [             1:0] block_i,
    output logic [  LaneGroups-1:0] groups_o
);

  localparam int unsigned GroupCountWidth = FeatureWidth - $clog2(GroupLanes) + 1;

  logic [GroupCountWidth-1:0] row_groups;
  logic [GroupCountWidth-1:0] first_group;

  // Count groups of the row and the first group of the block
  assign row_groups  = GroupCountWidth'(features_i >> $clog2(GroupLanes));
  assign first_group = GroupCountWidth'({segment_i, block_i, 2'b00});

  // Enable groups that start below the row length
  for (genvar group = 0; group < LaneGroups; group++) begin : g_group
    assign groups_o[group] = row_groups > first_group + GroupCountWidth'(group);
  end

endmodule
