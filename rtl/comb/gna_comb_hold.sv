// Array hold and feed delay

module gna_comb_hold
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned WeightIndexWidth = 11,
    parameter int unsigned LaneStages = 8,
    localparam int unsigned CountWidth = $clog2(Dim + 1),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    // Scheduler feed, weight reads and the wait for a weight row
    input  logic                        weight_wait_i,
    input  logic                        feed_valid_i,
    input  logic                        feed_first_i,
    input  logic                        feed_last_i,
    input  logic [                 5:0] feed_byte_i,
    input  logic [      CountWidth-1:0] feed_count_i,
    input  logic                        weight_read_i,
    input  logic                        weight_half_i,
    input  logic [WeightIndexWidth-1:0] weight_index_i,
    input  logic                        mark_i,
    input  logic [   ColBlockWidth-1:0] mark_col_block_i,
    input  logic                        beat_release_i,
    // The same, delayed to meet the hold at the array
    output logic                        feed_valid_o,
    output logic                        feed_first_o,
    output logic                        feed_last_o,
    output logic [                 5:0] feed_byte_o,
    output logic [      CountWidth-1:0] feed_count_o,
    output logic                        weight_read_o,
    output logic                        weight_half_o,
    output logic [WeightIndexWidth-1:0] weight_index_o,
    output logic                        mark_o,
    output logic [   ColBlockWidth-1:0] mark_col_block_o,
    output logic                        beat_release_o,
    // Hold copies, each registered once more at its loads
    output logic [             Dim-1:0] row_hold_o,
    output logic [             Dim-1:0] col_hold_o,
    output logic                        param_hold_o,
    output logic                        deskew_hold_o
);

  // The scheduler decides each step three cycles before the array takes it: one cycle
  // for each level of the hold tree below, the last level being the copies in the loads.
  localparam int unsigned Levels = ArrayHoldLevels;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSize = Dim / Groups;
  localparam int unsigned DeskewDelay = LaneStages;

  typedef struct packed {
    logic                        valid;
    logic                        first;
    logic                        last;
    logic [5:0]                  byte_index;
    logic [CountWidth-1:0]       count;
    logic                        read;
    logic                        half;
    logic [WeightIndexWidth-1:0] index;
    logic                        mark;
    logic [ColBlockWidth-1:0]    col_block;
    logic                        release_beat;
  } feed_t;

  feed_t                   feed;
  feed_t [     Levels-1:0] feed_q;
  logic  [     Groups-1:0] row_group_q;
  logic  [     Groups-1:0] col_group_q;
  logic                    other_q;
  logic  [        Dim-1:0] row_hold_q;
  logic  [        Dim-1:0] col_hold_q;
  logic                    param_hold_q;
  logic  [DeskewDelay-1:0] deskew_hold_q;

  assign feed = '{
          valid: feed_valid_i,
          first: feed_first_i,
          last: feed_last_i,
          byte_index: feed_byte_i,
          count: feed_count_i,
          read: weight_read_i,
          half: weight_half_i,
          index: weight_index_i,
          mark: mark_i,
          col_block: mark_col_block_i,
          release_beat: beat_release_i
      };

  // Delay the feed by the depth of the hold tree
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      feed_q <= '0;
    end else begin
      feed_q[0] <= feed;
      for (int i = 1; i < Levels; i++) begin
        feed_q[i] <= feed_q[i-1];
      end
    end
  end

  // Fan the wait out, first to groups of rows and columns. Synthesis would join copies
  // that are equal from reset on, so each block of copies is kept. The flush clears every
  // level, so the copies at the loads are clear one cycle after it, before the unit's
  // clock can stop.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      row_group_q <= '0;
      col_group_q <= '0;
      other_q     <= 1'b0;
    end else begin
      row_group_q <= {Groups{weight_wait_i}};
      col_group_q <= {Groups{weight_wait_i}};
      other_q     <= weight_wait_i;
    end
  end

  // Then to each row, each column bus and the parameter buffer
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      row_hold_q   <= '0;
      col_hold_q   <= '0;
      param_hold_q <= 1'b0;
    end else begin
      for (int i = 0; i < Dim; i++) begin
        row_hold_q[i] <= row_group_q[i/GroupSize];
        col_hold_q[i] <= col_group_q[i/GroupSize];
      end
      param_hold_q <= other_q;
    end
  end

  // Delay the deskew's hold by the lanes, which pass the array's gaps on
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      deskew_hold_q <= '0;
    end else begin
      deskew_hold_q <= {deskew_hold_q[DeskewDelay-2:0], param_hold_q};
    end
  end

  assign feed_valid_o     = feed_q[Levels-1].valid;
  assign feed_first_o     = feed_q[Levels-1].first;
  assign feed_last_o      = feed_q[Levels-1].last;
  assign feed_byte_o      = feed_q[Levels-1].byte_index;
  assign feed_count_o     = feed_q[Levels-1].count;
  assign weight_read_o    = feed_q[Levels-1].read;
  assign weight_half_o    = feed_q[Levels-1].half;
  assign weight_index_o   = feed_q[Levels-1].index;
  assign mark_o           = feed_q[Levels-1].mark;
  assign mark_col_block_o = feed_q[Levels-1].col_block;
  assign beat_release_o   = feed_q[Levels-1].release_beat;

  assign row_hold_o       = row_hold_q;
  assign col_hold_o       = col_hold_q;
  assign param_hold_o     = param_hold_q;
  assign deskew_hold_o    = deskew_hold_q[DeskewDelay-1];

endmodule
