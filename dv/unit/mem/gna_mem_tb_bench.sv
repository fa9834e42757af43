// Memory manager bench for one reader count

module gna_mem_tb_bench
  import gna_pkg::*;
  import gna_mem_tb_pkg::*;
#(
    parameter int unsigned NumReaders = 4
) (
    output logic done_o
);

  localparam int unsigned NumWriters = MemWriters;
  localparam int unsigned NumShared = NumReaders;
  localparam longint unsigned WatchdogCycles = 400000;
  localparam int unsigned DrainCycles = 20000;
  localparam int unsigned IdCountWidth = $clog2(NumReadIds + 1);

  // Client regions: readers 0 and up, write-back 4, status 5
  localparam int unsigned BackRegion = 4;
  localparam int unsigned StatusRegion = 5;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  // Knobs of the current phase
  bit rd_enable[NumReaders];
  bit wr_enable[NumWriters];
  int unsigned req_pct;
  int unsigned data_pct;
  int unsigned error_pct;
  int unsigned cross_pct;
  int unsigned ready_pct;
  int unsigned valid_pct;
  int unsigned max_latency;
  int unsigned max_reads_per_client;
  logic aw_hold;

  gna_mem_ctrl_if #(.NumReaders(NumReaders)) ctrl ();
  gna_rd_if rd_if[NumReaders] ();
  gna_wr_if wr_if[NumWriters] ();

  logic [AxiIdWidth-1:0] arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdWidth-1:0] rid;
  beat_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [AxiIdWidth-1:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  beat_t wdata;
  strb_t wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  gna_mem #(
      .NumReaders(NumReaders)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl           (ctrl.mem),
      .rd             (rd_if),
      .wr             (wr_if),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready)
  );

  gna_mem_tb_axi u_axi (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ready_pct_i  (ready_pct),
      .valid_pct_i  (valid_pct),
      .max_latency_i(max_latency),
      .aw_hold_i    (aw_hold),
      .arid_i       (arid),
      .araddr_i     (araddr),
      .arlen_i      (arlen),
      .arsize_i     (arsize),
      .arburst_i    (arburst),
      .arcache_i    (arcache),
      .arprot_i     (arprot),
      .arvalid_i    (arvalid),
      .arready_o    (arready),
      .rid_o        (rid),
      .rdata_o      (rdata),
      .rresp_o      (rresp),
      .rlast_o      (rlast),
      .rvalid_o     (rvalid),
      .rready_i     (rready),
      .awid_i       (awid),
      .awaddr_i     (awaddr),
      .awlen_i      (awlen),
      .awsize_i     (awsize),
      .awburst_i    (awburst),
      .awcache_i    (awcache),
      .awprot_i     (awprot),
      .awvalid_i    (awvalid),
      .awready_o    (awready),
      .wdata_i      (wdata),
      .wstrb_i      (wstrb),
      .wlast_i      (wlast),
      .wvalid_i     (wvalid),
      .wready_o     (wready),
      .bid_o        (bid),
      .bresp_o      (bresp),
      .bvalid_o     (bvalid),
      .bready_i     (bready)
  );

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d readers, %0t cycle %0d: %s", NumReaders, $time, cycle, message);
    if (errors > 20) begin
      $display("FAIL gna_mem_tb: too many errors with %0d readers", NumReaders);
      $fatal(1);
    end
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic bit is_error(logic [1:0] resp);
    return resp[1];
  endfunction

  function automatic int unsigned clamp_quota(logic [MemQuotaWidth-1:0] quota);
    if (quota == 0) return 1;
    if (quota > 64) return 64;
    return int'(quota);
  endfunction

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Check assertions from the second clock edge. Before the first edge the
  // registers are unknown, and the RAM wrapper's checker, which sees no reset,
  // takes them for a bad access.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      $display("ERROR watchdog: %0d readers, no completion after %0d cycles", NumReaders,
               WatchdogCycles);
      $display("FAIL gna_mem_tb with %0d readers", NumReaders);
      $fatal(1);
    end
  end

  // Stop as seen one cycle late, for the checks of what follows it
  logic stop_q;
  logic rst_q;
  always @(posedge clk) begin
    stop_q <= ctrl.stop;
    rst_q  <= rst_n;
  end

  // Client handshake signals as vectors
  logic [ NumReaders-1:0] rd_valid_mon;
  logic [ NumReaders-1:0] rd_ready_mon;
  logic [ NumWriters-1:0] wr_valid_mon;
  logic [ NumWriters-1:0] wr_data_mon;
  logic [ NumWriters-1:0] wr_ready_mon;
  logic [ NumWriters-1:0] wr_sent_mon;
  logic [WrMarkWidth-1:0] wr_sent_mark_mon[NumWriters];

  for (genvar c = 0; c < NumReaders; c++) begin : g_rd_mon
    assign rd_valid_mon[c] = rd_if[c].req_valid;
    assign rd_ready_mon[c] = rd_if[c].req_ready;
  end

  for (genvar c = 0; c < NumWriters; c++) begin : g_wr_mon
    assign wr_valid_mon[c] = wr_if[c].req_valid;
    assign wr_data_mon[c] = wr_if[c].data_valid;
    assign wr_ready_mon[c] = wr_if[c].req_ready || wr_if[c].data_ready;
    assign wr_sent_mon[c] = wr_if[c].sent_valid;
    assign wr_sent_mark_mon[c] = wr_if[c].sent_mark;
  end

  // Read clients
  int unsigned rd_pending[NumReaders];
  longint unsigned rd_beats[NumReaders];
  longint unsigned rd_done[NumReaders];
  int unsigned rd_err_beats[NumReaders];
  int unsigned rd_split[NumReaders];
  bit rd_clear[NumReaders];

  // Every read request by its tag, kept for the check of the error report's tag
  typedef struct {
    line_t       line;
    int unsigned beats;
  } request_t;

  request_t tag_request[read_tag_t];

  for (genvar c = 0; c < NumReaders; c++) begin : g_reader
    typedef struct {
      line_t       line;
      int unsigned beats;
      logic [15:0] seen;
    } expect_t;

    expect_t expect_q[read_tag_t];
    int unsigned serial;

    initial begin
      rd_if[c].req_valid = 1'b0;
      rd_if[c].req_addr = '0;
      rd_if[c].req_beats_m1 = '0;
      rd_if[c].req_tag = '0;
      serial = 0;
    end

    always @(posedge clk) begin
      if (!rst_n || rd_clear[c]) begin
        expect_q.delete();
        rd_pending[c] = 0;
      end
      if (!rst_n) begin
        rd_if[c].req_valid <= 1'b0;
      end else begin
        // Record the request just accepted
        if (rd_if[c].req_valid && rd_if[c].req_ready) begin
          expect_t entry;
          entry.line  = line_t'(rd_if[c].req_addr >> 6);
          entry.beats = int'(rd_if[c].req_beats_m1) + 1;
          entry.seen  = '0;
          if (expect_q.exists(rd_if[c].req_tag)) fail($sformatf("reader %0d tag reused", c));
          expect_q[rd_if[c].req_tag] = entry;
          tag_request[rd_if[c].req_tag] = '{line: entry.line, beats: entry.beats};
          if (int'(entry.line[5:0]) + entry.beats > 64) rd_split[c]++;
        end

        // Check each response beat
        if (rd_if[c].rsp_valid) begin
          read_tag_t tag;
          tag = rd_if[c].rsp_tag;
          if (stop_q) fail($sformatf("reader %0d got a beat during stop", c));
          if (!expect_q.exists(tag)) begin
            fail($sformatf("reader %0d got unknown tag %h", c, tag));
          end else begin
            int unsigned beat;
            line_t line;
            beat = int'(rd_if[c].rsp_beat);
            line = expect_q[tag].line + line_t'(beat);
            if (beat >= expect_q[tag].beats) begin
              fail($sformatf(
                   "reader %0d tag %h beat %0d beyond %0d", c, tag, beat, expect_q[tag].beats));
            end else if (expect_q[tag].seen[beat]) begin
              fail($sformatf("reader %0d tag %h beat %0d twice", c, tag, beat));
            end else begin
              expect_q[tag].seen[beat] = 1'b1;
              rd_beats[c]++;
              if (rd_if[c].rsp_err != is_error(read_resp(line))) begin
                fail($sformatf("reader %0d line %h error flag %0b", c, line, rd_if[c].rsp_err));
              end
              if (rd_if[c].rsp_err) begin
                rd_err_beats[c]++;
              end else if (rd_if[c].rsp_data != read_data(line)) begin
                fail($sformatf("reader %0d tag %h beat %0d data wrong", c, tag, beat));
              end
              if (expect_q[tag].seen == 16'((32'd1 << expect_q[tag].beats) - 1)) begin
                expect_q.delete(tag);
                rd_done[c]++;
              end
            end
          end
        end
        rd_pending[c] = expect_q.size();

        // Issue a new request, holding it until accepted
        if (!rd_if[c].req_valid || rd_if[c].req_ready) begin
          if (rd_enable[c] && !ctrl.stop && expect_q.size() < max_reads_per_client && chance(
                  req_pct
              )) begin
            line_t line;
            int unsigned beats;
            beats = $urandom_range(16, 1);
            line  = region_base(c) | line_t'($urandom_range(32'h3FFFF)) << 6;
            if (chance(cross_pct)) begin
              line[5:0] = 6'(64 - $urandom_range(beats - 1, 1));
              if (beats == 1) line[5:0] = 6'd63;
            end else begin
              line[5:0] = 6'($urandom_range(64 - beats));
            end
            if (chance(error_pct)) line[ErrorBit] = 1'b1;
            serial++;
            rd_if[c].req_valid <= 1'b1;
            rd_if[c].req_addr <= {line, 6'b0};
            rd_if[c].req_beats_m1 <= 4'(beats - 1);
            rd_if[c].req_tag <= {2'($urandom_range(3)), 2'(c), 28'(serial)};
          end else begin
            rd_if[c].req_valid <= 1'b0;
          end
        end
        if (ctrl.stop) rd_if[c].req_valid <= 1'b0;
      end
    end
  end

  // Write clients
  int unsigned wr_pending[NumWriters];
  longint unsigned wr_done[NumWriters];
  int unsigned wr_err_rsp[NumWriters];
  int unsigned wr_split[NumWriters];
  bit wr_clear[NumWriters];
  int unsigned wr_forced[NumWriters];

  for (genvar c = 0; c < NumWriters; c++) begin : g_writer
    typedef struct {
      line_t       line;
      int unsigned beats;
    } burst_t;

    localparam int unsigned Region = (c == WR_STATUS) ? StatusRegion : BackRegion;

    burst_t data_q[$];
    burst_t rsp_q[$];
    int unsigned beat;
    line_t next_line;

    initial begin
      wr_if[c].req_valid = 1'b0;
      wr_if[c].req_addr = '0;
      wr_if[c].req_beats_m1 = '0;
      wr_if[c].data_valid = 1'b0;
      wr_if[c].data = '0;
      wr_if[c].strb = '0;
      wr_if[c].data_last = 1'b0;
      wr_if[c].data_mark = '0;
      next_line = region_base(Region);
    end

    function automatic bit expect_error(burst_t burst);
      bit error;
      line_t first;
      first = burst.line;
      error = is_error(write_resp(first));
      if (int'(first[5:0]) + burst.beats > 64) begin
        line_t second;
        second = {first[LineWidth-1:6] + 1'b1, 6'b0};
        error |= is_error(write_resp(second));
      end
      return error;
    endfunction

    always @(posedge clk) begin
      if (!rst_n || wr_clear[c]) begin
        rsp_q.delete();
        wr_pending[c] = 0;
      end
      if (!rst_n) begin
        data_q.delete();
        beat = 0;
        wr_if[c].req_valid  <= 1'b0;
        wr_if[c].data_valid <= 1'b0;
      end else begin
        // Record the request just accepted
        if (wr_if[c].req_valid && wr_if[c].req_ready) begin
          burst_t burst;
          burst.line  = line_t'(wr_if[c].req_addr >> 6);
          burst.beats = int'(wr_if[c].req_beats_m1) + 1;
          data_q.push_back(burst);
          rsp_q.push_back(burst);
          if (int'(burst.line[5:0]) + burst.beats > 64) wr_split[c]++;
        end

        // Check responses in request order and the memory behind them
        if (wr_if[c].rsp_valid) begin
          if (rsp_q.size() == 0) begin
            fail($sformatf("writer %0d response without a request", c));
          end else begin
            burst_t burst;
            burst = rsp_q.pop_front();
            if (wr_if[c].rsp_err != expect_error(burst)) begin
              fail($sformatf("writer %0d burst %h error flag %0b", c, burst.line, wr_if[c].rsp_err
                   ));
            end
            if (wr_if[c].rsp_err) wr_err_rsp[c]++;
            for (int b = 0; b < burst.beats; b++) begin
              line_t line;
              beat_t mask;
              line = burst.line + line_t'(b);
              mask = strobe_mask(write_strb(line));
              if (!u_axi.memory.exists(line)) begin
                fail($sformatf("writer %0d line %h never written", c, line));
              end else if (u_axi.memory[line] != (write_data(line) & mask)) begin
                fail($sformatf("writer %0d line %h holds wrong data", c, line));
              end
            end
            wr_done[c]++;
          end
        end
        wr_pending[c] = rsp_q.size();

        // Send the data beats of accepted requests
        if (wr_if[c].data_valid && wr_if[c].data_ready) begin
          beat++;
          if (beat == data_q[0].beats) begin
            void'(data_q.pop_front());
            beat = 0;
          end
        end
        if (!wr_if[c].data_valid || wr_if[c].data_ready) begin
          if (data_q.size() != 0 && chance(data_pct)) begin
            line_t line;
            line = data_q[0].line + line_t'(beat);
            wr_if[c].data_valid <= 1'b1;
            wr_if[c].data <= write_data(line);
            wr_if[c].strb <= write_strb(line);
            wr_if[c].data_last <= (beat + 1 == data_q[0].beats);
            wr_if[c].data_mark <= write_mark(line);
          end else begin
            wr_if[c].data_valid <= 1'b0;
          end
        end

        // Issue a new burst at a fresh address
        if (!wr_if[c].req_valid || wr_if[c].req_ready) begin
          bit go;
          go = wr_enable[c] && rsp_q.size() < 12 && chance(req_pct);
          if (c == WR_BACK && ctrl.stop) go = 1'b0;
          if (wr_forced[c] != 0) go = 1'b1;
          if (go) begin
            line_t line;
            int unsigned beats;
            beats = $urandom_range(16, 1);
            line  = next_line + line_t'($urandom_range(3));
            if (chance(cross_pct)) begin
              line = {line[LineWidth-1:6], 6'(64 - $urandom_range(beats, 1))};
              if (int'(line[5:0]) + beats <= 64) line[5:0] = 6'd63;
              if (line < next_line) line = line + line_t'(64);
            end
            if (chance(error_pct)) line[ErrorBit] = 1'b1;
            else line[ErrorBit] = 1'b0;
            next_line = line + line_t'(beats);
            next_line[ErrorBit] = 1'b0;
            wr_if[c].req_valid <= 1'b1;
            wr_if[c].req_addr <= {line, 6'b0};
            wr_if[c].req_beats_m1 <= 4'(beats - 1);
            if (wr_forced[c] != 0) wr_forced[c]--;
          end else begin
            wr_if[c].req_valid <= 1'b0;
          end
        end
        if (c == WR_BACK && ctrl.stop) wr_if[c].req_valid <= 1'b0;
      end
    end
  end

  // Check error reports against the responses the memory sent
  int unsigned rd_reports;
  int unsigned rd_tagged_reports;
  int unsigned wr_reports;

  always @(posedge clk) begin
    if (rst_n && ctrl.err_valid) begin
      line_t line;
      line = line_t'(ctrl.err_addr >> 6);
      case (ctrl.err_code)
        ERR_RD_SLVERR, ERR_RD_DECERR: begin
          rd_reports++;
          if (ctrl.err_code != ((read_resp(
                  line
              ) == AxiRespDecErr) ? ERR_RD_DECERR : ERR_RD_SLVERR)) begin
            fail($sformatf("read error code %0d for line %h", ctrl.err_code, line));
          end
          if (int'(ctrl.err_client) != region_of(line)) begin
            fail($sformatf("read error client %0d for line %h", ctrl.err_client, line));
          end
          if (!u_axi.read_err_sent.exists(line) || u_axi.read_err_sent[line] == 0) begin
            fail($sformatf("read error reported for line %h never sent", line));
          end else begin
            u_axi.read_err_sent[line]--;
          end
          if (!tag_request.exists(ctrl.err_tag)) begin
            fail($sformatf("read error for line %h with unknown tag %h", line, ctrl.err_tag));
          end else if (int'(ctrl.err_tag[29:28]) != region_of(
                  line
              ) || line < tag_request[ctrl.err_tag].line || line >=
                  tag_request[ctrl.err_tag].line + line_t'(tag_request[ctrl.err_tag].beats)) begin
            fail($sformatf(
                 "read error for line %h carries tag %h of another read", line, ctrl.err_tag));
          end else begin
            rd_tagged_reports++;
          end
        end
        ERR_WR_SLVERR, ERR_WR_DECERR: begin
          wr_reports++;
          if (ctrl.err_code != ((write_resp(
                  line
              ) == AxiRespDecErr) ? ERR_WR_DECERR : ERR_WR_SLVERR)) begin
            fail($sformatf("write error code %0d for line %h", ctrl.err_code, line));
          end
          if (ctrl.err_client != ((region_of(
                  line
              ) == StatusRegion) ? CLIENT_STATUS : CLIENT_WRITE)) begin
            fail($sformatf("write error client %0d for line %h", ctrl.err_client, line));
          end
          if (ctrl.err_tag != '0) begin
            fail($sformatf("write error for line %h carries tag %h", line, ctrl.err_tag));
          end
          if (!u_axi.write_err_sent.exists(line) || u_axi.write_err_sent[line] == 0) begin
            fail($sformatf("write error reported for line %h never sent", line));
          end else begin
            u_axi.write_err_sent[line]--;
          end
        end
        default: fail($sformatf("error code %0d", ctrl.err_code));
      endcase
    end
  end

  // Count transfer events, and the AR transfers and IDs in use at the ports
  longint unsigned perf_rd[NumReaders];
  longint unsigned perf_wr;
  longint unsigned perf_ar[NumReaders];
  longint unsigned port_ar[NumReaders];
  int unsigned port_in_use;
  int unsigned peak_in_use;

  // Match each written-beat report with the W transfer of the cycle before,
  // its writer and the mark the writer handed over with the beat
  longint unsigned sent_beats;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!$onehot0(wr_sent_mon)) fail($sformatf("one beat reported to writers %b", wr_sent_mon));
      for (int c = 0; c < NumWriters; c++) begin
        if (wr_sent_mon[c]) begin
          if (u_axi.w_lines.size() == 0) begin
            fail($sformatf("writer %0d beat reported without a W transfer", c));
          end else begin
            line_t line;
            line = u_axi.w_lines.pop_front();
            sent_beats++;
            if (region_of(line) != ((c == WR_STATUS) ? StatusRegion : BackRegion)) begin
              fail($sformatf("writer %0d reported the beat of line %h", c, line));
            end
            if (wr_sent_mark_mon[c] != write_mark(line)) begin
              fail($sformatf(
                   "writer %0d line %h reported with mark %0d", c, line, wr_sent_mark_mon[c]));
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctrl.rd_beat_valid) perf_rd[ctrl.rd_beat_client]++;
    if (rst_n && ctrl.wr_beat_valid) perf_wr++;
    if (rst_n && ctrl.rd_addr_valid) perf_ar[ctrl.rd_addr_client]++;
  end

  // An ID is in use from the cycle after its AR transfer through the cycle of its last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      port_in_use <= 0;
    end else begin
      if (ctrl.ids_in_use != IdCountWidth'(port_in_use)) begin
        fail($sformatf(
             "%0d read IDs reported in use, %0d at the ports", ctrl.ids_in_use, port_in_use));
      end
      if (port_in_use > peak_in_use) peak_in_use <= port_in_use;
      port_in_use <= port_in_use + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      if (arvalid && arready) port_ar[region_of(line_t'(araddr>>6))]++;
    end
  end

  // Protocol checks at the ports
  logic ar_taken_q;
  logic aw_taken_q;
  logic arvalid_q;
  logic awvalid_q;
  int unsigned quota_eff[NumReaders];

  always @(posedge clk) begin
    ar_taken_q <= arvalid && arready;
    aw_taken_q <= awvalid && awready;
    arvalid_q  <= arvalid;
    awvalid_q  <= awvalid;
    for (int c = 0; c < NumReaders; c++) quota_eff[c] <= clamp_quota(ctrl.rd_quota[c]);
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready) begin
        fail("AXI valid or ready high in reset");
      end
      if (wr_ready_mon != '0) fail("write client ready high in reset");
      if (rd_ready_mon != '0) fail("read client ready high in reset");
    end else if (rst_q) begin
      if (!rready || !bready) fail("RREADY or BREADY low out of reset");
      if (stop_q && arvalid && (!arvalid_q || ar_taken_q)) fail("new AR during stop");
      if (stop_q && awvalid && (!awvalid_q || aw_taken_q) && region_of(
              line_t'(awaddr >> 6)
          ) != StatusRegion) begin
        fail("new write-back AW during stop");
      end
      for (int c = 0; c < NumReaders; c++) begin
        if (u_axi.region_reads[c] > quota_eff[c]) begin
          fail($sformatf(
               "reader %0d has %0d reads outstanding, quota %0d",
               c,
               u_axi.region_reads[c],
               quota_eff[c]
               ));
        end
      end
      if (ctrl.rd_idle && u_axi.reads.size() != 0) fail("mem_rd_idle with reads outstanding");
      if (ctrl.wr_idle && u_axi.b_queue.size() != 0) fail("mem_wr_idle with writes outstanding");
    end
  end

  // Phase helpers
  task automatic set_traffic(bit reads, bit writes);
    for (int c = 0; c < NumReaders; c++) rd_enable[c] = reads;
    for (int c = 0; c < NumWriters; c++) wr_enable[c] = writes;
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit clients_quiet();
    bit quiet;
    quiet = u_axi.idle();
    for (int c = 0; c < NumReaders; c++) quiet &= (rd_pending[c] == 0) && !rd_valid_mon[c];
    for (int c = 0; c < NumWriters; c++) begin
      quiet &= (wr_pending[c] == 0) && !wr_valid_mon[c] && !wr_data_mon[c];
    end
    return quiet;
  endfunction

  // Stop issuing and wait until every request has its answer
  task automatic drain(string phase);
    int unsigned waited;
    set_traffic(1'b0, 1'b0);
    waited = 0;
    while (!(clients_quiet() && ctrl.rd_idle && ctrl.wr_idle) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) begin
      fail($sformatf(
           "%s: no drain after %0d cycles (rd idle %0b wr idle %0b)",
           phase,
           DrainCycles,
           ctrl.rd_idle,
           ctrl.wr_idle
           ));
      for (int c = 0; c < NumReaders; c++) $display("  reader %0d pending %0d", c, rd_pending[c]);
      for (int c = 0; c < NumWriters; c++) $display("  writer %0d pending %0d", c, wr_pending[c]);
      $display("  axi reads %0d aw %0d b %0d", u_axi.reads.size(), u_axi.aw_queue.size(),
               u_axi.b_queue.size());
      $display("FAIL gna_mem_tb with %0d readers", NumReaders);
      $fatal(1);
    end
    run_cycles(8);
  endtask

  // Compare counts at the ports with the performance events and error reports
  task automatic reconcile(string phase);
    foreach (u_axi.read_err_sent[line]) begin
      if (u_axi.read_err_sent[line] != 0) begin
        fail($sformatf("%s: read error at line %h not reported", phase, line));
      end
    end
    foreach (u_axi.write_err_sent[line]) begin
      if (u_axi.write_err_sent[line] != 0) begin
        fail($sformatf("%s: write error at burst %h not reported", phase, line));
      end
    end
    u_axi.read_err_sent.delete();
    u_axi.write_err_sent.delete();
    for (int c = 0; c < NumReaders; c++) begin
      if (perf_rd[c] != u_axi.r_beats[c]) begin
        fail($sformatf(
             "%s: reader %0d perf beats %0d, R beats %0d", phase, c, perf_rd[c], u_axi.r_beats[c]));
      end
    end
    for (int c = 0; c < NumReaders; c++) begin
      if (perf_ar[c] != port_ar[c]) begin
        fail($sformatf(
             "%s: reader %0d address events %0d, AR transfers %0d", phase, c, perf_ar[c], port_ar[c]
             ));
      end
    end
    if (perf_wr != u_axi.w_beats) begin
      fail($sformatf("%s: perf write beats %0d, W beats %0d", phase, perf_wr, u_axi.w_beats));
    end
    if (sent_beats != u_axi.w_beats) begin
      fail($sformatf("%s: beats reported written %0d, W beats %0d", phase, sent_beats, u_axi.w_beats
           ));
    end
  endtask

  function automatic string per_reader(longint unsigned counts[NumReaders]);
    string text;
    text = "";
    for (int c = 0; c < NumReaders; c++) begin
      text = {text, (c == 0) ? "" : "/", $sformatf("%0d", counts[c])};
    end
    return text;
  endfunction

  function automatic int unsigned read_sum(int unsigned counts[NumReaders]);
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NumReaders; c++) sum += counts[c];
    return sum;
  endfunction

  task automatic report(string phase);
    $display(
        "[%0d readers %0d] %s: read beats %s, requests %s (split %0d), write bursts %0d/%0d (split %0d), error beats %0d, error responses %0d, reports %0d/%0d, peak reads %0d, peak IDs in use %0d, errors %0d",
        NumReaders, cycle, phase, per_reader(rd_beats), per_reader(rd_done), read_sum(rd_split),
        wr_done[0], wr_done[1], wr_split[0] + wr_split[1], read_sum(rd_err_beats),
        wr_err_rsp[0] + wr_err_rsp[1], rd_reports, wr_reports, u_axi.max_reads, peak_in_use,
        errors);
  endtask

  task automatic reset_block(int unsigned cycles);
    rst_n <= 1'b0;
    run_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic traffic_phase(string phase, int unsigned cycles);
    set_traffic(1'b1, 1'b1);
    run_cycles(cycles);
    drain(phase);
    reconcile(phase);
    report(phase);
  endtask

  // Stop in mid traffic, send a status record while stopped, then drain
  task automatic stop_phase(string phase, int unsigned cycles, bit hold_aw);
    int unsigned waited;
    set_traffic(1'b1, 1'b1);
    run_cycles(cycles);

    // Optionally let write bursts pile up, so AW opens again in the first stop cycle
    if (hold_aw) begin
      aw_hold <= 1'b1;
      run_cycles(40);
      aw_hold <= 1'b0;
      @(posedge clk);
    end
    ctrl.stop <= 1'b1;
    set_traffic(1'b0, 1'b0);
    run_cycles($urandom_range(40, 1));
    wr_forced[WR_STATUS] = 1;
    waited = 0;
    while (!(u_axi.idle() && ctrl.rd_idle && ctrl.wr_idle && !wr_data_mon[WR_BACK]
             && !wr_valid_mon[WR_STATUS] && wr_pending[WR_STATUS] == 0 && wr_forced[WR_STATUS] == 0)
           && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) begin
      fail($sformatf(
           "%s: stop did not drain (rd idle %0b wr idle %0b)", phase, ctrl.rd_idle, ctrl.wr_idle));
      $display("FAIL gna_mem_tb with %0d readers", NumReaders);
      $fatal(1);
    end
    $display(
        "[%0d readers %0d] %s: drained %0d cycles after stop, back writes unanswered %0d, reads discarded %0d",
        NumReaders, cycle, phase, waited, wr_pending[WR_BACK], read_sum(rd_pending));
    run_cycles(4);
    for (int c = 0; c < NumReaders; c++) rd_clear[c] = 1'b1;
    wr_clear[WR_BACK] = 1'b1;
    @(posedge clk);
    for (int c = 0; c < NumReaders; c++) rd_clear[c] = 1'b0;
    wr_clear[WR_BACK] = 1'b0;
    ctrl.stop <= 1'b0;
    run_cycles(4);
    reconcile(phase);
    report(phase);
  endtask

  // Saturate the shared clients and compare their granted beats with the shares
  // of readers 1 and up, then the write-back
  task automatic share_phase(string phase, int unsigned cycles);
    localparam int unsigned WriteSlot = NumShared - 1;
    localparam int unsigned ReadShares[3] = '{32, 128, 64};
    longint unsigned start[NumShared];
    longint unsigned granted[NumShared];
    longint unsigned total;
    int unsigned share[NumShared];
    int unsigned share_sum;
    int unsigned all_sum;
    string text;

    for (int s = 0; s < WriteSlot; s++) share[s] = ReadShares[s];
    share[WriteSlot] = 32;
    for (int s = 0; s < WriteSlot; s++) ctrl.rd_share[s+1] <= MemShareWidth'(share[s]);
    ctrl.wr_share[WR_BACK] <= MemShareWidth'(share[WriteSlot]);
    for (int c = 1; c < NumReaders; c++) ctrl.rd_quota[c] <= MemQuotaWidth'(64);
    max_reads_per_client = 64;
    ready_pct = 100;
    valid_pct = 100;
    req_pct = 100;
    data_pct = 100;
    for (int c = 1; c < NumReaders; c++) rd_enable[c] = 1'b1;
    wr_enable[WR_BACK] = 1'b1;
    run_cycles(300);
    for (int s = 0; s < WriteSlot; s++) start[s] = u_axi.ar_beats[s+1];
    start[WriteSlot] = u_axi.aw_beats[BackRegion];
    run_cycles(cycles);
    for (int s = 0; s < WriteSlot; s++) granted[s] = u_axi.ar_beats[s+1] - start[s];
    granted[WriteSlot] = u_axi.aw_beats[BackRegion] - start[WriteSlot];
    text = "";
    for (int s = 0; s < NumShared; s++) begin
      text = {text, $sformatf(" %0d (share %0d)", granted[s], share[s])};
    end
    $display("[%0d readers %0d] %s: granted beats of readers 1 and up, then write-back:%s",
             NumReaders, cycle, phase, text);

    // Reads compete for IDs and share them by the read shares, with a quarter
    // either way for whole bursts overrunning a turn. The write client has its
    // own data channel, so it only has to get at least its share.
    total = 0;
    share_sum = 0;
    for (int s = 0; s < WriteSlot; s++) begin
      total += granted[s];
      share_sum += share[s];
    end
    all_sum = share_sum + share[WriteSlot];
    for (int s = 0; s < WriteSlot; s++) begin
      if (granted[s] * share_sum * 4 < total * share[s] * 3
          || granted[s] * share_sum * 4 > total * share[s] * 5) begin
        fail($sformatf(
             "%s: read client %0d got %0d of %0d beats, share %0d/%0d",
             phase,
             s + 1,
             granted[s],
             total,
             share[s],
             share_sum
             ));
      end
    end
    if (granted[WriteSlot] * all_sum < (total + granted[WriteSlot]) * share[WriteSlot]) begin
      fail($sformatf("%s: write client got %0d beats, below its share", phase, granted[WriteSlot]));
    end
    drain(phase);
    reconcile(phase);
    report(phase);
    max_reads_per_client = 24;
  endtask

  // Draw shares and quotas, including 0 and values above 64. The shares of
  // reader 0 and the status writer take no part and are drawn too.
  task automatic random_config();
    for (int c = 0; c < NumReaders; c++) begin
      ctrl.rd_share[c] <= MemShareWidth'($urandom_range(20));
    end
    if (NumReaders > 3) ctrl.rd_share[3] <= MemShareWidth'($urandom_range(255));
    ctrl.wr_share[WR_STATUS] <= MemShareWidth'($urandom);
    ctrl.wr_share[WR_BACK] <= MemShareWidth'($urandom_range(20));
    ctrl.rd_quota[0] <= MemQuotaWidth'($urandom_range(70, 1));
    ctrl.rd_quota[1] <= MemQuotaWidth'($urandom_range(127));
    ctrl.rd_quota[2] <= MemQuotaWidth'($urandom_range(8));
    if (NumReaders > 3) ctrl.rd_quota[3] <= MemQuotaWidth'($urandom_range(70, 60));
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    rd_reports = 0;
    wr_reports = 0;
    perf_wr = 0;
    sent_beats = 0;
    perf_rd = '{default: 0};
    perf_ar = '{default: 0};
    port_ar = '{default: 0};
    peak_in_use = 0;
    rd_tagged_reports = 0;
    rd_beats = '{default: 0};
    rd_done = '{default: 0};
    rd_err_beats = '{default: 0};
    rd_split = '{default: 0};
    rd_clear = '{default: 0};
    wr_done = '{default: 0};
    wr_err_rsp = '{default: 0};
    wr_split = '{default: 0};
    wr_clear = '{default: 0};
    wr_forced = '{default: 0};
    set_traffic(1'b0, 1'b0);
    req_pct = 30;
    data_pct = 70;
    error_pct = 0;
    cross_pct = 25;
    ready_pct = 70;
    valid_pct = 70;
    max_latency = 60;
    max_reads_per_client = 24;
    aw_hold = 1'b0;
    rst_n = 1'b0;
    ctrl.stop = 1'b0;
    ctrl.test_mode = 1'b0;
    ctrl.rd_share = '0;
    ctrl.rd_share[1] = 8'h02;
    ctrl.rd_share[2] = 8'h08;
    if (NumReaders > 3) ctrl.rd_share[3] = 8'h02;
    ctrl.wr_share = '0;
    ctrl.wr_share[WR_BACK] = 8'h04;
    ctrl.rd_quota = '0;
    ctrl.rd_quota[0] = 7'd64;
    ctrl.rd_quota[1] = 7'h10;
    ctrl.rd_quota[2] = 7'h30;
    if (NumReaders > 3) ctrl.rd_quota[3] = 7'h10;
    run_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("gna_mem_tb: %0d readers start", NumReaders);

    // Default settings with stalls on every channel
    traffic_phase("default", 3000);

    // Full rate: no stalls, every client requesting
    ready_pct = 100;
    valid_pct = 100;
    req_pct   = 100;
    data_pct  = 100;
    traffic_phase("full rate", 3000);

    // Heavy stalls and short latency
    ready_pct = 25;
    valid_pct = 30;
    req_pct = 50;
    max_latency = 4;
    traffic_phase("heavy stalls", 2000);
    max_latency = 60;

    // Beat shares with every shared client saturated
    max_latency = 60;
    share_phase("shares", 6000);

    // Random shares and quotas, including 0 and values above 64
    for (int round = 0; round < 3; round++) begin
      random_config();
      ready_pct = $urandom_range(100, 40);
      valid_pct = $urandom_range(100, 40);
      req_pct   = $urandom_range(100, 10);
      traffic_phase($sformatf("config %0d", round), 2000);
    end

    // Error responses on reads and writes
    error_pct = 30;
    ready_pct = 80;
    valid_pct = 80;
    traffic_phase("errors", 3000);

    // Stop with reads and writes in flight
    for (int round = 0; round < 8; round++) begin
      req_pct   = 60;
      ready_pct = $urandom_range(100, 30);
      valid_pct = $urandom_range(100, 30);
      stop_phase($sformatf("stop %0d", round), $urandom_range(600, 50), round[0]);
      traffic_phase($sformatf("after stop %0d", round), 500);
    end
    error_pct = 0;

    // Reset in mid traffic
    for (int round = 0; round < 2; round++) begin
      set_traffic(1'b1, 1'b1);
      run_cycles($urandom_range(800, 100));
      $display("[%0d readers %0d] reset %0d in mid traffic", NumReaders, cycle, round);
      reset_block($urandom_range(20, 1));
      u_axi.read_err_sent.delete();
      u_axi.write_err_sent.delete();
      for (int c = 0; c < NumReaders; c++) begin
        perf_rd[c] = u_axi.r_beats[c];
        perf_ar[c] = port_ar[c];
      end
      perf_wr = u_axi.w_beats;
      sent_beats = u_axi.w_beats;
      traffic_phase($sformatf("after reset %0d", round), 1500);
    end

    if (u_axi.errors != 0) fail($sformatf("AXI model found %0d errors", u_axi.errors));
    if (read_sum(rd_split) == 0) fail("no read crossed 4 KiB");
    if (wr_split[0] + wr_split[1] == 0) fail("no write crossed 4 KiB");
    if (rd_reports == 0 || wr_reports == 0) fail("no error was reported");
    if (rd_tagged_reports != rd_reports) fail("a read error report carried a wrong tag");
    if (errors == 0) begin
      $display(
          "gna_mem_tb: %0d readers passed in %0d cycles, %0d read error reports with their tags",
          NumReaders, cycle, rd_tagged_reports);
      done_o = 1'b1;
    end else begin
      $display("FAIL gna_mem_tb: %0d errors with %0d readers", errors, NumReaders);
      $fatal(1);
    end
  end

endmodule
