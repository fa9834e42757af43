// System testbench

module gna_system_tb;

  import gna_pkg::AddrWidth;
  import gna_pkg::AxiIdWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::BeatBytes;
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;

  localparam longint unsigned DefaultMaxCycles = 4_000_000;
  localparam int unsigned StartupResetCycles = 8;
  localparam int unsigned MaxLatency = 1_000_000;
  localparam logic [ApbAddrWidth-1:0] CtrlOffset = 12'h004;
  localparam int unsigned ClearCountersBit = 3;
  localparam int unsigned Blocks = 2;
  localparam int unsigned SubgraphBlock = 0;
  localparam int unsigned GnnBlock = 1;

  // Register map, burst length and descriptor shape of each block
  localparam logic [ApbAddrWidth-1:0] LastCounter[Blocks] = '{12'h14C, 12'h13C};
  localparam int unsigned MaxBurstBeats[Blocks] = '{4, gna_pkg::MaxReqBeats};
  localparam logic [7:0] DescriptorLength[Blocks] = '{8'd1, 8'd3};
  localparam logic [AddrWidth-1:0] StatusBeatOffset[Blocks] = '{AddrWidth'('h40), AddrWidth'('hC0)};
  localparam int unsigned DescriptorAlignWidth[Blocks] = '{7, 8};

  logic clk;
  logic rst_ni;
  logic test_mode;

  // Clock
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // Ports of both blocks, index 0 the subgraph engine and 1 the GNN engine
  logic irq[Blocks];
  logic psel[Blocks];
  logic penable[Blocks];
  logic pwrite[Blocks];
  logic [ApbAddrWidth-1:0] paddr[Blocks];
  logic [ApbDataWidth-1:0] pwdata[Blocks];
  logic [3:0] pstrb[Blocks];
  logic [2:0] pprot[Blocks];
  logic pready[Blocks];
  logic [ApbDataWidth-1:0] prdata[Blocks];
  logic pslverr[Blocks];

  logic [AxiIdWidth-1:0] arid[Blocks];
  logic [AddrWidth-1:0] araddr[Blocks];
  logic [7:0] arlen[Blocks];
  logic [2:0] arsize[Blocks];
  logic [1:0] arburst[Blocks];
  logic [3:0] arcache[Blocks];
  logic [2:0] arprot[Blocks];
  logic arvalid[Blocks];
  logic arready[Blocks];
  logic [AxiIdWidth-1:0] rid[Blocks];
  logic [BeatWidth-1:0] rdata[Blocks];
  logic [1:0] rresp[Blocks];
  logic rlast[Blocks];
  logic rvalid[Blocks];
  logic rready[Blocks];
  logic [AxiIdWidth-1:0] awid[Blocks];
  logic [AddrWidth-1:0] awaddr[Blocks];
  logic [7:0] awlen[Blocks];
  logic [2:0] awsize[Blocks];
  logic [1:0] awburst[Blocks];
  logic [3:0] awcache[Blocks];
  logic [2:0] awprot[Blocks];
  logic awvalid[Blocks];
  logic awready[Blocks];
  logic [BeatWidth-1:0] wdata[Blocks];
  logic [BeatBytes-1:0] wstrb[Blocks];
  logic wlast[Blocks];
  logic wvalid[Blocks];
  logic wready[Blocks];
  logic [AxiIdWidth-1:0] bid[Blocks];
  logic [1:0] bresp[Blocks];
  logic bvalid[Blocks];
  logic bready[Blocks];

  gna_subgraph_top u_subgraph (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .test_mode_i    (test_mode),
      .irq_o          (irq[SubgraphBlock]),
      .psel_i         (psel[SubgraphBlock]),
      .penable_i      (penable[SubgraphBlock]),
      .pwrite_i       (pwrite[SubgraphBlock]),
      .paddr_i        (paddr[SubgraphBlock]),
      .pwdata_i       (pwdata[SubgraphBlock]),
      .pstrb_i        (pstrb[SubgraphBlock]),
      .pprot_i        (pprot[SubgraphBlock]),
      .pready_o       (pready[SubgraphBlock]),
      .prdata_o       (prdata[SubgraphBlock]),
      .pslverr_o      (pslverr[SubgraphBlock]),
      .m_axi_arid_o   (arid[SubgraphBlock]),
      .m_axi_araddr_o (araddr[SubgraphBlock]),
      .m_axi_arlen_o  (arlen[SubgraphBlock]),
      .m_axi_arsize_o (arsize[SubgraphBlock]),
      .m_axi_arburst_o(arburst[SubgraphBlock]),
      .m_axi_arcache_o(arcache[SubgraphBlock]),
      .m_axi_arprot_o (arprot[SubgraphBlock]),
      .m_axi_arvalid_o(arvalid[SubgraphBlock]),
      .m_axi_arready_i(arready[SubgraphBlock]),
      .m_axi_rid_i    (rid[SubgraphBlock]),
      .m_axi_rdata_i  (rdata[SubgraphBlock]),
      .m_axi_rresp_i  (rresp[SubgraphBlock]),
      .m_axi_rlast_i  (rlast[SubgraphBlock]),
      .m_axi_rvalid_i (rvalid[SubgraphBlock]),
      .m_axi_rready_o (rready[SubgraphBlock]),
      .m_axi_awid_o   (awid[SubgraphBlock]),
      .m_axi_awaddr_o (awaddr[SubgraphBlock]),
      .m_axi_awlen_o  (awlen[SubgraphBlock]),
      .m_axi_awsize_o (awsize[SubgraphBlock]),
      .m_axi_awburst_o(awburst[SubgraphBlock]),
      .m_axi_awcache_o(awcache[SubgraphBlock]),
      .m_axi_awprot_o (awprot[SubgraphBlock]),
      .m_axi_awvalid_o(awvalid[SubgraphBlock]),
      .m_axi_awready_i(awready[SubgraphBlock]),
      .m_axi_wdata_o  (wdata[SubgraphBlock]),
      .m_axi_wstrb_o  (wstrb[SubgraphBlock]),
      .m_axi_wlast_o  (wlast[SubgraphBlock]),
      .m_axi_wvalid_o (wvalid[SubgraphBlock]),
      .m_axi_wready_i (wready[SubgraphBlock]),
      .m_axi_bid_i    (bid[SubgraphBlock]),
      .m_axi_bresp_i  (bresp[SubgraphBlock]),
      .m_axi_bvalid_i (bvalid[SubgraphBlock]),
      .m_axi_bready_o (bready[SubgraphBlock])
  );

  gna_top u_gnn (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .test_mode_i    (test_mode),
      .irq_o          (irq[GnnBlock]),
      .psel_i         (psel[GnnBlock]),
      .penable_i      (penable[GnnBlock]),
      .pwrite_i       (pwrite[GnnBlock]),
      .paddr_i        (paddr[GnnBlock]),
      .pwdata_i       (pwdata[GnnBlock]),
      .pstrb_i        (pstrb[GnnBlock]),
      .pprot_i        (pprot[GnnBlock]),
      .pready_o       (pready[GnnBlock]),
      .prdata_o       (prdata[GnnBlock]),
      .pslverr_o      (pslverr[GnnBlock]),
      .m_axi_arid_o   (arid[GnnBlock]),
      .m_axi_araddr_o (araddr[GnnBlock]),
      .m_axi_arlen_o  (arlen[GnnBlock]),
      .m_axi_arsize_o (arsize[GnnBlock]),
      .m_axi_arburst_o(arburst[GnnBlock]),
      .m_axi_arcache_o(arcache[GnnBlock]),
      .m_axi_arprot_o (arprot[GnnBlock]),
      .m_axi_arvalid_o(arvalid[GnnBlock]),
      .m_axi_arready_i(arready[GnnBlock]),
      .m_axi_rid_i    (rid[GnnBlock]),
      .m_axi_rdata_i  (rdata[GnnBlock]),
      .m_axi_rresp_i  (rresp[GnnBlock]),
      .m_axi_rlast_i  (rlast[GnnBlock]),
      .m_axi_rvalid_i (rvalid[GnnBlock]),
      .m_axi_rready_o (rready[GnnBlock]),
      .m_axi_awid_o   (awid[GnnBlock]),
      .m_axi_awaddr_o (awaddr[GnnBlock]),
      .m_axi_awlen_o  (awlen[GnnBlock]),
      .m_axi_awsize_o (awsize[GnnBlock]),
      .m_axi_awburst_o(awburst[GnnBlock]),
      .m_axi_awcache_o(awcache[GnnBlock]),
      .m_axi_awprot_o (awprot[GnnBlock]),
      .m_axi_awvalid_o(awvalid[GnnBlock]),
      .m_axi_awready_i(awready[GnnBlock]),
      .m_axi_wdata_o  (wdata[GnnBlock]),
      .m_axi_wstrb_o  (wstrb[GnnBlock]),
      .m_axi_wlast_o  (wlast[GnnBlock]),
      .m_axi_wvalid_o (wvalid[GnnBlock]),
      .m_axi_wready_i (wready[GnnBlock]),
      .m_axi_bid_i    (bid[GnnBlock]),
      .m_axi_bresp_i  (bresp[GnnBlock]),
      .m_axi_bvalid_i (bvalid[GnnBlock]),
      .m_axi_bready_o (bready[GnnBlock])
  );

  // Interrupt monitor counts of each block
  int unsigned irq_rises[Blocks];
  int unsigned irq_done_sets[Blocks];
  int unsigned irq_error_sets[Blocks];
  int unsigned irq_reads_checked[Blocks];

  // Memory ports, checkers, hosts and interrupt monitors of each block
  for (genvar block = 0; block < Blocks; block++) begin : g_block
    gna_tb_axi_mem u_mem (
        .clk_i    (clk),
        .rst_ni   (rst_ni),
        .arid_i   (arid[block]),
        .araddr_i (araddr[block]),
        .arlen_i  (arlen[block]),
        .arvalid_i(arvalid[block]),
        .arready_o(arready[block]),
        .rid_o    (rid[block]),
        .rdata_o  (rdata[block]),
        .rresp_o  (rresp[block]),
        .rlast_o  (rlast[block]),
        .rvalid_o (rvalid[block]),
        .rready_i (rready[block]),
        .awid_i   (awid[block]),
        .awaddr_i (awaddr[block]),
        .awlen_i  (awlen[block]),
        .awvalid_i(awvalid[block]),
        .awready_o(awready[block]),
        .wdata_i  (wdata[block]),
        .wstrb_i  (wstrb[block]),
        .wvalid_i (wvalid[block]),
        .wready_o (wready[block]),
        .bid_o    (bid[block]),
        .bresp_o  (bresp[block]),
        .bvalid_o (bvalid[block]),
        .bready_i (bready[block])
    );

    gna_tb_axi_checker #(
        .MaxBurstBeats(MaxBurstBeats[block])
    ) u_axi_checker (
        .clk_i    (clk),
        .rst_ni   (rst_ni),
        .arid_i   (arid[block]),
        .araddr_i (araddr[block]),
        .arlen_i  (arlen[block]),
        .arsize_i (arsize[block]),
        .arburst_i(arburst[block]),
        .arcache_i(arcache[block]),
        .arprot_i (arprot[block]),
        .arvalid_i(arvalid[block]),
        .arready_i(arready[block]),
        .rid_i    (rid[block]),
        .rdata_i  (rdata[block]),
        .rresp_i  (rresp[block]),
        .rlast_i  (rlast[block]),
        .rvalid_i (rvalid[block]),
        .rready_i (rready[block]),
        .awid_i   (awid[block]),
        .awaddr_i (awaddr[block]),
        .awlen_i  (awlen[block]),
        .awsize_i (awsize[block]),
        .awburst_i(awburst[block]),
        .awcache_i(awcache[block]),
        .awprot_i (awprot[block]),
        .awvalid_i(awvalid[block]),
        .awready_i(awready[block]),
        .wdata_i  (wdata[block]),
        .wstrb_i  (wstrb[block]),
        .wlast_i  (wlast[block]),
        .wvalid_i (wvalid[block]),
        .wready_i (wready[block]),
        .bid_i    (bid[block]),
        .bresp_i  (bresp[block]),
        .bvalid_i (bvalid[block]),
        .bready_i (bready[block])
    );

    gna_tb_apb_host #(
        .LastCounter(LastCounter[block])
    ) u_apb (
        .clk_i    (clk),
        .psel_o   (psel[block]),
        .penable_o(penable[block]),
        .pwrite_o (pwrite[block]),
        .paddr_o  (paddr[block]),
        .pwdata_o (pwdata[block]),
        .pstrb_o  (pstrb[block]),
        .pprot_o  (pprot[block]),
        .pready_i (pready[block]),
        .prdata_i (prdata[block]),
        .pslverr_i(pslverr[block])
    );

    gna_tb_apb_checker u_apb_checker (
        .clk_i    (clk),
        .rst_ni   (rst_ni),
        .psel_i   (psel[block]),
        .penable_i(penable[block]),
        .pwrite_i (pwrite[block]),
        .paddr_i  (paddr[block]),
        .pwdata_i (pwdata[block]),
        .pready_i (pready[block]),
        .prdata_i (prdata[block]),
        .pslverr_i(pslverr[block])
    );
    gna_tb_irq_monitor #(
        .DescriptorLength(DescriptorLength[block]),
        .StatusBeatOffset(StatusBeatOffset[block]),
        .DescriptorAlignWidth(DescriptorAlignWidth[block])
    ) u_irq (
        .clk_i          (clk),
        .rst_ni         (rst_ni),
        .irq_i          (irq[block]),
        .psel_i         (psel[block]),
        .penable_i      (penable[block]),
        .pwrite_i       (pwrite[block]),
        .paddr_i        (paddr[block]),
        .pwdata_i       (pwdata[block]),
        .pready_i       (pready[block]),
        .prdata_i       (prdata[block]),
        .arid_i         (arid[block]),
        .araddr_i       (araddr[block]),
        .arlen_i        (arlen[block]),
        .arvalid_i      (arvalid[block]),
        .arready_i      (arready[block]),
        .rid_i          (rid[block]),
        .rresp_i        (rresp[block]),
        .rlast_i        (rlast[block]),
        .rvalid_i       (rvalid[block]),
        .rready_i       (rready[block]),
        .awaddr_i       (awaddr[block]),
        .awlen_i        (awlen[block]),
        .awvalid_i      (awvalid[block]),
        .awready_i      (awready[block]),
        .wdata_i        (wdata[block]),
        .wlast_i        (wlast[block]),
        .wvalid_i       (wvalid[block]),
        .wready_i       (wready[block]),
        .bresp_i        (bresp[block]),
        .bvalid_i       (bvalid[block]),
        .bready_i       (bready[block]),
        .rises_o        (irq_rises[block]),
        .done_sets_o    (irq_done_sets[block]),
        .error_sets_o   (irq_error_sets[block]),
        .reads_checked_o(irq_reads_checked[block])
    );
  end

  // One memory behind both ports. Each port keeps its own timing and queues, and the
  // subgraph port's array serves both once the script starts.
  gna_tb_memory memory;

  task automatic share_memory();
    memory = g_block[SubgraphBlock].u_mem.memory;
    g_block[GnnBlock].u_mem.memory = memory;
  endtask

  // Port counts of each block since its last counter clear
  longint unsigned cycles;
  longint unsigned read_busy[Blocks];
  longint unsigned read_beats[Blocks];
  longint unsigned write_beats[Blocks];
  longint unsigned base_cycles[Blocks];
  longint unsigned base_read_busy[Blocks];
  longint unsigned base_read_beats[Blocks];
  longint unsigned base_write_beats[Blocks];
  longint unsigned max_cycles;

  initial begin
    cycles = 0;
    foreach (read_busy[block]) begin
      read_busy[block]   = 0;
      read_beats[block]  = 0;
      write_beats[block] = 0;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    for (int block = 0; block < Blocks; block++) begin
      if (rvalid[block] === 1'b1 && rready[block] === 1'b1) begin
        read_busy[block]  <= read_busy[block] + 1;
        read_beats[block] <= read_beats[block] + 1;
      end
      if (wvalid[block] === 1'b1 && wready[block] === 1'b1)
        write_beats[block] <= write_beats[block] + 1;
    end
  end

  function automatic void restart_counts(int unsigned block);
    base_cycles[block] = cycles;
    base_read_busy[block] = read_busy[block];
    base_read_beats[block] = read_beats[block];
    base_write_beats[block] = write_beats[block];
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycles >= max_cycles && !finished) begin
      tb_error($sformatf("watchdog: no end after %0d cycles", max_cycles));
      tb_finish();
    end
  end

  // Host accesses to one block
  task automatic apb_write(int unsigned block, logic [ApbAddrWidth-1:0] offset,
                           logic [ApbDataWidth-1:0] data);
    if (block == SubgraphBlock) g_block[SubgraphBlock].u_apb.write(offset, data);
    else g_block[GnnBlock].u_apb.write(offset, data);
    if (offset == CtrlOffset && data[ClearCountersBit]) restart_counts(block);
  endtask

  task automatic apb_read(int unsigned block, logic [ApbAddrWidth-1:0] offset,
                          output logic [ApbDataWidth-1:0] data);
    if (block == SubgraphBlock) g_block[SubgraphBlock].u_apb.read(offset, data);
    else g_block[GnnBlock].u_apb.read(offset, data);
  endtask

  // Memory timing applies to both ports
  task automatic set_timing(string name, logic [63:0] number[1:5]);
    case (name)
      "seed": begin
        g_block[SubgraphBlock].u_mem.set_seed(number[1]);
        g_block[GnnBlock].u_mem.set_seed(number[1] + 1);
      end
      "axi_rd_latency": begin
        g_block[SubgraphBlock].u_mem.set_read_latency(int'(number[1]), int'(number[2]));
        g_block[GnnBlock].u_mem.set_read_latency(int'(number[1]), int'(number[2]));
      end
      "axi_wr_latency": begin
        g_block[SubgraphBlock].u_mem.set_write_latency(int'(number[1]), int'(number[2]));
        g_block[GnnBlock].u_mem.set_write_latency(int'(number[1]), int'(number[2]));
      end
      "axi_reorder": begin
        g_block[SubgraphBlock].u_mem.set_reorder(number[1][0]);
        g_block[GnnBlock].u_mem.set_reorder(number[1][0]);
      end
      default: begin
        g_block[SubgraphBlock].u_mem.set_stalls(int'(number[1]), int'(number[2]), int'(number[3]),
                                                int'(number[4]), int'(number[5]));
        g_block[GnnBlock].u_mem.set_stalls(int'(number[1]), int'(number[2]), int'(number[3]),
                                           int'(number[4]), int'(number[5]));
      end
    endcase
  endtask

  // Little-endian word of the shared memory
  function automatic logic [63:0] memory_word(logic [AddrWidth-1:0] address, int unsigned bytes);
    tb_beat_t beat;
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < bytes; i++) begin
      logic [AddrWidth-1:0] byte_address;
      byte_address = address + AddrWidth'(i);
      beat = memory.read_beat(longint'(byte_address) >> 6);
      value[8*i+:8] = beat[8*byte_address[5:0]+:8];
    end
    return value;
  endfunction

  // Copy bytes through the memory's write port, so the copies count as written
  task automatic copy_bytes(logic [AddrWidth-1:0] source, logic [AddrWidth-1:0] target,
                            longint unsigned length);
    longint unsigned done;
    done = 0;
    while (done < length) begin
      logic [AddrWidth-1:0] from;
      logic [AddrWidth-1:0] to;
      tb_beat_t data;
      tb_strb_t strobes;
      int unsigned take;
      from = source + AddrWidth'(done);
      to   = target + AddrWidth'(done);
      take = BeatBytes - int'(to[5:0]);
      if (longint'(take) > length - done) take = int'(length - done);
      data = '0;
      strobes = '0;
      for (int i = 0; i < take; i++) begin
        data[8*(int'(to[5:0])+i)+:8] = memory_word(from + AddrWidth'(i), 1);
        strobes[int'(to[5:0])+i] = 1'b1;
      end
      memory.write_beat(longint'(to) >> 6, data, strobes);
      done += longint'(take);
    end
  endtask

  // Gather the feature rows and bitmaps of the vertex list into packed arrays. The vertex
  // count is n(H) from the subgraph engine's status record, where hop H's count sits in
  // the half word (H odd: high, H even: low) of word 0x68 + 4 floor(H / 2).
  task automatic gather(logic [63:0] number[1:10], output bit ok);
    logic [AddrWidth-1:0] status;
    int unsigned hops;
    logic [AddrWidth-1:0] vertex_list;
    logic [AddrWidth-1:0] rows;
    longint unsigned stride;
    logic [AddrWidth-1:0] bitmaps;
    logic [AddrWidth-1:0] packed_rows;
    logic [AddrWidth-1:0] packed_bitmaps;
    longint unsigned expected;
    logic [31:0] counts;
    longint unsigned vertices;
    status = AddrWidth'(number[1]);
    hops = int'(number[2]);
    vertex_list = AddrWidth'(number[3]);
    rows = AddrWidth'(number[4]);
    stride = number[5];
    bitmaps = AddrWidth'(number[6]);
    packed_rows = AddrWidth'(number[7]);
    packed_bitmaps = AddrWidth'(number[8]);
    expected = number[9];
    ok = 1'b0;

    // Read n(H) from the status record
    counts = 32'(memory_word(status + AddrWidth'(8 + 4 * (hops / 2)), 4));
    vertices = longint'((hops % 2) ? counts[31:16] : counts[15:0]);
    $display("TB gather: status record gives n(%0d) = %0d, the model %0d", hops, vertices,
             expected);
    if (vertices != expected) begin
      tb_error($sformatf(
               "gather: n(%0d) is %0d in the status record, expected %0d", hops, vertices, expected
               ));
      return;
    end

    // Copy the row and bitmap of each global ID
    for (longint unsigned j = 0; j < vertices; j++) begin
      logic [31:0] global_id;
      global_id = 32'(memory_word(vertex_list + AddrWidth'(4 * j), 4));
      if (global_id[31:24] != '0 || longint'(global_id) >= number[10]) begin
        tb_error($sformatf(
                 "gather: vertex list entry %0d holds %0d, not a vertex of the graph", j, global_id
                 ));
        return;
      end
      copy_bytes(rows + AddrWidth'(stride * longint'(global_id)),
                 packed_rows + AddrWidth'(stride * j), stride);
      copy_bytes(bitmaps + AddrWidth'(8 * longint'(global_id)), packed_bitmaps + AddrWidth'(8 * j),
                 8);
    end
    $display("TB gather: %0d rows of %0d bytes and their bitmaps copied", vertices, stride);
    ok = 1'b1;
  endtask

  // Wait for a masked register value
  task automatic poll_register(input int unsigned block, input logic [ApbAddrWidth-1:0] offset,
                               input logic [ApbDataWidth-1:0] value,
                               input logic [ApbDataWidth-1:0] mask, input longint unsigned timeout,
                               output bit matched, output logic [ApbDataWidth-1:0] seen);
    longint unsigned start;
    start   = cycles;
    matched = 1'b0;
    do begin
      apb_read(block, offset, seen);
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

  // Argument kinds of each command: d decimal, h hex, s word, b block name
  function automatic bit command_format(input string name, output string format);
    case (name)
      "seed", "axi_reorder": format = "d";
      "axi_rd_latency", "axi_wr_latency": format = "dd";
      "axi_stall": format = "ddddd";
      "load", "check": format = "s";
      "apb_write": format = "bhh";
      "apb_read": format = "bhhh";
      "poll": format = "bhhhd";
      "wait_irq": format = "bd";
      "perf": format = "bsh";
      "tbcount": format = "b";
      "gather": format = "hdhhdhhhdd";
      "end": format = "";
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit block_of(string word, output int unsigned block);
    block = SubgraphBlock;
    if (word == "sg") return 1'b1;
    block = GnnBlock;
    return word == "gnn";
  endfunction

  // Check the argument count and parse the numbers and the block
  function automatic bit parse_arguments(ref string words[$], output logic [63:0] number[1:10],
                                         output int unsigned block);
    string format;
    foreach (number[i]) number[i] = '0;
    block = SubgraphBlock;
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
        "b": ok = block_of(words[i], block);
        default: ok = 1'b1;
      endcase
      if (!ok) begin
        script_error($sformatf("%s: bad argument '%s'", words[0], words[i]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Run one script command, flagging the end command and a line that cannot run
  task automatic run_command(ref string words[$], output bit done, output bit bad);
    logic [63:0] number[1:10];
    logic [63:0] timing[1:5];
    int unsigned block;
    logic [ApbAddrWidth-1:0] offset;
    logic [ApbDataWidth-1:0] data;
    bit matched;
    int result;
    done = 1'b0;
    bad  = 1'b1;
    if (!parse_arguments(words, number, block)) return;
    offset = ApbAddrWidth'(number[2]);

    case (words[0])
      "seed", "axi_reorder", "axi_rd_latency", "axi_wr_latency", "axi_stall": begin
        if (words[0] inside {"axi_rd_latency", "axi_wr_latency"} &&
            (number[1] > number[2] || number[2] > 64'(MaxLatency))) begin
          script_error("latency must have MIN <= MAX <= 1000000");
          return;
        end
        foreach (timing[i]) timing[i] = number[i];
        set_timing(words[0], timing);
      end

      "load": begin
        result = memory.load(join_path(script_folder, words[1]));
        if (result < 0) return;
        $display("TB loaded %0d beats from %s", result, words[1]);
      end

      "check": begin
        result = memory.compare(join_path(script_folder, words[1]));
        if (result < 0) return;
        if (result > 0) script_error($sformatf("check %s: %0d mismatches", words[1], result));
        else $display("TB check %s matched", words[1]);
      end

      "apb_write": apb_write(block, offset, ApbDataWidth'(number[3]));

      "apb_read": begin
        apb_read(block, offset, data);
        if ((data & number[4][31:0]) !== (number[3][31:0] & number[4][31:0]))
          script_error($sformatf(
                       "apb_read %s 0x%03h: read 0x%08h, expected 0x%08h under mask 0x%08h",
                       words[1],
                       offset,
                       data,
                       number[3][31:0],
                       number[4][31:0]
                       ));
      end

      "poll": begin
        poll_register(block, offset, number[3][31:0], number[4][31:0], number[5], matched, data);
        if (!matched)
          script_error($sformatf(
                       "poll %s 0x%03h: last read 0x%08h, expected 0x%08h under mask 0x%08h",
                       words[1],
                       offset,
                       data,
                       number[3][31:0],
                       number[4][31:0]
                       ));
      end

      "wait_irq": begin
        longint unsigned waited;
        waited = 0;
        while (irq[block] !== 1'b1 && waited < number[2]) begin
          @(posedge clk);
          waited++;
        end
        if (irq[block] !== 1'b1)
          script_error($sformatf("wait_irq %s: no interrupt in %0d cycles", words[1], number[2]));
        else $display("TB %s interrupt after %0d cycles", words[1], waited);
      end

      "perf": begin
        apb_read(block, ApbAddrWidth'(number[3]), data);
        $display("PERF %s %0d", words[2], data);
      end

      "tbcount": begin
        $display("TBCOUNT rd_busy %0d", read_busy[block] - base_read_busy[block]);
        $display("TBCOUNT rd_beats %0d", read_beats[block] - base_read_beats[block]);
        $display("TBCOUNT wr_beats %0d", write_beats[block] - base_write_beats[block]);
        $display("TBCOUNT range_beats 0");
        $display("TBCOUNT range_first 0");
        $display("TBCOUNT range_last 0");
        $display("TBCOUNT cycles %0d", cycles - base_cycles[block]);
      end

      "gather": begin
        gather(number, matched);
        if (!matched) return;
      end

      "end": done = 1'b1;

      default: ;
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
    test_mode   = 1'b0;
    line_number = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DefaultMaxCycles;

    // Hold reset from time zero
    repeat (StartupResetCycles) @(posedge clk);
    share_memory();
    rst_ni <= 1'b1;
    @(posedge clk);
    for (int block = 0; block < Blocks; block++) restart_counts(block);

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
      for (int block = 0; block < Blocks; block++)
      $display(
          "TB %s interrupt sets predicted %0d DONE and %0d ERROR, %0d reads checked",
          block == SubgraphBlock ? "sg" : "gnn",
          irq_done_sets[block],
          irq_error_sets[block],
          irq_reads_checked[block]
      );
      tb_finish();
    end
  end

endmodule
