// Subgraph engine top level

module gna_subgraph_top
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic irq_o,

    // APB4 target
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // AXI4 read address
    output logic [ 5:0] m_axi_arid_o,
    output logic [39:0] m_axi_araddr_o,
    output logic [ 7:0] m_axi_arlen_o,
    output logic [ 2:0] m_axi_arsize_o,
    output logic [ 1:0] m_axi_arburst_o,
    output logic [ 3:0] m_axi_arcache_o,
    output logic [ 2:0] m_axi_arprot_o,
    output logic        m_axi_arvalid_o,
    input  logic        m_axi_arready_i,

    // AXI4 read data
    input  logic [  5:0] m_axi_rid_i,
    input  logic [511:0] m_axi_rdata_i,
    input  logic [  1:0] m_axi_rresp_i,
    input  logic         m_axi_rlast_i,
    input  logic         m_axi_rvalid_i,
    output logic         m_axi_rready_o,

    // AXI4 write address
    output logic [ 5:0] m_axi_awid_o,
    output logic [39:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic [ 3:0] m_axi_awcache_o,
    output logic [ 2:0] m_axi_awprot_o,
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,

    // AXI4 write data
    output logic [511:0] m_axi_wdata_o,
    output logic [ 63:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,

    // AXI4 write response
    input  logic [5:0] m_axi_bid_i,
    input  logic [1:0] m_axi_bresp_i,
    input  logic       m_axi_bvalid_i,
    output logic       m_axi_bready_o
);

  localparam int unsigned Readers = gna_subgraph_regs_pkg::SgReaders;
  localparam int unsigned ReaderWalk = gna_subgraph_regs_pkg::SgReaderWalk;
  localparam int unsigned ReaderFetch = gna_subgraph_regs_pkg::SgReaderFetch;
  localparam int unsigned WriterStatus = 0;
  localparam int unsigned WriterOutput = 1;

  // The table's results and vertex list reads trail its inputs by these cycles
  localparam int unsigned TableDrainCycles = TableLatency + 2;
  localparam int unsigned TableDrainWidth = $clog2(TableDrainCycles + 1);
  localparam int unsigned MemHaltWidth = $clog2(MemHaltCycles + 1);

  logic rst_n;
  logic cmd_active;
  logic clk_cmd;
  logic clk_mem;
  logic clk_walk;
  logic clk_fetch;
  logic clk_table;
  logic clk_write;

  gna_sg_ctrl_if ctrl ();
  gna_mem_ctrl_if #(.NumReaders(Readers)) mem_ctrl ();
  gna_rd_if mem_rd[Readers] ();
  gna_wr_if mem_wr[MemWriters] ();
  gna_sg_front_if front ();
  gna_sg_key_if key ();
  gna_sg_local_if result ();
  gna_sg_vlist_if vlist ();

  // Table status
  logic table_sweep;
  epoch_t table_epoch;
  vertex_count_t table_local_count;
  logic table_lookup;
  logic table_stash_insert;

  // Write unit status
  logic write_hold;
  logic write_edge_error;
  hop_t write_edge_error_hop;
  logic write_error;
  addr_t write_error_addr;
  hop_t write_error_hop;
  logic [MaxHops-1:0][EdgeCountWidth-1:0] write_hop_edges;

  // Reset synchronizer
  gna_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Unit clock gates: on while a unit holds work, has inputs arriving or has
  // transactions outstanding, and always in reset and test mode
  logic in_reset;
  logic batch_event;
  logic table_accept;
  logic [TableDrainWidth-1:0] table_drain_q;
  logic [MemHaltWidth-1:0] mem_halt_q;
  logic cmd_en;
  logic mem_en;
  logic walk_en;
  logic fetch_en;
  logic table_en;
  logic write_en;

  assign in_reset = !rst_n;
  assign batch_event = ctrl.start || ctrl.stop;
  assign table_accept = key.valid && key.ready;

  // Count down the table's pipeline after its last input
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      table_drain_q <= '0;
    end else if (table_accept || vlist.req_valid) begin
      table_drain_q <= TableDrainWidth'(TableDrainCycles);
    end else if (table_drain_q != '0) begin
      table_drain_q <= table_drain_q - 1'b1;
    end
  end

  // Follow the memory interface's halt after an error response, which it counts
  // on its own clock. A halt frozen by a stopped clock would delay the next
  // batch's first address.
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      mem_halt_q <= '0;
    end else if ((m_axi_rvalid_i && m_axi_rready_o && m_axi_rresp_i[1])
        || (m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i[1])) begin
      mem_halt_q <= MemHaltWidth'(MemHaltCycles);
    end else if (mem_halt_q != '0) begin
      mem_halt_q <= mem_halt_q - 1'b1;
    end
  end

  assign cmd_en = in_reset || cmd_active || psel_i || table_sweep || mem_rd[0].rsp_valid
      || mem_wr[WriterStatus].rsp_valid;
  assign mem_en = in_reset || ctrl.stop || !mem_ctrl.rd_idle || !mem_ctrl.wr_idle
      || mem_rd[0].req_valid || mem_rd[ReaderWalk].req_valid || mem_rd[ReaderFetch].req_valid
      || mem_wr[WriterStatus].req_valid || mem_wr[WriterStatus].data_valid
      || mem_wr[WriterOutput].req_valid || mem_wr[WriterOutput].data_valid
      || m_axi_rvalid_i || m_axi_bvalid_i || (mem_halt_q != '0);
  assign walk_en = in_reset || batch_event || !ctrl.walk_idle || mem_rd[ReaderWalk].rsp_valid;
  assign fetch_en = in_reset || batch_event || !ctrl.fetch_idle || front.valid
      || mem_rd[ReaderFetch].rsp_valid;
  assign table_en = in_reset || batch_event || ctrl.batch_end || table_sweep || key.valid
      || vlist.req_valid || (table_drain_q != '0);
  assign write_en = in_reset || batch_event || ctrl.finish || !ctrl.write_idle || result.valid
      || mem_wr[WriterOutput].rsp_valid;

  gna_clock_gate u_cmd_gate (
      .clk_i    (clk_i),
      .en_i     (cmd_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_cmd)
  );

  gna_clock_gate u_mem_gate (
      .clk_i    (clk_i),
      .en_i     (mem_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_mem)
  );

  gna_clock_gate u_walk_gate (
      .clk_i    (clk_i),
      .en_i     (walk_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_walk)
  );

  gna_clock_gate u_fetch_gate (
      .clk_i    (clk_i),
      .en_i     (fetch_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_fetch)
  );

  gna_clock_gate u_table_gate (
      .clk_i    (clk_i),
      .en_i     (table_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_table)
  );

  gna_clock_gate u_write_gate (
      .clk_i    (clk_i),
      .en_i     (write_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_write)
  );

  // Take the test mode from the port, not through gna_subgraph_cmd, since a
  // path through a unit from port to port gets no time under the port budgets
  assign ctrl.test_mode = test_mode_i;
  assign mem_ctrl.test_mode = test_mode_i;

  gna_subgraph_cmd u_cmd (
      .clk_i               (clk_cmd),
      .rst_ni              (rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (pready_o),
      .prdata_o            (prdata_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .active_o            (cmd_active),
      .ctrl                (ctrl.cmd),
      .result              (result.dst),
      .table_sweep_i       (table_sweep),
      .table_epoch_i       (table_epoch),
      .table_local_count_i (table_local_count),
      .table_lookup_i      (table_lookup),
      .table_stash_insert_i(table_stash_insert),
      .write_error_i       (write_error),
      .write_error_hop_i   (write_error_hop),
      .write_edge_error_i  (write_edge_error),
      .mem_ctrl            (mem_ctrl.cmd),
      .desc_rd             (mem_rd[0]),
      .status_wr           (mem_wr[WriterStatus])
  );

  gna_mem #(
      .NumReaders(Readers)
  ) u_mem (
      .clk_i          (clk_mem),
      .rst_ni         (rst_n),
      .ctrl           (mem_ctrl.mem),
      .rd             (mem_rd),
      .wr             (mem_wr),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  gna_subgraph_walk u_walk (
      .clk_i        (clk_walk),
      .rst_ni       (rst_n),
      .ctrl         (ctrl.walk),
      .local_count_i(table_local_count),
      .vlist        (vlist.src),
      .rd           (mem_rd[ReaderWalk]),
      .front        (front.src)
  );

  gna_subgraph_fetch u_fetch (
      .clk_i (clk_fetch),
      .rst_ni(rst_n),
      .ctrl  (ctrl.fetch),
      .front (front.dst),
      .rd    (mem_rd[ReaderFetch]),
      .key   (key.src)
  );

  gna_subgraph_table u_table (
      .clk_i         (clk_table),
      .rst_ni        (rst_n),
      .batch_start_i (ctrl.start),
      .capacity_i    (ctrl.cfg.vertex_capacity),
      .batch_end_i   (ctrl.batch_end),
      .stop_i        (ctrl.stop),
      .hold_i        (write_hold),
      .sweep_o       (table_sweep),
      .epoch_o       (table_epoch),
      .local_count_o (table_local_count),
      .lookup_o      (table_lookup),
      .stash_insert_o(table_stash_insert),
      .key           (key.dst),
      .result        (result.src),
      .vlist         (vlist.dst)
  );

  gna_subgraph_write u_write (
      .clk_i             (clk_write),
      .rst_ni            (rst_n),
      .batch_start_i     (ctrl.start),
      .config_i          (ctrl.cfg),
      .batch_finish_i    (ctrl.finish),
      .stop_i            (ctrl.stop),
      .result            (result.dst),
      .hold_o            (write_hold),
      .wr                (mem_wr[WriterOutput]),
      .idle_o            (ctrl.write_idle),
      .edge_error_o      (write_edge_error),
      .edge_error_hop_o  (write_edge_error_hop),
      .write_error_o     (write_error),
      .write_error_addr_o(write_error_addr),
      .write_error_hop_o (write_error_hop),
      .hop_edges_o       (write_hop_edges)
  );

endmodule
