// Weight, bias and scale loader

module gna_comb_loader
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned RingBeats = WeightBufBytes / BeatBytes,
    parameter int unsigned StageDepth = 32,
    localparam int unsigned IndexWidth = $clog2(RingBeats),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1),
    localparam int unsigned StageCountWidth = $clog2(StageDepth + 1),
    localparam int unsigned ParamIndexWidth = $clog2(MaxOutputs / 16)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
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
    input  read_tag_t                       rsp_tag_i,
    input  logic      [ BeatIndexWidth-1:0] rsp_beat_i,
    // Parameter writes
    output logic                            param_write_o,
    output logic                            param_bias_o,
    output logic      [ParamIndexWidth-1:0] param_index_o,
    // Weight beats into the staging buffer
    output logic                            stage_push_o,
    output logic                            stage_parity_o,
    output logic      [     IndexWidth-1:0] stage_index_o,
    input  logic      [StageCountWidth-1:0] stage_count_i,
    input  logic                            stage_written_i,
    input  logic                            stage_written_parity_i,
    // Column block state for the scheduler
    output logic                            resident_o,
    output logic      [       IndexWidth:0] block_beats_o,
    output logic      [  ColBlockWidth-1:0] col_blocks_o,
    output logic      [  ColBlockWidth-1:0] blocks_ready_o,
    input  logic                            block_release_i,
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

  load_state_e                                   state_q;

  logic        [ColBlockWidth-1:0]               col_blocks_q;
  logic        [     IndexWidth:0]               block_beats_q;
  logic        [              6:0]               param_beats_q;
  logic                                          resident_q;
  logic        [              6:0]               param_left_q;
  logic        [ParamIndexWidth:0]               param_sent_q;
  logic        [              7:0]               param_recv_q;
  logic        [              7:0]               param_total_q;
  addr_t                                         addr_q;
  logic        [     IndexWidth:0]               beat_q;
  logic        [ColBlockWidth-1:0]               load_block_q;
  logic        [   IndexWidth-1:0]               ring_q;
  logic                                          parity_q;
  vertex_t                                       remain_q;
  logic        [              1:0]               loading_q;
  logic        [              1:0][IndexWidth:0] written_q;
  logic                                          head_q;
  logic        [ColBlockWidth-1:0]               ready_q;
  logic        [   IndexWidth+1:0]               ring_used_q;
  logic        [StageCountWidth:0]               pending_q;

  logic        [              4:0]               burst;
  logic        [     IndexWidth:0]               block_left;
  logic                                          weight_room;
  logic                                          issue;
  logic                                          block_done;
  logic                                          rsp_weight;
  logic        [  MatrixWidth-1:0]               matrix_beats;

  // Requests never exceed 16 beats and never cross a column block
  assign block_left = block_beats_q - beat_q;
  always_comb begin
    burst = 5'd16;
    if ((state_q == LoadScale) || (state_q == LoadBias)) begin
      if (param_left_q < 7'd16) begin
        burst = 5'(param_left_q);
      end
    end else if (block_left < (IndexWidth + 1)'(16)) begin
      burst = 5'(block_left);
    end
  end

  assign weight_room = ((beat_q != '0) || !loading_q[parity_q])
                    && ((StageCountWidth + 1)'(stage_count_i) + pending_q + (StageCountWidth + 1)'(burst)
                        <= (StageCountWidth + 1)'(StageDepth))
                    && (ring_used_q + (IndexWidth + 2)'(burst) <= (IndexWidth + 2)'(RingBeats));

  assign req_valid_o = !flush_i && ((state_q == LoadScale) || (state_q == LoadBias)
                    || ((state_q == LoadWeight) && weight_room));
  assign issue = req_valid_o && req_ready_i;

  always_comb begin
    req_beats_m1_o = ReqBeatsWidth'(burst - 1'b1);
    req_addr_o     = addr_q;
    req_tag_o      = '0;
    case (state_q)
      LoadScale: req_tag_o[31:30] = KindScale;
      LoadBias:  req_tag_o[31:30] = KindBias;
      default:   req_tag_o[31:30] = KindWeight;
    endcase
    if (state_q == LoadWeight) begin
      req_tag_o[IndexWidth]     = parity_q;
      req_tag_o[IndexWidth-1:0] = ring_q;
    end else begin
      req_tag_o[ParamIndexWidth-1:0] = param_sent_q[ParamIndexWidth-1:0];
    end
  end

  // Compare the matrix with the buffer
  assign matrix_beats = MatrixWidth'(col_blocks_q) * MatrixWidth'(block_beats_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      state_q       <= LoadIdle;
      col_blocks_q  <= '0;
      block_beats_q <= '0;
      param_beats_q <= '0;
      resident_q    <= 1'b0;
      param_left_q  <= '0;
      param_sent_q  <= '0;
      param_total_q <= '0;
      addr_q        <= '0;
      beat_q        <= '0;
      load_block_q  <= '0;
      ring_q        <= '0;
      parity_q      <= 1'b0;
      remain_q      <= '0;
    end else if (start_i) begin
      state_q       <= LoadSetup;
      col_blocks_q  <= ColBlockWidth'((outputs_i + (OutputWidth + 1)'(Dim - 1)) >> $clog2(Dim));
      block_beats_q <= (IndexWidth + 1)'(features_i >> 1);
      param_beats_q <= 7'(outputs_i >> 4);
      param_total_q <= bias_en_i ? 8'(outputs_i >> 3) : 8'(outputs_i >> 4);
    end else begin
      case (state_q)
        LoadSetup: begin
          state_q      <= LoadScale;
          resident_q   <= matrix_beats <= MatrixWidth'(RingBeats);
          param_left_q <= param_beats_q;
          param_sent_q <= '0;
          addr_q       <= scale_addr_i;
          remain_q     <= count_i;
        end
        LoadScale, LoadBias: begin
          if (issue) begin
            param_left_q <= param_left_q - 7'(burst);
            param_sent_q <= param_sent_q + (ParamIndexWidth + 1)'(burst);
            addr_q       <= addr_q + (addr_t'(burst) << 6);
            if (param_left_q == 7'(burst)) begin
              if ((state_q == LoadScale) && bias_en_i) begin
                state_q      <= LoadBias;
                param_left_q <= param_beats_q;
                param_sent_q <= '0;
                addr_q       <= bias_addr_i;
              end else begin
                state_q      <= LoadWeight;
                addr_q       <= weight_addr_i;
                beat_q       <= '0;
                load_block_q <= '0;
                ring_q       <= '0;
                parity_q     <= 1'b0;
              end
            end
          end
        end
        LoadWeight: begin
          if (issue) begin
            ring_q <= ring_q + IndexWidth'(burst);
            addr_q <= addr_q + (addr_t'(burst) << 6);
            beat_q <= beat_q + (IndexWidth + 1)'(burst);
            if (block_left == (IndexWidth + 1)'(burst)) begin
              beat_q       <= '0;
              parity_q     <= !parity_q;
              load_block_q <= load_block_q + 1'b1;
              if ((load_block_q + 1'b1) == col_blocks_q) begin
                load_block_q <= '0;
                addr_q       <= weight_addr_i;
                if (resident_q || (remain_q <= vertex_t'(tile_vertices_i))) begin
                  state_q <= LoadDone;
                end else begin
                  remain_q <= remain_q - vertex_t'(tile_vertices_i);
                end
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Count beats in flight to the staging buffer
  assign rsp_weight = rsp_valid_i && (rsp_tag_i[31:30] == KindWeight);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + ((issue && (state_q == LoadWeight)) ? (StageCountWidth + 1)'(burst) : '0)
                             - (StageCountWidth + 1)'(rsp_weight);
    end
  end

  assign stage_push_o   = rsp_weight;
  assign stage_parity_o = rsp_tag_i[IndexWidth];
  assign stage_index_o  = rsp_tag_i[IndexWidth-1:0] + IndexWidth'(rsp_beat_i);

  // Parameter beats are written straight into their buffer
  assign param_write_o  = rsp_valid_i && (rsp_tag_i[31:30] != KindWeight);
  assign param_bias_o   = rsp_tag_i[31:30] == KindBias;
  assign param_index_o  = rsp_tag_i[ParamIndexWidth-1:0] + ParamIndexWidth'(rsp_beat_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      param_recv_q <= '0;
    end else if (param_write_o) begin
      param_recv_q <= param_recv_q + 1'b1;
    end
  end

  // Column blocks complete in load order, two at most in flight
  assign block_done = loading_q[head_q] && (written_q[head_q] == block_beats_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      loading_q <= '0;
      written_q <= '0;
      head_q    <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (block_done && (head_q == 1'(p))) begin
          loading_q[p] <= 1'b0;
          written_q[p] <= '0;
        end else begin
          if (issue && (state_q == LoadWeight) && (beat_q == '0) && (parity_q == 1'(p))) begin
            loading_q[p] <= 1'b1;
          end
          if (stage_written_i && (stage_written_parity_i == 1'(p))) begin
            written_q[p] <= written_q[p] + 1'b1;
          end
        end
      end
      if (block_done) begin
        head_q <= !head_q;
      end
    end
  end

  // Count loaded blocks and ring occupancy
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      ready_q     <= '0;
      ring_used_q <= '0;
    end else begin
      ready_q <= ready_q + ColBlockWidth'(block_done) - ColBlockWidth'(block_release_i);
      ring_used_q <= ring_used_q
                   + ((issue && (state_q == LoadWeight)) ? (IndexWidth + 2)'(burst) : '0)
                   - (block_release_i ? (IndexWidth + 2)'(block_beats_q) : '0);
    end
  end

  assign resident_o = resident_q;
  assign block_beats_o = block_beats_q;
  assign col_blocks_o = col_blocks_q;
  assign blocks_ready_o = ready_q;
  assign params_ready_o = (state_q == LoadWeight || state_q == LoadDone)
                       && (param_recv_q == param_total_q);
  assign idle_o = ((state_q == LoadIdle) || (state_q == LoadDone)) && (pending_q == '0)
               && (stage_count_i == '0) && (loading_q == '0) && (ring_used_q == '0 || resident_q);

endmodule
