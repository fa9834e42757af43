// Andalusite-GNN top level

module gna_top
  import gna_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic irq_o,

    // APB4 completer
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

  localparam int unsigned MemReaders = 4;

  logic rst_n;
  logic cmd_active;
  logic clk_cmd;
  logic clk_mem;
  logic clk_edge;
  logic clk_sched;
  logic clk_gather;
  logic clk_simd;
  logic clk_abc;
  logic clk_comb;

  gna_ctrl_if ctrl ();
  gna_mem_ctrl_if #(.NumReaders(MemReaders)) mem_ctrl ();
  gna_rd_if mem_rd[MemReaders] ();
  gna_wr_if mem_wr[MemWriters] ();
  gna_bias_if bias ();
  gna_rec_if rec ();
  gna_greq_if greq ();
  gna_beat_if beat ();
  gna_work_if work ();
  gna_tile_if tile ();
  gna_abcw_if abc_wr ();
  gna_abcr_if abc_rd ();

  // Reset synchronizer
  gna_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Unit clock gates: on while a unit holds work, has inputs arriving or has
  // transactions outstanding, and always in reset and test mode. A pass start
  // or stop holds the gates of the units that copy it open until their copies
  // have settled.
  logic in_reset;
  logic pass_event;
  logic cmd_en;
  logic mem_en;
  logic edge_en;
  logic sched_en;
  logic gather_en;
  logic simd_en;
  logic abc_en;
  logic comb_en;

  assign in_reset = !rst_n;
  assign pass_event = ctrl.pass_start || ctrl.stop || ctrl.ctrl_pending;

  assign cmd_en = in_reset || cmd_active || psel_i || mem_rd[RD_DESC].rsp_valid
      || mem_wr[WR_STATUS].rsp_valid;
  assign mem_en = in_reset || mem_ctrl.stop || !mem_ctrl.rd_idle || !mem_ctrl.wr_idle
      || mem_rd[RD_DESC].req_valid || mem_rd[RD_EDGE].req_valid || mem_rd[RD_GATHER].req_valid
      || mem_rd[RD_WEIGHT].req_valid || mem_wr[WR_STATUS].req_valid || mem_wr[WR_STATUS].data_valid
      || mem_wr[WR_BACK].req_valid || mem_wr[WR_BACK].data_valid || m_axi_rvalid_i || m_axi_bvalid_i;
  assign edge_en = in_reset || pass_event || !ctrl.edge_idle || mem_rd[RD_EDGE].rsp_valid;
  assign sched_en = in_reset || pass_event || !ctrl.sched_idle || rec.valid
      || (|work.free_valid) || work.retire_valid;
  assign gather_en = in_reset || pass_event || !ctrl.gather_idle || greq.valid
      || mem_rd[RD_GATHER].rsp_valid;
  assign simd_en = in_reset || pass_event || !ctrl.simd_idle || work.open_valid
      || work.final_valid || (|beat.valid) || bias.valid;
  assign abc_en = in_reset || pass_event || !ctrl.abc_idle || tile.open_valid || abc_wr.valid
      || abc_rd.rd_valid || abc_rd.release_valid;
  assign comb_en = in_reset || pass_event || !ctrl.comb_idle || abc_rd.tile_valid
      || mem_rd[RD_WEIGHT].rsp_valid || mem_wr[WR_BACK].rsp_valid || mem_wr[WR_BACK].sent_valid;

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

  gna_clock_gate u_edge_gate (
      .clk_i    (clk_i),
      .en_i     (edge_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_edge)
  );

  gna_clock_gate u_sched_gate (
      .clk_i    (clk_i),
      .en_i     (sched_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_sched)
  );

  gna_clock_gate u_gather_gate (
      .clk_i    (clk_i),
      .en_i     (gather_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_gather)
  );

  gna_clock_gate u_simd_gate (
      .clk_i    (clk_i),
      .en_i     (simd_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_simd)
  );

  gna_clock_gate u_abc_gate (
      .clk_i    (clk_i),
      .en_i     (abc_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_abc)
  );

  gna_clock_gate u_comb_gate (
      .clk_i    (clk_i),
      .en_i     (comb_en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_comb)
  );

  gna_cmd u_cmd (
      .clk_i      (clk_cmd),
      .rst_ni     (rst_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .pready_o   (pready_o),
      .prdata_o   (prdata_o),
      .pslverr_o  (pslverr_o),
      .irq_o      (irq_o),
      .active_o   (cmd_active),
      .ctrl       (ctrl.cmd),
      .desc_rd    (mem_rd[RD_DESC].client),
      .status_wr  (mem_wr[WR_STATUS].client),
      .bias       (bias.src)
  );

  // Take the test mode from the port, not through gna_cmd, since a path
  // through a unit from port to port gets no time under the port budgets
  assign ctrl.test_mode = test_mode_i;

  // Carry the command unit's memory settings, errors and events to and from gna_mem
  assign mem_ctrl.stop = ctrl.stop;
  assign mem_ctrl.test_mode = test_mode_i;
  assign mem_ctrl.rd_share[RD_DESC] = '0;
  assign mem_ctrl.rd_share[RD_EDGE] = ctrl.mem_cfg.share_edge;
  assign mem_ctrl.rd_share[RD_GATHER] = ctrl.mem_cfg.share_gather;
  assign mem_ctrl.rd_share[RD_WEIGHT] = ctrl.mem_cfg.share_weight;
  assign mem_ctrl.wr_share[WR_STATUS] = '0;
  assign mem_ctrl.wr_share[WR_BACK] = ctrl.mem_cfg.share_write;
  assign mem_ctrl.rd_quota[RD_DESC] = MemQuotaWidth'(NumReadIds);
  assign mem_ctrl.rd_quota[RD_EDGE] = ctrl.mem_cfg.quota_edge;
  assign mem_ctrl.rd_quota[RD_GATHER] = ctrl.mem_cfg.quota_gather;
  assign mem_ctrl.rd_quota[RD_WEIGHT] = ctrl.mem_cfg.quota_weight;

  assign ctrl.mem_rd_idle = mem_ctrl.rd_idle;
  assign ctrl.mem_wr_idle = mem_ctrl.wr_idle;
  assign ctrl.mem_err_valid = mem_ctrl.err_valid;
  assign ctrl.mem_err_code = mem_ctrl.err_code;
  assign ctrl.mem_err_client = mem_ctrl.err_client;
  assign ctrl.mem_err_addr = mem_ctrl.err_addr;
  assign ctrl.perf_rd_beat = mem_ctrl.rd_beat_valid;
  assign ctrl.perf_rd_client = rd_client_e'(mem_ctrl.rd_beat_client);
  assign ctrl.perf_wr_beat = mem_ctrl.wr_beat_valid;

  // gna_cmd counts no read addresses or IDs in use, and reads no error tag
  logic unused_mem_events;
  assign unused_mem_events = ^{
    mem_ctrl.err_tag, mem_ctrl.ids_in_use, mem_ctrl.rd_addr_valid, mem_ctrl.rd_addr_client
  };

  gna_mem #(
      .NumReaders(MemReaders)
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

  gna_edge u_edge (
      .clk_i (clk_edge),
      .rst_ni(rst_n),
      .ctrl  (ctrl.edge_unit),
      .mem_rd(mem_rd[RD_EDGE].client),
      .rec   (rec.src)
  );

  gna_sched u_sched (
      .clk_i (clk_sched),
      .rst_ni(rst_n),
      .ctrl  (ctrl.sched),
      .rec   (rec.dst),
      .greq  (greq.src),
      .work  (work.sched),
      .tile  (tile.sched)
  );

  gna_gather u_gather (
      .clk_i (clk_gather),
      .rst_ni(rst_n),
      .ctrl  (ctrl.gather),
      .greq  (greq.dst),
      .mem_rd(mem_rd[RD_GATHER].client),
      .beat  (beat.src)
  );

  gna_simd u_simd (
      .clk_i (clk_simd),
      .rst_ni(rst_n),
      .ctrl  (ctrl.simd),
      .work  (work.simd),
      .beat  (beat.dst),
      .abc_wr(abc_wr.simd),
      .bias  (bias.dst)
  );

  gna_abc u_abc (
      .clk_i (clk_abc),
      .rst_ni(rst_n),
      .ctrl  (ctrl.abc),
      .tile  (tile.abc),
      .wr    (abc_wr.abc),
      .rd    (abc_rd.abc)
  );

  gna_comb u_comb (
      .clk_i (clk_comb),
      .rst_ni(rst_n),
      .ctrl  (ctrl.comb),
      .abc   (abc_rd.comb),
      .mem_rd(mem_rd[RD_WEIGHT].client),
      .mem_wr(mem_wr[WR_BACK].client)
  );

endmodule
