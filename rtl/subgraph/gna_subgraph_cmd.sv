// Subgraph command unit: registers, descriptor ring and batch sequencing

module gna_subgraph_cmd
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_regs_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic               [11:0] paddr_i,
    input  logic               [31:0] pwdata_i,
    input  logic               [ 3:0] pstrb_i,
    input  logic               [ 2:0] pprot_i,
    output logic                      pready_o,
    output logic               [31:0] prdata_o,
    output logic                      pslverr_o,
    output logic                      irq_o,
    output logic                      active_o,
           gna_sg_ctrl_if.cmd         ctrl,
           gna_sg_local_if.dst        result,
    input  logic                      table_sweep_i,
    input  epoch_t                    table_epoch_i,
    input  vertex_count_t             table_local_count_i,
    input  logic                      table_lookup_i,
    input  logic                      table_stash_insert_i,
    input  logic                      write_error_i,
    input  hop_t                      write_error_hop_i,
    input  logic                      write_edge_error_i,
           gna_mem_ctrl_if.cmd        mem_ctrl,
           gna_rd_if.client           desc_rd,
           gna_wr_if.client           status_wr
);

  // The idle reports are read only once the units and the table's pipeline
  // have seen the stop or the finish
  localparam int unsigned SettleCycles = TableLatency + 2;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  localparam int unsigned QuotaWidth = 7;
  localparam logic [QuotaWidth-1:0] DescQuota = QuotaWidth'(NumReadIds);

  // The memory interface presents the status write's address one cycle later
  // after its request than the descriptor's read address, so the batch count
  // starts at one to match the ports
  localparam logic [31:0] StatusPortLag = 32'd1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FETCH,
    ST_FETCH_WAIT,
    ST_CHECK,
    ST_DECIDE,
    ST_START,
    ST_RUN,
    ST_SETTLE,
    ST_DRAIN,
    ST_STATUS,
    ST_FINISH
  } state_e;

  state_e state_q;

  // Host-visible registers
  logic enable;
  logic [1:0] irq_status;
  logic [1:0] irq_enable;
  logic [31:0] ring_base_lo;
  logic [31:0] ring_base_hi;
  logic [15:0] ring_size;
  logic [15:0] head;
  logic [15:0] tail;
  logic ring_empty;
  logic ring_pending;
  addr_t ring_fetch_addr;
  logic err_valid;
  logic err_shown;
  logic [3:0] err_code;
  logic [2:0] err_client;
  hop_t err_hop;
  addr_t err_addr;
  logic [15:0] err_index;
  logic [23:0] share_q;
  logic [QuotaWidth-1:0] quota_walk_q;
  logic [QuotaWidth-1:0] quota_fetch_q;

  // Batch state
  logic [SgDescBeats-1:0] beats_seen_q;
  addr_t desc_addr_q;
  logic fetch_failed_q;
  logic epoch_taken_q;
  logic stop_q;
  logic mem_stop_q;
  logic [SettleWidth-1:0] settle_q;
  logic [31:0] batch_cycles_q;

  // APB access decode
  logic apb_access;
  logic apb_write;
  logic abort_req;
  logic clear_error;
  logic clear_counters;
  logic busy;
  logic [31:0] read_data;
  logic read_mapped;

  assign busy = (state_q != ST_IDLE);

  // Clock request: a batch runs or the ring has work. The trail keeps the
  // clock for the counters' event pipeline after a batch, an access or a sweep
  // ends. gna_subgraph_top adds the start of an APB access and the sweep.
  localparam int unsigned TrailCycles = 6;

  logic [TrailCycles-1:0] trail_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trail_q <= '0;
    end else begin
      trail_q <= {trail_q[TrailCycles-2:0], busy || apb_access || table_sweep_i};
    end
  end

  assign active_o = busy || (|trail_q) || (enable && !err_valid && ring_pending);

  gna_cmd_apb #(
      .CtrlOffset(SgRegCtrl)
  ) u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .busy_i          (busy),
      .read_data_i     (read_data),
      .read_mapped_i   (read_mapped),
      .access_o        (apb_access),
      .write_o         (apb_write),
      .enable_o        (enable),
      .abort_o         (abort_req),
      .clear_error_o   (clear_error),
      .clear_counters_o(clear_counters)
  );

  // Descriptor ring
  logic batch_done;

  assign batch_done = (state_q == ST_FINISH);

  gna_cmd_ring #(
      .DescShift   (SgDescShift),
      .BaseLoOffset(SgRegRingBaseLo),
      .BaseHiOffset(SgRegRingBaseHi),
      .SizeOffset  (SgRegRingSize),
      .TailOffset  (SgRegRingTail)
  ) u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (apb_write),
      .addr_i      (paddr_i),
      .wdata_i     (pwdata_i),
      .busy_i      (busy),
      .advance_i   (batch_done),
      .base_lo_o   (ring_base_lo),
      .base_hi_o   (ring_base_hi),
      .size_o      (ring_size),
      .head_o      (head),
      .tail_o      (tail),
      .empty_o     (ring_empty),
      .pending_o   (ring_pending),
      .fetch_addr_o(ring_fetch_addr)
  );

  // Descriptor decode
  logic desc_take;
  logic desc_invalid;
  batch_config_t cfg;

  assign desc_take = (state_q == ST_FETCH_WAIT) && desc_rd.rsp_valid && !desc_rd.rsp_err;

  gna_subgraph_cmd_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(desc_take),
      .beat_index_i(desc_rd.rsp_beat[0]),
      .beat_i      (desc_rd.rsp_data),
      .check_i     (state_q == ST_CHECK),
      .invalid_o   (desc_invalid),
      .cfg_o       (cfg)
  );

  assign desc_rd.req_valid = (state_q == ST_FETCH);
  assign desc_rd.req_addr = desc_addr_q;
  assign desc_rd.req_beats_m1 = ReqBeatsWidth'(SgDescBeats - 1);
  assign desc_rd.req_tag = '0;

  // Hop sequencing and data errors from the table's results
  logic [2:0] hops_done;
  vertex_count_t [MaxHops:0] hop_ids;
  logic finish;
  logic [MaxHops-1:0][19:0] hop_edges;
  logic data_err_valid;
  logic [3:0] data_err_code;
  logic [2:0] data_err_client;
  hop_t data_err_hop;
  addr_t data_err_addr;
  logic edge_cap_seen;

  gna_subgraph_cmd_hops u_hops (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (ctrl.start),
      .stop_i            (stop_q),
      .cfg_i             (cfg),
      .result            (result),
      .local_count_i     (table_local_count_i),
      .write_edge_error_i(write_edge_error_i),
      .hops_done_o       (hops_done),
      .hop_ids_o         (hop_ids),
      .finish_o          (finish),
      .edges_o           (hop_edges),
      .error_valid_o     (data_err_valid),
      .error_code_o      (data_err_code),
      .error_client_o    (data_err_client),
      .error_hop_o       (data_err_hop),
      .error_addr_o      (data_err_addr),
      .edge_cap_seen_o   (edge_cap_seen)
  );

  // Units idle, memory quiet
  logic all_idle;
  logic settled;

  assign all_idle = ctrl.walk_idle && ctrl.fetch_idle && ctrl.write_idle && mem_ctrl.rd_idle
      && mem_ctrl.wr_idle;
  assign settled = (settle_q == SettleWidth'(SettleCycles));

  // Batch errors
  logic abortable;
  logic fetch_error;
  logic batch_error;
  logic invalid_now;
  logic abort_pending;
  logic fetch_error_late;

  assign abortable = (state_q inside {ST_FETCH, ST_FETCH_WAIT, ST_CHECK, ST_DECIDE, ST_START,
                                      ST_RUN, ST_SETTLE});
  assign fetch_error = (state_q == ST_FETCH_WAIT) && desc_rd.rsp_valid && desc_rd.rsp_err;
  assign batch_error = abortable && !fetch_failed_q
      && ((mem_ctrl.err_valid && (mem_ctrl.err_client != CLIENT_DESC)) || data_err_valid
      || abort_req);
  assign invalid_now = (state_q == ST_DECIDE) && desc_invalid;

  // Fail the fetch on a descriptor read error that was ahead of an abort
  assign fetch_error_late = (abort_pending || (abortable && abort_req)) && mem_ctrl.err_valid
      && (mem_ctrl.err_client == CLIENT_DESC);

  // Status record
  logic status_posted;
  logic status_done;
  logic status_failed;
  logic status_request;
  addr_t status_addr;
  beat_t status_beat;
  vertex_count_t [MaxHops:0] status_ids;

  assign status_addr = desc_addr_q + AddrWidth'(SgStatusBeat * BeatBytes);

  // Take n(h) of the finished hops, the table's count for the hop that
  // stopped, and zero above it. A batch that took no epoch reports no counts,
  // since the hop state still holds the last batch's.
  logic [MaxHops-1:0][19:0] status_edges;
  vertex_count_t local_count_q;

  assign status_edges = epoch_taken_q ? hop_edges : '0;

  // Register the table's count, which is settled long before the record
  always_ff @(posedge clk_i) begin
    local_count_q <= table_local_count_i;
  end

  always_comb begin
    for (int unsigned hop = 0; hop <= MaxHops; hop++) begin
      if (!epoch_taken_q) begin
        status_ids[hop] = '0;
      end else if (32'(hops_done) > hop) begin
        status_ids[hop] = hop_ids[hop];
      end else if ((32'(hops_done) == hop) && (hop <= 32'(cfg.hops))) begin
        status_ids[hop] = local_count_q;
      end else begin
        status_ids[hop] = '0;
      end
    end
  end

  always_comb begin
    status_beat = '0;
    status_beat[256+:32] = {
      1'b1, 7'd0, err_addr[AddrWidth-1:32], 2'd0, err_hop, 1'b0, err_client, 4'd0, err_code
    };
    status_beat[288+:32] = err_addr[31:0];
    status_beat[320+:32] = {1'b0, status_ids[1], 1'b0, status_ids[0]};
    status_beat[352+:32] = {1'b0, status_ids[3], 1'b0, status_ids[2]};
    status_beat[384+:32] = 32'(status_edges[0]);
    status_beat[416+:32] = 32'(status_edges[1]);
    status_beat[448+:32] = 32'(status_edges[2]);
    status_beat[480+:32] = batch_cycles_q;
  end

  gna_cmd_status_write u_status (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .active_i (state_q == ST_STATUS),
      .addr_i   (status_addr),
      .data_i   (status_beat),
      .strb_i   ({{32{1'b1}}, {32{1'b0}}}),
      .posted_o (status_posted),
      .request_o(status_request),
      .done_o   (status_done),
      .failed_o (status_failed),
      .wr       (status_wr)
  );

  // Sequencer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      beats_seen_q <= '0;
      desc_addr_q <= '0;
      fetch_failed_q <= 1'b0;
      epoch_taken_q <= 1'b0;
      stop_q <= 1'b0;
      mem_stop_q <= 1'b0;
      settle_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (enable && !err_valid && ring_pending) begin
            desc_addr_q <= ring_fetch_addr;
            beats_seen_q <= '0;
            fetch_failed_q <= 1'b0;
            epoch_taken_q <= 1'b0;
            state_q <= ST_FETCH;
          end
        end

        ST_FETCH: begin
          if (desc_rd.req_ready) begin
            state_q <= ST_FETCH_WAIT;
          end
        end

        // A failed fetch ends once both beats and the error report are in
        ST_FETCH_WAIT: begin
          if (desc_rd.rsp_valid) begin
            beats_seen_q[desc_rd.rsp_beat[0]] <= 1'b1;
          end
          if (fetch_error) begin
            fetch_failed_q <= 1'b1;
          end
          if (&beats_seen_q) begin
            if (!fetch_failed_q) begin
              state_q <= ST_CHECK;
            end else if (err_valid) begin
              state_q <= ST_FINISH;
            end
          end
        end

        ST_CHECK: begin
          state_q <= ST_DECIDE;
        end

        // Lift the last batch's stop before the start, not with it
        ST_DECIDE: begin
          if (desc_invalid) begin
            state_q <= ST_STATUS;
          end else begin
            stop_q  <= 1'b0;
            state_q <= ST_START;
          end
        end

        ST_START: begin
          epoch_taken_q <= 1'b1;
          state_q <= ST_RUN;
        end

        ST_RUN: begin
          settle_q <= '0;
          if (finish) begin
            state_q <= ST_SETTLE;
          end
        end

        ST_SETTLE: begin
          if (!settled) begin
            settle_q <= settle_q + SettleWidth'(1);
          end else if (all_idle) begin
            state_q <= ST_STATUS;
          end
        end

        ST_DRAIN: begin
          if (!settled) begin
            settle_q <= settle_q + SettleWidth'(1);
          end else if (all_idle) begin
            state_q <= fetch_failed_q ? ST_FINISH : ST_STATUS;
          end
        end

        ST_STATUS: begin
          if (status_done) begin
            state_q <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          mem_stop_q <= 1'b0;
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase

      // Stop the batch at its first error or abort
      if (batch_error) begin
        stop_q <= 1'b1;
        mem_stop_q <= 1'b1;
        settle_q <= '0;
        state_q <= ST_DRAIN;
      end
      if (fetch_error_late) begin
        fetch_failed_q <= 1'b1;
      end
    end
  end

  // Cycles from the descriptor's read address to the status record's
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      batch_cycles_q <= '0;
    end else if (state_q == ST_IDLE) begin
      batch_cycles_q <= StatusPortLag;
    end else if (!(state_q inside {ST_STATUS, ST_FINISH})) begin
      batch_cycles_q <= batch_cycles_q + 32'd1;
    end
  end

  // First error of a batch
  gna_subgraph_cmd_errors u_errors (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_error),
      .start_i          (ctrl.start),
      .busy_i           (busy),
      .index_i          (head),
      .desc_addr_i      (desc_addr_q),
      .mem_err_valid_i  (mem_ctrl.err_valid),
      .mem_err_code_i   (mem_ctrl.err_code),
      .mem_err_client_i (mem_ctrl.err_client),
      .mem_err_addr_i   (mem_ctrl.err_addr),
      .mem_err_tag_hop_i(mem_ctrl.err_tag[TagHopLsb+:HopWidth]),
      .write_error_i    (write_error_i),
      .write_error_hop_i(write_error_hop_i),
      .status_failed_i  (status_failed),
      .status_addr_i    (status_addr),
      .data_err_valid_i (data_err_valid),
      .data_err_code_i  (data_err_code),
      .data_err_client_i(data_err_client),
      .data_err_hop_i   (data_err_hop),
      .data_err_addr_i  (data_err_addr),
      .invalid_i        (invalid_now),
      .abort_i          (abortable && abort_req),
      .abort_pending_o  (abort_pending),
      .valid_o          (err_valid),
      .code_o           (err_code),
      .client_o         (err_client),
      .hop_o            (err_hop),
      .addr_o           (err_addr),
      .index_o          (err_index),
      .shown_o          (err_shown)
  );

  // Interrupt
  logic [1:0] irq_status_next;

  gna_cmd_irq #(
      .StatusOffset(SgRegIrqStatus),
      .EnableOffset(SgRegIrqEnable)
  ) u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (apb_write),
      .addr_i       (paddr_i),
      .wdata_i      (pwdata_i[1:0]),
      .done_i       (batch_done && !err_valid),
      .error_i      (batch_done && err_valid),
      .status_o     (irq_status),
      .status_next_o(irq_status_next),
      .enable_o     (irq_enable),
      .irq_o        (irq_o)
  );

  // Memory settings
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      share_q <= SgArbShareReset;
      quota_walk_q <= SgQuotaWalkReset;
      quota_fetch_q <= SgQuotaFetchReset;
    end else if (apb_write && (paddr_i == SgRegArbShare)) begin
      share_q <= pwdata_i[23:0];
    end else if (apb_write && (paddr_i == SgRegRdQuota)) begin
      quota_walk_q  <= pwdata_i[6:0];
      quota_fetch_q <= pwdata_i[14:8];
    end
  end

  always_comb begin
    mem_ctrl.rd_share = '0;
    mem_ctrl.rd_share[SgReaderWalk] = share_q[7:0];
    mem_ctrl.rd_share[SgReaderFetch] = share_q[15:8];
    mem_ctrl.wr_share = '0;
    mem_ctrl.wr_share[1] = share_q[23:16];
    mem_ctrl.rd_quota = '{default: DescQuota};
    mem_ctrl.rd_quota[SgReaderWalk]  = quota_walk_q;
    mem_ctrl.rd_quota[SgReaderFetch] = quota_fetch_q;
  end

  assign mem_ctrl.stop = mem_stop_q;

  // Performance counters
  logic [SgNumCounters-1:0][31:0] counters;

  gna_subgraph_cmd_counters #(
      .ClientWidth(mem_ctrl.ReaderWidth)
  ) u_counters (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_counters),
      .busy_i(busy),
      .sweep_i(table_sweep_i),
      .start_i(ctrl.start),
      .batch_done_i(batch_done),
      .lookup_i(table_lookup_i),
      .stash_insert_i(table_stash_insert_i),
      .ids_in_use_i(mem_ctrl.ids_in_use),
      .rd_addr_valid_i(mem_ctrl.rd_addr_valid),
      .rd_addr_client_i(mem_ctrl.rd_addr_client),
      .rd_beat_valid_i(mem_ctrl.rd_beat_valid),
      .rd_beat_client_i(mem_ctrl.rd_beat_client),
      .wr_beat_valid_i(mem_ctrl.wr_beat_valid),
      .fresh_i(result.valid && result.fresh),
      .edge_i          (result.valid && result.has_key && (result.status == LookupOk)
                        && (result.data_err == DataOk)),
      .hop_i(result.hop),
      .count_o(counters)
  );

  // Register reads
  logic [31:0][31:0] counter_words;
  logic [4:0] counter_index;
  logic counter_hit;
  logic [HopWidth-1:0] status_hop;

  // Decode the counters from the address bits, since the base is aligned to
  // their block, to keep the read path short
  assign counter_index = paddr_i[6:2];
  assign counter_hit = (paddr_i[11:7] == SgRegCounterBase[11:7]) && (paddr_i[1:0] == 2'd0)
      && (counter_index < 5'(SgNumCounters));
  assign counter_words = 1024'(counters);

  always_comb begin
    status_hop = '0;
    if (busy && epoch_taken_q) begin
      status_hop = (hops_done > 3'(cfg.hops)) ? cfg.hops : hops_done[HopWidth-1:0];
    end
  end

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    unique case (paddr_i)
      SgRegId: read_data = SgBlockId;
      SgRegCtrl: read_data = {31'd0, enable};
      SgRegStatus:
      read_data = {
        20'd0, table_epoch_i, 2'd0, status_hop, table_sweep_i, ring_empty, err_shown, busy
      };
      // Read IRQ_STATUS as it stands in the access cycle, since the read
      // data is taken one cycle earlier
      SgRegIrqStatus: read_data = {30'd0, irq_status_next};
      SgRegIrqEnable: read_data = {30'd0, irq_enable};
      SgRegRingBaseLo: read_data = ring_base_lo;
      SgRegRingBaseHi: read_data = ring_base_hi;
      SgRegRingSize: read_data = {16'd0, ring_size};
      SgRegRingHead: read_data = {16'd0, head};
      SgRegRingTail: read_data = {16'd0, tail};
      SgRegErrCode: if (err_shown) read_data = {18'd0, err_hop, 1'b0, err_client, 4'd0, err_code};
      SgRegErrAddrLo: if (err_shown) read_data = err_addr[31:0];
      SgRegErrAddrHi: if (err_shown) read_data = {24'd0, err_addr[AddrWidth-1:32]};
      SgRegErrIndex: if (err_shown) read_data = {16'd0, err_index};
      SgRegArbShare: read_data = {8'd0, share_q};
      SgRegRdQuota: read_data = {17'd0, quota_fetch_q, 1'b0, quota_walk_q};
      default: begin
        if (counter_hit) begin
          read_data = counter_words[counter_index];
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // Batch control
  assign ctrl.start = (state_q == ST_START);
  assign ctrl.cfg = cfg;
  assign ctrl.stop = stop_q;
  assign ctrl.finish = finish && !stop_q;
  assign ctrl.batch_end = batch_done && epoch_taken_q;
  assign ctrl.hops_done = hops_done;
  assign ctrl.hop_ids = hop_ids;

  logic unused_inputs;
  assign unused_inputs = ^{pstrb_i, pprot_i, status_request, status_posted,
                           edge_cap_seen, result.key, result.local_id, result.weight,
                           result.position, result.row_last};

endmodule
