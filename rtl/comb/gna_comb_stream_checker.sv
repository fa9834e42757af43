// Weight stream checks

module gna_comb_stream_checker
  import gna_pkg::addr_t;
  import gna_pkg::ReqBeatsWidth;
#(
    parameter int unsigned RingBeats = 2048,
    parameter int unsigned LandBeats = 256,
    parameter int unsigned BurstSlots = 16,
    localparam int unsigned IndexWidth = $clog2(RingBeats),
    localparam int unsigned PosWidth = IndexWidth + 2,
    localparam int unsigned SlotWidth = $clog2(BurstSlots),
    localparam int unsigned LandWidth = $clog2(LandBeats + 1),
    localparam int unsigned LengthWidth = 5
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       flush_i,
    input logic                                       start_i,
    input logic                                       resident_q,
    input logic                                       issue,
    input logic                                       weight_issue,
    input logic                                       req_valid_o,
    input addr_t                                      req_addr_o,
    input logic  [ReqBeatsWidth-1:0]                  req_beats_m1_o,
    input logic  [      SlotWidth:0]                  ids_open_q,
    input logic                                       written_i,
    input logic  [    SlotWidth-1:0]                  written_slot_i,
    input logic                                       beat_release_i,
    input logic  [   IndexWidth+1:0]                  ring_used_q,
    input logic  [    LandWidth-1:0]                  land_used_q,
    input logic  [      SlotWidth:0]                  slot_count_q,
    input logic  [    SlotWidth-1:0]                  slot_head_q,
    input logic  [   BurstSlots-1:0][LengthWidth-1:0] slot_left_q,
    input logic  [     PosWidth-1:0]                  pos_q,
    input logic  [     PosWidth-1:0]                  frontier_q
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1 || flush_i || start_i);

  logic [SlotWidth-1:0] written_age;
  logic [ PosWidth-1:0] behind;

  assign written_age = written_slot_i - slot_head_q;
  assign behind      = pos_q - frontier_q;

  // Reservations stay within the landing buffer, the ring and the burst slots
  land_in_range :
  assert property (land_used_q <= LandWidth'(LandBeats))
  else $error("gna_comb: landing buffer reserved beyond %0d beats", LandBeats);

  ring_in_range :
  assert property (ring_used_q <= (IndexWidth + 2)'(RingBeats))
  else $error("gna_comb: weight buffer reserved beyond %0d beats", RingBeats);

  slots_in_range :
  assert property (slot_count_q <= (SlotWidth + 1)'(BurstSlots))
  else $error("gna_comb: more than %0d bursts open", BurstSlots);

  issue_with_slot :
  assert property (weight_issue |-> slot_count_q < (SlotWidth + 1)'(BurstSlots))
  else $error("gna_comb: weight request issued without a free burst slot");

  // Read IDs held by parameter and weight bursts stay within the burst slots
  ids_in_range :
  assert property (ids_open_q <= (SlotWidth + 1)'(BurstSlots) && ids_open_q >= slot_count_q)
  else $error("gna_comb: %0d read IDs held with %0d weight bursts open", ids_open_q, slot_count_q);

  issue_with_id :
  assert property (issue |-> ids_open_q < (SlotWidth + 1)'(BurstSlots))
  else $error("gna_comb: request issued with all %0d read IDs held", BurstSlots);

  // A request stays within its 4 KiB page, so it takes one read ID
  request_in_page :
  assert property (req_valid_o |-> {1'b0, req_addr_o[11:6]} + 7'(req_beats_m1_o) < 7'd64)
  else
    $error(
        "gna_comb: request at 0x%010h of %0d beats crosses a page", req_addr_o, req_beats_m1_o + 1
    );

  // Every written beat belongs to an open burst that still expects it
  written_open_slot :
  assert property (written_i |-> ((SlotWidth + 1)'(written_age) < slot_count_q)
                                 && (slot_left_q[written_slot_i] != '0))
  else
    $error("gna_comb: weight beat written for burst slot %0d, which expects none", written_slot_i);

  // Only beats held in the ring are released, and never while resident
  release_held :
  assert property (beat_release_i |-> !resident_q && (ring_used_q != '0))
  else $error("gna_comb: weight beat released that the ring does not hold");

  // The frontier never passes the requests issued
  frontier_behind_issue :
  assert property (!behind[PosWidth-1])
  else $error("gna_comb: weight frontier ahead of the requests issued");

endmodule

bind gna_comb_loader gna_comb_stream_checker #(
    .RingBeats (RingBeats),
    .LandBeats (LandBeats),
    .BurstSlots(BurstSlots)
) u_stream_checker (
    .flush_i(flush_q),
    .*
);
