// AXI4 memory manager

module gna_mem
  import gna_pkg::*;
#(
    parameter int unsigned NumReaders = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
           gna_mem_ctrl_if.mem                  ctrl,
           gna_rd_if.mem                        rd             [NumReaders],
           gna_wr_if.mem                        wr             [MemWriters],
    output logic               [AxiIdWidth-1:0] m_axi_arid_o,
    output addr_t                               m_axi_araddr_o,
    output logic               [           7:0] m_axi_arlen_o,
    output logic               [           2:0] m_axi_arsize_o,
    output logic               [           1:0] m_axi_arburst_o,
    output logic               [           3:0] m_axi_arcache_o,
    output logic               [           2:0] m_axi_arprot_o,
    output logic                                m_axi_arvalid_o,
    input  logic                                m_axi_arready_i,
    input  logic               [AxiIdWidth-1:0] m_axi_rid_i,
    input  beat_t                               m_axi_rdata_i,
    input  logic               [           1:0] m_axi_rresp_i,
    input  logic                                m_axi_rlast_i,
    input  logic                                m_axi_rvalid_i,
    output logic                                m_axi_rready_o,
    output logic               [AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                               m_axi_awaddr_o,
    output logic               [           7:0] m_axi_awlen_o,
    output logic               [           2:0] m_axi_awsize_o,
    output logic               [           1:0] m_axi_awburst_o,
    output logic               [           3:0] m_axi_awcache_o,
    output logic               [           2:0] m_axi_awprot_o,
    output logic                                m_axi_awvalid_o,
    input  logic                                m_axi_awready_i,
    output beat_t                               m_axi_wdata_o,
    output strb_t                               m_axi_wstrb_o,
    output logic                                m_axi_wlast_o,
    output logic                                m_axi_wvalid_o,
    input  logic                                m_axi_wready_i,
    input  logic               [AxiIdWidth-1:0] m_axi_bid_i,
    input  logic               [           1:0] m_axi_bresp_i,
    input  logic                                m_axi_bvalid_i,
    output logic                                m_axi_bready_o
);

  localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes);
  localparam int unsigned OffsetWidth = $clog2(BeatBytes);
  localparam int unsigned ReaderWidth = $clog2(NumReaders);
  localparam int unsigned ReaderSlots = 1 << ReaderWidth;
  localparam int unsigned NumWriters = MemWriters;
  localparam int unsigned NumRequesters = NumReaders + NumWriters;
  localparam int unsigned ReqStatus = NumReaders;
  localparam int unsigned ReqBack = NumReaders + 1;
  localparam int unsigned WriterStatus = 0;
  localparam int unsigned WriterBack = 1;
  localparam int unsigned IdCountWidth = $clog2(NumReadIds + 1);
  localparam logic [2:0] BeatSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned BackDepth = 32;
  localparam int unsigned StatusDepth = 16;
  localparam int unsigned ErrQueueDepth = 4;
  localparam int unsigned HaltCountWidth = $clog2(MemHaltCycles + 1);

  // Read clients
  logic [NumReaders-1:0] rd_rsp_valid;
  beat_t rd_rsp_data;
  read_tag_t rd_rsp_tag;
  logic [BeatIndexWidth-1:0] rd_rsp_beat;
  logic rd_rsp_err;

  logic [NumReaders-1:0] rd_piece_valid;
  logic [LineWidth-1:0] rd_piece_line[ReaderSlots];
  logic [ReqBeatsWidth-1:0] rd_piece_beats_m1[ReaderSlots];
  logic [BeatIndexWidth-1:0] rd_piece_start[ReaderSlots];
  read_tag_t rd_piece_tag[ReaderSlots];
  logic [NumReaders-1:0] rd_piece_grant;
  logic [NumReaders-1:0] rd_queue_empty;

  // Write clients as arrays
  logic [NumWriters-1:0] wr_piece_valid;
  logic [LineWidth-1:0] wr_piece_line[NumWriters];
  logic [ReqBeatsWidth-1:0] wr_piece_beats_m1[NumWriters];
  logic [NumWriters-1:0] wr_piece_first;
  logic [NumWriters-1:0] wr_piece_last;
  logic [NumWriters-1:0] wr_piece_grant;
  logic [NumWriters-1:0] wr_read;
  beat_t wr_read_data[NumWriters];
  strb_t wr_read_strb[NumWriters];
  logic [WrMarkWidth-1:0] wr_read_mark[NumWriters];
  logic [NumWriters-1:0] wr_sent_valid;
  logic [WrMarkWidth-1:0] wr_sent_mark;
  logic [NumWriters-1:0] wr_buf_idle;
  logic [NumWriters-1:0] wr_rsp_valid;
  logic wr_rsp_err;

  // Arbitration
  logic [NumRequesters-1:0] arb_want;
  logic [NumReaders-1:0] read_ok;
  logic [ReaderWidth-1:0] read_pick;
  logic [NumRequesters-1:0] arb_req;
  logic [ReqBeatsWidth-1:0] arb_beats_m1[NumRequesters];
  logic [NumRequesters-1:0] arb_grant;
  logic ar_open;
  logic aw_space;

  // Read IDs
  logic id_avail;
  logic [AxiIdWidth-1:0] id_alloc;
  logic [NumReaders-1:0] quota_ok;
  logic [IdCountWidth-1:0] id_outstanding;
  logic id_release;
  logic [AxiIdWidth-1:0] id_release_id;
  logic [ReaderWidth-1:0] id_release_client;
  logic ar_grant;
  logic [ReaderWidth-1:0] ar_client;
  logic rd_ctx_busy;
  logic [IdCountWidth-1:0] ids_in_use_q;
  logic rd_addr_valid_q;
  logic [ReaderWidth-1:0] rd_addr_client_q;
  logic unused_test_mode;

  // Address registers
  logic [ReaderWidth+AxiIdWidth+LineWidth+ReqBeatsWidth-1:0] ar_payload;
  logic [ReaderWidth-1:0] ar_issued_client;
  logic [LineWidth-1:0] ar_line;
  logic [ReqBeatsWidth-1:0] ar_beats_m1;
  logic [LineWidth+ReqBeatsWidth-1:0] aw_payload;
  logic [LineWidth-1:0] aw_line;
  logic [ReqBeatsWidth-1:0] aw_beats_m1;
  logic aw_reg_open;
  logic aw_grant;
  wr_client_e aw_client;

  // Address halt on error responses
  logic rd_error_now;
  logic wr_error_now;
  logic [HaltCountWidth-1:0] halt_count_q;
  logic issue_halt;

  // Errors
  logic rd_err_valid;
  err_code_e rd_err_code;
  client_e rd_err_client;
  addr_t rd_err_addr;
  logic wr_err_valid;
  err_code_e wr_err_code;
  client_e wr_err_client;
  addr_t wr_err_addr;
  logic [$bits(err_code_e)+$bits(client_e)+AddrWidth-1:0] wr_err_entry;
  logic wr_err_valid_q;
  logic status_rsp_valid_q;
  logic status_rsp_err_q;
  logic [$bits(err_code_e)+$bits(client_e)+AddrWidth-1:0] wr_err_entry_q;
  logic [$bits(err_code_e)+$bits(client_e)+AddrWidth-1:0] held_err_entry;
  logic held_err_push;
  logic held_err_pop;
  logic held_err_empty;
  logic held_err_full;
  logic [$clog2(ErrQueueDepth+1)-1:0] unused_held_err_count;
  logic wr_chan_idle;
  logic [AxiIdWidth-1:0] unused_bid;

  assign unused_bid = m_axi_bid_i;

  assign unused_test_mode = ctrl.test_mode;

  // Queue and split read requests
  for (genvar c = 0; c < NumReaders; c++) begin : g_rd_req
    gna_mem_rd_req u_rd_req (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .flush_i         (ctrl.stop),
        .req_valid_i     (rd[c].req_valid),
        .req_ready_o     (rd[c].req_ready),
        .req_addr_i      (rd[c].req_addr),
        .req_beats_m1_i  (rd[c].req_beats_m1),
        .req_tag_i       (rd[c].req_tag),
        .piece_valid_o   (rd_piece_valid[c]),
        .piece_line_o    (rd_piece_line[c]),
        .piece_beats_m1_o(rd_piece_beats_m1[c]),
        .piece_start_o   (rd_piece_start[c]),
        .piece_tag_o     (rd_piece_tag[c]),
        .piece_grant_i   (rd_piece_grant[c]),
        .empty_o         (rd_queue_empty[c])
    );

    assign rd[c].rsp_valid = rd_rsp_valid[c];
    assign rd[c].rsp_data  = rd_rsp_data;
    assign rd[c].rsp_tag   = rd_rsp_tag;
    assign rd[c].rsp_beat  = rd_rsp_beat;
    assign rd[c].rsp_err   = rd_rsp_err;
  end

  // Pad the payloads to a power of two, so that no reader number reads past an end
  for (genvar c = NumReaders; c < ReaderSlots; c++) begin : g_rd_pad
    assign rd_piece_line[c] = '0;
    assign rd_piece_beats_m1[c] = '0;
    assign rd_piece_start[c] = '0;
    assign rd_piece_tag[c] = '0;
  end

  // Buffer write bursts
  gna_mem_wr_buf #(
      .Depth   (StatusDepth),
      .ReqDepth(2)
  ) u_status_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_i          (1'b0),
      .req_valid_i     (wr[WriterStatus].req_valid),
      .req_ready_o     (wr[WriterStatus].req_ready),
      .req_addr_i      (wr[WriterStatus].req_addr),
      .req_beats_m1_i  (wr[WriterStatus].req_beats_m1),
      .data_valid_i    (wr[WriterStatus].data_valid),
      .data_ready_o    (wr[WriterStatus].data_ready),
      .data_i          (wr[WriterStatus].data),
      .strb_i          (wr[WriterStatus].strb),
      .data_last_i     (wr[WriterStatus].data_last),
      .data_mark_i     (wr[WriterStatus].data_mark),
      .piece_valid_o   (wr_piece_valid[WriterStatus]),
      .piece_line_o    (wr_piece_line[WriterStatus]),
      .piece_beats_m1_o(wr_piece_beats_m1[WriterStatus]),
      .piece_first_o   (wr_piece_first[WriterStatus]),
      .piece_last_o    (wr_piece_last[WriterStatus]),
      .piece_grant_i   (wr_piece_grant[WriterStatus]),
      .read_i          (wr_read[WriterStatus]),
      .read_data_o     (wr_read_data[WriterStatus]),
      .read_strb_o     (wr_read_strb[WriterStatus]),
      .read_mark_o     (wr_read_mark[WriterStatus]),
      .idle_o          (wr_buf_idle[WriterStatus])
  );

  gna_mem_wr_buf #(
      .Depth   (BackDepth),
      .ReqDepth(4)
  ) u_back_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_i          (ctrl.stop),
      .req_valid_i     (wr[WriterBack].req_valid),
      .req_ready_o     (wr[WriterBack].req_ready),
      .req_addr_i      (wr[WriterBack].req_addr),
      .req_beats_m1_i  (wr[WriterBack].req_beats_m1),
      .data_valid_i    (wr[WriterBack].data_valid),
      .data_ready_o    (wr[WriterBack].data_ready),
      .data_i          (wr[WriterBack].data),
      .strb_i          (wr[WriterBack].strb),
      .data_last_i     (wr[WriterBack].data_last),
      .data_mark_i     (wr[WriterBack].data_mark),
      .piece_valid_o   (wr_piece_valid[WriterBack]),
      .piece_line_o    (wr_piece_line[WriterBack]),
      .piece_beats_m1_o(wr_piece_beats_m1[WriterBack]),
      .piece_first_o   (wr_piece_first[WriterBack]),
      .piece_last_o    (wr_piece_last[WriterBack]),
      .piece_grant_i   (wr_piece_grant[WriterBack]),
      .read_i          (wr_read[WriterBack]),
      .read_data_o     (wr_read_data[WriterBack]),
      .read_strb_o     (wr_read_strb[WriterBack]),
      .read_mark_o     (wr_read_mark[WriterBack]),
      .idle_o          (wr_buf_idle[WriterBack])
  );

  // Offer pieces whose ID, quota and write queue room are free. Stop and the
  // address channel readies arrive late, so the arbiter applies them last.

  always_comb begin
    for (int c = 0; c < NumReaders; c++) begin
      arb_want[c] = rd_piece_valid[c];
      read_ok[c] = arb_want[c] && id_avail && quota_ok[c];
      arb_req[c] = read_ok[c];
      arb_beats_m1[c] = rd_piece_beats_m1[c];
    end
    arb_want[ReqStatus] = wr_piece_valid[WriterStatus];
    arb_want[ReqBack] = wr_piece_valid[WriterBack];
    arb_req[ReqStatus] = arb_want[ReqStatus] && aw_space;
    arb_req[ReqBack] = arb_want[ReqBack] && aw_space;
    arb_beats_m1[ReqStatus] = wr_piece_beats_m1[WriterStatus];
    arb_beats_m1[ReqBack] = wr_piece_beats_m1[WriterBack];
  end

  // Halt new addresses from the cycle an error response arrives until the
  // command unit's stop, which follows within a few cycles, takes over. The
  // halt ends by itself, so a failed status write, which no stop follows,
  // only delays the next request.
  assign rd_error_now = m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i[1];
  assign wr_error_now = m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i[1];
  assign issue_halt   = ctrl.stop || (halt_count_q != '0) || rd_error_now || wr_error_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_count_q <= '0;
    end else if (rd_error_now || wr_error_now) begin
      halt_count_q <= HaltCountWidth'(MemHaltCycles);
    end else if (halt_count_q != '0) begin
      halt_count_q <= halt_count_q - HaltCountWidth'(1);
    end
  end

  gna_mem_arb #(
      .NumReaders(NumReaders)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_share_i (ctrl.rd_share),
      .wr_share_i (ctrl.wr_share),
      .want_i     (arb_want),
      .read_ok_i  (read_ok),
      .read_pick_o(read_pick),
      .req_i      (arb_req),
      .ar_open_i  (ar_open),
      .aw_open_i  (aw_reg_open),
      .stop_i     (issue_halt),
      .beats_m1_i (arb_beats_m1),
      .grant_o    (arb_grant)
  );

  assign rd_piece_grant = arb_grant[NumReaders-1:0];
  assign wr_piece_grant = {arb_grant[ReqBack], arb_grant[ReqStatus]};
  assign ar_grant = |rd_piece_grant;
  assign aw_grant = |wr_piece_grant;

  // Select address payloads without the channel ready, which arrives late
  assign ar_client = read_pick;
  assign aw_client = arb_want[ReqStatus] ? WR_STATUS : WR_BACK;

  // Allocate read IDs
  gna_mem_id_pool #(
      .NumClients(NumReaders)
  ) u_id_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .quota_i         (ctrl.rd_quota),
      .alloc_i         (ar_grant),
      .alloc_client_i  (ar_client),
      .avail_o         (id_avail),
      .alloc_id_o      (id_alloc),
      .release_i       (id_release),
      .release_id_i    (id_release_id),
      .release_client_i(id_release_client),
      .quota_ok_o      (quota_ok),
      .outstanding_o   (id_outstanding)
  );

  // Track contexts and route read beats
  gna_mem_rd_ctx #(
      .NumClients(NumReaders)
  ) u_rd_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stop_i          (ctrl.stop),
      .alloc_i         (ar_grant),
      .alloc_id_i      (id_alloc),
      .alloc_client_i  (ar_client),
      .alloc_tag_i     (rd_piece_tag[ar_client]),
      .alloc_start_i   (rd_piece_start[ar_client]),
      .alloc_line_i    (rd_piece_line[ar_client]),
      .rid_i           (m_axi_rid_i),
      .rdata_i         (m_axi_rdata_i),
      .rresp_i         (m_axi_rresp_i),
      .rlast_i         (m_axi_rlast_i),
      .rvalid_i        (m_axi_rvalid_i),
      .rready_o        (m_axi_rready_o),
      .release_o       (id_release),
      .release_id_o    (id_release_id),
      .release_client_o(id_release_client),
      .rsp_valid_o     (rd_rsp_valid),
      .rsp_data_o      (rd_rsp_data),
      .rsp_tag_o       (rd_rsp_tag),
      .rsp_beat_o      (rd_rsp_beat),
      .rsp_err_o       (rd_rsp_err),
      .err_valid_o     (rd_err_valid),
      .err_code_o      (rd_err_code),
      .err_client_o    (rd_err_client),
      .err_addr_o      (rd_err_addr),
      .perf_valid_o    (ctrl.rd_beat_valid),
      .perf_client_o   (ctrl.rd_beat_client),
      .busy_o          (rd_ctx_busy)
  );

  // Register the read address
  assign ar_payload = {ar_client, id_alloc, rd_piece_line[ar_client], rd_piece_beats_m1[ar_client]};

  gna_mem_addr_reg #(
      .Width($bits(ar_payload))
  ) u_ar_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (ar_grant),
      .data_i (ar_payload),
      .open_o (ar_open),
      .valid_o(m_axi_arvalid_o),
      .data_o ({ar_issued_client, m_axi_arid_o, ar_line, ar_beats_m1}),
      .ready_i(m_axi_arready_i)
  );

  assign m_axi_araddr_o  = {ar_line, {OffsetWidth{1'b0}}};
  assign m_axi_arlen_o   = 8'(ar_beats_m1);
  assign m_axi_arsize_o  = BeatSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o  = '0;

  // Count read IDs in use from the cycle after the AR transfer through the
  // cycle of the last R beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ids_in_use_q <= '0;
    end else begin
      ids_in_use_q <= ids_in_use_q + IdCountWidth'(m_axi_arvalid_o && m_axi_arready_i)
          - IdCountWidth'(m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i);
    end
  end

  // Report each AR transfer a cycle later with its reader
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_addr_valid_q <= 1'b0;
    end else begin
      rd_addr_valid_q <= m_axi_arvalid_o && m_axi_arready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_arvalid_o && m_axi_arready_i) begin
      rd_addr_client_q <= ar_issued_client;
    end
  end

  assign ctrl.ids_in_use = ids_in_use_q;
  assign ctrl.rd_addr_valid = rd_addr_valid_q;
  assign ctrl.rd_addr_client = rd_addr_client_q;

  // Register the write address
  assign aw_payload = {wr_piece_line[aw_client], wr_piece_beats_m1[aw_client]};

  gna_mem_addr_reg #(
      .Width($bits(aw_payload))
  ) u_aw_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (aw_grant),
      .data_i (aw_payload),
      .open_o (aw_reg_open),
      .valid_o(m_axi_awvalid_o),
      .data_o ({aw_line, aw_beats_m1}),
      .ready_i(m_axi_awready_i)
  );

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = {aw_line, {OffsetWidth{1'b0}}};
  assign m_axi_awlen_o = 8'(aw_beats_m1);
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;

  // Send write data and collect responses
  gna_mem_wr_chan u_wr_chan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aw_grant_i   (aw_grant),
      .aw_client_i  (aw_client),
      .aw_beats_m1_i(wr_piece_beats_m1[aw_client]),
      .aw_line_i    (wr_piece_line[aw_client]),
      .aw_first_i   (wr_piece_first[aw_client]),
      .aw_last_i    (wr_piece_last[aw_client]),
      .aw_space_o   (aw_space),
      .read_o       (wr_read),
      .read_data_i  (wr_read_data),
      .read_strb_i  (wr_read_strb),
      .read_mark_i  (wr_read_mark),
      .wdata_o      (m_axi_wdata_o),
      .wstrb_o      (m_axi_wstrb_o),
      .wlast_o      (m_axi_wlast_o),
      .wvalid_o     (m_axi_wvalid_o),
      .wready_i     (m_axi_wready_i),
      .bresp_i      (m_axi_bresp_i),
      .bvalid_i     (m_axi_bvalid_i),
      .bready_o     (m_axi_bready_o),
      .rsp_valid_o  (wr_rsp_valid),
      .rsp_err_o    (wr_rsp_err),
      .err_valid_o  (wr_err_valid),
      .err_code_o   (wr_err_code),
      .err_client_o (wr_err_client),
      .err_addr_o   (wr_err_addr),
      .sent_valid_o (wr_sent_valid),
      .sent_mark_o  (wr_sent_mark),
      .perf_beat_o  (ctrl.wr_beat_valid),
      .idle_o       (wr_chan_idle)
  );

  // Answer the status write together with its delayed error report below, so the
  // command unit records the response code of a failed status write
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_rsp_valid_q <= 1'b0;
    end else begin
      status_rsp_valid_q <= wr_rsp_valid[WriterStatus];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_rsp_valid[WriterStatus]) begin
      status_rsp_err_q <= wr_rsp_err;
    end
  end

  assign wr[WriterStatus].rsp_valid = status_rsp_valid_q;
  assign wr[WriterStatus].rsp_err = status_rsp_err_q;
  assign wr[WriterBack].rsp_valid = wr_rsp_valid[WriterBack];
  assign wr[WriterBack].rsp_err = wr_rsp_err;

  // Report written beats
  for (genvar w = 0; w < NumWriters; w++) begin : g_sent
    assign wr[w].sent_valid = wr_sent_valid[w];
    assign wr[w].sent_mark  = wr_sent_mark;
  end

  // Delay write errors by one cycle, so that a read error and a write error taken at
  // the ports in one cycle reach the command unit together and the read error wins
  assign wr_err_entry = {wr_err_code, wr_err_client, wr_err_addr};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_err_valid_q <= 1'b0;
    end else begin
      wr_err_valid_q <= wr_err_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_err_valid) begin
      wr_err_entry_q <= wr_err_entry;
    end
  end

  // Report errors. Write errors wait in a queue behind read errors, and one that
  // finds the queue full is dropped, which only loses a later error of the job.
  assign held_err_push = wr_err_valid_q && (rd_err_valid || !held_err_empty) && !held_err_full;
  assign held_err_pop  = !rd_err_valid && !held_err_empty;

  gna_fifo #(
      .Width($bits(wr_err_entry)),
      .Depth(ErrQueueDepth)
  ) u_err_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (held_err_push),
      .wdata_i(wr_err_entry_q),
      .full_o (held_err_full),
      .pop_i  (held_err_pop),
      .rdata_o(held_err_entry),
      .empty_o(held_err_empty),
      .count_o(unused_held_err_count)
  );

  // A read error carries the tag of its read, which the response beat of the
  // same cycle holds
  always_comb begin
    ctrl.err_valid = rd_err_valid || wr_err_valid_q || !held_err_empty;
    {ctrl.err_code, ctrl.err_client, ctrl.err_addr} = wr_err_entry_q;
    ctrl.err_tag = '0;
    if (rd_err_valid) begin
      ctrl.err_code   = rd_err_code;
      ctrl.err_client = rd_err_client;
      ctrl.err_addr   = rd_err_addr;
      ctrl.err_tag    = rd_rsp_tag;
    end else if (!held_err_empty) begin
      {ctrl.err_code, ctrl.err_client, ctrl.err_addr} = held_err_entry;
    end
  end

  // Report idle
  assign ctrl.rd_idle = (&rd_queue_empty) && (id_outstanding == '0) && !rd_ctx_busy;
  assign ctrl.wr_idle = (&wr_buf_idle) && wr_chan_idle && !wr_err_valid_q && held_err_empty;

endmodule
