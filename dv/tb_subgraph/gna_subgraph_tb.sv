// Subgraph engine testbench

module gna_subgraph_tb;

  import gna_pkg::AddrWidth;
  import gna_pkg::AxiIdWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::BeatBytes;
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;

  localparam longint unsigned DefaultMaxCycles = 2_000_000;
  localparam int unsigned StartupResetCycles = 8;
  localparam int unsigned MaxLatency = 1_000_000;
  localparam int unsigned ReadIds = 2 ** AxiIdWidth;

  // Register map
  localparam logic [ApbAddrWidth-1:0] CtrlOffset = 12'h004;
  localparam logic [ApbAddrWidth-1:0] StatusOffset = 12'h008;
  localparam logic [ApbAddrWidth-1:0] IrqStatusOffset = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RingHeadOffset = 12'h020;
  localparam logic [ApbAddrWidth-1:0] ErrCodeOffset = 12'h028;
  localparam logic [ApbAddrWidth-1:0] ErrAddrLowOffset = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] ErrAddrHighOffset = 12'h030;
  localparam logic [ApbAddrWidth-1:0] ErrIndexOffset = 12'h034;
  localparam logic [ApbAddrWidth-1:0] CyclesOffset = 12'h100;
  localparam logic [ApbAddrWidth-1:0] SpanCyclesOffset = 12'h104;
  localparam logic [ApbAddrWidth-1:0] IdUseOffset = 12'h108;
  localparam logic [ApbAddrWidth-1:0] SpanLookupsOffset = 12'h10C;
  localparam logic [ApbAddrWidth-1:0] LimitUseOffset = 12'h110;
  localparam logic [ApbAddrWidth-1:0] LookupsOffset = 12'h114;
  localparam logic [ApbAddrWidth-1:0] RdBytesDescOffset = 12'h118;
  localparam logic [ApbAddrWidth-1:0] RdBytesWalkOffset = 12'h11C;
  localparam logic [ApbAddrWidth-1:0] RdBytesFetchOffset = 12'h120;
  localparam logic [ApbAddrWidth-1:0] WrBytesOffset = 12'h124;
  localparam logic [ApbAddrWidth-1:0] LocalIdsOffset = 12'h12C;
  localparam logic [ApbAddrWidth-1:0] EdgesOffset = 12'h13C;
  localparam logic [ApbAddrWidth-1:0] LastCounter = 12'h14C;
  localparam int unsigned BusyBit = 0;
  localparam int unsigned ErrorBit = 1;
  localparam int unsigned AbortBit = 1;
  localparam int unsigned ClearCountersBit = 3;
  localparam logic [ApbDataWidth-1:0] CtrlEnableAbort = 32'h3;
  localparam logic [ApbDataWidth-1:0] CtrlEnableClearError = 32'h5;

  // Descriptor ring: two-beat fetch, status record at 0x60 in the beat at 0x40
  localparam logic [7:0] DescriptorLength = 8'd1;
  localparam logic [AddrWidth-1:0] StatusBeatOffset = AddrWidth'('h40);
  localparam int unsigned DescriptorAlignWidth = 7;
  localparam int unsigned StatusWordByte = 32;
  localparam int unsigned CyclesWordByte = 60;
  localparam int unsigned VertexCountWordByte = 40;
  localparam int unsigned EdgeCountWordByte = 48;
  localparam int unsigned Hops = 3;
  localparam int unsigned MaxBurstBeats = 4;

  // Read classes of the counters
  localparam int unsigned ClassDescriptor = 0;
  localparam int unsigned ClassWalk = 1;
  localparam int unsigned ClassFetch = 2;
  localparam int unsigned Classes = 3;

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
  logic [1:0] memory_rresp;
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

  // APB host outputs, and a write placed at an exact cycle that replaces them
  logic host_psel;
  logic host_penable;
  logic host_pwrite;
  logic [ApbAddrWidth-1:0] host_paddr;
  logic [ApbDataWidth-1:0] host_pwdata;
  logic [3:0] host_pstrb;
  logic [2:0] host_pprot;
  logic exact_active;
  bit exact_written;
  longint unsigned exact_access_cycle;
  logic [AddrWidth-1:0] exact_descriptor;
  logic [AddrWidth-1:0] status_address;
  longint unsigned status_cycle;
  logic exact_psel;
  logic exact_penable;
  logic [ApbAddrWidth-1:0] exact_paddr;
  logic [ApbDataWidth-1:0] exact_pwdata;

  initial begin
    exact_active = 1'b0;
    exact_written = 1'b0;
    exact_access_cycle = 0;
    exact_descriptor = '0;
    status_address = '0;
    status_cycle = 0;
    exact_psel = 1'b0;
    exact_penable = 1'b0;
    exact_paddr = '0;
    exact_pwdata = '0;
  end

  assign psel = exact_active ? exact_psel : host_psel;
  assign penable = exact_active ? exact_penable : host_penable;
  assign pwrite = exact_active ? 1'b1 : host_pwrite;
  assign paddr = exact_active ? exact_paddr : host_paddr;
  assign pwdata = exact_active ? exact_pwdata : host_pwdata;
  assign pstrb = exact_active ? 4'hF : host_pstrb;
  assign pprot = exact_active ? 3'b000 : host_pprot;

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

  gna_subgraph_top u_dut (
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
      .rresp_o  (memory_rresp),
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

  gna_tb_axi_checker #(
      .MaxBurstBeats(MaxBurstBeats)
  ) u_axi_checker (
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

  gna_tb_apb_host #(
      .LastCounter(LastCounter)
  ) u_apb (
      .clk_i    (clk),
      .psel_o   (host_psel),
      .penable_o(host_penable),
      .pwrite_o (host_pwrite),
      .paddr_o  (host_paddr),
      .pwdata_o (host_pwdata),
      .pstrb_o  (host_pstrb),
      .pprot_o  (host_pprot),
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

  gna_tb_irq_monitor #(
      .DescriptorLength(DescriptorLength),
      .StatusBeatOffset(StatusBeatOffset),
      .DescriptorAlignWidth(DescriptorAlignWidth)
  ) u_irq (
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

  // Cycle count and watchdog
  longint unsigned cycles;
  longint unsigned max_cycles;

  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles && !finished) begin
      tb_error($sformatf("watchdog: no end after %0d cycles", max_cycles));
      tb_finish();
    end
  end

  // Handshakes at the ports
  logic read_address;
  logic read_beat;
  logic write_address;
  logic write_beat;
  logic write_response;
  logic ar_waiting;
  logic aw_waiting;
  logic ar_new;
  logic aw_new;

  assign read_address = arvalid === 1'b1 && arready === 1'b1;
  assign read_beat = rvalid === 1'b1 && rready === 1'b1;
  assign write_address = awvalid === 1'b1 && awready === 1'b1;
  assign write_beat = wvalid === 1'b1 && wready === 1'b1;
  assign write_response = bvalid === 1'b1 && bready === 1'b1;
  assign ar_new = arvalid === 1'b1 && !ar_waiting;
  assign aw_new = awvalid === 1'b1 && !aw_waiting;

  initial begin
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
  end

  always @(posedge clk) begin
    ar_waiting <= arvalid === 1'b1 && arready !== 1'b1;
    aw_waiting <= awvalid === 1'b1 && awready !== 1'b1;
  end

  // Read fault placed by its beat number within a batch. The response is replaced on the
  // beat that the block takes as that number, whatever its address, so the error can land
  // while many bursts are still open.
  bit beat_fault_armed;
  bit beat_fault_fired;
  logic beat_fault_hot;
  logic [1:0] beat_fault_resp;
  logic [AddrWidth-1:0] beat_fault_descriptor;
  logic [AddrWidth-1:0] beat_fault_address;
  longint unsigned beat_fault_number;
  longint unsigned beat_fault_count;

  initial begin
    beat_fault_armed = 1'b0;
    beat_fault_fired = 1'b0;
    beat_fault_hot = 1'b0;
    beat_fault_resp = 2'b00;
    beat_fault_descriptor = '0;
    beat_fault_address = '0;
    beat_fault_number = 0;
    beat_fault_count = 0;
  end

  assign rresp = beat_fault_hot ? beat_fault_resp : memory_rresp;

  // Address ranges named by the script
  typedef struct {
    logic [AddrWidth-1:0] low;
    logic [AddrWidth-1:0] high;
    int unsigned          kind;
  } range_t;

  range_t read_ranges[$];
  range_t write_ranges[$];
  range_t lookup_ranges[$];
  logic [AddrWidth-1:0] ring_low;
  logic [AddrWidth-1:0] ring_high;

  initial begin
    ring_low  = '0;
    ring_high = '0;
  end

  function automatic int read_class(logic [AddrWidth-1:0] address);
    foreach (read_ranges[i]) begin
      if (address >= read_ranges[i].low && address < read_ranges[i].high)
        return int'(read_ranges[i].kind);
    end
    return -1;
  endfunction

  function automatic bit in_ring(logic [AddrWidth-1:0] address);
    return address >= ring_low && address < ring_high;
  endfunction

  // Bytes of a beat that the block may write
  function automatic tb_strb_t writable(logic [AddrWidth-1:0] beat);
    tb_strb_t allowed;
    allowed = '0;
    foreach (write_ranges[i]) begin
      for (int b = 0; b < BeatBytes; b++) begin
        if (beat + AddrWidth'(b) >= write_ranges[i].low && beat + AddrWidth'(b) < write_ranges[i].high)
          allowed[b] = 1'b1;
      end
    end
    return allowed;
  endfunction

  function automatic int unsigned lookup_bytes(logic [AddrWidth-1:0] beat, tb_strb_t strobes);
    int unsigned count;
    count = 0;
    foreach (lookup_ranges[i]) begin
      for (int b = 0; b < BeatBytes; b++) begin
        if (strobes[b] && beat + AddrWidth'(b) >= lookup_ranges[i].low &&
            beat + AddrWidth'(b) < lookup_ranges[i].high)
          count++;
      end
    end
    return count;
  endfunction

  // Totals since the last reset or counter clear, as the counters define them
  longint unsigned base_cycles;
  longint unsigned class_beats[Classes];
  longint unsigned unclassed_beats;
  longint unsigned written_beats;
  longint unsigned written_lookup_bytes;
  longint unsigned span_cycles;
  longint unsigned id_use;
  longint unsigned batch_cycle_sum;
  int unsigned batches_seen;
  int unsigned fetches_seen;
  int unsigned batches_open_since_clear;

  function automatic void restart_counts();
    base_cycles = cycles;
    foreach (class_beats[i]) class_beats[i] = 0;
    unclassed_beats = 0;
    written_beats = 0;
    written_lookup_bytes = 0;
    span_cycles = 0;
    id_use = 0;
    batch_cycle_sum = 0;
    batches_open_since_clear = 0;
  endfunction

  initial begin
    restart_counts();
    batches_seen = 0;
    fetches_seen = 0;
  end

  // Batch as seen at the ports
  typedef enum logic [1:0] {
    BatchIdle,
    BatchFetch,
    BatchRun,
    BatchStatus
  } batch_state_e;

  batch_state_e batch_state;
  logic [AddrWidth-1:0] batch_descriptor;
  logic [AxiIdWidth-1:0] fetch_id;
  bit fetch_accepted;
  bit fetch_failed;
  longint unsigned batch_start;
  longint unsigned batch_cycles;
  bit span_open;
  longint unsigned span_first;
  longint unsigned span_last;
  longint unsigned batch_id_use;
  longint unsigned id_accepted[ReadIds];
  logic [ReadIds-1:0] id_batch;
  logic [AddrWidth-1:0] beat_address[ReadIds];
  longint unsigned measured_cycles[longint unsigned];
  longint unsigned reads_open;
  longint unsigned writes_open;

  // Write bursts by their first presentation, for the address of each beat
  logic [AddrWidth-1:0] burst_address[$];
  int unsigned burst_beats[$];
  int unsigned burst_done;
  int unsigned beat_writes[longint unsigned];

  function automatic void clear_batch();
    batch_state = BatchIdle;
    span_open = 1'b0;
    batch_id_use = 0;
    id_batch = '0;
    fetch_accepted = 1'b0;
    fetch_failed = 1'b0;
  endfunction

  function automatic void clear_traffic();
    clear_batch();
    reads_open = 0;
    writes_open = 0;
    burst_address.delete();
    burst_beats.delete();
    burst_done = 0;
  endfunction

  initial clear_traffic();

  // Close a batch whose status record or failed fetch has been seen
  function automatic void close_batch(bit failed_fetch);
    batches_seen++;
    if (span_open) begin
      span_cycles += span_last - span_first + 1;
      id_use += batch_id_use;
    end
    if (!failed_fetch) begin
      batch_cycle_sum += batch_cycles;
      measured_cycles[longint'(batch_descriptor)] = batch_cycles;
    end
    $display("TB batch %0d at 0x%010h %s: %0d cycles, span %0d cycles, ID use %0d", batches_seen,
             batch_descriptor, failed_fetch ? "fetch failed" : "status written",
             failed_fetch ? 0 : batch_cycles, span_open ? span_last - span_first + 1 : 0,
             batch_id_use);
    clear_batch();
  endfunction

  // Batch tracking and port counts. The state changes in place within the cycle, so the
  // blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      clear_traffic();
      beat_fault_armed = 1'b0;
    end else begin
      // Read beats, each counted by the array its address lies in
      if (read_beat) begin
        int kind;

        // Count the running batch's beats for a fault placed by number
        if (beat_fault_armed && batch_state == BatchRun && batch_descriptor == beat_fault_descriptor)
        begin
          beat_fault_count++;
          if (beat_fault_count == beat_fault_number) begin
            beat_fault_armed = 1'b0;
            beat_fault_fired = 1'b1;
            beat_fault_address = beat_address[rid];
            if (rresp !== beat_fault_resp)
              tb_error($sformatf("read beat %0d of the batch at cycle %0d carried rresp %b, not %b",
                                 beat_fault_number, cycles, rresp, beat_fault_resp));
            else
              $display("TB read beat %0d of the batch, 0x%010h, answered with rresp %b at cycle %0d",
                       beat_fault_number, beat_fault_address, rresp, cycles);
          end
        end
        kind = read_class(beat_address[rid]);
        if (kind < 0) begin
          unclassed_beats++;
          tb_error($sformatf("read beat of 0x%010h outside every input array", beat_address[rid]));
        end else begin
          class_beats[kind]++;
        end
        beat_address[rid] = beat_address[rid] + AddrWidth'(BeatBytes);
        if (rlast === 1'b1) begin
          if (reads_open == 0) tb_error("read burst ends with none open");
          else reads_open--;
          if (id_batch[rid]) begin
            batch_id_use += cycles - id_accepted[rid];
            span_last = cycles;
            id_batch[rid] = 1'b0;
          end
        end

        // Descriptor beats, a failed fetch ending the batch at its last beat
        if (batch_state == BatchFetch && fetch_accepted && rid == fetch_id) begin
          if (rresp[1] !== 1'b0) fetch_failed = 1'b1;
          if (rlast === 1'b1) begin
            if (fetch_failed) close_batch(1'b1);
            else batch_state = BatchRun;
          end
        end
      end

      // Read addresses: the first while idle is the next descriptor fetch
      if (ar_new && batch_state == BatchIdle) begin
        if (!in_ring(araddr) || arlen != DescriptorLength)
          tb_error($sformatf("read 0x%010h of %0d beats while idle is no descriptor fetch", araddr,
                             int'(arlen) + 1));
        batch_state = BatchFetch;
        batch_descriptor = araddr;
        batch_start = cycles;
        fetch_accepted = 1'b0;
        fetch_failed = 1'b0;
        fetches_seen++;
        batches_open_since_clear++;
      end
      if (read_address) begin
        beat_address[arid] = araddr;
        reads_open++;
        if (batch_state == BatchFetch && !fetch_accepted) begin
          fetch_accepted = 1'b1;
          fetch_id = arid;
        end else if (batch_state == BatchRun) begin
          if (!span_open) begin
            span_open  = 1'b1;
            span_first = cycles;
          end
          id_accepted[arid] = cycles;
          id_batch[arid] = 1'b1;
        end else begin
          tb_error($sformatf("read 0x%010h issued outside a running batch (%s)", araddr, batch_state.name()));
        end
      end

      // Write bursts, the status record closing the batch once its response is in
      if (aw_new) begin
        burst_address.push_back(awaddr);
        burst_beats.push_back(int'(awlen) + 1);
        if (batch_state == BatchRun && awaddr == batch_descriptor + StatusBeatOffset && awlen == '0)
        begin
          batch_cycles = cycles - batch_start;
          batch_state  = BatchStatus;
          status_address = awaddr;
          status_cycle = cycles;
          if (exact_written && awaddr == exact_descriptor + StatusBeatOffset &&
              cycles > exact_access_cycle)
            $display("TB status record presented at cycle %0d, %0d cycles after the ABORT access phase",
                     cycles, cycles - exact_access_cycle);
          exact_written = 1'b0;
          if (reads_open != 0 || writes_open != 0)
            tb_error($sformatf(
                     "status record 0x%010h issued at cycle %0d with %0d reads and %0d writes open",
                     awaddr,
                     cycles,
                     reads_open,
                     writes_open
                     ));
        end else if (batch_state != BatchRun) begin
          tb_error($sformatf("write 0x%010h issued outside a running batch (%s)", awaddr, batch_state.name()));
        end
      end
      if (write_address) writes_open++;
      if (write_response) begin
        if (writes_open == 0) tb_error("write response with no write open");
        else writes_open--;
        if (batch_state == BatchStatus && writes_open == 0) close_batch(1'b0);
      end

      // Write beats against the bytes the block may write, each beat once
      if (write_beat) begin
        logic [AddrWidth-1:0] beat;
        tb_strb_t outside;
        if (burst_address.size() == 0) begin
          tb_error("write beat before its write address");
        end else begin
          beat = burst_address[0] + AddrWidth'(burst_done * BeatBytes);
          outside = wstrb & ~writable(beat);
          if (outside != '0)
            tb_error($sformatf("write beat 0x%010h strobes 0x%016h outside the writable bytes 0x%016h",
                               beat, wstrb, writable(beat)));
          if (!in_ring(beat)) begin
            if (beat_writes.exists(longint'(beat) >> 6)) begin
              tb_error($sformatf("beat 0x%010h written twice", beat));
              beat_writes[longint'(beat) >> 6]++;
            end else begin
              beat_writes[longint'(beat) >> 6] = 1;
            end
          end
          written_lookup_bytes += longint'(lookup_bytes(beat, wstrb));
          burst_done++;
          if (burst_done == burst_beats[0]) begin
            void'(burst_address.pop_front());
            void'(burst_beats.pop_front());
            burst_done = 0;
          end
        end
        written_beats++;
      end
    end

    // Present the fault on whichever beat comes next once the count is one short
    beat_fault_hot <= beat_fault_armed && batch_state == BatchRun &&
        batch_descriptor == beat_fault_descriptor && beat_fault_count + 1 == beat_fault_number;
  end
  /* verilator lint_on BLKSEQ */

  // Read IDs held by the walk and the fetch against RD_QUOTA, which acts from the cycle after
  // its write and returns to its reset value in reset
  localparam logic [ApbAddrWidth-1:0] RdQuotaOffset = 12'h044;
  localparam int unsigned QuotaWidth = 7;
  localparam int unsigned QuotaMax = 64;
  localparam int unsigned WalkQuotaReset = 16;
  localparam int unsigned FetchQuotaReset = 48;

  int unsigned quota[Classes];
  int unsigned held[Classes];
  int unsigned held_peak[Classes];
  int id_class[ReadIds];

  function automatic int unsigned quota_of(logic [QuotaWidth-1:0] value);
    if (value == '0) return 1;
    return (int'(value) > QuotaMax) ? QuotaMax : int'(value);
  endfunction

  initial begin
    foreach (held_peak[i]) held_peak[i] = 0;
  end

  // The counts change in place within the cycle, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      quota[ClassDescriptor] = ReadIds;
      quota[ClassWalk] = WalkQuotaReset;
      quota[ClassFetch] = FetchQuotaReset;
      foreach (held[i]) held[i] = 0;
      foreach (id_class[i]) id_class[i] = -1;
    end else begin
      if (read_beat && rlast === 1'b1 && id_class[rid] >= 0) begin
        held[id_class[rid]]--;
        id_class[rid] = -1;
      end
      if (read_address) begin
        int kind;
        kind = read_class(araddr);
        if (kind >= 0) begin
          id_class[arid] = kind;
          held[kind]++;
          if (held[kind] > held_peak[kind]) held_peak[kind] = held[kind];
          if (held[kind] > quota[kind])
            tb_error($sformatf("%s holds %0d read IDs at cycle %0d, RD_QUOTA allows %0d",
                               kind == ClassWalk ? "walk" : "fetch", held[kind], cycles,
                               quota[kind]));
        end
      end
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
          paddr == RdQuotaOffset) begin
        quota[ClassWalk]  = quota_of(pwdata[QuotaWidth-1:0]);
        quota[ClassFetch] = quota_of(pwdata[8+:QuotaWidth]);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // First read address handshake within an armed range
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
    if (read_armed && !read_hit && read_address && araddr >= read_low && araddr <= read_high) begin
      read_hit <= 1'b1;
      read_hit_address <= araddr;
      read_hit_cycle <= cycles;
    end
  end

  task automatic await_read(input logic [AddrWidth-1:0] low, logic [AddrWidth-1:0] high,
                            input longint unsigned delay, longint unsigned timeout,
                            output bit seen);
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
  endtask

  // Address of the next read beat of each ID and of the write burst whose response is due
  // next, updated with nonblocking assignments so that a task woken by the clock edge reads
  // the values of the cycle that the edge ends
  localparam int unsigned ResponseDepth = 256;
  logic [AddrWidth-1:0] next_read_beat[ReadIds];
  logic [AddrWidth-1:0] response_address[ResponseDepth];
  int unsigned write_addresses_taken;
  int unsigned write_responses_taken;

  initial begin
    write_addresses_taken = 0;
    write_responses_taken = 0;
  end

  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      write_addresses_taken <= 0;
      write_responses_taken <= 0;
    end else begin
      // Step the beat address before taking a new one, so an ID reused in the cycle of its
      // last beat starts at its new address
      if (read_beat) next_read_beat[rid] <= next_read_beat[rid] + AddrWidth'(BeatBytes);
      if (read_address) next_read_beat[arid] <= araddr;
      if (write_address) begin
        response_address[write_addresses_taken%ResponseDepth] <= awaddr;
        write_addresses_taken <= write_addresses_taken + 1;
      end
      if (write_response) write_responses_taken <= write_responses_taken + 1;
    end
  end

  // Write ABORT with its access phase exactly offset cycles after the cycle in which the
  // first error response at the ports is transferred. The response must be of the given
  // kind, a read beat or a write response, and its beat or burst must start in low to high.
  task automatic abort_after_error(input bit write, input logic [AddrWidth-1:0] low,
                                   input logic [AddrWidth-1:0] high,
                                   input longint unsigned offset, input longint unsigned timeout);
    longint unsigned start;
    longint unsigned response_cycle;
    longint unsigned access_cycle;
    logic [AddrWidth-1:0] address;
    logic access_ready;
    logic access_error;
    bit read_error;
    bit write_error;
    start = cycles;
    read_error = 1'b0;
    write_error = 1'b0;

    // Sample the response handshakes at each edge
    while (!read_error && !write_error && cycles - start < timeout) begin
      @(posedge clk);
      read_error  = read_beat && rresp[1] === 1'b1;
      write_error = write_response && bresp[1] === 1'b1;
    end
    if (!read_error && !write_error) begin
      script_error($sformatf("abort_after_error: no error response in %0d cycles", timeout));
      return;
    end
    response_cycle = cycles;
    if (write ? !write_error : !read_error) begin
      script_error($sformatf("abort_after_error: the first error response at cycle %0d is a %s",
                             response_cycle, write_error ? "write response" : "read beat"));
      return;
    end
    address = write ? response_address[write_responses_taken%ResponseDepth] :
        next_read_beat[rid];
    if (address < low || address > high) begin
      script_error($sformatf(
                   "abort_after_error: the first error response at cycle %0d is for 0x%010h, outside 0x%010h to 0x%010h",
                   response_cycle, address, low, high));
      return;
    end

    // Drive the setup phase in the cycle before the access phase
    repeat (int'(offset) - 2) @(posedge clk);
    exact_paddr   <= CtrlOffset;
    exact_pwdata  <= CtrlEnableAbort;
    exact_psel    <= 1'b1;
    exact_penable <= 1'b0;
    exact_active  <= 1'b1;
    @(posedge clk);
    exact_penable <= 1'b1;
    @(posedge clk);
    access_cycle = cycles;
    access_ready = pready;
    access_error = pslverr;
    exact_psel <= 1'b0;
    exact_penable <= 1'b0;
    exact_active <= 1'b0;

    if (access_ready !== 1'b1 || access_error !== 1'b0)
      script_error($sformatf("abort_after_error: ABORT access at cycle %0d got pready %b pslverr %b",
                             access_cycle, access_ready, access_error));
    else if (access_cycle != response_cycle + offset)
      script_error($sformatf("abort_after_error: ABORT access at cycle %0d, wanted %0d",
                             access_cycle, response_cycle + offset));
    else
      $display("TB %s error response for 0x%010h at cycle %0d, ABORT access phase at cycle %0d (t + %0d)",
               write ? "write" : "read", address, response_cycle, access_cycle, offset);

    // Report where the status record falls relative to the ABORT
    exact_access_cycle = access_cycle;
    exact_descriptor = batch_descriptor;
    exact_written = 1'b1;
    @(posedge clk);
    if (status_address == exact_descriptor + StatusBeatOffset && status_cycle <= access_cycle)
      $display("TB status record presented at cycle %0d, %0d cycles before the ABORT access phase",
               status_cycle, access_cycle - status_cycle);
  endtask

  // New addresses after an error response or an ABORT write. Only the status record may
  // follow: an error response stops new addresses after its own cycle, and an ABORT write
  // after the cycle that follows its access phase.
  bit quiet_armed;
  bit quiet_started;
  logic [AddrWidth-1:0] quiet_status;
  longint unsigned quiet_from;
  int unsigned quiet_violations;
  logic stop_seen;
  logic abort_written;
  logic abort_written_q;

  initial begin
    quiet_armed = 1'b0;
    quiet_started = 1'b0;
    quiet_violations = 0;
    abort_written_q = 1'b0;
  end

  assign abort_written = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 &&
      pwrite === 1'b1 && paddr == CtrlOffset && pwdata[AbortBit] === 1'b1;
  assign stop_seen = (read_beat && rresp[1] === 1'b1) || (write_response && bresp[1] === 1'b1) ||
      abort_written_q;

  always @(posedge clk) begin
    abort_written_q <= abort_written;
    if (quiet_armed && !quiet_started && stop_seen) begin
      quiet_started <= 1'b1;
      quiet_from <= cycles;
    end
    if (quiet_armed && quiet_started) begin
      if (ar_new) begin
        quiet_violations <= quiet_violations + 1;
        $display("TB read 0x%010h issued at cycle %0d, after the batch stopped at cycle %0d",
                 araddr, cycles, quiet_from);
      end
      if (aw_new && awaddr != quiet_status) begin
        quiet_violations <= quiet_violations + 1;
        $display("TB write 0x%010h issued at cycle %0d, after the batch stopped at cycle %0d",
                 awaddr, cycles, quiet_from);
      end
    end
  end

  // Reads of a batch's drain, from its first error response to its status record's response
  bit drain_armed;
  bit drain_started;
  bit drain_record_issued;
  bit drain_closed;
  bit drain_read_inside;
  logic [AddrWidth-1:0] drain_descriptor;
  logic [15:0] drain_head;
  longint unsigned drain_error_cycle;
  longint unsigned drain_closed_cycle;
  longint unsigned drain_first_error_shown;
  int unsigned drain_reads_checked;
  int unsigned drain_reads_open;

  initial drain_armed = 1'b0;

  function automatic string register_name(logic [ApbAddrWidth-1:0] offset);
    case (offset)
      StatusOffset: return "STATUS";
      IrqStatusOffset: return "IRQ_STATUS";
      RingHeadOffset: return "RING_HEAD";
      ErrCodeOffset: return "ERR_CODE";
      default: return $sformatf("0x%03h", offset);
    endcase
  endfunction

  // Value of a drain read that shows the batch's end too early, or an empty string
  function automatic string early_end(logic [ApbAddrWidth-1:0] offset,
                                      logic [ApbDataWidth-1:0] data, logic [15:0] head);
    case (offset)
      StatusOffset:
      if (data[ErrorBit] !== 1'b0 || data[BusyBit] !== 1'b1) return "ERROR set or BUSY clear";
      ErrCodeOffset: if (data !== '0) return "nonzero";
      RingHeadOffset:
      if (data !== ApbDataWidth'(head)) return $sformatf("advanced from %0d", head);
      IrqStatusOffset: if (data[ErrorBit] !== 1'b0) return "ERROR set";
      default: return "";
    endcase
    return "";
  endfunction

  // The drain state changes in place within the cycle, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      drain_armed = 1'b0;
    end else begin
      bit register_read;
      bit draining;
      string early;

      // The drain of the armed batch, closed by the status record's response once no write
      // is left open after this cycle
      if (drain_armed && !drain_started &&
          ((read_beat && rresp[1] === 1'b1) || (write_response && bresp[1] === 1'b1))) begin
        drain_started = 1'b1;
        drain_error_cycle = cycles;
      end
      if (drain_started && write_address && awaddr == drain_descriptor + StatusBeatOffset)
        drain_record_issued = 1'b1;
      if (drain_record_issued && !drain_closed && write_response && writes_open_now == 0) begin
        drain_closed = 1'b1;
        drain_closed_cycle = cycles;
      end
      draining = drain_started && !drain_closed;

      // Setup phase, then the access phase that completes the read
      register_read = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b0;
      if (psel === 1'b1 && penable !== 1'b1) drain_read_inside = draining;
      else if (psel === 1'b1) drain_read_inside = drain_read_inside || draining;

      // Every register of the rotation while the armed batch drains
      if (register_read && drain_armed) begin
        if (drain_started && drain_first_error_shown == 0 && paddr == StatusOffset &&
            prdata[ErrorBit] === 1'b1)
          drain_first_error_shown = cycles;
        if (drain_read_inside) begin
          drain_reads_checked++;
          if (reads_open_now != 0 || writes_open_now != 0 || setup_reads_open != 0 ||
              setup_writes_open != 0)
            drain_reads_open++;
          early = early_end(paddr, prdata, drain_head);
          if (early != "")
            tb_error($sformatf(
                     "%s read 0x%08h at cycle %0d, %s, before the drain ended (%0d read and %0d write bursts open, %0d and %0d in its setup phase%s)",
                     register_name(paddr), prdata, cycles, early, reads_open_now,
                     writes_open_now, setup_reads_open, setup_writes_open,
                     drain_record_issued ? "" : ", no status record yet"));
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Read STATUS, ERR_CODE, RING_HEAD and IRQ_STATUS back to back from the batch's first
  // error response until STATUS reads BUSY clear. The monitor above checks every read
  // taken before the status record's response; RING_HEAD must still read head then.
  task automatic drain_reads(input logic [AddrWidth-1:0] descriptor, input logic [15:0] head,
                             input longint unsigned timeout);
    logic [ApbAddrWidth-1:0] rotation[4];
    logic [ApbDataWidth-1:0] data;
    longint unsigned start;
    longint unsigned first_read;
    int unsigned reads;
    bit error_seen;
    bit idle;
    rotation = '{StatusOffset, ErrCodeOffset, RingHeadOffset, IrqStatusOffset};
    drain_descriptor = descriptor;
    drain_head = head;
    drain_started = 1'b0;
    drain_record_issued = 1'b0;
    drain_closed = 1'b0;
    drain_read_inside = 1'b0;
    drain_first_error_shown = 0;
    drain_reads_checked = 0;
    drain_reads_open = 0;
    drain_armed = 1'b1;

    // Sample the response handshakes at each edge
    start = cycles;
    error_seen = 1'b0;
    while (!error_seen && cycles - start < timeout) begin
      @(posedge clk);
      error_seen = (read_beat && rresp[1] === 1'b1) || (write_response && bresp[1] === 1'b1);
    end
    if (!error_seen) begin
      script_error($sformatf("drain_reads: no error response in %0d cycles", timeout));
      drain_armed = 1'b0;
      return;
    end

    // The rotation, each setup phase right after the previous access phase
    first_read = cycles + 1;
    reads = 0;
    idle = 1'b0;
    while (!idle && cycles - start < timeout) begin
      u_apb.read_at_edge(rotation[reads%4], data);
      idle = rotation[reads%4] == StatusOffset && data[BusyBit] === 1'b0;
      reads++;
    end
    @(posedge clk);
    drain_armed = 1'b0;

    if (!idle) script_error($sformatf("drain_reads: STATUS still BUSY after %0d cycles", timeout));
    else if (!drain_closed)
      script_error($sformatf("drain_reads: STATUS reads BUSY clear with no status record response of 0x%010h",
                             descriptor));
    else if (drain_reads_checked == 0)
      script_error("drain_reads: no read fell between the error response and the status record's response");
    $display("TB drain reads: error response at cycle %0d, %0d reads from cycle %0d, %0d of them before the status record's response at cycle %0d (%0d with bursts open), STATUS first shows ERROR at cycle %0d",
             drain_error_cycle, reads, first_read, drain_reads_checked, drain_closed_cycle,
             drain_reads_open, drain_first_error_shown);
  endtask

  // Poll STATUS back to back until it shows ERROR, write CLEAR_ERROR in the next transfer
  // and read STATUS in the one after. The injections are dropped at the poll's last read,
  // so the batches behind run clean.
  task automatic clear_on_error(input longint unsigned timeout);
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] shown;
    longint unsigned start;
    longint unsigned shown_cycle;
    longint unsigned write_cycle;
    int unsigned polls;
    start = cycles;
    u_apb.read(StatusOffset, data);
    polls = 1;
    while (data[ErrorBit] !== 1'b1 && cycles - start < timeout) begin
      u_apb.read_at_edge(StatusOffset, data);
      polls++;
    end
    if (data[ErrorBit] !== 1'b1) begin
      script_error($sformatf("clear_on_error: STATUS 0x%08h, no ERROR in %0d cycles", data,
                             timeout));
      return;
    end
    shown = data;
    shown_cycle = cycles;
    end_quiet("clear_on_error");
    u_mem.clear_injections();
    beat_fault_armed = 1'b0;

    // Clear in the next transfer, then read STATUS in the one after
    u_apb.write_at_edge(CtrlOffset, CtrlEnableClearError);
    write_cycle = cycles;
    u_apb.read_at_edge(StatusOffset, data);
    if (write_cycle - shown_cycle != 2 || cycles - write_cycle != 2)
      script_error($sformatf("clear_on_error: transfers ended at cycles %0d, %0d and %0d, not back to back",
                             shown_cycle, write_cycle, cycles));
    else if (data[ErrorBit] !== 1'b0)
      script_error($sformatf("clear_on_error: STATUS 0x%08h after CLEAR_ERROR at cycle %0d, read 0x%08h at cycle %0d",
                             shown, write_cycle, data, cycles));
    else
      $display("TB STATUS 0x%08h at cycle %0d after %0d polls, CLEAR_ERROR at cycle %0d, STATUS 0x%08h at cycle %0d",
               shown, shown_cycle, polls, write_cycle, data, cycles);
  endtask

  // End the watch for new addresses after a stop and report it
  function automatic void end_quiet(string command);
    if (!quiet_started)
      script_error($sformatf("%s: the batch never stopped on an error response or abort", command));
    else if (quiet_violations != 0)
      script_error($sformatf("%0d new addresses issued after the batch stopped at cycle %0d",
                             quiet_violations, quiet_from));
    else $display("TB no new address after the stop at cycle %0d", quiet_from);
    quiet_armed   = 1'b0;
    quiet_started = 1'b0;
  endfunction

  // Allow the outcomes that a file lists for the line of the beat fault, one address and
  // ERR_CODE word a line
  task automatic allow_beat_fault(input string path, output bit ok);
    int handle;
    int line_number;
    int allowed;
    string text;
    ok = 1'b0;
    if (!beat_fault_fired) begin
      script_error($sformatf("allow_beat_fault: read beat %0d of the batch was never answered",
                             beat_fault_number));
      return;
    end
    handle = $fopen(path, "r");
    if (handle == 0) begin
      script_error($sformatf("allow_beat_fault: cannot open %s", path));
      return;
    end
    line_number = 0;
    allowed = 0;
    forever begin
      logic [63:0] address;
      logic [63:0] word;
      string words[$];
      if (!read_line(handle, text)) break;
      line_number++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_hex(words[0], address) || !parse_hex(words[1], word)) begin
        script_error($sformatf("%s:%0d: bad line", path, line_number));
        $fclose(handle);
        return;
      end
      if (AddrWidth'(address) == beat_fault_address) begin
        allowed_codes.push_back(ApbDataWidth'(word));
        allowed_addresses.push_back(beat_fault_address);
        allowed++;
      end
    end
    $fclose(handle);
    if (allowed == 0) begin
      script_error($sformatf("allow_beat_fault: read beat %0d, 0x%010h, is no line that the model reads",
                             beat_fault_number, beat_fault_address));
      return;
    end
    $display("TB read beat %0d at 0x%010h allows %0d outcomes", beat_fault_number,
             beat_fault_address, allowed);
    ok = 1'b1;
  endtask

  // Reset pulse, returning in time for an access in the first cycle after reset
  task automatic pulse_reset(int unsigned length);
    @(posedge clk);
    rst_ni <= 1'b0;
    repeat (length) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    restart_counts();
    quiet_armed   = 1'b0;
    quiet_started = 1'b0;
    beat_writes.delete();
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

  // 32-bit word of the memory image
  function automatic logic [31:0] memory_word(logic [AddrWidth-1:0] address);
    tb_beat_t beat;
    beat = u_mem.memory.read_beat(longint'(address) >> 6);
    return beat[8*int'(address[5:0])+:32];
  endfunction

  // Error outcomes the case allows for the next check: ERR_CODE word and address
  logic [ApbDataWidth-1:0] allowed_codes[$];
  logic [AddrWidth-1:0] allowed_addresses[$];

  // Error registers against the allowed outcomes, and the status record against them
  task automatic check_error(input logic [15:0] index, input logic [AddrWidth-1:0] descriptor,
                             input bit status_written);
    logic [ApbDataWidth-1:0] code;
    logic [ApbDataWidth-1:0] address_low;
    logic [ApbDataWidth-1:0] address_high;
    logic [ApbDataWidth-1:0] ring_index;
    logic [AddrWidth-1:0] address;
    logic [31:0] expected_word;
    bit allowed;
    u_apb.read(ErrCodeOffset, code);
    u_apb.read(ErrAddrLowOffset, address_low);
    u_apb.read(ErrAddrHighOffset, address_high);
    u_apb.read(ErrIndexOffset, ring_index);
    address = {address_high[7:0], address_low};
    allowed = 1'b0;
    foreach (allowed_codes[i]) begin
      if (code === allowed_codes[i] && address === allowed_addresses[i]) allowed = 1'b1;
    end
    if (!allowed) begin
      string choices;
      choices = "";
      foreach (allowed_codes[i])
        choices = {choices, $sformatf(" 0x%04h@0x%010h", allowed_codes[i], allowed_addresses[i])};
      tb_error($sformatf("ERR_CODE 0x%08h ERR_ADDR 0x%010h, allowed:%s", code, address, choices));
    end else begin
      $display("TB error registers 0x%04h at 0x%010h, one of %0d allowed outcomes", code, address,
               allowed_codes.size());
    end
    if (ring_index[15:0] !== index)
      tb_error($sformatf("ERR_INDEX %0d, expected %0d", ring_index[15:0], index));
    if (status_written) begin
      expected_word = {1'b1, 7'd0, address[39:32], code[15:0]};
      if (memory_word(descriptor + AddrWidth'(StatusBeatOffset) + AddrWidth'(StatusWordByte)) !==
          expected_word ||
          memory_word(descriptor + AddrWidth'(StatusBeatOffset) + AddrWidth'(StatusWordByte + 4)) !==
          address[31:0])
        tb_error($sformatf("status record at 0x%010h does not match the error registers",
                           descriptor));
    end
    allowed_codes.delete();
    allowed_addresses.delete();
  endtask

  function automatic string counter_name(logic [ApbAddrWidth-1:0] offset);
    case (offset)
      12'h100: return "CYCLES";
      12'h104: return "SPAN_CYCLES";
      12'h108: return "ID_USE";
      12'h10C: return "SPAN_LOOKUPS";
      12'h110: return "LIMIT_USE";
      12'h114: return "LOOKUPS";
      12'h118: return "RD_BYTES_DESC";
      12'h11C: return "RD_BYTES_WALK";
      12'h120: return "RD_BYTES_FETCH";
      12'h124: return "WR_BYTES";
      12'h128: return "BATCHES";
      12'h12C: return "LOCAL_IDS_0";
      12'h130: return "LOCAL_IDS_1";
      12'h134: return "LOCAL_IDS_2";
      12'h138: return "LOCAL_IDS_3";
      12'h13C: return "EDGES_1";
      12'h140: return "EDGES_2";
      12'h144: return "EDGES_3";
      12'h148: return "SWEEP_CYCLES";
      12'h14C: return "STASH_INSERTS";
      default: return $sformatf("0x%03h", offset);
    endcase
  endfunction

  // Counters against the testbench's own counts since the last reset or clear
  task automatic check_counters(input bit complete, input string label);
    logic [ApbDataWidth-1:0] value[LastCounter/4+1];
    longint unsigned read_total;
    longint unsigned limit_low;
    longint unsigned limit_high;
    for (int offset = int'(CyclesOffset); offset <= int'(LastCounter); offset += 4)
      u_apb.read(ApbAddrWidth'(offset), value[offset/4]);

    if (value[SpanCyclesOffset/4] != 32'(span_cycles))
      tb_error($sformatf("SPAN_CYCLES %0d, testbench %0d", value[SpanCyclesOffset/4], span_cycles));
    if (value[IdUseOffset/4] != 32'(id_use))
      tb_error($sformatf("ID_USE %0d, testbench %0d", value[IdUseOffset/4], id_use));
    if (value[RdBytesDescOffset/4] != 32'(64 * class_beats[ClassDescriptor]))
      tb_error($sformatf("RD_BYTES_DESC %0d, testbench %0d beats", value[RdBytesDescOffset/4],
                         class_beats[ClassDescriptor]));
    if (value[RdBytesWalkOffset/4] != 32'(64 * class_beats[ClassWalk]))
      tb_error($sformatf("RD_BYTES_WALK %0d, testbench %0d beats", value[RdBytesWalkOffset/4],
                         class_beats[ClassWalk]));
    if (value[RdBytesFetchOffset/4] != 32'(64 * class_beats[ClassFetch]))
      tb_error($sformatf("RD_BYTES_FETCH %0d, testbench %0d beats", value[RdBytesFetchOffset/4],
                         class_beats[ClassFetch]));
    if (value[WrBytesOffset/4] != 32'(64 * written_beats))
      tb_error($sformatf("WR_BYTES %0d, testbench %0d beats", value[WrBytesOffset/4],
                         written_beats));
    if (complete && value[LookupsOffset/4] != 32'(written_lookup_bytes / 4))
      tb_error($sformatf("LOOKUPS %0d, testbench %0d entries written to the seed maps and columns",
                         value[LookupsOffset/4], written_lookup_bytes / 4));

    // Bounds where the ports show only part of the event
    if (value[SpanLookupsOffset/4] > value[SpanCyclesOffset/4] ||
        value[SpanLookupsOffset/4] > value[LookupsOffset/4])
      tb_error($sformatf("SPAN_LOOKUPS %0d above SPAN_CYCLES %0d or LOOKUPS %0d",
                         value[SpanLookupsOffset/4], value[SpanCyclesOffset/4],
                         value[LookupsOffset/4]));
    limit_low = longint'(value[IdUseOffset/4]);
    if (64 * longint'(value[SpanLookupsOffset/4]) > limit_low)
      limit_low = 64 * longint'(value[SpanLookupsOffset/4]);
    limit_high = longint'(value[IdUseOffset/4]) + 64 * longint'(value[SpanLookupsOffset/4]);
    if (longint'(value[LimitUseOffset/4]) < limit_low ||
        longint'(value[LimitUseOffset/4]) > limit_high)
      tb_error($sformatf("LIMIT_USE %0d outside %0d to %0d from ID_USE and SPAN_LOOKUPS",
                         value[LimitUseOffset/4], limit_low, limit_high));
    if (longint'(value[CyclesOffset/4]) < batch_cycle_sum ||
        longint'(value[CyclesOffset/4]) > cycles - base_cycles)
      tb_error($sformatf("CYCLES %0d outside %0d (batch cycles) to %0d (elapsed)",
                         value[CyclesOffset/4], batch_cycle_sum, cycles - base_cycles));
    read_total = 0;
    foreach (class_beats[i]) read_total += class_beats[i];
    $display("TB counters match the ports: %0d read beats, %0d write beats, span %0d, ID use %0d%s",
             read_total, written_beats, span_cycles, id_use,
             complete ? $sformatf(", %0d lookups", written_lookup_bytes / 4) : "");

    // Counters of the batch for the figures
    for (int offset = int'(CyclesOffset); offset <= int'(LastCounter); offset += 4)
      $display("PERF %s.%s %0d", label, counter_name(ApbAddrWidth'(offset)), value[offset/4]);
  endtask

  // Counts of a stopped batch against the data that crossed the W channel. A written
  // column or seed map entry was looked up, and WR_BYTES counts the beats transferred.
  task automatic check_stop_counts(input logic [AddrWidth-1:0] descriptor);
    logic [ApbDataWidth-1:0] lookups;
    logic [ApbDataWidth-1:0] written;
    logic [ApbDataWidth-1:0] local_ids[Hops+1];
    logic [ApbDataWidth-1:0] edges[Hops+1];
    logic [31:0] record_vertices[2];
    logic [31:0] record_edges[Hops+1];
    logic [AddrWidth-1:0] record;
    record = descriptor + StatusBeatOffset;
    u_apb.read(LookupsOffset, lookups);
    u_apb.read(WrBytesOffset, written);
    for (int h = 0; h <= Hops; h++) u_apb.read(LocalIdsOffset + ApbAddrWidth'(4 * h), local_ids[h]);
    edges[0] = '0;
    for (int h = 1; h <= Hops; h++) u_apb.read(EdgesOffset + ApbAddrWidth'(4 * (h - 1)), edges[h]);
    for (int i = 0; i < 2; i++) begin
      int unsigned word_byte;
      word_byte = VertexCountWordByte + 4 * i;
      record_vertices[i] = memory_word(record + AddrWidth'(word_byte));
    end
    record_edges[0] = '0;
    for (int h = 1; h <= Hops; h++) begin
      int unsigned word_byte;
      word_byte = EdgeCountWordByte + 4 * (h - 1);
      record_edges[h] = memory_word(record + AddrWidth'(word_byte));
    end

    $display("TB stopped batch 0x%010h record: n %0d %0d %0d %0d, edges %0d %0d %0d", descriptor,
             record_vertices[0][15:0], record_vertices[0][31:16], record_vertices[1][15:0],
             record_vertices[1][31:16], record_edges[1], record_edges[2], record_edges[3]);
    $display("TB stopped batch 0x%010h counters: LOCAL_IDS %0d %0d %0d %0d, EDGES %0d %0d %0d, LOOKUPS %0d, WR_BYTES %0d",
             descriptor, local_ids[0], local_ids[1], local_ids[2], local_ids[3], edges[1], edges[2],
             edges[3], lookups, written);
    $display("TB stopped batch 0x%010h ports: %0d beats written, %0d seed map and column entries written",
             descriptor, written_beats, written_lookup_bytes / 4);
    if (written != 32'(64 * written_beats))
      tb_error($sformatf("WR_BYTES %0d after the stop, %0d beats crossed the W channel", written,
                         written_beats));
    if (longint'(lookups) < written_lookup_bytes / 4)
      tb_error($sformatf("LOOKUPS %0d below the %0d seed map and column entries written", lookups,
                         written_lookup_bytes / 4));
  endtask

  // Script state
  string script_folder;
  string script_lines[$];
  int unsigned line_number;

  function automatic void script_error(string message);
    tb_error($sformatf("script line %0d: %s", line_number, message));
  endfunction

  // Argument kinds of each command: d decimal, h hex, s word
  function automatic bit command_format(input string name, output string format);
    case (name)
      "seed", "axi_reorder", "wait_irq", "wait", "reset", "irq_level", "irq_rises": format = "d";
      "batches", "fetches": format = "d";
      "axi_rd_latency", "axi_wr_latency": format = "dd";
      "axi_stall": format = "ddddd";
      "load", "check": format = "s";
      "inject_rd", "inject_wr", "apb_read", "read_range": format = "hhh";
      "apb_write", "write_range", "lookup_range", "ring_range", "allow_error": format = "hh";
      "apb_nonzero": format = "hh";
      "apb_write_read": format = "hhhhh";
      "poll": format = "hhhd";
      "abort_after_read": format = "hhdd";
      "abort_after_error": format = "shhdd";
      "reset_after_read": format = "hhddd";
      "quiet_arm", "stop_counts": format = "h";
      "inject_rd_beat": format = "hdd";
      "allow_beat_fault": format = "s";
      "drain_reads": format = "hhd";
      "clear_on_error": format = "d";
      "check_error": format = "hhd";
      "counters": format = "ds";
      "batch_cycles": format = "sh";
      "clear_inject", "clear_ranges", "quiet_check", "end": format = "";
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
    range_t range;
    bit matched;
    int result;
    done = 1'b0;
    bad  = 1'b1;
    if (!parse_arguments(words, number)) return;
    offset = ApbAddrWidth'(number[1]);
    expected = ApbDataWidth'(number[2]);
    mask = ApbDataWidth'(number[3]);
    range.low = AddrWidth'(number[1]);
    range.high = AddrWidth'(number[2]);
    range.kind = int'(number[3]);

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

      "check": begin
        u_mem.compare(join_path(script_folder, words[1]), result);
        if (result < 0) return;
        if (result > 0) script_error($sformatf("check %s: %0d mismatches", words[1], result));
        else $display("TB check %s matched", words[1]);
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

      "clear_inject": begin
        u_mem.clear_injections();
        beat_fault_armed = 1'b0;
      end

      "read_range", "write_range", "lookup_range", "ring_range": begin
        if (number[1] >= number[2]) begin
          script_error($sformatf("%s needs LO < HI", words[0]));
          return;
        end
        if (words[0] == "read_range") begin
          if (number[3] >= 64'(Classes)) begin
            script_error("read_range class must be 0 (descriptor), 1 (walk) or 2 (fetch)");
            return;
          end
          read_ranges.push_back(range);
        end else if (words[0] == "write_range") begin
          write_ranges.push_back(range);
        end else if (words[0] == "lookup_range") begin
          lookup_ranges.push_back(range);
        end else begin
          ring_low  = range.low;
          ring_high = range.high;
          range.kind = ClassDescriptor;
          read_ranges.push_back(range);
        end
      end

      "clear_ranges": begin
        read_ranges.delete();
        write_ranges.delete();
        lookup_ranges.delete();
      end

      "apb_write": begin
        u_apb.write(offset, expected);
        if (offset == CtrlOffset && expected[ClearCountersBit]) restart_counts();
      end

      "apb_read": begin
        u_apb.read(offset, data);
        if ((data & mask) !== (expected & mask))
          script_error($sformatf(
                       "apb_read 0x%03h: read 0x%08h, expected 0x%08h under mask 0x%08h",
                       offset,
                       data,
                       expected,
                       mask
                       ));
      end

      "apb_nonzero": begin
        u_apb.read(offset, data);
        if ($isunknown(data & expected) || (data & expected) == '0)
          script_error(
              $sformatf(
              "apb_nonzero 0x%03h: read 0x%08h, zero under mask 0x%08h", offset, data, expected));
        else $display("TB 0x%03h reads 0x%08h, nonzero", offset, data);
      end

      "apb_write_read": begin
        logic [ApbAddrWidth-1:0] read_offset;
        logic [ApbDataWidth-1:0] read_expected;
        logic [ApbDataWidth-1:0] read_mask;
        longint unsigned write_end;
        read_offset = ApbAddrWidth'(number[3]);
        read_expected = ApbDataWidth'(number[4]);
        read_mask = ApbDataWidth'(number[5]);
        u_apb.write(offset, expected);
        if (offset == CtrlOffset && expected[ClearCountersBit]) restart_counts();
        write_end = cycles;

        // Read in the transfer right after the write, with no idle cycle between
        u_apb.read_at_edge(read_offset, data);
        if (cycles - write_end != 2)
          script_error(
              $sformatf(
              "apb_write_read: the read ended %0d cycles after the write", cycles - write_end));
        else if ((data & read_mask) !== (read_expected & read_mask))
          script_error($sformatf(
                       "apb_write_read 0x%03h 0x%08h: next read of 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h",
                       offset,
                       expected,
                       read_offset,
                       data,
                       read_expected,
                       read_mask
                       ));
        else
          $display(
              "TB write 0x%03h 0x%08h, then read 0x%03h 0x%08h in the next transfer",
              offset,
              expected,
              read_offset,
              data
          );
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

      "irq_rises": begin
        if (irq_rises != int'(number[1]))
          script_error($sformatf("irq_o rose %0d times, expected %0d", irq_rises, number[1]));
        else $display("TB irq_o rose %0d times", irq_rises);
      end

      "reset": begin
        if (number[1] == 0 || number[1] > 64'(MaxLatency)) begin
          script_error("reset takes 1 to 1000000 cycles");
          return;
        end
        pulse_reset(int'(number[1]));
      end

      "abort_after_read", "reset_after_read": begin
        if (number[1] > number[2] || number[3] > 64'(MaxLatency) || number[4] == 0) begin
          script_error($sformatf("%s needs LO <= HI, a delay up to 1000000 and a nonzero count",
                                 words[0]));
          return;
        end
        if (words[0] == "abort_after_read") begin
          await_read(AddrWidth'(number[1]), AddrWidth'(number[2]), number[3], number[4], matched);
        end else begin
          if (number[5] == 0) begin
            script_error("reset_after_read needs a time-out");
            return;
          end
          await_read(AddrWidth'(number[1]), AddrWidth'(number[2]), number[3], number[5], matched);
        end
        if (!matched) begin
          script_error($sformatf("%s: no read in 0x%010h to 0x%010h in time", words[0], number[1],
                                 number[2]));
        end else if (words[0] == "abort_after_read") begin
          $display("TB read 0x%010h issued at cycle %0d, ABORT write starts at cycle %0d",
                   read_hit_address, read_hit_cycle, cycles);
          u_apb.write(CtrlOffset, CtrlEnableAbort);
        end else begin
          $display("TB read 0x%010h issued at cycle %0d, reset for %0d cycles at cycle %0d",
                   read_hit_address, read_hit_cycle, number[4], cycles);
          pulse_reset(int'(number[4]));
        end
      end

      "stop_counts": check_stop_counts(AddrWidth'(number[1]));

      "abort_after_error": begin
        if (words[1] != "rd" && words[1] != "wr") begin
          script_error("abort_after_error takes rd or wr");
          return;
        end
        if (number[2] > number[3] || number[4] < 2 || number[4] > 64'(MaxLatency) ||
            number[5] == 0) begin
          script_error("abort_after_error needs LO <= HI, an offset of 2 to 1000000 and a time-out");
          return;
        end
        abort_after_error(words[1] == "wr", AddrWidth'(number[2]), AddrWidth'(number[3]),
                          number[4], number[5]);
      end

      "quiet_arm": begin
        quiet_status = AddrWidth'(number[1]);
        quiet_violations = 0;
        quiet_started = 1'b0;
        quiet_armed = 1'b1;
      end

      "quiet_check": end_quiet("quiet_check");

      "inject_rd_beat": begin
        if (number[2] == 0 || number[3] < 2 || number[3] > 3) begin
          script_error("inject_rd_beat needs a beat number from 1 and a response of 2 or 3");
          return;
        end
        beat_fault_descriptor = AddrWidth'(number[1]);
        beat_fault_number = number[2];
        beat_fault_resp = number[3][1:0];
        beat_fault_count = 0;
        beat_fault_fired = 1'b0;
        beat_fault_armed = 1'b1;
      end

      "allow_beat_fault": begin
        allow_beat_fault(join_path(script_folder, words[1]), matched);
        if (!matched) return;
      end

      "drain_reads": drain_reads(AddrWidth'(number[1]), 16'(number[2]), number[3]);

      "clear_on_error": clear_on_error(number[1]);

      "allow_error": begin
        allowed_codes.push_back(ApbDataWidth'(number[1]));
        allowed_addresses.push_back(AddrWidth'(number[2]));
      end

      "check_error": begin
        if (allowed_codes.size() == 0) begin
          script_error("check_error without an allowed outcome");
          return;
        end
        if (number[3] > 1) begin
          script_error("check_error takes 0 or 1 for the status record");
          return;
        end
        check_error(16'(number[1]), AddrWidth'(number[2]), number[3][0]);
      end

      "batches", "fetches": begin
        result = int'(words[0] == "batches" ? batches_seen : fetches_seen);
        if (result != int'(number[1]))
          script_error($sformatf("%0d %s seen at the ports, expected %0d", result, words[0],
                                 number[1]));
        else $display("TB %0d %s seen at the ports", result, words[0]);
      end

      "counters": begin
        if (number[1] > 1) begin
          script_error("counters takes 0 or 1 for batches that all completed");
          return;
        end
        check_counters(number[1][0], words[2]);
      end

      "batch_cycles": begin
        longint unsigned key;
        logic [31:0] recorded;
        key = longint'(AddrWidth'(number[2]));
        recorded = memory_word(AddrWidth'(number[2]) + StatusBeatOffset + AddrWidth'(CyclesWordByte));
        if (!measured_cycles.exists(key)) begin
          script_error($sformatf("batch_cycles: no status record of 0x%010h seen", number[2]));
          return;
        end
        if (recorded != 32'(measured_cycles[key]))
          script_error($sformatf("status record of 0x%010h gives %0d cycles, the ports %0d",
                                 number[2], recorded, measured_cycles[key]));
        $display("PERF %s.BATCH_CYCLES %0d", words[1], recorded);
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
      $display("TB interrupt sets predicted %0d DONE and %0d ERROR, %0d IRQ_STATUS reads checked",
               irq_done_sets, irq_error_sets, irq_reads_checked);
      $display("TB read IDs held at most: walk %0d, fetch %0d", held_peak[ClassWalk],
               held_peak[ClassFetch]);
      $display("TB %0d reads of STATUS and the error registers, %0d showing an error, %0d with bursts open",
               error_reads, error_reads_shown, error_reads_open);
      $display("TB batches %0d, interrupts seen %0d, errors %0d", batches_seen, irq_rises,
               error_count);
      tb_finish();
    end
  end

endmodule
