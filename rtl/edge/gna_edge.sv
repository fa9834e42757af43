// Edge unit

module gna_edge
  import gna_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
          gna_ctrl_if.edge_unit ctrl,
          gna_rd_if.client      mem_rd,
          gna_rec_if.src        rec
);

  localparam int unsigned RowDepth = 16;
  localparam int unsigned RowBurst = 8;
  localparam int unsigned StreamDepth = 32;
  localparam int unsigned RobDepth = 512;
  localparam int unsigned CacheLines = 128;
  localparam int unsigned FillSlots = 32;
  localparam int unsigned RowSlotWidth = $clog2(RowDepth);
  localparam int unsigned StreamSlotWidth = $clog2(StreamDepth);
  localparam int unsigned FillWidth = $clog2(FillSlots);
  localparam int unsigned RobPtrWidth = $clog2(RobDepth) + 1;
  localparam int unsigned WordAddrWidth = AddrWidth - 3;
  localparam int unsigned SlotFieldWidth = 8;
  localparam int unsigned Sources = 4;
  localparam int unsigned OutstandingWidth = 10;

  // Streams, carried in the top two bits of the read tag above the first ring slot
  typedef enum logic [1:0] {
    StreamRow    = 2'd0,
    StreamIndex  = 2'd1,
    StreamWeight = 2'd2,
    StreamBitmap = 2'd3
  } stream_e;

  // Only the edge fields of the pass configuration are read here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_q;
  logic clear;
  logic fetch_clear;
  logic bitmap_clear;
  logic record_clear;
  logic halt;
  logic failed_q;
  logic rsp_failed;

  // Vertex stream
  logic vertex_valid;
  logic vertex_ready;
  vertex_t vertex;
  logic [31:0] vertex_base;
  logic [31:0] vertex_degree;
  logic row_err_valid;
  addr_t row_err_addr;
  logic row_busy;

  // Sampled items
  logic item_valid;
  logic item_ready;
  logic item_head;
  logic item_last;
  vertex_t item_vertex;
  logic [DegreeWidth-1:0] item_count;
  logic [31:0] item_position;
  logic sampler_busy;

  // Lookups
  logic move;
  logic lookup_valid;
  logic lookup_head;
  logic lookup_last;
  logic [DegreeWidth-1:0] lookup_count;
  vertex_t lookup_vertex;
  logic signed [7:0] lookup_weight;
  logic lookup_error;
  addr_t lookup_error_addr;
  logic [WordAddrWidth-1:0] lookup_word_addr;
  logic fetch_busy;
  logic [RobPtrWidth-1:0] retire_ptr;

  // Entries and fills
  logic entry_valid;
  logic entry_head;
  logic entry_last;
  logic [DegreeWidth-1:0] entry_count;
  vertex_t entry_vertex;
  logic signed [7:0] entry_weight;
  bitmap_t entry_bitmap;
  logic entry_fill;
  logic [FillWidth-1:0] entry_fill_slot;
  logic [2:0] entry_fill_word;
  logic [FillWidth-1:0] fill_query_slot;
  logic fill_query_returned;
  logic [FillWidth-1:0] fill_take_slot;
  logic fill_take_returned;
  logic fill_read;
  logic [FillWidth-1:0] fill_read_slot;
  beat_t fill_read_data;
  logic index_err_valid;
  addr_t index_err_addr;
  logic bitmap_busy;
  logic record_busy;

  // Read requests of the four streams
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_grant;
  addr_t [Sources-1:0] source_addr;
  logic [Sources-1:0][ReqBeatsWidth-1:0] source_beats_m1;
  logic [Sources-1:0][SlotFieldWidth-1:0] source_slot;
  logic [RowSlotWidth-1:0] row_req_slot;
  logic [StreamSlotWidth-1:0] index_req_slot;
  logic [StreamSlotWidth-1:0] weight_req_slot;
  logic [FillWidth-1:0] bitmap_req_slot;
  logic [$clog2(Sources)-1:0] last_grant_q;
  logic [$clog2(Sources)-1:0] grant_index;
  logic grant_any;
  logic req_load;
  logic req_valid_q;
  addr_t req_addr_q;
  logic [ReqBeatsWidth-1:0] req_beats_m1_q;
  read_tag_t req_tag_q;
  logic req_fire;
  logic [OutstandingWidth-1:0] outstanding_q;

  // Responses
  logic rsp_valid_q;
  logic rsp_err_q;
  stream_e rsp_stream_q;
  logic [Sources-1:0] stream_valid_q;
  logic [Sources-1:0][SlotFieldWidth-1:0] stream_slot_q;
  logic [SlotFieldWidth-1:0] rsp_slot;
  beat_t rsp_data_q;
  stream_e rsp_stream;
  logic [Sources-1:0][SlotFieldWidth-1:0] unused_stream_slot;
  logic [ReadTagWidth-3:SlotFieldWidth] unused_rsp_tag;
  logic unused_test_mode;
  logic row_rsp_valid;
  logic index_rsp_valid;
  logic weight_rsp_valid;
  logic bitmap_rsp_valid;
  logic row_rsp_expected;
  logic index_rsp_expected;
  logic weight_rsp_expected;
  logic bitmap_rsp_expected;
  logic rsp_expected;

  // Errors and idle
  logic err_new;
  logic err_valid_q;
  err_code_e err_code_q;
  addr_t err_addr_q;
  logic active_q;
  logic unit_busy;

  // Copy the pass control at the boundary, then once more near the fetch, the
  // bitmap cache, the record builder and the rest
  logic unit_start;
  logic unit_stop;
  pass_cfg_t unit_cfg;
  logic pass_start;
  logic stop;
  pass_cfg_t pass_cfg;
  logic fetch_start;
  logic fetch_stop;
  logic bitmap_start;
  logic bitmap_stop;
  logic record_start;
  logic record_stop;
  // Only the start and stop of the block copies are read
  /* verilator lint_off UNUSEDSIGNAL */
  pass_cfg_t fetch_cfg;
  pass_cfg_t bitmap_cfg;
  pass_cfg_t record_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  gna_ctrl_pipe #(
      .Stages(1)
  ) u_ctrl_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(ctrl.pass_start),
      .stop_i      (ctrl.stop),
      .cfg_i       (ctrl.cfg),
      .pass_start_o(unit_start),
      .stop_o      (unit_stop),
      .cfg_o       (unit_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_main (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(pass_start),
      .stop_o      (stop),
      .cfg_o       (pass_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(fetch_start),
      .stop_o      (fetch_stop),
      .cfg_o       (fetch_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_bitmap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(bitmap_start),
      .stop_o      (bitmap_stop),
      .cfg_o       (bitmap_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_record (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(record_start),
      .stop_o      (record_stop),
      .cfg_o       (record_cfg)
  );

  // Hold the pass configuration locally and start the row-pointer walk one cycle later
  always_ff @(posedge clk_i) begin
    if (pass_start) begin
      cfg <= pass_cfg;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      start_q <= 1'b0;
    end else begin
      start_q <= pass_start;
    end
  end

  assign unused_test_mode = ctrl.test_mode;
  assign clear = pass_start || stop;
  assign fetch_clear = fetch_start || fetch_stop;
  assign bitmap_clear = bitmap_start || bitmap_stop;
  assign record_clear = record_start || record_stop;

  // Stop issuing after an error until stop or the next pass
  assign rsp_failed = rsp_err_q;
  assign halt = failed_q || rsp_failed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      failed_q <= 1'b0;
    end else if (rsp_failed || row_err_valid || index_err_valid) begin
      failed_q <= 1'b1;
    end
  end

  gna_edge_rowptr #(
      .Depth     (RowDepth),
      .BurstBeats(RowBurst)
  ) u_rowptr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (stop),
      .start_i        (start_q),
      .halt_i         (halt),
      .row_ptr_addr_i (cfg.row_ptr_addr),
      .first_i        (cfg.first),
      .count_i        (cfg.count),
      .degree_zero_i  (cfg.degree_zero),
      .req_valid_o    (source_valid[StreamRow]),
      .req_ready_i    (source_grant[StreamRow]),
      .req_addr_o     (source_addr[StreamRow]),
      .req_beats_m1_o (source_beats_m1[StreamRow]),
      .req_slot_o     (row_req_slot),
      .rsp_valid_i    (row_rsp_valid),
      .rsp_slot_i     (stream_slot_q[StreamRow][RowSlotWidth-1:0]),
      .rsp_data_i     (rsp_data_q),
      .rsp_expected_o (row_rsp_expected),
      .vertex_valid_o (vertex_valid),
      .vertex_ready_i (vertex_ready),
      .vertex_o       (vertex),
      .vertex_base_o  (vertex_base),
      .vertex_degree_o(vertex_degree),
      .err_valid_o    (row_err_valid),
      .err_addr_o     (row_err_addr),
      .busy_o         (row_busy)
  );

  gna_sampler u_sampler (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .sample_limit_i (cfg.sample_limit),
      .seed_i         (cfg.seed),
      .vertex_valid_i (vertex_valid),
      .vertex_ready_o (vertex_ready),
      .vertex_i       (vertex),
      .vertex_base_i  (vertex_base),
      .vertex_degree_i(vertex_degree),
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready),
      .item_head_o    (item_head),
      .item_last_o    (item_last),
      .item_vertex_o  (item_vertex),
      .item_count_o   (item_count),
      .item_position_o(item_position),
      .busy_o         (sampler_busy)
  );

  gna_edge_fetch #(
      .RobDepth   (RobDepth),
      .StreamDepth(StreamDepth)
  ) u_fetch (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (fetch_clear),
      .halt_i               (halt),
      .col_idx_addr_i       (cfg.col_idx_addr),
      .edge_weight_addr_i   (cfg.edge_weight_addr),
      .bitmap_base_i        (cfg.feat_bitmap_addr[AddrWidth-1:3]),
      .weight_en_i          (cfg.edge_weight_en),
      .vertex_count_i       (cfg.vertex_count),
      .item_valid_i         (item_valid),
      .item_ready_o         (item_ready),
      .item_head_i          (item_head),
      .item_last_i          (item_last),
      .item_vertex_i        (item_vertex),
      .item_count_i         (item_count),
      .item_position_i      (item_position),
      .index_req_valid_o    (source_valid[StreamIndex]),
      .index_req_ready_i    (source_grant[StreamIndex]),
      .index_req_addr_o     (source_addr[StreamIndex]),
      .index_req_beats_m1_o (source_beats_m1[StreamIndex]),
      .index_req_slot_o     (index_req_slot),
      .weight_req_valid_o   (source_valid[StreamWeight]),
      .weight_req_ready_i   (source_grant[StreamWeight]),
      .weight_req_addr_o    (source_addr[StreamWeight]),
      .weight_req_beats_m1_o(source_beats_m1[StreamWeight]),
      .weight_req_slot_o    (weight_req_slot),
      .index_rsp_valid_i    (index_rsp_valid),
      .weight_rsp_valid_i   (weight_rsp_valid),
      .index_rsp_slot_i     (stream_slot_q[StreamIndex][StreamSlotWidth-1:0]),
      .weight_rsp_slot_i    (stream_slot_q[StreamWeight][StreamSlotWidth-1:0]),
      .rsp_data_i           (rsp_data_q),
      .index_rsp_expected_o (index_rsp_expected),
      .weight_rsp_expected_o(weight_rsp_expected),
      .retire_ptr_i         (retire_ptr),
      .move_i               (move),
      .lookup_valid_o       (lookup_valid),
      .lookup_head_o        (lookup_head),
      .lookup_last_o        (lookup_last),
      .lookup_count_o       (lookup_count),
      .lookup_vertex_o      (lookup_vertex),
      .lookup_weight_o      (lookup_weight),
      .lookup_error_o       (lookup_error),
      .lookup_error_addr_o  (lookup_error_addr),
      .lookup_word_addr_o   (lookup_word_addr),
      .busy_o               (fetch_busy)
  );

  gna_edge_bitmap #(
      .Lines    (CacheLines),
      .FillSlots(FillSlots)
  ) u_bitmap (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (bitmap_clear),
      .halt_i               (halt),
      .skip_en_i            (cfg.skip_en),
      .lookup_valid_i       (lookup_valid),
      .lookup_head_i        (lookup_head),
      .lookup_last_i        (lookup_last),
      .lookup_count_i       (lookup_count),
      .lookup_vertex_i      (lookup_vertex),
      .lookup_weight_i      (lookup_weight),
      .lookup_error_i       (lookup_error),
      .lookup_error_addr_i  (lookup_error_addr),
      .lookup_word_addr_i   (lookup_word_addr),
      .move_o               (move),
      .err_valid_o          (index_err_valid),
      .err_addr_o           (index_err_addr),
      .req_valid_o          (source_valid[StreamBitmap]),
      .req_ready_i          (source_grant[StreamBitmap]),
      .req_addr_o           (source_addr[StreamBitmap]),
      .req_slot_o           (bitmap_req_slot),
      .rsp_valid_i          (bitmap_rsp_valid),
      .rsp_slot_i           (stream_slot_q[StreamBitmap][FillWidth-1:0]),
      .rsp_data_i           (rsp_data_q),
      .rsp_expected_o       (bitmap_rsp_expected),
      .entry_valid_o        (entry_valid),
      .entry_head_o         (entry_head),
      .entry_last_o         (entry_last),
      .entry_count_o        (entry_count),
      .entry_vertex_o       (entry_vertex),
      .entry_weight_o       (entry_weight),
      .entry_bitmap_o       (entry_bitmap),
      .entry_fill_o         (entry_fill),
      .entry_fill_slot_o    (entry_fill_slot),
      .entry_fill_word_o    (entry_fill_word),
      .fill_query_slot_i    (fill_query_slot),
      .fill_query_returned_o(fill_query_returned),
      .fill_take_slot_i     (fill_take_slot),
      .fill_take_returned_o (fill_take_returned),
      .fill_read_i          (fill_read),
      .fill_read_slot_i     (fill_read_slot),
      .fill_read_data_o     (fill_read_data),
      .busy_o               (bitmap_busy)
  );

  gna_edge_record #(
      .RobDepth (RobDepth),
      .FillSlots(FillSlots)
  ) u_record (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (record_clear),
      .halt_i               (halt),
      .entry_valid_i        (entry_valid),
      .entry_head_i         (entry_head),
      .entry_last_i         (entry_last),
      .entry_count_i        (entry_count),
      .entry_vertex_i       (entry_vertex),
      .entry_weight_i       (entry_weight),
      .entry_bitmap_i       (entry_bitmap),
      .entry_fill_i         (entry_fill),
      .entry_fill_slot_i    (entry_fill_slot),
      .entry_fill_word_i    (entry_fill_word),
      .retire_ptr_o         (retire_ptr),
      .fill_query_slot_o    (fill_query_slot),
      .fill_query_returned_i(fill_query_returned),
      .fill_take_slot_o     (fill_take_slot),
      .fill_take_returned_i (fill_take_returned),
      .fill_read_o          (fill_read),
      .fill_read_slot_o     (fill_read_slot),
      .fill_read_data_i     (fill_read_data),
      .rec_valid_o          (rec.valid),
      .rec_ready_i          (rec.ready),
      .rec_head_o           (rec.head),
      .rec_vertex_o         (rec.vertex),
      .rec_degree_o         (rec.degree),
      .rec_weight_o         (rec.weight),
      .rec_bitmap_o         (rec.bitmap),
      .rec_last_o           (rec.last),
      .busy_o               (record_busy)
  );

  // Arbitrate the streams round robin into one request register
  assign source_beats_m1[StreamBitmap] = '0;
  assign source_slot[StreamRow] = SlotFieldWidth'(row_req_slot);
  assign source_slot[StreamIndex] = SlotFieldWidth'(index_req_slot);
  assign source_slot[StreamWeight] = SlotFieldWidth'(weight_req_slot);
  assign source_slot[StreamBitmap] = SlotFieldWidth'(bitmap_req_slot);
  assign req_load = (!req_valid_q || mem_rd.req_ready) && !halt && !stop;

  always_comb begin
    grant_any   = 1'b0;
    grant_index = last_grant_q;
    for (int unsigned offset = 1; offset <= Sources; offset++) begin
      if (!grant_any && source_valid[last_grant_q+offset[1:0]]) begin
        grant_any   = 1'b1;
        grant_index = last_grant_q + offset[1:0];
      end
    end
  end

  always_comb begin
    source_grant = '0;
    source_grant[grant_index] = req_load && grant_any;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      req_valid_q  <= 1'b0;
      last_grant_q <= '0;
    end else if (req_load) begin
      req_valid_q <= grant_any;
      if (grant_any) begin
        last_grant_q <= grant_index;
      end
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load && grant_any) begin
      req_addr_q <= source_addr[grant_index];
      req_beats_m1_q <= source_beats_m1[grant_index];
      req_tag_q <= {grant_index, (ReadTagWidth - 2 - SlotFieldWidth)'(0), source_slot[grant_index]};
    end
  end

  assign mem_rd.req_valid = req_valid_q && !stop;
  assign mem_rd.req_addr = req_addr_q;
  assign mem_rd.req_beats_m1 = req_beats_m1_q;
  assign mem_rd.req_tag = req_tag_q;
  assign req_fire = mem_rd.req_valid && mem_rd.req_ready;

  // Count read beats in flight, which stop discards
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q
          + (req_fire ? OutstandingWidth'(req_beats_m1_q) + 1'b1 : '0)
          - (rsp_valid_q ? OutstandingWidth'(1) : '0);
    end
  end

  // Register the response beat, then route it by stream and ring slot
  assign rsp_stream = stream_e'(mem_rd.rsp_tag[ReadTagWidth-1-:2]);
  assign unused_rsp_tag = mem_rd.rsp_tag[ReadTagWidth-3:SlotFieldWidth];

  assign rsp_slot = mem_rd.rsp_tag[SlotFieldWidth-1:0] + SlotFieldWidth'(mem_rd.rsp_beat);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      rsp_valid_q    <= 1'b0;
      rsp_err_q      <= 1'b0;
      stream_valid_q <= '0;
    end else begin
      rsp_valid_q <= mem_rd.rsp_valid;
      rsp_err_q   <= mem_rd.rsp_valid && mem_rd.rsp_err;
      for (int unsigned i = 0; i < Sources; i++) begin
        stream_valid_q[i] <= mem_rd.rsp_valid && (rsp_stream == stream_e'(i));
      end
    end
  end

  // Keep one slot register per stream to split the fan-out of the slot decode
  always_ff @(posedge clk_i) begin
    if (mem_rd.rsp_valid) begin
      rsp_stream_q  <= rsp_stream;
      stream_slot_q <= {Sources{rsp_slot}};
      rsp_data_q    <= mem_rd.rsp_data;
    end
  end

  assign unused_stream_slot = stream_slot_q;
  assign row_rsp_valid = stream_valid_q[StreamRow];
  assign index_rsp_valid = stream_valid_q[StreamIndex];
  assign weight_rsp_valid = stream_valid_q[StreamWeight];
  assign bitmap_rsp_valid = stream_valid_q[StreamBitmap];

  always_comb begin
    unique case (rsp_stream_q)
      StreamRow:    rsp_expected = row_rsp_expected;
      StreamIndex:  rsp_expected = index_rsp_expected;
      StreamWeight: rsp_expected = weight_rsp_expected;
      default:      rsp_expected = bitmap_rsp_expected;
    endcase
  end

  // Report the first data error of the pass
  assign err_new = (index_err_valid || row_err_valid) && !failed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_new) begin
      err_code_q <= index_err_valid ? ERR_INDEX : ERR_ROW_PTR;
      err_addr_q <= index_err_valid ? index_err_addr : row_err_addr;
    end
  end

  assign ctrl.edge_err_valid = err_valid_q;
  assign ctrl.edge_err_code = err_code_q;
  assign ctrl.edge_err_addr = err_addr_q;

  // Busy from pass start until the last record has left and no read is in flight
  assign unit_busy = start_q || rsp_valid_q || row_busy || sampler_busy || fetch_busy || bitmap_busy || record_busy ||
      req_valid_q || (outstanding_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      active_q <= 1'b0;
    end else if (pass_start) begin
      active_q <= 1'b1;
    end else if (!unit_busy) begin
      active_q <= 1'b0;
    end
  end

  assign ctrl.edge_idle = !active_q;

endmodule
