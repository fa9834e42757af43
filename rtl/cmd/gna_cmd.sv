// Command unit: registers, descriptor ring and job sequencing

module gna_cmd
  import gna_pkg::*;
  import gna_cmd_regs_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic            [11:0] paddr_i,
    input  logic            [31:0] pwdata_i,
    input  logic            [ 3:0] pstrb_i,
    input  logic            [ 2:0] pprot_i,
    output logic                   pready_o,
    output logic            [31:0] prdata_o,
    output logic                   pslverr_o,
    output logic                   irq_o,
    output logic                   active_o,
           gna_ctrl_if.cmd         ctrl,
           gna_rd_if.client        desc_rd,
           gna_wr_if.client        status_wr,
           gna_bias_if.src         bias
);

  // The units see a pass start or stop CtrlLatency cycles after this unit, so
  // their idle reports are read only once they reflect it
  localparam int unsigned MinPassCycles = 4 + CtrlLatency;
  localparam int unsigned DrainGuardCycles = CtrlLatency + 1;
  localparam int unsigned RunCountWidth = $clog2(MinPassCycles + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FETCH,
    ST_FETCH_WAIT,
    ST_CHECK,
    ST_DECIDE,
    ST_BIAS,
    ST_BIAS_WAIT,
    ST_START,
    ST_RUN,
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
  logic [1:0] err_hop;
  addr_t err_addr;
  logic [15:0] err_index;
  logic [31:0] share_q;
  logic [31:0] quota_q;

  // Job state
  logic [DescKeptBeats-1:0][BeatWidth-1:0] desc_q;
  logic [DescBeats-1:0] beats_seen_q;
  addr_t desc_addr_q;
  pass_cfg_t cfg_q;
  logic stop_q;
  logic fetch_failed_q;
  logic [RunCountWidth-1:0] run_count_q;
  logic [CtrlLatency-1:0] ctrl_trail_q;
  logic [6:0] bias_issued_q;
  logic [6:0] bias_received_q;
  logic [31:0] job_tiles_q;
  logic [31:0] job_agg_q;
  logic [31:0] job_comb_q;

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

  // Clock request: a job runs, the control is on its way to the units, or the
  // ring has work. gna_top adds the start of an APB access.
  assign active_o = busy || ctrl.ctrl_pending || (enable && !err_valid && ring_pending);

  gna_cmd_apb #(
      .CtrlOffset(RegCtrl)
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
  logic job_done;

  assign job_done = (state_q == ST_FINISH);

  gna_cmd_ring #(
      .DescShift   (8),
      .BaseLoOffset(RegRingBaseLo),
      .BaseHiOffset(RegRingBaseHi),
      .SizeOffset  (RegRingSize),
      .TailOffset  (RegRingTail)
  ) u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (apb_write),
      .addr_i      (paddr_i),
      .wdata_i     (pwdata_i),
      .busy_i      (busy),
      .advance_i   (job_done),
      .base_lo_o   (ring_base_lo),
      .base_hi_o   (ring_base_hi),
      .size_o      (ring_size),
      .head_o      (head),
      .tail_o      (tail),
      .empty_o     (ring_empty),
      .pending_o   (ring_pending),
      .fetch_addr_o(ring_fetch_addr)
  );

  // Engine activity
  logic agg_busy;
  logic comb_busy;
  logic all_idle;

  assign agg_busy = !(ctrl.edge_idle && ctrl.sched_idle && ctrl.gather_idle && ctrl.simd_idle);
  assign comb_busy = !ctrl.comb_idle;
  assign all_idle = !agg_busy && ctrl.abc_idle && ctrl.comb_idle && ctrl.mem_rd_idle
      && ctrl.mem_wr_idle;

  // Descriptor decode
  logic desc_invalid;
  logic combine_first;
  addr_t bias_addr;
  logic [6:0] bias_beats;
  pass_cfg_t main_cfg;
  pass_cfg_t transform_cfg;
  pass_cfg_t aggregate_cfg;

  gna_cmd_decode u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_i         (desc_q),
      .check_i        (state_q == ST_CHECK),
      .invalid_o      (desc_invalid),
      .combine_first_o(combine_first),
      .bias_addr_o    (bias_addr),
      .bias_beats_o   (bias_beats),
      .main_cfg_o     (main_cfg),
      .transform_cfg_o(transform_cfg),
      .aggregate_cfg_o(aggregate_cfg)
  );

  // Job errors
  logic abortable;
  logic fetching;
  logic fetch_error;
  logic job_error;
  logic invalid_now;
  logic abort_now;
  logic abort_pending;
  logic fetch_error_late;

  assign abortable = (state_q inside {ST_FETCH, ST_FETCH_WAIT, ST_CHECK, ST_DECIDE, ST_BIAS,
                                      ST_BIAS_WAIT, ST_START, ST_RUN});
  assign fetching = (state_q inside {ST_FETCH, ST_FETCH_WAIT});
  assign fetch_error = fetching && ((desc_rd.rsp_valid && desc_rd.rsp_err)
      || (ctrl.mem_err_valid && ctrl.mem_err_client == CLIENT_DESC));
  assign job_error = abortable
      && (ctrl.mem_err_valid || ctrl.edge_err_valid || abort_req || fetch_error);
  assign invalid_now = (state_q == ST_DECIDE) && desc_invalid;
  assign abort_now = abortable && abort_req;

  // Fail the fetch on a descriptor read error that was ahead of an abort
  assign fetch_error_late = abort_pending && !(&beats_seen_q) && ctrl.mem_err_valid
      && (ctrl.mem_err_client == CLIENT_DESC);

  // Bias beats for the aggregate pass
  logic [6:0] bias_remaining;
  logic [ReqBeatsWidth-1:0] bias_req_beats_m1;
  logic [6:0] bias_issued_next;
  addr_t bias_req_addr_q;

  assign bias_remaining = bias_beats - bias_issued_q;
  assign bias_req_beats_m1 = (bias_remaining > 7'd16) ? 4'd15 : bias_remaining[3:0] - 4'd1;
  assign bias_issued_next = bias_issued_q + 7'(bias_req_beats_m1) + 7'd1;

  // Keep the next bias read's address in a register, off the port's path
  always_ff @(posedge clk_i) begin
    if (state_q != ST_BIAS) begin
      bias_req_addr_q <= bias_addr;
    end else if (desc_rd.req_ready) begin
      bias_req_addr_q <= bias_addr + AddrWidth'({bias_issued_next, 6'd0});
    end
  end

  // Descriptor and bias reads
  always_comb begin
    desc_rd.req_valid = 1'b0;
    desc_rd.req_addr = desc_addr_q;
    desc_rd.req_beats_m1 = ReqBeatsWidth'(DescBeats - 1);
    desc_rd.req_tag = '0;
    if (state_q == ST_FETCH) begin
      desc_rd.req_valid = 1'b1;
    end else if (state_q == ST_BIAS) begin
      desc_rd.req_valid = 1'b1;
      desc_rd.req_addr = bias_req_addr_q;
      desc_rd.req_beats_m1 = bias_req_beats_m1;
      desc_rd.req_tag = ReadTagWidth'(bias_issued_q);
    end
  end

  // Register bias beats before they leave the unit
  logic bias_valid_q;
  logic [5:0] bias_index_q;
  beat_t bias_data_q;
  logic bias_take;

  assign bias_take = desc_rd.rsp_valid && !desc_rd.rsp_err
      && (state_q inside {ST_BIAS, ST_BIAS_WAIT});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bias_valid_q <= 1'b0;
    end else begin
      bias_valid_q <= bias_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bias_take) begin
      bias_index_q <= desc_rd.rsp_tag[5:0] + 6'(desc_rd.rsp_beat);
      bias_data_q  <= desc_rd.rsp_data;
    end
  end

  assign bias.valid = bias_valid_q;
  assign bias.index = bias_index_q;
  assign bias.data  = bias_data_q;

  // Status record
  beat_t status_beat;

  always_comb begin
    status_beat = '0;
    status_beat[256+:32] = {1'b1, 20'd0, err_client, 4'd0, err_code};
    status_beat[288+:32] = job_tiles_q;
    status_beat[320+:32] = err_addr[31:0];
    status_beat[352+:32] = {24'd0, err_addr[AddrWidth-1:32]};
    status_beat[384+:32] = job_agg_q;
    status_beat[416+:32] = job_comb_q;
    if (!err_valid) begin
      status_beat[256+:32] = 32'h8000_0000;
      status_beat[320+:64] = '0;
    end
  end

  logic  status_posted;
  logic  status_done;
  logic  status_failed;
  logic  status_request;
  addr_t status_addr;

  assign status_addr = desc_addr_q + AddrWidth'(StatusBeat * BeatBytes);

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
      cfg_q <= '0;
      stop_q <= 1'b0;
      fetch_failed_q <= 1'b0;
      run_count_q <= '0;
      bias_issued_q <= '0;
      bias_received_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (enable && !err_valid && ring_pending && !ctrl.ctrl_pending) begin
            desc_addr_q <= ring_fetch_addr;
            beats_seen_q <= '0;
            fetch_failed_q <= 1'b0;
            state_q <= ST_FETCH;
          end
        end

        ST_FETCH: begin
          if (desc_rd.req_ready) begin
            state_q <= ST_FETCH_WAIT;
          end
        end

        ST_FETCH_WAIT: begin
          if (desc_rd.rsp_valid) begin
            beats_seen_q[desc_rd.rsp_beat[1:0]] <= 1'b1;
          end
          if (&beats_seen_q) begin
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (desc_invalid) begin
            state_q <= ST_STATUS;
          end else if (combine_first) begin
            cfg_q   <= transform_cfg;
            state_q <= ST_START;
          end else begin
            cfg_q   <= main_cfg;
            state_q <= ST_START;
          end
        end

        ST_BIAS: begin
          if (desc_rd.req_ready) begin
            bias_issued_q <= bias_issued_next;
            if (bias_remaining <= 7'd16) begin
              state_q <= ST_BIAS_WAIT;
            end
          end
        end

        ST_BIAS_WAIT: begin
          if (bias_received_q == bias_beats) begin
            state_q <= ST_START;
          end
        end

        ST_START: begin
          run_count_q <= '0;
          state_q <= ST_RUN;
        end

        ST_RUN: begin
          if (run_count_q != RunCountWidth'(MinPassCycles)) begin
            run_count_q <= run_count_q + RunCountWidth'(1);
          end else if (all_idle) begin
            if (cfg_q.pass == PASS_TRANSFORM) begin
              cfg_q <= aggregate_cfg;
              bias_issued_q <= '0;
              bias_received_q <= '0;
              state_q <= ST_BIAS;
            end else begin
              state_q <= ST_STATUS;
            end
          end
        end

        ST_DRAIN: begin
          if (run_count_q != RunCountWidth'(DrainGuardCycles)) begin
            run_count_q <= run_count_q + RunCountWidth'(1);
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
          stop_q  <= 1'b0;
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase

      // Count bias beats as they stream to the cores
      if (bias.valid) begin
        bias_received_q <= bias_received_q + 7'd1;
      end

      // Stop the job at its first error
      if (job_error) begin
        stop_q <= 1'b1;
        fetch_failed_q <= fetch_error;
        run_count_q <= '0;
        state_q <= ST_DRAIN;
      end
      if (fetch_error_late) begin
        fetch_failed_q <= 1'b1;
      end
    end
  end

  // Descriptor beats
  always_ff @(posedge clk_i) begin
    for (int unsigned beat = 0; beat < DescKeptBeats; beat++) begin
      if ((state_q == ST_FETCH_WAIT) && desc_rd.rsp_valid && !desc_rd.rsp_err
          && (desc_rd.rsp_beat == BeatIndexWidth'(beat))) begin
        desc_q[beat] <= desc_rd.rsp_data;
      end
    end
  end

  // Per-job figures for the status record, from events registered first as
  // the counters take them
  logic tile_done_q;
  logic agg_busy_q;
  logic comb_busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tile_done_q <= 1'b0;
      agg_busy_q  <= 1'b0;
      comb_busy_q <= 1'b0;
    end else begin
      tile_done_q <= ctrl.comb_tile_done;
      agg_busy_q  <= agg_busy;
      comb_busy_q <= comb_busy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_tiles_q <= '0;
      job_agg_q   <= '0;
      job_comb_q  <= '0;
    end else if (state_q == ST_IDLE) begin
      job_tiles_q <= '0;
      job_agg_q   <= '0;
      job_comb_q  <= '0;
    end else begin
      if (tile_done_q) begin
        job_tiles_q <= job_tiles_q + 32'd1;
      end
      if (agg_busy_q) begin
        job_agg_q <= job_agg_q + 32'd1;
      end
      if (comb_busy_q) begin
        job_comb_q <= job_comb_q + 32'd1;
      end
    end
  end

  // First error of a job, kept until cleared. An abort reaches the error
  // registers through the delay of u_error, and memory errors are taken while
  // it is on its way.
  logic err_seen;
  logic err_seen_mem;
  logic [3:0] err_seen_code;
  logic [2:0] err_seen_client;
  addr_t err_seen_addr;
  always_comb begin
    err_seen = 1'b1;
    err_seen_mem = 1'b0;
    err_seen_code = ERR_ABORT;
    err_seen_client = CLIENT_HOST;
    err_seen_addr = desc_addr_q;
    if (ctrl.mem_err_valid && (abortable || status_posted || abort_pending)) begin
      err_seen_mem    = 1'b1;
      err_seen_code   = ctrl.mem_err_code;
      err_seen_client = ctrl.mem_err_client;
      err_seen_addr   = ctrl.mem_err_addr;
    end else if (status_failed) begin
      err_seen_code   = ERR_WR_SLVERR;
      err_seen_client = CLIENT_STATUS;
      err_seen_addr   = status_addr;
    end else if (abortable && ctrl.edge_err_valid) begin
      err_seen_code   = ctrl.edge_err_code;
      err_seen_client = CLIENT_EDGE;
      err_seen_addr   = ctrl.edge_err_addr;
    end else if (abort_now) begin
      err_seen = 1'b0;
    end else if (invalid_now) begin
      err_seen_code   = ERR_DESCRIPTOR;
      err_seen_client = CLIENT_CMD;
    end else begin
      err_seen = 1'b0;
    end
  end

  gna_cmd_error u_error (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_error),
      .capture_i      (err_seen),
      .mem_error_i    (err_seen_mem),
      .code_i         (err_seen_code),
      .client_i       (err_seen_client),
      .hop_i          (2'd0),
      .addr_i         (err_seen_addr),
      .index_i        (head),
      .abort_i        (abort_now),
      .abort_addr_i   (desc_addr_q),
      .busy_i         (busy),
      .abort_pending_o(abort_pending),
      .valid_o        (err_valid),
      .code_o         (err_code),
      .client_o       (err_client),
      .hop_o          (err_hop),
      .addr_o         (err_addr),
      .index_o        (err_index),
      .shown_o        (err_shown)
  );

  // Interrupt
  logic [1:0] irq_status_next;

  gna_cmd_irq #(
      .StatusOffset(RegIrqStatus),
      .EnableOffset(RegIrqEnable)
  ) u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (apb_write),
      .addr_i       (paddr_i),
      .wdata_i      (pwdata_i[1:0]),
      .done_i       (job_done && !err_valid),
      .error_i      (job_done && err_valid),
      .status_o     (irq_status),
      .status_next_o(irq_status_next),
      .enable_o     (irq_enable),
      .irq_o        (irq_o)
  );

  // Memory settings
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      share_q <= ArbShareReset;
      quota_q <= RdQuotaReset;
    end else if (apb_write && (paddr_i == RegArbShare)) begin
      share_q <= pwdata_i;
    end else if (apb_write && (paddr_i == RegRdQuota)) begin
      quota_q <= pwdata_i;
    end
  end

  // Performance counters
  logic [NumCounters-1:0][31:0] counters;

  gna_cmd_counters u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_counters),
      .agg_busy_i    (agg_busy),
      .comb_busy_i   (comb_busy),
      .lanes_active_i(ctrl.perf_lanes_active),
      .rd_beat_i     (ctrl.perf_rd_beat),
      .rd_client_i   (ctrl.perf_rd_client),
      .wr_beat_i     (ctrl.perf_wr_beat),
      .array_en_i    (ctrl.perf_array_en),
      .mac_i         (ctrl.perf_mac),
      .weight_wait_i (ctrl.perf_weight_wait),
      .win_hit_i     (ctrl.perf_win_hit),
      .win_miss_i    (ctrl.perf_win_miss),
      .job_done_i    (job_done),
      .tile_done_i   (ctrl.comb_tile_done),
      .count_o       (counters)
  );

  // Register reads
  logic [15:0][31:0] counter_words;
  logic [1:0] pass_field;
  logic [11:0] counter_offset;

  assign counter_offset = paddr_i - RegCounterBase;
  assign counter_words  = counters;

  always_comb begin
    pass_field = 2'd0;
    if (state_q inside {ST_BIAS, ST_BIAS_WAIT, ST_START, ST_RUN}) begin
      pass_field = 2'(cfg_q.pass) + 2'd1;
    end
  end

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    unique case (paddr_i)
      RegId: read_data = BlockId;
      RegCtrl: read_data = {31'd0, enable};
      RegStatus: read_data = {26'd0, pass_field, 1'b0, ring_empty, err_shown, busy};
      // Read IRQ_STATUS as it stands in the access cycle, since the read
      // data is taken one cycle earlier
      RegIrqStatus: read_data = {30'd0, irq_status_next};
      RegIrqEnable: read_data = {30'd0, irq_enable};
      RegRingBaseLo: read_data = ring_base_lo;
      RegRingBaseHi: read_data = ring_base_hi;
      RegRingSize: read_data = {16'd0, ring_size};
      RegRingHead: read_data = {16'd0, head};
      RegRingTail: read_data = {16'd0, tail};
      RegErrCode: if (err_shown) read_data = {21'd0, err_client, 4'd0, err_code};
      RegErrAddrLo: if (err_shown) read_data = err_addr[31:0];
      RegErrAddrHi: if (err_shown) read_data = {24'd0, err_addr[AddrWidth-1:32]};
      RegErrIndex: if (err_shown) read_data = {16'd0, err_index};
      RegArbShare: read_data = share_q;
      RegRdQuota: read_data = quota_q;
      default: begin
        if ((paddr_i >= RegCounterBase) && (counter_offset < 12'(4 * NumCounters))
            && (paddr_i[1:0] == 2'd0)) begin
          read_data = counter_words[counter_offset[5:2]];
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // Control broadcast
  function automatic logic [6:0] clamp_quota(input logic [6:0] quota);
    if (quota == '0) begin
      return 7'd1;
    end
    return (quota > 7'd64) ? 7'd64 : quota;
  endfunction

  assign ctrl.cfg = cfg_q;
  assign ctrl.pass_start = (state_q == ST_START);
  assign ctrl.stop = stop_q;

  // Track pass starts and stops on their way to the units, whose clocks must
  // run until their copies have taken the new value
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctrl_trail_q <= '0;
    end else begin
      ctrl_trail_q <= (ctrl_trail_q << 1) | CtrlLatency'(ctrl.pass_start || ctrl.stop);
    end
  end

  assign ctrl.ctrl_pending = |ctrl_trail_q;

  // Memory settings
  assign ctrl.mem_cfg.share_edge = share_q[7:0];
  assign ctrl.mem_cfg.share_gather = share_q[15:8];
  assign ctrl.mem_cfg.share_weight = share_q[23:16];
  assign ctrl.mem_cfg.share_write = share_q[31:24];
  assign ctrl.mem_cfg.quota_edge = clamp_quota(quota_q[6:0]);
  assign ctrl.mem_cfg.quota_gather = clamp_quota(quota_q[14:8]);
  assign ctrl.mem_cfg.quota_weight = clamp_quota(quota_q[22:16]);

  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i, apb_access, status_request, err_hop, irq_status};

endmodule
