// Row-pointer stream

module gna_edge_rowptr
  import gna_pkg::*;
#(
    parameter  int unsigned Depth      = 32,
    parameter  int unsigned BurstBeats = 8,
    localparam int unsigned SlotWidth  = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        start_i,
    input  logic                        halt_i,
    input  addr_t                       row_ptr_addr_i,
    input  vertex_t                     first_i,
    input  vertex_t                     count_i,
    input  logic                        degree_zero_i,
    // Read requests
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output addr_t                       req_addr_o,
    output logic    [ReqBeatsWidth-1:0] req_beats_m1_o,
    output logic    [    SlotWidth-1:0] req_slot_o,
    // Read responses
    input  logic                        rsp_valid_i,
    input  logic    [    SlotWidth-1:0] rsp_slot_i,
    input  beat_t                       rsp_data_i,
    output logic                        rsp_expected_o,
    // Destination vertices in order
    output logic                        vertex_valid_o,
    input  logic                        vertex_ready_i,
    output vertex_t                     vertex_o,
    output logic    [             31:0] vertex_base_o,
    output logic    [             31:0] vertex_degree_o,
    // Decreasing row pointer
    output logic                        err_valid_o,
    output addr_t                       err_addr_o,
    output logic                        busy_o
);

  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned BeatAddrWidth = AddrWidth - 6;
  localparam int unsigned WordsWidth = VertexWidth + 1;
  localparam int unsigned WordsPerBeat = BeatBytes / 4;
  localparam int unsigned VertexDepth = 4;
  localparam int unsigned VertexCountWidth = $clog2(VertexDepth + 1);
  localparam int unsigned LowWidth = AddrWidth / 2;

  typedef enum logic [2:0] {
    RowIdle,
    RowSetupStart,
    RowSetupHigh,
    RowSetupSpan,
    RowSetupBeats,
    RowStream,
    RowZero
  } row_state_e;

  row_state_e state_q;
  logic clear;
  logic failed_q;
  logic stopped;

  // Burst issue
  addr_t first_offset;
  logic [LowWidth:0] start_low_q;
  addr_t start_addr;
  addr_t start_addr_q;
  logic [3:0] setup_q;
  logic [WordsWidth-1:0] words_total_q;
  logic span_carry_q;
  logic [BeatAddrWidth-1:0] span_q;
  logic [BeatAddrWidth-1:0] next_beat_q;
  logic [BeatAddrWidth-1:0] beats_left_q;
  logic [PtrWidth-1:0] alloc_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] used;
  logic [ReqBeatsWidth:0] burst;
  logic issue;
  logic room_q;
  logic [Depth-1:0] filled;

  // Word walk
  logic loaded_q;
  logic first_beat_q;
  logic [3:0] word_q;
  logic [WordsWidth-1:0] words_left_q;
  addr_t word_addr_q;
  beat_t beat_data;
  logic [31:0] word;
  logic load;
  logic consume;
  logic consume_last;
  logic have_prev_q;
  logic picked_q;
  logic [31:0] picked_word_q;
  addr_t picked_addr_q;
  logic take;
  logic [31:0] prev_q;
  logic [32:0] difference;
  logic decreasing;
  vertex_t next_vertex_q;
  vertex_t zero_left_q;
  logic out_free;
  logic enter;
  logic out_valid_q;
  vertex_t out_vertex_q;
  logic [31:0] out_base_q;
  logic [32:0] out_difference_q;
  addr_t out_addr_q;
  logic out_error;
  logic vertex_push;
  logic [VertexWidth+63:0] vertex_push_data;
  logic unused_vertex_full;
  logic vertex_empty;
  logic [VertexCountWidth-1:0] vertex_count;
  logic emit_zero;

  assign clear   = flush_i || start_i;
  assign stopped = halt_i || failed_q;

  // Sequence the pass
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      state_q <= RowIdle;
    end else begin
      unique case (state_q)
        RowIdle: begin
          if (start_i) begin
            state_q <= degree_zero_i ? RowZero : RowSetupStart;
          end
        end
        RowSetupStart: state_q <= RowSetupHigh;
        RowSetupHigh: state_q <= RowSetupSpan;
        RowSetupSpan: state_q <= RowSetupBeats;
        RowSetupBeats: state_q <= RowStream;
        RowStream: begin
          if (words_left_q == '0) begin
            state_q <= RowIdle;
          end
        end
        RowZero: begin
          if (zero_left_q == '0) begin
            state_q <= RowIdle;
          end
        end
        default: state_q <= RowIdle;
      endcase
    end
  end

  // Step the setup arithmetic with its own pulses rather than the state, so that
  // synthesis does not share one adder and its input select across the states
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      setup_q <= '0;
    end else begin
      setup_q <= {setup_q[2:0], start_i && !degree_zero_i && state_q == RowIdle};
    end
  end

  // Compute the address of RP[first], the upper half one cycle later
  assign first_offset = AddrWidth'({first_i, 2'b00});
  assign start_addr = {
    row_ptr_addr_i[AddrWidth-1:LowWidth] + first_offset[AddrWidth-1:LowWidth]
        + (AddrWidth - LowWidth)'(start_low_q[LowWidth]),
    start_low_q[LowWidth-1:0]
  };

  always_ff @(posedge clk_i) begin
    if (setup_q[0]) begin
      start_low_q <= row_ptr_addr_i[LowWidth-1:0] + (LowWidth + 1)'(first_offset[LowWidth-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_q[1]) begin
      start_addr_q <= start_addr;
      span_carry_q <= 7'(start_low_q[5:0]) + 7'({count_i[3:0], 2'b00}) >= 7'd64;
    end
  end

  // Count the beats of RP[first .. first + count] without the full end address
  always_ff @(posedge clk_i) begin
    if (setup_q[2]) begin
      span_q <= BeatAddrWidth'(count_i[VertexWidth-1:4])
          + BeatAddrWidth'({span_carry_q, !span_carry_q});
    end
  end

  // Register the room for a whole burst, so the check stays off the request path. The cycle
  // after an issue is skipped because the pointers are not yet updated.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      room_q <= 1'b0;
    end else begin
      room_q <= !issue && (PtrWidth'(Depth) - used >= PtrWidth'(BurstBeats));
    end
  end

  assign used = alloc_ptr_q - read_ptr_q;
  assign burst = (beats_left_q < BeatAddrWidth'(BurstBeats)) ?
      (ReqBeatsWidth + 1)'(beats_left_q) : (ReqBeatsWidth + 1)'(BurstBeats);
  assign req_valid_o = (state_q == RowStream) && (beats_left_q != '0) && !stopped && room_q;
  assign req_addr_o = {next_beat_q, 6'd0};
  assign req_beats_m1_o = ReqBeatsWidth'(burst - 1'b1);
  assign req_slot_o = alloc_ptr_q[SlotWidth-1:0];
  assign issue = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      beats_left_q <= '0;
      alloc_ptr_q  <= '0;
    end else if (setup_q[3]) begin
      beats_left_q <= span_q;
    end else if (issue) begin
      beats_left_q <= beats_left_q - BeatAddrWidth'(burst);
      alloc_ptr_q  <= alloc_ptr_q + PtrWidth'(burst);
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_q[3]) begin
      next_beat_q <= start_addr_q[AddrWidth-1:6];
    end else if (issue) begin
      next_beat_q <= next_beat_q + BeatAddrWidth'(burst);
    end
  end

  // Track filled slots, emptying each as its beat is loaded
  gna_edge_slots #(
      .Depth(Depth)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .head_ptr_i    (read_ptr_q),
      .tail_ptr_i    (alloc_ptr_q),
      .release_i     (load),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_slot_i    (rsp_slot_i),
      .rsp_expected_o(rsp_expected_o),
      .filled_o      (filled)
  );

  gna_ram_1r1w #(
      .Depth(Depth),
      .Width(BeatWidth)
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (rsp_valid_i),
      .waddr_i(rsp_slot_i),
      .wdata_i(rsp_data_i),
      .re_i   (load),
      .raddr_i(read_ptr_q[SlotWidth-1:0]),
      .rdata_o(beat_data)
  );

  // Walk the pointer words, loading the next beat as the last word goes
  assign word = beat_data[32*word_q+:32];
  assign consume = (state_q == RowStream) && loaded_q && (words_left_q != '0) && !stopped &&
      (!picked_q || take);
  assign consume_last = consume && ((word_q == 4'(WordsPerBeat - 1)) || (words_left_q == 1));
  assign load = (!loaded_q || consume_last) && filled[read_ptr_q[SlotWidth-1:0]] && !stopped;

  // Count the words of the walk
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      words_total_q <= {1'b0, count_i} + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      words_left_q <= '0;
    end else if (setup_q[0]) begin
      words_left_q <= words_total_q;
    end else if (consume) begin
      words_left_q <= words_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      loaded_q     <= 1'b0;
      first_beat_q <= 1'b1;
      read_ptr_q   <= '0;
      have_prev_q  <= 1'b0;
    end else begin
      if (load) begin
        loaded_q     <= 1'b1;
        first_beat_q <= 1'b0;
        read_ptr_q   <= read_ptr_q + 1'b1;
      end else if (consume_last) begin
        loaded_q <= 1'b0;
      end
      if (take) begin
        have_prev_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (load) begin
      word_q <= first_beat_q ? start_addr_q[5:2] : 4'd0;
    end else if (consume) begin
      word_q <= word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_q[2]) begin
      word_addr_q <= start_addr_q;
    end else if (consume) begin
      word_addr_q <= word_addr_q + AddrWidth'(4);
    end
  end

  // Register the picked word before the degree subtract
  assign take = picked_q && (!have_prev_q || out_free) && !stopped;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      picked_q <= 1'b0;
    end else if (consume) begin
      picked_q <= 1'b1;
    end else if (take) begin
      picked_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (consume) begin
      picked_word_q <= word;
      picked_addr_q <= word_addr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      prev_q <= picked_word_q;
    end
  end

  // Form deg = RP[v + 1] - RP[v]
  assign difference = {1'b0, picked_word_q} - {1'b0, prev_q};
  assign decreasing = out_difference_q[32];
  assign emit_zero  = (state_q == RowZero) && (zero_left_q != '0) && out_free && !stopped;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      zero_left_q <= '0;
    end else if (state_q == RowIdle) begin
      zero_left_q <= count_i;
    end else if (emit_zero) begin
      zero_left_q <= zero_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      next_vertex_q <= first_i;
    end else if (emit_zero || (take && have_prev_q)) begin
      next_vertex_q <= next_vertex_q + 1'b1;
    end
  end

  // Register each record with its degree before the check, counting it against the queue room
  assign out_free = VertexCountWidth'(vertex_count) + VertexCountWidth'(out_valid_q)
      < VertexCountWidth'(VertexDepth);
  assign enter = emit_zero || (take && have_prev_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= enter;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter) begin
      out_vertex_q <= next_vertex_q;
      out_base_q <= emit_zero ? 32'd0 : prev_q;
      out_difference_q <= emit_zero ? 33'd0 : difference;
      out_addr_q <= picked_addr_q;
    end
  end

  // Queue the vertices so that the sampler's stall does not reach the word walk
  assign out_error = out_valid_q && decreasing && !failed_q;
  assign vertex_push = out_valid_q && !decreasing && !failed_q;
  assign vertex_push_data = {out_vertex_q, out_base_q, out_difference_q[31:0]};

  gna_fifo #(
      .Width(VertexWidth + 64),
      .Depth(VertexDepth)
  ) u_vertex_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear),
      .push_i (vertex_push),
      .wdata_i(vertex_push_data),
      .full_o (unused_vertex_full),
      .pop_i  (vertex_ready_i && !vertex_empty),
      .rdata_o({vertex_o, vertex_base_o, vertex_degree_o}),
      .empty_o(vertex_empty),
      .count_o(vertex_count)
  );

  assign vertex_valid_o = !vertex_empty;

  // Report a decreasing pointer once and stop the walk. A record that entered
  // behind it is dropped.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      err_valid_o <= 1'b0;
      failed_q    <= 1'b0;
    end else begin
      err_valid_o <= out_error;
      if (out_error) begin
        failed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_error) begin
      err_addr_o <= out_addr_q;
    end
  end

  assign busy_o = (state_q != RowIdle) || picked_q || out_valid_q || !vertex_empty;

endmodule
