// AXI4 memory manager

module gna_mem
  import gna_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
           gna_ctrl_if.mem                  ctrl,
           gna_rd_if.mem                    desc_rd,
           gna_rd_if.mem                    edge_rd,
           gna_rd_if.mem                    gather_rd,
           gna_rd_if.mem                    weight_rd,
           gna_wr_if.mem                    status_wr,
           gna_wr_if.mem                    back_wr,
    output logic           [AxiIdWidth-1:0] m_axi_arid_o,
    output addr_t                           m_axi_araddr_o,
    output logic           [           7:0] m_axi_arlen_o,
    output logic           [           2:0] m_axi_arsize_o,
    output logic           [           1:0] m_axi_arburst_o,
    output logic           [           3:0] m_axi_arcache_o,
    output logic           [           2:0] m_axi_arprot_o,
    output logic                            m_axi_arvalid_o,
    input  logic                            m_axi_arready_i,
    input  logic           [AxiIdWidth-1:0] m_axi_rid_i,
    input  beat_t                           m_axi_rdata_i,
    input  logic           [           1:0] m_axi_rresp_i,
    input  logic                            m_axi_rlast_i,
    input  logic                            m_axi_rvalid_i,
    output logic                            m_axi_rready_o,
    output logic           [AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                           m_axi_awaddr_o,
    output logic           [           7:0] m_axi_awlen_o,
    output logic           [           2:0] m_axi_awsize_o,
    output logic           [           1:0] m_axi_awburst_o,
    output logic           [           3:0] m_axi_awcache_o,
    output logic           [           2:0] m_axi_awprot_o,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output beat_t                           m_axi_wdata_o,
    output strb_t                           m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    input  logic           [AxiIdWidth-1:0] m_axi_bid_i,
    input  logic           [           1:0] m_axi_bresp_i,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o
);

  localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes);
  localparam int unsigned OffsetWidth = $clog2(BeatBytes);
  localparam int unsigned NumReaders = 4;
  localparam int unsigned NumWriters = 2;
  localparam int unsigned NumRequesters = 6;
  localparam int unsigned ReqStatus = 4;
  localparam int unsigned ReqBack = 5;
  localparam int unsigned IdCountWidth = $clog2(NumReadIds + 1);
  localparam logic [2:0] BeatSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned BackDepth = 32;
  localparam int unsigned StatusDepth = 16;
  localparam int unsigned ErrQueueDepth = 4;
  localparam int unsigned HaltCountWidth = $clog2(MemHaltCycles + 1);

  // Read clients as arrays
  logic [NumReaders-1:0] rd_req_valid;
  logic [NumReaders-1:0] rd_req_ready;
  addr_t rd_req_addr[NumReaders];
  logic [ReqBeatsWidth-1:0] rd_req_beats_m1[NumReaders];
  read_tag_t rd_req_tag[NumReaders];
  logic [NumReaders-1:0] rd_rsp_valid;
  beat_t rd_rsp_data;
  read_tag_t rd_rsp_tag;
  logic [BeatIndexWidth-1:0] rd_rsp_beat;
  logic rd_rsp_err;

  logic [NumReaders-1:0] rd_piece_valid;
  logic [LineWidth-1:0] rd_piece_line[NumReaders];
  logic [ReqBeatsWidth-1:0] rd_piece_beats_m1[NumReaders];
  logic [BeatIndexWidth-1:0] rd_piece_start[NumReaders];
  read_tag_t rd_piece_tag[NumReaders];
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
  logic [NumWriters-1:0] wr_buf_idle;
  logic [NumWriters-1:0] wr_rsp_valid;
  logic wr_rsp_err;

  // Arbitration
  logic [NumRequesters-1:0] arb_want;
  logic [NumReaders-1:0] read_ok;
  logic [1:0] read_pick;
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
  rd_client_e id_release_client;
  logic ar_grant;
  rd_client_e ar_client;
  logic rd_ctx_busy;

  // Address registers
  logic [AxiIdWidth+LineWidth+ReqBeatsWidth-1:0] ar_payload;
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

  // Gather the read client ports
  assign rd_req_valid = {
    weight_rd.req_valid, gather_rd.req_valid, edge_rd.req_valid, desc_rd.req_valid
  };
  assign rd_req_addr[RD_DESC] = desc_rd.req_addr;
  assign rd_req_addr[RD_EDGE] = edge_rd.req_addr;
  assign rd_req_addr[RD_GATHER] = gather_rd.req_addr;
  assign rd_req_addr[RD_WEIGHT] = weight_rd.req_addr;
  assign rd_req_beats_m1[RD_DESC] = desc_rd.req_beats_m1;
  assign rd_req_beats_m1[RD_EDGE] = edge_rd.req_beats_m1;
  assign rd_req_beats_m1[RD_GATHER] = gather_rd.req_beats_m1;
  assign rd_req_beats_m1[RD_WEIGHT] = weight_rd.req_beats_m1;
  assign rd_req_tag[RD_DESC] = desc_rd.req_tag;
  assign rd_req_tag[RD_EDGE] = edge_rd.req_tag;
  assign rd_req_tag[RD_GATHER] = gather_rd.req_tag;
  assign rd_req_tag[RD_WEIGHT] = weight_rd.req_tag;

  assign desc_rd.req_ready = rd_req_ready[RD_DESC];
  assign edge_rd.req_ready = rd_req_ready[RD_EDGE];
  assign gather_rd.req_ready = rd_req_ready[RD_GATHER];
  assign weight_rd.req_ready = rd_req_ready[RD_WEIGHT];

  assign desc_rd.rsp_valid = rd_rsp_valid[RD_DESC];
  assign edge_rd.rsp_valid = rd_rsp_valid[RD_EDGE];
  assign gather_rd.rsp_valid = rd_rsp_valid[RD_GATHER];
  assign weight_rd.rsp_valid = rd_rsp_valid[RD_WEIGHT];
  assign desc_rd.rsp_data = rd_rsp_data;
  assign edge_rd.rsp_data = rd_rsp_data;
  assign gather_rd.rsp_data = rd_rsp_data;
  assign weight_rd.rsp_data = rd_rsp_data;
  assign desc_rd.rsp_tag = rd_rsp_tag;
  assign edge_rd.rsp_tag = rd_rsp_tag;
  assign gather_rd.rsp_tag = rd_rsp_tag;
  assign weight_rd.rsp_tag = rd_rsp_tag;
  assign desc_rd.rsp_beat = rd_rsp_beat;
  assign edge_rd.rsp_beat = rd_rsp_beat;
  assign gather_rd.rsp_beat = rd_rsp_beat;
  assign weight_rd.rsp_beat = rd_rsp_beat;
  assign desc_rd.rsp_err = rd_rsp_err;
  assign edge_rd.rsp_err = rd_rsp_err;
  assign gather_rd.rsp_err = rd_rsp_err;
  assign weight_rd.rsp_err = rd_rsp_err;

  // Queue and split read requests
  for (genvar c = 0; c < NumReaders; c++) begin : g_rd_req
    gna_mem_rd_req u_rd_req (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .flush_i         (ctrl.stop),
        .req_valid_i     (rd_req_valid[c]),
        .req_ready_o     (rd_req_ready[c]),
        .req_addr_i      (rd_req_addr[c]),
        .req_beats_m1_i  (rd_req_beats_m1[c]),
        .req_tag_i       (rd_req_tag[c]),
        .piece_valid_o   (rd_piece_valid[c]),
        .piece_line_o    (rd_piece_line[c]),
        .piece_beats_m1_o(rd_piece_beats_m1[c]),
        .piece_start_o   (rd_piece_start[c]),
        .piece_tag_o     (rd_piece_tag[c]),
        .piece_grant_i   (rd_piece_grant[c]),
        .empty_o         (rd_queue_empty[c])
    );
  end

  // Buffer write bursts
  gna_mem_wr_buf #(
      .Depth   (StatusDepth),
      .ReqDepth(2)
  ) u_status_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_i          (1'b0),
      .req_valid_i     (status_wr.req_valid),
      .req_ready_o     (status_wr.req_ready),
      .req_addr_i      (status_wr.req_addr),
      .req_beats_m1_i  (status_wr.req_beats_m1),
      .data_valid_i    (status_wr.data_valid),
      .data_ready_o    (status_wr.data_ready),
      .data_i          (status_wr.data),
      .strb_i          (status_wr.strb),
      .data_last_i     (status_wr.data_last),
      .piece_valid_o   (wr_piece_valid[WR_STATUS]),
      .piece_line_o    (wr_piece_line[WR_STATUS]),
      .piece_beats_m1_o(wr_piece_beats_m1[WR_STATUS]),
      .piece_first_o   (wr_piece_first[WR_STATUS]),
      .piece_last_o    (wr_piece_last[WR_STATUS]),
      .piece_grant_i   (wr_piece_grant[WR_STATUS]),
      .read_i          (wr_read[WR_STATUS]),
      .read_data_o     (wr_read_data[WR_STATUS]),
      .read_strb_o     (wr_read_strb[WR_STATUS]),
      .idle_o          (wr_buf_idle[WR_STATUS])
  );

  gna_mem_wr_buf #(
      .Depth   (BackDepth),
      .ReqDepth(4)
  ) u_back_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_i          (ctrl.stop),
      .req_valid_i     (back_wr.req_valid),
      .req_ready_o     (back_wr.req_ready),
      .req_addr_i      (back_wr.req_addr),
      .req_beats_m1_i  (back_wr.req_beats_m1),
      .data_valid_i    (back_wr.data_valid),
      .data_ready_o    (back_wr.data_ready),
      .data_i          (back_wr.data),
      .strb_i          (back_wr.strb),
      .data_last_i     (back_wr.data_last),
      .piece_valid_o   (wr_piece_valid[WR_BACK]),
      .piece_line_o    (wr_piece_line[WR_BACK]),
      .piece_beats_m1_o(wr_piece_beats_m1[WR_BACK]),
      .piece_first_o   (wr_piece_first[WR_BACK]),
      .piece_last_o    (wr_piece_last[WR_BACK]),
      .piece_grant_i   (wr_piece_grant[WR_BACK]),
      .read_i          (wr_read[WR_BACK]),
      .read_data_o     (wr_read_data[WR_BACK]),
      .read_strb_o     (wr_read_strb[WR_BACK]),
      .idle_o          (wr_buf_idle[WR_BACK])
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
    arb_want[ReqStatus] = wr_piece_valid[WR_STATUS];
    arb_want[ReqBack] = wr_piece_valid[WR_BACK];
    arb_req[ReqStatus] = arb_want[ReqStatus] && aw_space;
    arb_req[ReqBack] = arb_want[ReqBack] && aw_space;
    arb_beats_m1[ReqStatus] = wr_piece_beats_m1[WR_STATUS];
    arb_beats_m1[ReqBack] = wr_piece_beats_m1[WR_BACK];
  end

  // Halt new addresses from the cycle an error response arrives until the
  // command unit's stop, which follows within a few cycles, takes over. The
  // halt ends by itself, so a failed status write, which no stop follows,
  // only delays the next request.
  assign rd_error_now = m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i[1];
  assign wr_error_now = m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i[1];
  assign issue_halt = ctrl.stop || (halt_count_q != '0) || rd_error_now || wr_error_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_count_q <= '0;
    end else if (rd_error_now || wr_error_now) begin
      halt_count_q <= HaltCountWidth'(MemHaltCycles);
    end else if (halt_count_q != '0) begin
      halt_count_q <= halt_count_q - HaltCountWidth'(1);
    end
  end

  gna_mem_arb u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mem_cfg_i  (ctrl.mem_cfg),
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
  assign ar_client = rd_client_e'(read_pick);
  assign aw_client = arb_want[ReqStatus] ? WR_STATUS : WR_BACK;

  // Allocate read IDs
  gna_mem_id_pool u_id_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mem_cfg_i       (ctrl.mem_cfg),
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
  gna_mem_rd_ctx u_rd_ctx (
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
      .perf_valid_o    (ctrl.perf_rd_beat),
      .perf_client_o   (ctrl.perf_rd_client),
      .busy_o          (rd_ctx_busy)
  );

  // Register the read address
  assign ar_payload = {id_alloc, rd_piece_line[ar_client], rd_piece_beats_m1[ar_client]};

  gna_mem_addr_reg #(
      .Width($bits(ar_payload))
  ) u_ar_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (ar_grant),
      .data_i (ar_payload),
      .open_o (ar_open),
      .valid_o(m_axi_arvalid_o),
      .data_o ({m_axi_arid_o, ar_line, ar_beats_m1}),
      .ready_i(m_axi_arready_i)
  );

  assign m_axi_araddr_o = {ar_line, {OffsetWidth{1'b0}}};
  assign m_axi_arlen_o = 8'(ar_beats_m1);
  assign m_axi_arsize_o = BeatSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;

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
      .perf_beat_o  (ctrl.perf_wr_beat),
      .idle_o       (wr_chan_idle)
  );

  // Answer the status write together with its delayed error report below, so the
  // command unit records the response code of a failed status write
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_rsp_valid_q <= 1'b0;
    end else begin
      status_rsp_valid_q <= wr_rsp_valid[WR_STATUS];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_rsp_valid[WR_STATUS]) begin
      status_rsp_err_q <= wr_rsp_err;
    end
  end

  assign status_wr.rsp_valid = status_rsp_valid_q;
  assign status_wr.rsp_err = status_rsp_err_q;
  assign back_wr.rsp_valid = wr_rsp_valid[WR_BACK];
  assign back_wr.rsp_err = wr_rsp_err;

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
  assign held_err_pop = !rd_err_valid && !held_err_empty;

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

  always_comb begin
    ctrl.mem_err_valid = rd_err_valid || wr_err_valid_q || !held_err_empty;
    {ctrl.mem_err_code, ctrl.mem_err_client, ctrl.mem_err_addr} = wr_err_entry_q;
    if (rd_err_valid) begin
      ctrl.mem_err_code   = rd_err_code;
      ctrl.mem_err_client = rd_err_client;
      ctrl.mem_err_addr   = rd_err_addr;
    end else if (!held_err_empty) begin
      {ctrl.mem_err_code, ctrl.mem_err_client, ctrl.mem_err_addr} = held_err_entry;
    end
  end

  // Report idle
  assign ctrl.mem_rd_idle = (&rd_queue_empty) && (id_outstanding == '0) && !rd_ctx_busy;
  assign ctrl.mem_wr_idle = (&wr_buf_idle) && wr_chan_idle && !wr_err_valid_q && held_err_empty;

endmodule
