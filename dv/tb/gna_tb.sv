// Top-level testbench

module gna_tb;

  import gna_pkg::AddrWidth;
  import gna_pkg::AxiIdWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::BeatBytes;
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;

  localparam longint unsigned DefaultMaxCycles = 2_000_000;
  localparam int unsigned StartupResetCycles = 8;
  localparam logic [ApbAddrWidth-1:0] CtrlOffset = 12'h004;
  localparam int unsigned ClearCountersBit = 3;
  localparam logic [ApbDataWidth-1:0] CtrlEnableAbort = 32'h3;
  localparam logic [ApbDataWidth-1:0] CtrlEnableClear = 32'h9;
  localparam logic [ApbAddrWidth-1:0] TilesOffset = 12'h138;
  localparam int unsigned MaxLatency = 1_000_000;

  logic clk;
  logic rst_ni;
  logic test_mode;
  logic irq;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;

  logic [AxiIdWidth-1:0] arid;
  logic [AddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdWidth-1:0] rid;
  logic [BeatWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [AxiIdWidth-1:0] awid;
  logic [AddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [BeatWidth-1:0] wdata;
  logic [BeatBytes-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  int unsigned irq_rises;
  int unsigned irq_done_sets;
  int unsigned irq_error_sets;
  int unsigned irq_reads_checked;

  // Clock
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  gna_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .test_mode_i    (test_mode),
      .irq_o          (irq),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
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

  gna_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready)
  );

  gna_tb_axi_checker u_axi_checker (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_i (bready)
  );

  gna_tb_apb_host u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  gna_tb_apb_checker u_apb_checker (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  gna_tb_irq_monitor u_irq (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .irq_i          (irq),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pready_i       (pready),
      .prdata_i       (prdata),
      .arid_i         (arid),
      .araddr_i       (araddr),
      .arlen_i        (arlen),
      .arvalid_i      (arvalid),
      .arready_i      (arready),
      .rid_i          (rid),
      .rresp_i        (rresp),
      .rlast_i        (rlast),
      .rvalid_i       (rvalid),
      .rready_i       (rready),
      .awaddr_i       (awaddr),
      .awlen_i        (awlen),
      .awvalid_i      (awvalid),
      .awready_i      (awready),
      .wdata_i        (wdata),
      .wlast_i        (wlast),
      .wvalid_i       (wvalid),
      .wready_i       (wready),
      .bresp_i        (bresp),
      .bvalid_i       (bvalid),
      .bready_i       (bready),
      .rises_o        (irq_rises),
      .done_sets_o    (irq_done_sets),
      .error_sets_o   (irq_error_sets),
      .reads_checked_o(irq_reads_checked)
  );

  // Error register reads against the bursts open at the ports
  longint reads_open_now;
  longint writes_open_now;
  longint setup_reads_open;
  longint setup_writes_open;
  int unsigned error_reads;
  int unsigned error_reads_shown;
  int unsigned error_reads_open;

  gna_tb_error_watch u_error_watch (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pready_i           (pready),
      .prdata_i           (prdata),
      .arvalid_i          (arvalid),
      .arready_i          (arready),
      .rlast_i            (rlast),
      .rvalid_i           (rvalid),
      .rready_i           (rready),
      .awvalid_i          (awvalid),
      .awready_i          (awready),
      .wlast_i            (wlast),
      .wvalid_i           (wvalid),
      .wready_i           (wready),
      .bvalid_i           (bvalid),
      .bready_i           (bready),
      .reads_open_o       (reads_open_now),
      .writes_open_o      (writes_open_now),
      .setup_reads_open_o (setup_reads_open),
      .setup_writes_open_o(setup_writes_open),
      .watched_reads_o    (error_reads),
      .shown_reads_o      (error_reads_shown),
      .open_reads_o       (error_reads_open)
  );

  // Setup phases that directly follow an access phase, for the back-to-back transfers
  logic apb_access_q;
  bit apb_setup_follows;

  initial begin
    apb_access_q = 1'b0;
    apb_setup_follows = 1'b0;
  end

  always @(posedge clk) begin
    if (psel === 1'b1 && penable !== 1'b1) apb_setup_follows <= apb_access_q;
    apb_access_q <= psel === 1'b1 && penable === 1'b1;
  end

  // Port counts since the last reset or counter clear
  longint unsigned cycles;
  longint unsigned read_busy;
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned max_cycles;

  initial begin
    cycles = 0;
    read_busy = 0;
    read_beats = 0;
    write_beats = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rvalid === 1'b1 && rready === 1'b1) begin
      read_busy  <= read_busy + 1;
      read_beats <= read_beats + 1;
    end
    if (wvalid === 1'b1 && wready === 1'b1) write_beats <= write_beats + 1;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycles >= max_cycles && !finished) begin
      tb_error($sformatf("watchdog: no end after %0d cycles", max_cycles));
      tb_finish();
    end
  end

  // Port counts around the last CLEAR_COUNTERS write. Events in its access cycle and in the
  // two cycles before it may or may not be counted, so a counter read later must lie between
  // the events from the cycle after the access phase on and those from two cycles before it.
  localparam logic [ApbAddrWidth-1:0] RdBusyOffset = 12'h10C;
  localparam logic [ApbAddrWidth-1:0] RdBytesOffset = 12'h110;
  localparam int unsigned RdBytesCounters = 4;
  localparam logic [ApbAddrWidth-1:0] WrBytesOffset = 12'h120;
  logic clear_access;
  logic clear_armed;
  longint unsigned clear_cycle;
  longint unsigned read_history[2];
  longint unsigned write_history[2];
  longint unsigned read_must;
  longint unsigned read_may;
  longint unsigned write_must;
  longint unsigned write_may;
  int unsigned reads_after_clear;
  logic read_after_access;

  initial begin
    clear_armed = 1'b0;
    read_history = '{0, 0};
    write_history = '{0, 0};
    reads_after_clear = 0;
  end

  assign clear_access = psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 &&
      paddr == CtrlOffset && pwdata[ClearCountersBit] === 1'b1;

  // Take the counts up to the access cycle and up to the third cycle before it
  always @(posedge clk) begin
    logic read_now;
    logic write_now;
    read_now  = rvalid === 1'b1 && rready === 1'b1;
    write_now = wvalid === 1'b1 && wready === 1'b1;
    read_history[0] <= read_busy;
    read_history[1] <= read_history[0];
    write_history[0] <= write_beats;
    write_history[1] <= write_history[0];
    if (clear_access) begin
      clear_armed <= 1'b1;
      clear_cycle <= cycles;
      read_must <= read_busy + longint'(read_now);
      read_may <= read_history[1];
      write_must <= write_beats + longint'(write_now);
      write_may <= write_history[1];
      reads_after_clear <= 0;
      read_after_access <= 1'b0;
    end else if (clear_armed && cycles - clear_cycle <= 2 && read_now) begin
      reads_after_clear <= reads_after_clear + 1;
      if (cycles - clear_cycle == 1) read_after_access <= 1'b1;
    end
  end

  // Check the read and write counters against the port counts since the last clear. With
  // exact set, the clear must have had no read beat in its window and one in the cycle after
  // its access phase, so the counters must count that beat and every later one.
  task automatic clear_window_check(input bit exact);
    logic [ApbDataWidth-1:0] data;
    longint unsigned read_bytes;
    longint unsigned read_low;
    longint unsigned read_high;
    if (!clear_armed) begin
      script_error("clear_window_check: no CLEAR_COUNTERS write seen");
      return;
    end
    if (exact && (read_must != read_may || !read_after_access))
      script_error($sformatf("clear_window_check: %0d read beats in the window, %0d after it",
                             read_must - read_may, int'(read_after_access)));
    $display("TB clear at cycle %0d: %0d to %0d read beats and %0d to %0d write beats since,",
             clear_cycle, read_busy - read_must, read_busy - read_may, write_beats - write_must,
             write_beats - write_may);
    $display("TB %0d read beats in the two cycles after the clear", reads_after_clear);
    read_low  = read_busy - read_must;
    read_high = read_busy - read_may;
    u_apb.read(RdBusyOffset, data);
    if (longint'(data) < read_low || longint'(data) > read_high)
      script_error($sformatf("clear_window_check: RD_BUSY %0d outside %0d to %0d", data,
                             read_low, read_high));
    read_bytes = 0;
    for (int i = 0; i < RdBytesCounters; i++) begin
      u_apb.read(RdBytesOffset + ApbAddrWidth'(4 * i), data);
      read_bytes += longint'(data);
    end
    if (read_bytes < 64 * read_low || read_bytes > 64 * read_high)
      script_error($sformatf("clear_window_check: RD_BYTES total %0d, not 64 times %0d to %0d",
                             read_bytes, read_low, read_high));
    u_apb.read(WrBytesOffset, data);
    if (longint'(data) < 64 * (write_beats - write_must) ||
        longint'(data) > 64 * (write_beats - write_may))
      script_error($sformatf("clear_window_check: WR_BYTES %0d, not 64 times %0d to %0d", data,
                             write_beats - write_must, write_beats - write_may));
  endtask

  // Read beats within the counted address range, by the address of each beat
  logic [AddrWidth-1:0] range_low;
  logic [AddrWidth-1:0] range_high;
  logic [AddrWidth-1:0] beat_address[2**AxiIdWidth];
  longint unsigned range_beats;
  longint unsigned range_first;
  longint unsigned range_last;

  initial begin
    range_low = '0;
    range_high = '0;
    range_beats = 0;
    range_first = 0;
    range_last = 0;
  end

  longint unsigned base_cycles;
  longint unsigned base_read_busy;
  longint unsigned base_read_beats;
  longint unsigned base_write_beats;
  longint unsigned base_range_beats;

  function automatic void restart_counts();
    base_cycles = cycles;
    base_read_busy = read_busy;
    base_read_beats = read_beats;
    base_write_beats = write_beats;
    base_range_beats = range_beats;
  endfunction

  // Count beats in range
  always @(posedge clk) begin
    if (rvalid === 1'b1 && rready === 1'b1) begin
      beat_address[rid] <= beat_address[rid] + AddrWidth'(BeatBytes);
      if (beat_address[rid] >= range_low && beat_address[rid] < range_high) begin
        range_beats <= range_beats + 1;
        range_last  <= cycles;
        if (range_beats == base_range_beats) range_first <= cycles;
      end
    end

    // Start a burst after the last beat of the previous one on the same ID
    if (arvalid === 1'b1 && arready === 1'b1) beat_address[arid] <= araddr;
  end

  // Read bursts of the weight client, told apart by the arrays they read. The weight client
  // holds at most WeightClientIds read IDs at once, or fewer when RD_QUOTA allows fewer. The
  // biases of a combine-first job are read by the command unit under its own client, so the
  // cases do not name them.
  localparam int unsigned WeightClientIds = 16;
  localparam logic [ApbAddrWidth-1:0] RdQuotaOffset = 12'h044;
  localparam int unsigned WeightQuotaLsb = 16;
  localparam int unsigned QuotaWidth = 7;
  localparam int unsigned QuotaMax = 64;
  logic [AddrWidth-1:0] client_low[$];
  logic [AddrWidth-1:0] client_high[$];
  logic [2**AxiIdWidth-1:0] client_busy;
  int unsigned client_limit;
  int unsigned client_peak;
  int unsigned client_over;

  initial begin
    client_busy  = '0;
    client_limit = WeightClientIds;
    client_peak  = 0;
    client_over  = 0;
  end

  // Read IDs that a weight quota allows, 0 counting as 1 and values above 64 as 64
  function automatic int unsigned weight_limit(logic [QuotaWidth-1:0] quota);
    int unsigned allowed;
    allowed = (quota == '0) ? 1 : (int'(quota) > QuotaMax) ? QuotaMax : int'(quota);
    return (allowed < WeightClientIds) ? allowed : WeightClientIds;
  endfunction

  // Follow RD_QUOTA from the cycle after each write, and its reset value in reset
  always @(posedge clk) begin
    if (rst_ni !== 1'b1) client_limit <= WeightClientIds;
    else if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
             paddr == RdQuotaOffset)
      client_limit <= weight_limit(pwdata[WeightQuotaLsb+:QuotaWidth]);
  end

  function automatic bit client_address(logic [AddrWidth-1:0] address);
    foreach (client_low[i]) begin
      if (address >= client_low[i] && address < client_high[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The ID map changes in place within the cycle, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    logic [2**AxiIdWidth-1:0] busy;
    int unsigned held;
    if (rst_ni !== 1'b1) begin
      client_busy = '0;
    end else begin
      busy = client_busy;

      // Free an ID on its last beat, then claim one for a new weight client burst
      if (rvalid === 1'b1 && rready === 1'b1 && rlast === 1'b1) busy[rid] = 1'b0;
      if (arvalid === 1'b1 && arready === 1'b1 && client_address(araddr)) busy[arid] = 1'b1;
      held = $countones(busy);
      if (held > client_peak) client_peak = held;
      if (held > client_limit && held > $countones(client_busy)) begin
        client_over++;
        tb_error($sformatf("weight client holds %0d read IDs at cycle %0d, at most %0d allowed",
                           held, cycles, client_limit));
      end
      client_busy = busy;
    end
  end
  /* verilator lint_on BLKSEQ */

  // First read address handshake within an armed address range
  bit read_armed;
  bit read_hit;
  logic [AddrWidth-1:0] read_low;
  logic [AddrWidth-1:0] read_high;
  logic [AddrWidth-1:0] read_hit_address;
  longint unsigned read_hit_cycle;

  initial begin
    read_armed = 1'b0;
    read_hit   = 1'b0;
  end

  always @(posedge clk) begin
    if (read_armed && !read_hit && arvalid === 1'b1 && arready === 1'b1 &&
        araddr >= read_low && araddr <= read_high) begin
      read_hit <= 1'b1;
      read_hit_address <= araddr;
      read_hit_cycle <= cycles;
    end
  end

  // Write ABORT, or another CTRL value, a set number of cycles after the first read in a
  // range is issued. The host sees the handshake one edge late, and the log gives both cycles.
  task automatic abort_after_read(input logic [AddrWidth-1:0] low, logic [AddrWidth-1:0] high,
                                  input longint unsigned delay, longint unsigned timeout,
                                  output bit seen,
                                  input logic [ApbDataWidth-1:0] control = CtrlEnableAbort);
    longint unsigned start;
    start = cycles;
    read_low = low;
    read_high = high;
    read_hit = 1'b0;
    read_armed = 1'b1;
    while (!read_hit && cycles - start < timeout) @(posedge clk);
    read_armed = 1'b0;
    seen = read_hit;
    if (!seen) return;
    for (longint unsigned i = 0; i < delay; i++) @(posedge clk);
    $display("TB read 0x%010h issued at cycle %0d, CTRL write of 0x%0h starts at cycle %0d",
             read_hit_address, read_hit_cycle, control, cycles);
    u_apb.write(CtrlOffset, control);
  endtask

  // New addresses after a job's first error or abort. An address is new in a cycle where its
  // valid is high and was not already waiting for ready, and only the status record write
  // may follow the stop. Reads are checked only when asked for.
  bit quiet_armed;
  bit quiet_reads;
  bit quiet_started;
  logic [AddrWidth-1:0] quiet_status;
  longint unsigned quiet_from;
  int unsigned quiet_violations;
  logic ar_waiting;
  logic aw_waiting;
  logic stop_seen;
  logic abort_written;
  logic abort_written_q;

  initial begin
    quiet_armed = 1'b0;
    quiet_started = 1'b0;
    quiet_violations = 0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    abort_written_q = 1'b0;
  end

  // An error response stops new addresses from its own cycle, and an ABORT write
  // from the cycle after its access phase.
  assign abort_written = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 &&
      pwrite === 1'b1 && paddr == CtrlOffset && pwdata[1] === 1'b1;
  assign stop_seen = (rvalid === 1'b1 && rready === 1'b1 && rresp[1] === 1'b1) ||
      (bvalid === 1'b1 && bready === 1'b1 && bresp[1] === 1'b1) || abort_written_q;

  always @(posedge clk) begin
    ar_waiting <= arvalid === 1'b1 && arready !== 1'b1;
    aw_waiting <= awvalid === 1'b1 && awready !== 1'b1;
    abort_written_q <= abort_written;
    if (quiet_armed && !quiet_started && stop_seen) begin
      quiet_started <= 1'b1;
      quiet_from <= cycles;
    end
    if (quiet_armed && quiet_started) begin
      if (quiet_reads && arvalid === 1'b1 && !ar_waiting) begin
        quiet_violations <= quiet_violations + 1;
        $display("TB read 0x%010h issued at cycle %0d, after the job stopped at cycle %0d",
                 araddr, cycles, quiet_from);
      end
      if (awvalid === 1'b1 && !aw_waiting && awaddr != quiet_status) begin
        quiet_violations <= quiet_violations + 1;
        $display("TB write 0x%010h issued at cycle %0d, after the job stopped at cycle %0d",
                 awaddr, cycles, quiet_from);
      end
    end
  end

  // Transfers outstanding when a status record is issued. A status record is the last
  // access of its job, so every read and write before it must have completed.
  bit drain_armed;
  logic [AddrWidth-1:0] ring_low;
  logic [AddrWidth-1:0] ring_high;
  longint unsigned reads_open;
  longint unsigned writes_open;
  int unsigned status_records;

  initial begin
    drain_armed = 1'b0;
    reads_open = 0;
    writes_open = 0;
    status_records = 0;
  end

  function automatic bit status_address(logic [AddrWidth-1:0] address);
    return address >= ring_low && address <= ring_high && address[7:0] == 8'hC0;
  endfunction

  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + longint'(arvalid === 1'b1 && arready === 1'b1) -
          longint'(rvalid === 1'b1 && rready === 1'b1 && rlast === 1'b1);
      writes_open <= writes_open + longint'(awvalid === 1'b1 && awready === 1'b1) -
          longint'(bvalid === 1'b1 && bready === 1'b1);
    end
    if (drain_armed && awvalid === 1'b1 && !aw_waiting && status_address(awaddr)) begin
      status_records <= status_records + 1;
      if (reads_open != 0 || writes_open != 0)
        tb_error($sformatf(
                 "status record 0x%010h issued at cycle %0d with %0d reads and %0d writes open",
                 awaddr,
                 cycles,
                 reads_open,
                 writes_open
                 ));
    end
  end

  // First error response while armed
  bit error_armed;
  bit error_hit;
  longint unsigned error_hit_cycle;

  initial begin
    error_armed = 1'b0;
    error_hit   = 1'b0;
  end

  always @(posedge clk) begin
    if (error_armed && !error_hit && ((rvalid === 1'b1 && rready === 1'b1 && rresp[1] === 1'b1) ||
                                      (bvalid === 1'b1 && bready === 1'b1 && bresp[1] === 1'b1))) begin
      error_hit <= 1'b1;
      error_hit_cycle <= cycles;
    end
  end

  // Write ABORT a set number of cycles after the first error response, as a later error
  task automatic abort_after_error(input longint unsigned delay, longint unsigned timeout,
                                   output bit seen);
    longint unsigned start;
    start = cycles;
    error_hit = 1'b0;
    error_armed = 1'b1;
    while (!error_hit && cycles - start < timeout) @(posedge clk);
    error_armed = 1'b0;
    seen = error_hit;
    if (!seen) return;
    for (longint unsigned i = 0; i < delay; i++) @(posedge clk);
    $display("TB error response at cycle %0d, ABORT write starts at cycle %0d", error_hit_cycle,
             cycles);
    u_apb.write(CtrlOffset, CtrlEnableAbort);
  endtask

  // ABORT at a set offset from an event at the ports. The event is a read error beat
  // (RVALID and RREADY), a write error response (BVALID and BREADY) or the first write beat
  // of a burst at a given address (WVALID and WREADY), and the offset counts from the cycle
  // of that transfer to the first cycle of the write's access phase (PSEL and PENABLE).
  localparam int unsigned TriggerReadError = 0;
  localparam int unsigned TriggerWriteError = 1;
  localparam int unsigned TriggerWriteBeat = 2;
  localparam longint unsigned TriggerMinOffset = 2;
  bit trigger_armed;
  bit trigger_fired;
  event trigger_event;
  int unsigned trigger_kind;
  logic [AddrWidth-1:0] trigger_address;
  longint unsigned trigger_cycle;
  bit access_armed;
  bit access_seen;
  longint unsigned access_cycle;

  // Addresses of the write beats, from the write addresses in order
  logic [AddrWidth-1:0] write_next[$];
  int unsigned write_left[$];

  // Write bursts waiting for their response, in the order their addresses were taken
  logic [AxiIdWidth-1:0] response_id[$];
  logic [AddrWidth-1:0] response_address[$];
  int unsigned response_beats[$];

  // Write beats of a watched tile, by beat address. A beat is written once it has crossed
  // W and its burst has been answered with OKAY.
  localparam int unsigned TileDemandNone = 0;
  localparam int unsigned TileDemandStopInside = 1;
  localparam int unsigned TileDemandAllOnW = 2;
  bit tile_armed;
  bit tile_seen[logic [AddrWidth-1:0]];
  bit tile_answered[logic [AddrWidth-1:0]];
  bit tile_late[logic [AddrWidth-1:0]];
  logic [1:0] tile_response[logic [AddrWidth-1:0]];
  longint unsigned tile_beat_cycle[logic [AddrWidth-1:0]];
  longint unsigned tile_response_cycle[logic [AddrWidth-1:0]];
  logic [AddrWidth-1:0] tile_status;
  int unsigned tile_complete_count;
  int unsigned tile_stopped_count;
  int unsigned tile_demand;
  bit tile_error_seen;
  longint unsigned tile_error_cycle;

  initial begin
    trigger_armed = 1'b0;
    trigger_fired = 1'b0;
    access_armed = 1'b0;
    access_seen = 1'b0;
    tile_armed = 1'b0;
    tile_demand = TileDemandNone;
    tile_error_seen = 1'b0;
  end

  // The queues change in place within the cycle, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    logic [AddrWidth-1:0] address;
    bit beat;
    bit event_now;
    beat = 1'b0;
    if (rst_ni !== 1'b1) begin
      write_next.delete();
      write_left.delete();
      response_id.delete();
      response_address.delete();
      response_beats.delete();
    end else begin
      // Follow the write address from its first valid cycle, as its data may come before
      // the address is taken, then take the beat of this cycle
      if (awvalid === 1'b1 && !aw_waiting) begin
        write_next.push_back(awaddr & ~AddrWidth'(BeatBytes - 1));
        write_left.push_back(int'(awlen) + 1);
      end
      if (wvalid === 1'b1 && wready === 1'b1) begin
        if (write_next.size() == 0) begin
          tb_error($sformatf("write beat at cycle %0d without a write address", cycles));
        end else begin
          beat = 1'b1;
          address = write_next[0];
          write_next[0] += AddrWidth'(BeatBytes);
          write_left[0]--;
          if (write_left[0] == 0) begin
            void'(write_next.pop_front());
            void'(write_left.pop_front());
          end
          if (tile_armed && tile_seen.exists(address)) begin
            tile_seen[address] = 1'b1;
            tile_beat_cycle[address] = cycles;
          end
        end
      end

      // Answer the oldest open burst of the response's ID
      if (bvalid === 1'b1 && bready === 1'b1) begin
        int burst;
        burst = -1;
        foreach (response_id[i]) begin
          if (burst < 0 && response_id[i] == bid) burst = i;
        end
        if (burst < 0) begin
          tb_error($sformatf("write response on ID %0d at cycle %0d without an open burst", bid,
                             cycles));
        end else begin
          if (tile_armed) begin
            for (int unsigned i = 0; i < response_beats[burst]; i++) begin
              logic [AddrWidth-1:0] answered;
              answered = response_address[burst] + AddrWidth'(i * BeatBytes);
              if (tile_seen.exists(answered)) begin
                tile_answered[answered] = 1'b1;
                tile_response[answered] = bresp;
                tile_response_cycle[answered] = cycles;
              end
            end
            if (bresp[1] === 1'b1 && !tile_error_seen) begin
              tile_error_seen  = 1'b1;
              tile_error_cycle = cycles;
              $display("TB error response %0d to the write at 0x%010h at cycle %0d", bresp,
                       response_address[burst], cycles);
            end
          end
          response_id.delete(burst);
          response_address.delete(burst);
          response_beats.delete(burst);
        end
      end

      // Open a burst once its address is taken, as its response cannot come before that
      if (awvalid === 1'b1 && awready === 1'b1) begin
        response_id.push_back(awid);
        response_address.push_back(awaddr & ~AddrWidth'(BeatBytes - 1));
        response_beats.push_back(int'(awlen) + 1);
      end
    end

    // Wake the script at the edge that ends the event's cycle
    case (trigger_kind)
      TriggerReadError: event_now = rvalid === 1'b1 && rready === 1'b1 && rresp[1] === 1'b1;
      TriggerWriteError: event_now = bvalid === 1'b1 && bready === 1'b1 && bresp[1] === 1'b1;
      default: event_now = beat && address == trigger_address;
    endcase
    if (trigger_armed && !trigger_fired && event_now) begin
      trigger_fired = 1'b1;
      trigger_cycle = cycles;
      access_seen = 1'b0;
      access_armed = 1'b1;
      ->trigger_event;
    end

    // First cycle of the ABORT write's access phase
    if (access_armed && !access_seen && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 &&
        paddr == CtrlOffset && pwdata[1] === 1'b1) begin
      access_seen  = 1'b1;
      access_cycle = cycles;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Arm the event, write ABORT at the offset and check the offset at the ports. The script
  // wakes on the event within the time step of the edge that ends the event's cycle, so a
  // setup phase driven then falls in the next cycle.
  task automatic abort_at(input int unsigned kind, input logic [AddrWidth-1:0] address,
                          input longint unsigned offset, longint unsigned timeout,
                          output bit seen);
    longint unsigned start;
    start = cycles;
    trigger_kind = kind;
    trigger_address = address;
    trigger_fired = 1'b0;
    trigger_armed = 1'b1;
    while (!trigger_fired && cycles - start < timeout) @(trigger_event or posedge clk);
    trigger_armed = 1'b0;
    seen = trigger_fired;
    if (!seen) return;
    for (longint unsigned i = TriggerMinOffset; i < offset; i++) @(posedge clk);
    u_apb.write_at_edge(CtrlOffset, CtrlEnableAbort);

    // Let the monitor take the access phase that ended at this edge
    @(posedge clk);
    access_armed = 1'b0;
    if (!access_seen)
      tb_error($sformatf("abort_at: no access phase of the ABORT write after cycle %0d",
                         trigger_cycle));
    else if (access_cycle - trigger_cycle != offset)
      tb_error($sformatf(
               "abort_at: event at cycle %0d, access phase at cycle %0d, %0d apart, expected %0d",
               trigger_cycle, access_cycle, access_cycle - trigger_cycle, offset));
    else
      $display("TB event at cycle %0d, ABORT access phase at cycle %0d, offset %0d",
               trigger_cycle, access_cycle, offset);
  endtask

  // Registers of the drain steps
  localparam logic [ApbAddrWidth-1:0] StatusOffset = 12'h008;
  localparam logic [ApbAddrWidth-1:0] IrqStatusOffset = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RingHeadOffset = 12'h020;
  localparam logic [ApbAddrWidth-1:0] ErrCodeOffset = 12'h028;
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusErrorBit = 1;
  localparam int unsigned IrqErrorBit = 1;
  localparam logic [ApbDataWidth-1:0] CtrlEnableClearError = 32'h5;
  localparam int unsigned DrainRegisters = 4;

  function automatic string register_name(logic [ApbAddrWidth-1:0] offset);
    case (offset)
      StatusOffset: return "STATUS";
      IrqStatusOffset: return "IRQ_STATUS";
      RingHeadOffset: return "RING_HEAD";
      ErrCodeOffset: return "ERR_CODE";
      default: return $sformatf("0x%03h", offset);
    endcase
  endfunction

  // Read STATUS, ERR_CODE, RING_HEAD and IRQ_STATUS in turn, back to back, from the cycle
  // after a job's first error event until STATUS reads BUSY clear. Every read with a burst open
  // in its setup or access cycle must find STATUS.BUSY set, neither STATUS.ERROR nor
  // IRQ_STATUS.ERROR, ERR_CODE zero and RING_HEAD still at the failed descriptor. The host
  // returns in the time step of the edge that ends the access cycle, before that edge's
  // updates, so the open counts it sees are those of the access cycle and the setup cycle.
  task automatic drain_watch(input int unsigned kind, input logic [15:0] head,
                             input longint unsigned timeout, output bit seen);
    logic [ApbAddrWidth-1:0] order[DrainRegisters];
    logic [ApbAddrWidth-1:0] offset;
    logic [ApbDataWidth-1:0] data;
    longint unsigned start;
    longint unsigned first_read;
    longint unsigned last_open;
    longint unsigned first_shown;
    int unsigned reads;
    int unsigned open_reads;
    bit open;
    bit idle;
    order = '{StatusOffset, ErrCodeOffset, RingHeadOffset, IrqStatusOffset};

    // Wake at the edge that ends the error event's cycle
    start = cycles;
    trigger_kind = kind;
    trigger_fired = 1'b0;
    trigger_armed = 1'b1;
    while (!trigger_fired && cycles - start < timeout) @(trigger_event or posedge clk);
    trigger_armed = 1'b0;
    access_armed = 1'b0;
    seen = trigger_fired;
    if (!seen) return;

    // Take the reads until the block is idle
    reads = 0;
    open_reads = 0;
    first_read = cycles + 2;
    first_shown = 0;
    last_open = 0;
    idle = 1'b0;
    start = cycles;
    while (!idle && cycles - start < timeout) begin
      offset = order[reads%DrainRegisters];
      u_apb.read_at_edge(offset, data);
      open = reads_open_now != 0 || writes_open_now != 0 || setup_reads_open != 0 ||
          setup_writes_open != 0;
      reads++;
      $display("%s", $sformatf({"TB %s reads 0x%08h at cycle %0d, %0d reads and %0d writes ",
                                "open, %0d and %0d in the setup phase"}, register_name(offset),
                               data, cycles, reads_open_now, writes_open_now, setup_reads_open,
                               setup_writes_open));
      if (first_shown == 0 && ((offset == StatusOffset && data[StatusErrorBit] === 1'b1) ||
                               (offset == ErrCodeOffset && data !== '0)))
        first_shown = cycles;
      if (offset == StatusOffset) idle = data[StatusBusyBit] !== 1'b1;
      if (!open) continue;
      open_reads++;
      last_open = cycles;
      case (offset)
        StatusOffset:
        if (data[StatusBusyBit] !== 1'b1 || data[StatusErrorBit] !== 1'b0)
          script_error($sformatf({"drain_watch: STATUS reads 0x%08h at cycle %0d with a burst ",
                                  "open, expected BUSY set and ERROR clear"}, data, cycles));
        ErrCodeOffset:
        if (data !== '0)
          script_error($sformatf("drain_watch: ERR_CODE reads 0x%08h at cycle %0d %s", data,
                                 cycles, "with a burst open, expected 0"));
        RingHeadOffset:
        if (data[15:0] !== head)
          script_error($sformatf({"drain_watch: RING_HEAD reads %0d at cycle %0d with a burst ",
                                  "open, expected %0d"}, data[15:0], cycles, head));
        default:
        if (data[IrqErrorBit] !== 1'b0)
          script_error($sformatf({"drain_watch: IRQ_STATUS reads 0x%08h at cycle %0d with a ",
                                  "burst open, expected ERROR clear"}, data, cycles));
      endcase
    end
    $display("%s", $sformatf({"TB error event at cycle %0d, %0d reads from cycle %0d to %0d, ",
                              "%0d of them with a burst open, the last at cycle %0d"},
                             trigger_cycle, reads, first_read, cycles, open_reads, last_open));
    if (first_shown != 0) $display("TB error first shown at cycle %0d", first_shown);
    else $display("TB error not shown before STATUS read BUSY clear");
    if (!idle)
      script_error($sformatf("drain_watch: STATUS still reads BUSY after %0d cycles", timeout));
    if (open_reads == 0)
      script_error("drain_watch: no read was taken while a burst was open");
  endtask

  // Poll STATUS back to back until it shows ERROR, then write ENABLE and CLEAR_ERROR in the
  // very next transfer
  task automatic clear_on_error(input longint unsigned timeout, output bit seen);
    logic [ApbDataWidth-1:0] data;
    longint unsigned start;
    int unsigned polls;
    start = cycles;
    u_apb.read(StatusOffset, data);
    polls = 1;
    while (data[StatusErrorBit] !== 1'b1 && cycles - start < timeout) begin
      u_apb.read_at_edge(StatusOffset, data);
      polls++;
    end
    seen = data[StatusErrorBit] === 1'b1;
    if (!seen) return;
    $display("TB STATUS reads 0x%08h at cycle %0d after %0d reads, CLEAR_ERROR follows", data,
             cycles, polls);
    u_apb.write_at_edge(CtrlOffset, CtrlEnableClearError);
    $display("TB CLEAR_ERROR access phase at cycle %0d", cycles);
  endtask

  // Tile count in a status record and in TILES, from the write beats and responses seen at
  // the ports. A tile counts only once every one of its beats has been transferred on W and
  // answered with OKAY.
  task automatic tile_check();
    int unsigned crossed;
    int unsigned missing;
    int unsigned expected;
    logic [31:0] word;
    logic [ApbDataWidth-1:0] data;
    tb_beat_t status_beat;
    crossed = 0;
    missing = 0;

    // List every watched beat
    foreach (tile_seen[address]) begin
      bit written;
      written = tile_seen[address] && tile_answered[address] && tile_response[address] == 2'b00;
      if (tile_seen[address]) crossed++;
      if (!written) missing++;
      if (!tile_seen[address])
        $display("TB watched beat 0x%010h: not transferred on W", address);
      else if (!tile_answered[address])
        $display("TB watched beat 0x%010h: W at cycle %0d, no response", address,
                 tile_beat_cycle[address]);
      else
        $display("TB watched beat 0x%010h: W at cycle %0d, response %0d at cycle %0d%s", address,
                 tile_beat_cycle[address], tile_response[address], tile_response_cycle[address],
                 (tile_error_seen && tile_response_cycle[address] > tile_error_cycle) ?
                 ", after the error response" : "");
    end
    expected = (missing == 0) ? tile_complete_count : tile_stopped_count;
    status_beat = u_mem.memory.read_beat(longint'(tile_status) >> 6);
    word = status_beat[8*int'(tile_status[5:0])+:32];
    $display("TB watched tile: %0d of %0d beats on W, %0d written, %0d tiles expected", crossed,
             tile_seen.num(), tile_seen.num() - missing, expected);

    // Check that the stop fell where the case needs it
    if (tile_demand == TileDemandStopInside && crossed == tile_seen.num())
      script_error("tile_check: every beat of the watched tile crossed W before the stop");
    if (tile_demand == TileDemandAllOnW && crossed != tile_seen.num())
      script_error($sformatf("tile_check: %0d beats of the watched tile never crossed W",
                             tile_seen.num() - crossed));
    foreach (tile_late[address]) begin
      if (!tile_error_seen)
        script_error("tile_check: no error response while the tile was watched");
      else if (!tile_seen[address] || !tile_answered[address] || tile_response[address] != 2'b00 ||
               tile_response_cycle[address] <= tile_error_cycle)
        script_error($sformatf(
                     "tile_check: beat 0x%010h was not answered with OKAY after the error response",
                     address));
    end
    if (word !== expected)
      script_error($sformatf("tile_check: status record at 0x%010h counts %0d tiles, expected %0d",
                             tile_status, word, expected));
    u_apb.read(TilesOffset, data);
    if (data !== expected)
      script_error($sformatf("tile_check: TILES reads %0d, expected %0d", data, expected));
    tile_armed = 1'b0;
    tile_seen.delete();
    tile_answered.delete();
    tile_late.delete();
    tile_response.delete();
    tile_beat_cycle.delete();
    tile_response_cycle.delete();
  endtask

  // Reset asserted in the access phase of an APB read, which then waits for pready
  task automatic reset_during_access(input logic [ApbAddrWidth-1:0] offset, int unsigned length);
    logic [ApbDataWidth-1:0] unused_data;
    fork
      u_apb.read(offset, unused_data);
    join_none
    @(posedge clk);
    @(posedge clk);
    rst_ni <= 1'b0;
    repeat (length) @(posedge clk);
    rst_ni <= 1'b1;
    wait fork;
    restart_counts();
  endtask

  // Reset pulse, returning in time for an access in the first cycle after reset
  task automatic pulse_reset(int unsigned length);
    @(posedge clk);
    rst_ni <= 1'b0;
    repeat (length) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    restart_counts();
  endtask

  // Wait for a masked register value
  task automatic poll_register(input logic [ApbAddrWidth-1:0] offset,
                               input logic [ApbDataWidth-1:0] value,
                               input logic [ApbDataWidth-1:0] mask, input longint unsigned timeout,
                               output bit matched, output logic [ApbDataWidth-1:0] seen);
    longint unsigned start;
    start   = cycles;
    matched = 1'b0;
    do begin
      u_apb.read(offset, seen);
      matched = (seen & mask) === (value & mask);
    end while (!matched && cycles - start < timeout);
  endtask

  // Script state
  string script_folder;
  string script_lines[$];
  int unsigned line_number;

  function automatic void script_error(string message);
    tb_error($sformatf("script line %0d: %s", line_number, message));
  endfunction

  // Fail a transfer whose setup phase did not follow the previous access phase
  function automatic void check_back_to_back(string command, logic [ApbAddrWidth-1:0] offset);
    if (!apb_setup_follows)
      script_error($sformatf("%s 0x%03h: an idle cycle came before the setup phase", command,
                             offset));
  endfunction

  // Argument kinds of each command: d decimal, h hex, s word
  function automatic bit command_format(input string name, output string format);
    case (name)
      "seed", "axi_reorder", "wait_irq", "wait", "reset": format = "d";
      "irq_level", "axi_pair_errors", "check_pairs", "irq_rises", "slow_reads_left": format = "d";
      "slow_read": format = "hhd";
      "abort_after_error": format = "dd";
      "abort_at": format = "shdd";
      "drain_watch": format = "shd";
      "clear_on_error": format = "d";
      "tile_watch": format = "hddd";
      "tile_beat", "tile_late": format = "h";
      "tile_check": format = "";
      "abort_after_read", "clear_after_read": format = "hhdd";
      "axi_rd_latency", "axi_wr_latency": format = "dd";
      "axi_stall": format = "ddddd";
      "load", "check": format = "s";
      "inject_rd", "inject_wr", "apb_read", "apb_read_next": format = "hhh";
      "apb_write", "apb_write_next", "apb_read_nonzero": format = "hh";
      "count_range", "weight_client_range": format = "hh";
      "quiet_arm": format = "hd";
      "drain_arm": format = "hh";
      "status_records": format = "d";
      "quiet_check": format = "";
      "clear_window_check": format = "d";
      "poll": format = "hhhd";
      "reset_apb": format = "hd";
      "perf": format = "sh";
      "clear_inject", "tbcount", "end": format = "";
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Check the argument count and parse the numbers
  function automatic bit parse_arguments(ref string words[$], output logic [63:0] number[1:5]);
    string format;
    foreach (number[i]) number[i] = '0;
    if (!command_format(words[0], format)) begin
      script_error($sformatf("unknown command '%s'", words[0]));
      return 1'b0;
    end
    if (words.size() != format.len() + 1) begin
      script_error($sformatf(
                   "%s takes %0d arguments, got %0d", words[0], format.len(), words.size() - 1));
      return 1'b0;
    end
    for (int i = 1; i <= format.len(); i++) begin
      bit ok;
      case (format.getc(
          i - 1
      ))
        "d": ok = parse_decimal(words[i], number[i]);
        "h": ok = parse_hex(words[i], number[i]);
        default: ok = 1'b1;
      endcase
      if (!ok) begin
        script_error($sformatf("%s: bad number '%s'", words[0], words[i]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Run one script command, flagging the end command and a line that cannot run
  task automatic run_command(ref string words[$], output bit done, output bit bad);
    logic [63:0] number[1:5];
    logic [ApbAddrWidth-1:0] offset;
    logic [ApbDataWidth-1:0] expected;
    logic [ApbDataWidth-1:0] mask;
    logic [ApbDataWidth-1:0] data;
    bit matched;
    int result;
    done = 1'b0;
    bad  = 1'b1;
    if (!parse_arguments(words, number)) return;
    offset = ApbAddrWidth'(number[1]);
    expected = ApbDataWidth'(number[2]);
    mask = ApbDataWidth'(number[3]);

    case (words[0])
      "seed": u_mem.set_seed(number[1]);

      "axi_rd_latency", "axi_wr_latency": begin
        if (number[1] > number[2] || number[2] > 64'(MaxLatency)) begin
          script_error("latency must have MIN <= MAX <= 1000000");
          return;
        end
        if (words[0] == "axi_rd_latency") u_mem.set_read_latency(int'(number[1]), int'(number[2]));
        else u_mem.set_write_latency(int'(number[1]), int'(number[2]));
      end

      "axi_reorder": begin
        if (number[1] > 1) begin
          script_error("axi_reorder takes 0 or 1");
          return;
        end
        u_mem.set_reorder(number[1][0]);
      end

      "axi_stall": begin
        foreach (number[i]) begin
          if (number[i] > 100) begin
            script_error("stall percentages must be 0 to 100");
            return;
          end
        end
        u_mem.set_stalls(int'(number[1]), int'(number[2]), int'(number[3]), int'(number[4]),
                         int'(number[5]));
      end

      "load": begin
        u_mem.load(join_path(script_folder, words[1]), result);
        if (result < 0) return;
        $display("TB loaded %0d beats from %s", result, words[1]);
      end

      "inject_rd", "inject_wr": begin
        if (number[3] > 3 || number[1] > number[2]) begin
          script_error("injection needs LO <= HI and a response of 0 to 3");
          return;
        end
        if (words[0] == "inject_rd")
          u_mem.add_read_injection(AddrWidth'(number[1]), AddrWidth'(number[2]), number[3][1:0]);
        else
          u_mem.add_write_injection(AddrWidth'(number[1]), AddrWidth'(number[2]), number[3][1:0]);
      end

      "clear_inject": u_mem.clear_injections();

      "axi_pair_errors": begin
        if (number[1] > 64'(MaxLatency)) begin
          script_error("axi_pair_errors takes 0 to 1000000 cycles");
          return;
        end
        u_mem.pair_errors(int'(number[1]));
      end

      "check_pairs": begin
        result = int'(u_mem.paired_count());
        if (result != int'(number[1]))
          script_error($sformatf("check_pairs: %0d pairs, expected %0d", result, number[1]));
        else $display("TB %0d error pairs released", number[1]);
      end

      "apb_write", "apb_write_next": begin
        if (words[0] == "apb_write") u_apb.write(offset, expected);
        else begin
          u_apb.write_at_edge(offset, expected);
          check_back_to_back(words[0], offset);
        end
        if (offset == CtrlOffset && expected[ClearCountersBit]) restart_counts();
      end

      "apb_read", "apb_read_next": begin
        if (words[0] == "apb_read") u_apb.read(offset, data);
        else begin
          u_apb.read_at_edge(offset, data);
          check_back_to_back(words[0], offset);
        end
        if ((data & mask) !== (expected & mask))
          script_error($sformatf(
                       "%s 0x%03h: read 0x%08h, expected 0x%08h under mask 0x%08h",
                       words[0],
                       offset,
                       data,
                       expected,
                       mask
                       ));
      end

      "apb_read_nonzero": begin
        u_apb.read(offset, data);
        mask = ApbDataWidth'(number[2]);
        if ((data & mask) == '0)
          script_error($sformatf("apb_read_nonzero 0x%03h: read 0x%08h, zero under mask 0x%08h",
                                 offset, data, mask));
        else $display("TB register 0x%03h reads 0x%08h", offset, data);
      end

      "wait_irq": begin
        longint unsigned waited;
        waited = 0;
        while (irq !== 1'b1 && waited < number[1]) begin
          @(posedge clk);
          waited++;
        end
        if (irq !== 1'b1)
          script_error($sformatf("wait_irq: no interrupt in %0d cycles", number[1]));
        else $display("TB interrupt after %0d cycles", waited);
      end

      "poll": begin
        poll_register(offset, expected, mask, number[4], matched, data);
        if (!matched)
          script_error($sformatf(
                       "poll 0x%03h: last read 0x%08h, expected 0x%08h under mask 0x%08h",
                       offset,
                       data,
                       expected,
                       mask
                       ));
      end

      "wait": begin
        for (longint unsigned i = 0; i < number[1]; i++) @(posedge clk);
      end

      "irq_level": begin
        if (number[1] > 1) begin
          script_error("irq_level takes 0 or 1");
          return;
        end

        // Sample the pin in the cycle after the last access took effect
        @(posedge clk);
        if (irq !== number[1][0])
          script_error($sformatf("irq_o is %b, expected %0d", irq, number[1][0]));
        else $display("TB irq_o is %0d", number[1]);
      end

      "reset": begin
        if (number[1] == 0 || number[1] > 64'(MaxLatency)) begin
          script_error("reset takes 1 to 1000000 cycles");
          return;
        end
        pulse_reset(int'(number[1]));
      end

      "reset_apb": begin
        if (number[2] == 0 || number[2] > 64'(MaxLatency)) begin
          script_error("reset_apb takes 1 to 1000000 cycles");
          return;
        end
        reset_during_access(offset, int'(number[2]));
      end

      "slow_read": begin
        if (number[1] > number[2] || number[3] == 0 || number[3] > 64'(MaxLatency)) begin
          script_error("slow_read needs LO <= HI and a latency of 1 to 1000000");
          return;
        end
        u_mem.add_slow_read(AddrWidth'(number[1]), AddrWidth'(number[2]), int'(number[3]));
      end

      "abort_after_read", "clear_after_read": begin
        if (number[1] > number[2] || number[4] == 0 || number[3] > 64'(MaxLatency)) begin
          script_error($sformatf("%s needs LO <= HI, a delay up to 1000000 and a time-out",
                                 words[0]));
          return;
        end
        if (words[0] == "abort_after_read")
          abort_after_read(AddrWidth'(number[1]), AddrWidth'(number[2]), number[3], number[4],
                           matched);
        else begin
          abort_after_read(AddrWidth'(number[1]), AddrWidth'(number[2]), number[3], number[4],
                           matched, CtrlEnableClear);
          if (matched) restart_counts();
        end
        if (!matched)
          script_error($sformatf(
                       "%s: no read in 0x%010h to 0x%010h within %0d cycles",
                       words[0],
                       number[1],
                       number[2],
                       number[4]
                       ));
      end

      "slow_reads_left": begin
        result = int'(u_mem.slow_reads_left());
        if (result != int'(number[1]))
          script_error($sformatf("%0d slow reads still armed, expected %0d", result, number[1]));
      end

      "quiet_arm": begin
        if (number[2] > 1) begin
          script_error("quiet_arm takes 0 for writes or 1 for reads and writes");
          return;
        end
        quiet_status = AddrWidth'(number[1]);
        quiet_reads = number[2][0];
        quiet_violations = 0;
        quiet_started = 1'b0;
        quiet_armed = 1'b1;
      end

      "drain_arm": begin
        ring_low = AddrWidth'(number[1]);
        ring_high = AddrWidth'(number[2]);
        drain_armed = 1'b1;
      end

      "status_records": begin
        if (status_records != int'(number[1]))
          script_error($sformatf(
                       "%0d status records issued, expected %0d", status_records, number[1]));
        else $display("TB %0d status records issued, none with a transfer open", status_records);
      end

      "quiet_check": begin
        if (!quiet_started)
          script_error("quiet_check: the job never stopped on an error or abort");
        else if (quiet_violations != 0)
          script_error($sformatf("%0d new addresses issued after the job stopped at cycle %0d",
                                 quiet_violations, quiet_from));
        else $display("TB no new address after the stop at cycle %0d", quiet_from);
        quiet_armed   = 1'b0;
        quiet_started = 1'b0;
      end

      "abort_after_error": begin
        if (number[2] == 0 || number[1] > 64'(MaxLatency)) begin
          script_error("abort_after_error needs a delay up to 1000000 and a time-out");
          return;
        end
        abort_after_error(number[1], number[2], matched);
        if (!matched)
          script_error($sformatf("abort_after_error: no error response within %0d cycles",
                                 number[2]));
      end

      "abort_at": begin
        int unsigned kind;
        case (words[1])
          "read_error": kind = TriggerReadError;
          "write_error": kind = TriggerWriteError;
          "write_beat": kind = TriggerWriteBeat;
          default: begin
            script_error($sformatf("abort_at: unknown event '%s'", words[1]));
            return;
          end
        endcase
        if (number[3] < TriggerMinOffset || number[3] > 64'(MaxLatency) || number[4] == 0) begin
          script_error("abort_at needs an offset of 2 to 1000000 and a time-out");
          return;
        end
        abort_at(kind, AddrWidth'(number[2]), number[3], number[4], matched);
        if (!matched)
          script_error($sformatf("abort_at: no %s within %0d cycles", words[1], number[4]));
      end

      "drain_watch": begin
        int unsigned kind;
        case (words[1])
          "read_error": kind = TriggerReadError;
          "write_error": kind = TriggerWriteError;
          default: begin
            script_error($sformatf("drain_watch: unknown event '%s'", words[1]));
            return;
          end
        endcase
        if (number[2] > 64'hFFFF || number[3] == 0) begin
          script_error("drain_watch needs a ring index of 16 bits and a time-out");
          return;
        end
        drain_watch(kind, number[2][15:0], number[3], matched);
        if (!matched)
          script_error($sformatf("drain_watch: no %s within %0d cycles", words[1], number[3]));
      end

      "clear_on_error": begin
        if (number[1] == 0) begin
          script_error("clear_on_error needs a time-out");
          return;
        end
        clear_on_error(number[1], matched);
        if (!matched)
          script_error($sformatf("clear_on_error: STATUS shows no ERROR within %0d cycles",
                                 number[1]));
      end

      "tile_watch": begin
        if (number[4] > 64'(TileDemandAllOnW)) begin
          script_error("tile_watch takes a demand of 0 (none), 1 (stop inside) or 2 (all on W)");
          return;
        end
        tile_seen.delete();
        tile_answered.delete();
        tile_late.delete();
        tile_response.delete();
        tile_beat_cycle.delete();
        tile_response_cycle.delete();
        tile_error_seen = 1'b0;
        tile_status = AddrWidth'(number[1]);
        tile_complete_count = int'(number[2]);
        tile_stopped_count = int'(number[3]);
        tile_demand = int'(number[4]);
        tile_armed = 1'b1;
      end

      "tile_beat": begin
        if (!tile_armed || number[1][5:0] != 0) begin
          script_error("tile_beat needs a tile_watch and a beat address");
          return;
        end
        tile_seen[AddrWidth'(number[1])] = 1'b0;
        tile_answered[AddrWidth'(number[1])] = 1'b0;
      end

      "tile_late": begin
        if (!tile_armed || !tile_seen.exists(AddrWidth'(number[1]))) begin
          script_error("tile_late needs a watched beat");
          return;
        end
        tile_late[AddrWidth'(number[1])] = 1'b1;
      end

      "tile_check": begin
        if (!tile_armed || tile_seen.num() == 0) begin
          script_error("tile_check needs a tile_watch with beats");
          return;
        end
        tile_check();
      end

      "irq_rises": begin
        if (irq_rises != int'(number[1]))
          script_error($sformatf("irq_o rose %0d times, expected %0d", irq_rises, number[1]));
        else $display("TB irq_o rose %0d times", irq_rises);
      end

      "check": begin
        u_mem.compare(join_path(script_folder, words[1]), result);
        if (result < 0) return;
        if (result > 0) script_error($sformatf("check %s: %0d mismatches", words[1], result));
        else $display("TB check %s matched", words[1]);
      end

      "perf": begin
        u_apb.read(ApbAddrWidth'(number[2]), data);
        $display("PERF %s %0d", words[1], data);
      end

      "count_range": begin
        if (number[1] > number[2]) begin
          script_error("count_range needs LO <= HI");
          return;
        end
        range_low  = AddrWidth'(number[1]);
        range_high = AddrWidth'(number[2]);
      end

      "weight_client_range": begin
        if (number[1] >= number[2]) begin
          script_error("weight_client_range needs LO < HI");
          return;
        end
        client_low.push_back(AddrWidth'(number[1]));
        client_high.push_back(AddrWidth'(number[2]));
      end

      "tbcount": begin
        bit range_seen;
        range_seen = range_beats != base_range_beats;
        $display("TBCOUNT rd_busy %0d", read_busy - base_read_busy);
        $display("TBCOUNT rd_beats %0d", read_beats - base_read_beats);
        $display("TBCOUNT wr_beats %0d", write_beats - base_write_beats);
        $display("TBCOUNT range_beats %0d", range_beats - base_range_beats);
        $display("TBCOUNT range_first %0d", range_seen ? range_first - base_cycles : 0);
        $display("TBCOUNT range_last %0d", range_seen ? range_last - base_cycles : 0);
        $display("TBCOUNT cycles %0d", cycles - base_cycles);
      end

      "clear_window_check": begin
        if (number[1] > 1) begin
          script_error("clear_window_check takes 0 or 1");
          return;
        end
        clear_window_check(number[1][0]);
      end

      "end": done = 1'b1;
    endcase
    bad = 1'b0;
  endtask

  initial begin
    string script_path;
    bit done;
    bit bad;

    // Give the pin a falling edge before the first clock edge, so an
    // asynchronous reset acts from any start state
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    test_mode   = $test$plusargs("TEST_MODE") != 0;
    line_number = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DefaultMaxCycles;

    // Hold reset from time zero
    repeat (StartupResetCycles) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    restart_counts();

    if (!$value$plusargs("SCRIPT=%s", script_path)) begin
      tb_error("no +SCRIPT=path given");
      tb_finish();
    end else if (!read_script(script_path, script_lines)) begin
      tb_error($sformatf("cannot open script %s", script_path));
      tb_finish();
    end else begin
      script_folder = folder_of(script_path);
      $display("TB script %s, watchdog at %0d cycles", script_path, max_cycles);
      done = 1'b0;
      foreach (script_lines[i]) begin
        string words[$];
        line_number = i + 1;
        split_words(script_lines[i], words);
        if (words.size() == 0) continue;
        $display("TB line %0d at cycle %0d: %s", line_number, cycles, join_words(words));
        run_command(words, done, bad);

        // Stop on a line that cannot run
        if (bad) tb_finish();
        if (done) break;
      end
      if (!done) tb_error("script ended without 'end'");
      if (client_low.size() != 0)
        $display("TB weight client held at most %0d read IDs, %0d over the limit", client_peak,
                 client_over);
      $display("TB interrupt sets predicted %0d DONE and %0d ERROR, %0d IRQ_STATUS reads checked",
               irq_done_sets, irq_error_sets, irq_reads_checked);
      $display("%s", $sformatf({"TB %0d reads of STATUS and the error registers, %0d showing ",
                                "an error, %0d with bursts open"}, error_reads, error_reads_shown,
                               error_reads_open));
      $display("TB interrupts seen %0d, errors %0d", irq_rises, error_count);
      tb_finish();
    end
  end

endmodule
