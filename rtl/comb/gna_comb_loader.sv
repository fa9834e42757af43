// Weight, bias and scale loader

module gna_comb_loader
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned RingBeats = WeightBufBytes / BeatBytes,
    parameter int unsigned LandBeats = 256,
    parameter int unsigned BurstSlots = 16,
    localparam int unsigned IndexWidth = $clog2(RingBeats),
    localparam int unsigned PosWidth = IndexWidth + 2,
    localparam int unsigned SlotWidth = $clog2(BurstSlots),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1),
    localparam int unsigned ParamIndexWidth = $clog2(MaxOutputs / 16)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Stop of the pass, a cycle ahead of the flush here
    input  logic                            stop_i,
    input  logic                            start_i,
    input  logic                            bias_en_i,
    input  logic      [   FeatureWidth-1:0] features_i,
    input  logic      [      OutputWidth:0] outputs_i,
    input  logic      [      TileWidth-1:0] tile_vertices_i,
    input  vertex_t                         count_i,
    input  addr_t                           weight_addr_i,
    input  addr_t                           bias_addr_i,
    input  addr_t                           scale_addr_i,
    // Memory reads
    output logic                            req_valid_o,
    input  logic                            req_ready_i,
    output addr_t                           req_addr_o,
    output logic      [  ReqBeatsWidth-1:0] req_beats_m1_o,
    output read_tag_t                       req_tag_o,
    input  logic                            rsp_valid_i,
    // The tag bits between the burst slot or burst length and the kind are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  read_tag_t                       rsp_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ BeatIndexWidth-1:0] rsp_beat_i,
    // Parameter writes
    output logic                            param_write_o,
    output logic                            param_bias_o,
    output logic      [ParamIndexWidth-1:0] param_index_o,
    // Weight beats into the landing buffer
    output logic                            land_push_o,
    output logic      [      SlotWidth-1:0] land_slot_o,
    output logic      [     IndexWidth-1:0] land_index_o,
    // Weight beats written into the weight buffer
    input  logic                            written_i,
    input  logic      [      SlotWidth-1:0] written_slot_i,
    // Weight stream state for the scheduler
    output logic                            resident_o,
    output logic      [       IndexWidth:0] block_beats_o,
    output logic      [  ColBlockWidth-1:0] col_blocks_o,
    output logic      [       PosWidth-1:0] frontier_o,
    output logic      [        SlotWidth:0] advance_o,
    input  logic                            beat_release_i,
    output logic                            params_ready_o,
    output logic                            idle_o
);

  typedef enum logic [2:0] {
    LoadIdle,
    LoadSetup,
    LoadScale,
    LoadBias,
    LoadWeight,
    LoadDone
  } load_state_e;

  localparam logic [1:0] KindWeight = 2'd0;
  localparam logic [1:0] KindScale = 2'd1;
  localparam logic [1:0] KindBias = 2'd2;
  localparam int unsigned MatrixWidth = IndexWidth + ColBlockWidth + 1;
  localparam int unsigned LandWidth = $clog2(LandBeats + 1);
  localparam int unsigned LengthWidth = $clog2(MaxReqBeats + 1);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatsWidth = $clog2(PageBeats + 1);
  localparam int unsigned PageLineWidth = $clog2(PageBeats);
  localparam int unsigned LineLow = $clog2(BeatBytes);

  logic                                              flush_q;
  load_state_e                                       state_q;

  logic        [ ColBlockWidth-1:0]                  col_blocks_q;
  logic        [      IndexWidth:0]                  block_beats_q;
  logic        [               6:0]                  param_beats_q;
  logic                                              resident_q;
  logic        [               6:0]                  param_left_q;
  logic        [ ParamIndexWidth:0]                  param_sent_q;
  logic        [               7:0]                  param_recv_q;
  logic        [               7:0]                  param_total_q;
  addr_t                                             addr_q;
  logic        [      IndexWidth:0]                  left_q;
  logic        [     TileWidth-1:0]                  tile_vertices_q;
  logic        [ ColBlockWidth-1:0]                  load_block_q;
  logic        [      PosWidth-1:0]                  pos_q;
  vertex_t                                           remain_q;
  logic        [    IndexWidth+1:0]                  ring_used_q;
  logic        [     LandWidth-1:0]                  land_used_q;
  logic        [   LengthWidth-1:0]                  burst_q;
  logic        [PageBeatsWidth-1:0]                  page_q;
  logic        [       SlotWidth:0]                  ids_open_q;

  // Bursts in issue order until every beat is in the weight buffer
  logic        [     SlotWidth-1:0]                  slot_head_q;
  logic        [     SlotWidth-1:0]                  slot_tail_q;
  logic        [       SlotWidth:0]                  slot_count_q;
  logic        [    BurstSlots-1:0][LengthWidth-1:0] slot_length_q;
  logic        [    BurstSlots-1:0][LengthWidth-1:0] slot_left_q;
  logic        [       SlotWidth:0]                  advance_q;
  logic        [      PosWidth-1:0]                  frontier_q;

  logic        [      IndexWidth:0]                  left_next;
  logic        [PageBeatsWidth-1:0]                  page_next;
  logic        [   LengthWidth-1:0]                  burst_next;
  logic                                              id_free;
  logic                                              weight_room;
  logic                                              issue;
  logic                                              weight_issue;
  logic                                              slot_done;
  logic                                              param_done;
  logic                                              rsp_weight;
  logic        [   MatrixWidth-1:0]                  matrix_beats;

  // Register the stop, so that the request valid leaves a register in the stop's first cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= stop_i;
    end
  end

  // Count the beats from a line to the end of its 4 KiB page
  function automatic logic [PageBeatsWidth-1:0] page_beats(logic [PageLineWidth-1:0] line);
    return PageBeatsWidth'(PageBeats) - PageBeatsWidth'(line);
  endfunction

  // Cap a burst at 16 beats, at the beats left and at the page end
  function automatic logic [LengthWidth-1:0] burst_beats(logic [IndexWidth:0] left,
                                                         logic [PageBeatsWidth-1:0] page);
    logic [IndexWidth:0] beats;
    beats = (left < (IndexWidth + 1)'(MaxReqBeats)) ? left : (IndexWidth + 1)'(MaxReqBeats);
    if ((IndexWidth + 1)'(page) < beats) begin
      beats = (IndexWidth + 1)'(page);
    end
    return LengthWidth'(beats);
  endfunction

  // Find the next burst after an issue, or the first one of a new array. The memory interface
  // would split a burst crossing a page into two read IDs, so no burst crosses one.
  always_comb begin
    page_next = (page_q == PageBeatsWidth'(burst_q)) ? PageBeatsWidth'(PageBeats)
                                                     : page_q - PageBeatsWidth'(burst_q);
    if (state_q == LoadWeight) begin
      left_next = left_q - (IndexWidth + 1)'(burst_q);
    end else begin
      left_next = (IndexWidth + 1)'(param_left_q) - (IndexWidth + 1)'(burst_q);
    end
    case (state_q)
      LoadSetup: begin
        page_next = page_beats(scale_addr_i[LineLow+:PageLineWidth]);
        left_next = (IndexWidth + 1)'(param_beats_q);
      end
      LoadScale, LoadBias: begin
        if (param_left_q == 7'(burst_q)) begin
          if ((state_q == LoadScale) && bias_en_i) begin
            page_next = page_beats(bias_addr_i[LineLow+:PageLineWidth]);
            left_next = (IndexWidth + 1)'(param_beats_q);
          end else begin
            page_next = page_beats(weight_addr_i[LineLow+:PageLineWidth]);
            left_next = block_beats_q;
          end
        end
      end
      LoadWeight: begin
        if (left_q == (IndexWidth + 1)'(burst_q)) begin
          left_next = block_beats_q;
          if ((load_block_q + 1'b1) == col_blocks_q) begin
            page_next = page_beats(weight_addr_i[LineLow+:PageLineWidth]);
          end
        end
      end
      default: ;
    endcase
    burst_next = burst_beats(left_next, page_next);
  end

  // Hold at most 16 read IDs, counting every parameter burst until its last beat and every
  // weight burst until its beats are in the weight buffer
  assign id_free = ids_open_q != (SlotWidth + 1)'(BurstSlots);

  // Reserve landing buffer, weight buffer and a read ID for each weight request
  assign weight_room = (land_used_q + LandWidth'(burst_q) <= LandWidth'(LandBeats))
                    && (ring_used_q + (IndexWidth + 2)'(burst_q) <= (IndexWidth + 2)'(RingBeats))
                    && id_free;

  assign req_valid_o = !flush_q && ((((state_q == LoadScale) || (state_q == LoadBias)) && id_free)
                    || ((state_q == LoadWeight) && weight_room));
  assign issue = req_valid_o && req_ready_i;
  assign weight_issue = issue && (state_q == LoadWeight);

  always_comb begin
    req_beats_m1_o = ReqBeatsWidth'(burst_q - 1'b1);
    req_addr_o     = addr_q;
    req_tag_o      = '0;
    case (state_q)
      LoadScale: req_tag_o[31:30] = KindScale;
      LoadBias:  req_tag_o[31:30] = KindBias;
      default:   req_tag_o[31:30] = KindWeight;
    endcase
    if (state_q == LoadWeight) begin
      req_tag_o[IndexWidth+:SlotWidth] = slot_tail_q;
      req_tag_o[IndexWidth-1:0]        = pos_q[IndexWidth-1:0];
    end else begin
      req_tag_o[ParamIndexWidth-1:0]            = param_sent_q[ParamIndexWidth-1:0];
      req_tag_o[ParamIndexWidth+:ReqBeatsWidth] = req_beats_m1_o;
    end
  end

  // Compare the matrix with the buffer
  assign matrix_beats = MatrixWidth'(col_blocks_q) * MatrixWidth'(block_beats_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_q) begin
      state_q         <= LoadIdle;
      col_blocks_q    <= '0;
      block_beats_q   <= '0;
      param_beats_q   <= '0;
      resident_q      <= 1'b0;
      param_left_q    <= '0;
      param_sent_q    <= '0;
      param_total_q   <= '0;
      addr_q          <= '0;
      burst_q         <= '0;
      page_q          <= '0;
      left_q          <= '0;
      tile_vertices_q <= '0;
      load_block_q    <= '0;
      pos_q           <= '0;
      remain_q        <= '0;
    end else if (start_i) begin
      state_q         <= LoadSetup;
      col_blocks_q    <= ColBlockWidth'((outputs_i + (OutputWidth + 1)'(Dim - 1)) >> $clog2(Dim));
      block_beats_q   <= (IndexWidth + 1)'(features_i >> 1);
      param_beats_q   <= 7'(outputs_i >> 4);
      param_total_q   <= bias_en_i ? 8'(outputs_i >> 3) : 8'(outputs_i >> 4);
      pos_q           <= '0;
      tile_vertices_q <= tile_vertices_i;
    end else begin
      case (state_q)
        LoadSetup: begin
          state_q      <= LoadScale;
          resident_q   <= matrix_beats <= MatrixWidth'(RingBeats);
          param_left_q <= param_beats_q;
          param_sent_q <= '0;
          addr_q       <= scale_addr_i;
          burst_q      <= burst_next;
          page_q       <= page_next;
          remain_q     <= count_i;
        end
        LoadScale, LoadBias: begin
          if (issue) begin
            burst_q      <= burst_next;
            page_q       <= page_next;
            param_left_q <= param_left_q - 7'(burst_q);
            param_sent_q <= param_sent_q + (ParamIndexWidth + 1)'(burst_q);
            addr_q       <= addr_q + (addr_t'(burst_q) << 6);
            if (param_left_q == 7'(burst_q)) begin
              if ((state_q == LoadScale) && bias_en_i) begin
                state_q      <= LoadBias;
                param_left_q <= param_beats_q;
                param_sent_q <= '0;
                addr_q       <= bias_addr_i;
              end else begin
                state_q      <= LoadWeight;
                addr_q       <= weight_addr_i;
                left_q       <= block_beats_q;
                load_block_q <= '0;
                pos_q        <= '0;
              end
            end
          end
        end
        LoadWeight: begin
          if (issue) begin
            burst_q <= burst_next;
            page_q  <= page_next;
            pos_q   <= pos_q + PosWidth'(burst_q);
            addr_q  <= addr_q + (addr_t'(burst_q) << 6);
            left_q  <= left_q - (IndexWidth + 1)'(burst_q);
            if (left_q == (IndexWidth + 1)'(burst_q)) begin
              left_q       <= block_beats_q;
              load_block_q <= load_block_q + 1'b1;
              if ((load_block_q + 1'b1) == col_blocks_q) begin
                load_block_q <= '0;
                addr_q       <= weight_addr_i;
                if (resident_q || (remain_q <= vertex_t'(tile_vertices_q))) begin
                  state_q <= LoadDone;
                end else begin
                  remain_q <= remain_q - vertex_t'(tile_vertices_q);
                end
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Land weight beats in arrival order, with their burst slot and ring index
  assign rsp_weight = rsp_valid_i && (rsp_tag_i[31:30] == KindWeight);
  assign land_push_o = rsp_weight;
  assign land_slot_o = rsp_tag_i[IndexWidth+:SlotWidth];
  assign land_index_o = rsp_tag_i[IndexWidth-1:0] + IndexWidth'(rsp_beat_i);

  // Parameter beats are written straight into their buffer
  assign param_write_o = rsp_valid_i && (rsp_tag_i[31:30] != KindWeight);
  assign param_bias_o = rsp_tag_i[31:30] == KindBias;
  assign param_index_o = rsp_tag_i[ParamIndexWidth-1:0] + ParamIndexWidth'(rsp_beat_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_q || start_i) begin
      param_recv_q <= '0;
    end else if (param_write_o) begin
      param_recv_q <= param_recv_q + 1'b1;
    end
  end

  // Close a parameter burst on its last beat, which carries the burst length in its tag
  assign param_done = param_write_o && (rsp_beat_i == rsp_tag_i[ParamIndexWidth+:ReqBeatsWidth]);

  // Retire bursts in issue order once all their beats are written, which moves
  // the frontier of the weight stream past them one cycle later
  assign slot_done  = (slot_count_q != '0) && (slot_left_q[slot_head_q] == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_q || start_i) begin
      slot_head_q  <= '0;
      slot_tail_q  <= '0;
      slot_count_q <= '0;
      ids_open_q   <= '0;
      advance_q    <= '0;
      frontier_q   <= '0;
    end else begin
      if (weight_issue) begin
        slot_tail_q <= slot_tail_q + 1'b1;
      end
      if (slot_done) begin
        slot_head_q <= slot_head_q + 1'b1;
      end
      slot_count_q <= slot_count_q + (SlotWidth + 1)'(weight_issue) - (SlotWidth + 1)'(slot_done);
      ids_open_q   <= ids_open_q + (SlotWidth + 1)'(issue) - (SlotWidth + 1)'(slot_done)
                    - (SlotWidth + 1)'(param_done);
      advance_q <= slot_done ? (SlotWidth + 1)'(slot_length_q[slot_head_q]) : '0;
      frontier_q <= frontier_q + PosWidth'(advance_q);
    end
  end

  // A written beat belongs to an open slot, never to the one being opened
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < BurstSlots; s++) begin
      if (weight_issue && (slot_tail_q == SlotWidth'(s))) begin
        slot_length_q[s] <= LengthWidth'(burst_q);
        slot_left_q[s]   <= LengthWidth'(burst_q);
      end else if (written_i && (written_slot_i == SlotWidth'(s))) begin
        slot_left_q[s] <= slot_left_q[s] - 1'b1;
      end
    end
  end

  // Count landing buffer and weight buffer occupancy. Both counts with and without the burst
  // are added ahead, so the late issue only picks one of them.
  logic [ LandWidth-1:0] land_kept;
  logic [ LandWidth-1:0] land_grown;
  logic [IndexWidth+1:0] ring_kept;
  logic [IndexWidth+1:0] ring_grown;

  assign land_kept  = land_used_q - LandWidth'(written_i);
  assign land_grown = land_used_q + LandWidth'(burst_q) - LandWidth'(written_i);
  assign ring_kept  = ring_used_q - (IndexWidth + 2)'(beat_release_i);
  assign ring_grown = ring_used_q + (IndexWidth + 2)'(burst_q) - (IndexWidth + 2)'(beat_release_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_q || start_i) begin
      land_used_q <= '0;
      ring_used_q <= '0;
    end else begin
      land_used_q <= weight_issue ? land_grown : land_kept;
      ring_used_q <= weight_issue ? ring_grown : ring_kept;
    end
  end

  assign resident_o = resident_q;
  assign block_beats_o = block_beats_q;
  assign col_blocks_o = col_blocks_q;
  assign frontier_o = frontier_q;
  assign advance_o = advance_q;
  assign params_ready_o = (state_q == LoadWeight || state_q == LoadDone)
                       && (param_recv_q == param_total_q);
  assign idle_o = ((state_q == LoadIdle) || (state_q == LoadDone)) && (land_used_q == '0)
               && (slot_count_q == '0) && (ring_used_q == '0 || resident_q);

endmodule
