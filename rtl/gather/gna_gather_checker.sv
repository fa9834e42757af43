// Gather unit checks

module gna_gather_checker
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    parameter int unsigned StageDepth = 8,
    localparam int unsigned StageCountWidth = $clog2(StageDepth + 1)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     stop,
    input logic                     gather_idle,
    input logic [SlotLog2Width-1:0] slot_log2_q,

    // Request handshake
    input logic                       greq_valid,
    input logic                       greq_ready,
    input logic    [   CoreWidth-1:0] greq_core,
    input logic    [AccSlotWidth-1:0] greq_slot,
    input vertex_t                    greq_source,
    input logic    [SegmentWidth-1:0] greq_segment,
    input logic    [             3:0] greq_mask,
    input coef_t                      greq_coef,

    // Read request handshake
    input logic                          req_valid,
    input logic                          req_ready,
    input addr_t                         req_addr,
    input logic      [ReqBeatsWidth-1:0] req_beats_m1,
    input read_tag_t                     req_tag,

    // Read responses
    input logic                      rsp_valid,
    input logic [BeatIndexWidth-1:0] rsp_beat,
    input logic [ TagSpareWidth-1:0] rsp_spare,

    // Beats
    input logic [NumCores-1:0]                   beat_valid,
    input logic [NumCores-1:0][AccSlotWidth-1:0] beat_slot,
    input logic [NumCores-1:0][             1:0] beat_block,
    input logic [NumCores-1:0]                   miss_beat,
    input logic [NumCores-1:0]                   stage_valid,

    // Staging
    input logic                                                         d_valid_q,
    input logic [  CoreWidth-1:0]                                       d_core,
    input logic [WindowBanks-1:0]                                       d_hit_banks,
    input logic [   NumCores-1:0][WindowBanks-1:0]                      stage_push,
    input logic [   NumCores-1:0]                                       stage_hold,
    input logic [   NumCores-1:0][WindowBanks-1:0]                      stage_grant,
    input logic [   NumCores-1:0][WindowBanks-1:0][StageCountWidth-1:0] stage_count,
    input logic [   NumCores-1:0][WindowBanks-1:0]                      stage_filled,

    // Decision stage
    input logic                        c_valid_q,
    input logic      [SourceWidth-1:0] c_source,
    input win_addr_t                   c_index,
    input line_t                       c_line,
    input logic                        match,
    input logic                        retag,
    input logic                        alloc,
    input ctx_t                        free_ctx,
    input logic      [ ContextWidth:0] ctx_busy_count,
    input logic                        ctx_pick_busy,
    input logic      [WindowBanks-1:0] hit_banks,

    // Fills
    input logic                    fill_offer,
    input ctx_t                    fill_ctx,
    input logic  [  BankWidth-1:0] fill_bank,
    input logic  [WindowBanks-1:0] fill_drop,
    input logic  [WindowBanks-1:0] fill_pop,
    input logic  [WindowBanks-1:0] fill_write,
    input line_t [WindowBanks-1:0] fill_line
);

  localparam int unsigned CountWidth = 8;

  // Handshake payloads hold while waiting
  greq_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
    greq_valid && !greq_ready |=> greq_valid
        && $stable(
      {greq_core, greq_slot, greq_source, greq_segment, greq_mask, greq_coef}
  ))
  else $error("gna_gather: request changed while waiting");

  greq_mask_nonzero :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) greq_valid |-> greq_mask != '0)
  else $error("gna_gather: request with an empty mask");

  req_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
    req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_beats_m1, req_tag}
  ))
  else $error("gna_gather: read request changed while waiting");

  req_shape :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
    req_valid |-> req_beats_m1 < ReqBeatsWidth'(BlocksPerSegment) && req_addr[5:0] == '0)
  else $error("gna_gather: read request longer than a segment or unaligned");

  no_request_in_stop :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
    (stop |-> !greq_ready) and (stop ##1 stop |-> !req_valid))
  else $error("gna_gather: request during stop");

  rsp_in_segment :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
    rsp_valid |-> rsp_beat < BeatIndexWidth'(BlocksPerSegment) && rsp_spare == '0)
  else $error("gna_gather: response beat outside the bursts this unit issues");

  // A core gets at most one beat per cycle
  for (genvar c = 0; c < NumCores; c++) begin : g_core
    one_beat_per_core :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !(miss_beat[c] && stage_valid[c]))
    else $error("gna_gather: core %0d offered a miss beat and a staged beat", c);
  end

  // Each staging RAM serves one core per cycle, and each core reads one bank
  for (genvar k = 0; k < WindowBanks; k++) begin : g_stage_bank
    logic [NumCores-1:0] readers;
    for (genvar c = 0; c < NumCores; c++) begin : g_core
      assign readers[c] = stage_grant[c][k];
    end

    stage_one_core_per_bank :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(readers))
    else $error("gna_gather: staging bank %0d read for two cores", k);
  end

  stage_one_hold :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(stage_hold))
  else $error("gna_gather: staging held for two miss beats in one cycle");

  for (genvar c = 0; c < NumCores; c++) begin : g_stage_core
    stage_one_bank_per_core :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) $onehot0(stage_grant[c]))
    else $error("gna_gather: core %0d read from two staging banks", c);

    stage_no_read_before_miss :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) stage_hold[c] |-> stage_grant[c] == '0)
    else $error("gna_gather: core %0d staged read in the cycle before its miss beat", c);

    stage_push_from_lookup :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      stage_push[c] == (d_hit_banks & {WindowBanks{d_valid_q && d_core == CoreWidth'(c)}}))
    else $error("gna_gather: core %0d staging writes differ from the hits of the lookup", c);

    for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
      stage_filled_flag :
      assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        stage_filled[c][k] == (stage_count[c][k] != '0))
      else $error("gna_gather: core %0d staging queue of bank %0d has a wrong fill flag", c, k);

      stage_read_nonempty :
      assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        stage_grant[c][k] |-> stage_count[c][k] != '0)
      else $error("gna_gather: core %0d read the empty staging queue of bank %0d", c, k);

      stage_no_overflow :
      assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
        stage_push[c][k] && !stage_grant[c][k]
            |-> stage_count[c][k] < StageCountWidth'(StageDepth))
      else $error("gna_gather: core %0d staging queue of bank %0d overflows", c, k);
    end
  end

  context_free_on_alloc :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
    alloc |-> !ctx_pick_busy && ctx_busy_count < (ContextWidth + 1)'(NumContexts))
  else $error("gna_gather: busy context allocated");

  // Every requested block is delivered exactly once
  logic [CountWidth-1:0] owed_q[NumCores][AccSlots][BlocksPerSegment];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      for (int c = 0; c < NumCores; c++) begin
        for (int s = 0; s < AccSlots; s++) begin
          for (int b = 0; b < BlocksPerSegment; b++) begin
            owed_q[c][s][b] <= '0;
          end
        end
      end
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        for (int s = 0; s < AccSlots; s++) begin
          for (int b = 0; b < BlocksPerSegment; b++) begin
            logic [CountWidth-1:0] owed;
            owed = owed_q[c][s][b];
            if (greq_valid && greq_ready && greq_core == CoreWidth'(c)
                && greq_slot == AccSlotWidth'(s) && greq_mask[b]) begin
              owed = owed + 1'b1;
            end
            if (beat_valid[c] && beat_slot[c] == AccSlotWidth'(s) && beat_block[c] == 2'(b)) begin
              delivered_once :
              assert (owed != '0)
              else
                $error(
                    "gna_gather: core %0d slot %0d block %0d delivered without request", c, s, b
                );
              owed = owed - 1'b1;
            end
            owed_q[c][s][b] <= owed;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !stop && gather_idle) begin
      for (int c = 0; c < NumCores; c++) begin
        for (int s = 0; s < AccSlots; s++) begin
          for (int b = 0; b < BlocksPerSegment; b++) begin
            delivered_all :
            assert (owed_q[c][s][b] == '0)
            else $error("gna_gather: idle with core %0d slot %0d block %0d owed", c, s, b);
          end
        end
      end
    end
  end

  // Shadow the tags, the source of each context and fill, and the source of each block
  tag_t slot_tag_q[WindowBlocks];
  logic [WindowBlocks-1:0] slot_known_q;
  logic [SourceWidth-1:0] block_source_q[WindowBlocks];
  logic [SourceWidth-1:0] ctx_source_q[NumContexts];
  logic [SourceWidth-1:0] fill_source_q[WindowBanks][$];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_known_q <= '0;
      for (int k = 0; k < WindowBanks; k++) begin
        fill_source_q[k].delete();
      end
    end else begin
      // Match a slot exactly when its last retag, however recent, carried the source's tag
      if (c_valid_q) begin
        tag_match_shadow :
        assert (match == (slot_known_q[c_index] && slot_tag_q[c_index] == c_source[SourceWidth-1:TagLow]))
        else
          $error(
              "gna_gather: lookup of source %0d in slot %0d gives match %0d",
              c_source,
              c_index,
              match
          );
      end

      // Hits read blocks of their own source
      if (c_valid_q) begin
        for (int k = 0; k < WindowBanks; k++) begin
          if (hit_banks[k]) begin
            win_addr_t address;
            address = {c_line, BankWidth'(k)};
            hit_own_source :
            assert (block_source_q[address] == c_source)
            else
              $error(
                  "gna_gather: hit on block %0d returns source %0d for source %0d",
                  address,
                  block_source_q[address],
                  c_source
              );
          end
        end
      end
      if (retag) begin
        slot_tag_q[c_index]   <= c_source[SourceWidth-1:TagLow];
        slot_known_q[c_index] <= 1'b1;
      end
      if (alloc) begin
        ctx_source_q[free_ctx] <= c_source;
      end

      // Fills land only in a slot that still holds their source
      for (int k = 0; k < WindowBanks; k++) begin
        if (stop) begin
          fill_source_q[k].delete();
        end else begin
          if (fill_pop[k]) begin
            logic [SourceWidth-1:0] source;
            win_addr_t address;
            win_addr_t index;
            source  = fill_source_q[k].pop_front();
            address = {fill_line[k], BankWidth'(k)};
            index   = address >> slot_log2_q;
            if (fill_write[k]) begin
              fill_own_slot :
              assert (slot_known_q[index] && slot_tag_q[index] == source[SourceWidth-1:TagLow]
                      && !(retag && c_index == index))
              else
                $error(
                    "gna_gather: fill of source %0d lands in slot %0d of tag %0d",
                    source,
                    index,
                    slot_tag_q[index]
                );
              block_source_q[address] <= source;
            end
          end
          if (fill_offer && fill_bank == BankWidth'(k) && !fill_drop[k]) begin
            fill_source_q[k].push_back(ctx_source_q[fill_ctx]);
          end
        end
      end
    end
  end

endmodule

bind gna_gather gna_gather_checker #(
    .StageDepth(StageDepth)
) u_gather_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stop          (stop),
    .gather_idle   (ctrl.gather_idle),
    .slot_log2_q   (slot_log2_q),
    .greq_valid    (greq.valid),
    .greq_ready    (greq.ready),
    .greq_core     (greq.core),
    .greq_slot     (greq.slot),
    .greq_source   (greq.source),
    .greq_segment  (greq.segment),
    .greq_mask     (greq.mask),
    .greq_coef     (greq.coef),
    .req_valid     (mem_rd.req_valid),
    .req_ready     (mem_rd.req_ready),
    .req_addr      (mem_rd.req_addr),
    .req_beats_m1  (mem_rd.req_beats_m1),
    .req_tag       (mem_rd.req_tag),
    .rsp_valid     (mem_rd.rsp_valid),
    .rsp_beat      (mem_rd.rsp_beat),
    .rsp_spare     (rsp_tag.spare),
    .beat_valid    (beat.valid),
    .beat_slot     (beat.slot),
    .beat_block    (beat.block),
    .miss_beat     (miss_beat),
    .stage_valid   (stage_valid),
    .d_valid_q     (d_valid_q),
    .d_core        (d_core_q),
    .d_hit_banks   (d_hit_banks_q),
    .stage_push    (u_stage.push_q),
    .stage_hold    (miss_next),
    .stage_grant   (u_stage.pop),
    .stage_count   (u_stage.count_q),
    .stage_filled  (u_stage.filled_q),
    .c_valid_q     (c_valid_q),
    .c_source      (c_q.source),
    .c_index       (c_q.index),
    .c_line        (c_q.addr[WinAddrWidth-1:BankWidth]),
    .match         (match),
    .retag         (retag),
    .alloc         (alloc),
    .free_ctx      (free_ctx),
    .ctx_busy_count(ctx_busy_count),
    .ctx_pick_busy (u_ctx.busy_q[free_ctx]),
    .hit_banks     (hit_banks),
    .fill_offer    (r1_valid_q && r1_live && !r1_err_q),
    .fill_ctx      (r1_ctx_q),
    .fill_bank     (r1_fill_addr[BankWidth-1:0]),
    .fill_drop     (fill_drop),
    .fill_pop      (fill_pop),
    .fill_write    (fill_write),
    .fill_line     (fill_line)
);
